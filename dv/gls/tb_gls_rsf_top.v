`timescale 1ns / 10ps
// Gate-level reset run of rsf_top with APB reads of the ID and CTRL registers
module tb_gls_rsf_top;

  localparam integer ResetCycles = 16;
  localparam integer IdleCycles = 400;
  localparam integer AccessLimit = 40;
  localparam [31:0] IdValue = 32'h52534601;
  localparam [31:0] CtrlReset = 32'h00000002;

  reg          clk;
  reg          rst_n;
  reg  [ 15:0] paddr;
  reg          psel;
  reg          penable;
  reg          pwrite;
  wire [127:0] m_axis_tdata;
  wire [ 15:0] m_axis_tkeep;
  wire         m_axis_tlast;
  wire [  3:0] m_axis_tid;
  wire [  1:0] m_axis_tdest;
  wire [  2:0] m_axis_tuser;
  wire         m_axis_tvalid;
  wire         s_axis_tready;
  wire [127:0] pl_tx_data;
  wire [  3:0] pl_tx_valid;
  wire [  3:0] pl_rx_credit;
  wire [ 31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         fault;
  wire         irq;

  reg          checking;
  reg          apb_busy;
  reg  [ 31:0] read_data;
  integer      errors;
  integer      cycle;

  rsf_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata ({128{1'b0}}),
      .s_axis_tkeep ({16{1'b0}}),
      .s_axis_tlast (1'b0),
      .s_axis_tdest (4'd0),
      .s_axis_tuser (2'd0),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
      .pl_tx_data   (pl_tx_data),
      .pl_tx_valid  (pl_tx_valid),
      .pl_tx_credit (4'd0),
      .pl_rx_data   ({128{1'b0}}),
      .pl_rx_valid  (4'd0),
      .pl_rx_credit (pl_rx_credit),
      .sf_pulse     (1'b0),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (32'd0),
      .pstrb        (4'd0),
      .pprot        (3'd0),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .latent_fault (1'b0),
      .fault        (fault),
      .irq          (irq)
  );

  initial clk = 1'b0;
  always #7.8125 clk = ~clk;

  // Control outputs are low in reset and stay low while the block is
  // disabled. The APB answer is left to the access itself.
  always @(negedge clk) begin
    if (checking) begin
      if ({s_axis_tready, m_axis_tvalid, pl_tx_valid, pl_rx_credit, irq, fault} !== 11'd0) begin
        $display("ERROR control outputs at %0t: s_axis_tready %b m_axis_tvalid %b pl_tx_valid %b pl_rx_credit %b irq %b fault %b",
                 $time, s_axis_tready, m_axis_tvalid, pl_tx_valid, pl_rx_credit, irq, fault);
        errors = errors + 1;
      end
      if (!apb_busy && {pready, pslverr} !== 2'b00) begin
        $display("ERROR APB outputs at %0t: pready %b pslverr %b", $time, pready, pslverr);
        errors = errors + 1;
      end
    end
  end

  task apb_read;
    input [15:0] addr;
    input [31:0] expected;
    begin
      @(negedge clk);
      apb_busy = 1'b1;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = addr;
      @(negedge clk);
      penable = 1'b1;
      cycle = 0;
      while (pready !== 1'b1 && cycle < AccessLimit) begin
        cycle = cycle + 1;
        @(negedge clk);
      end
      read_data = prdata;
      if (cycle == AccessLimit) begin
        $display("ERROR no pready for the read of %h", addr);
        errors = errors + 1;
      end else if (read_data !== expected || pslverr !== 1'b0) begin
        $display("ERROR read of %h gave %h pslverr %b, expected %h", addr, read_data, pslverr,
                 expected);
        errors = errors + 1;
      end
      @(posedge clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;
      @(negedge clk);
      apb_busy = 1'b0;
    end
  endtask

  initial begin
    errors = 0;
    checking = 1'b0;
    apb_busy = 1'b0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'd0;

    // reset from X
    repeat (2) @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (IdleCycles) @(posedge clk);

    // register reads
    apb_read(16'h0000, IdValue);
    apb_read(16'h0004, CtrlReset);
    apb_read(16'h0000, IdValue);
    repeat (IdleCycles) @(posedge clk);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
