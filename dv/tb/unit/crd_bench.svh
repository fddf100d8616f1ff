// Clock, interface and harness of a rsf_crd unit testbench

logic clk = 1'b0;
always #5 clk = ~clk;

crd_if bus (.clk(clk));
crd_harness harness (.bus(bus));
