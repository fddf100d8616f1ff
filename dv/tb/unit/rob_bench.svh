// Clock, interface, harness and environment of a rsf_rob unit testbench

logic clk = 1'b0;
always #5 clk = ~clk;

rob_if bus (.clk(clk));
rob_harness harness (.bus(bus));

rob_env env;

task automatic watchdog(int cycles);
  repeat (cycles) #10;
  $fatal(1, "watchdog timeout");
endtask
