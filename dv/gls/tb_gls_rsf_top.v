`timescale 1ns / 10ps
// Gate-level reset run of two rsf_top endpoints joined by four plane models
module tb_gls_rsf_top;

  localparam integer Endpoints = 2;
  localparam integer Planes = 4;
  localparam integer ResetCycles = 16;
  localparam integer IdleCycles = 400;
  localparam integer AccessLimit = 40;
  localparam integer AcceptLimit = 1000;
  localparam integer UpLimit = 8000;
  localparam integer DeliverLimit = 12000;
  localparam integer PacketBeats = 4;
  localparam integer KaTimeout = 1024;

  // registers and values from the register map
  localparam [15:0] RegId = 16'h0000;
  localparam [15:0] RegCtrl = 16'h0004;
  localparam [15:0] RegEpId = 16'h0008;
  localparam [15:0] RegStatus = 16'h000c;
  localparam [15:0] RegPeerEn = 16'h0040;
  localparam [15:0] RegKaPeriod = 16'h0044;
  localparam [15:0] RegQuiet = 16'h0050;
  localparam [31:0] IdValue = 32'h52534601;
  localparam [31:0] CtrlReset = 32'h00000002;
  localparam [31:0] CtrlRun = 32'h00000003;

  reg                            clk;
  reg                            rst_n;
  reg     [                15:0] paddr;
  reg     [       Endpoints-1:0] psel;
  reg                            penable;
  reg                            pwrite;
  reg     [                31:0] pwdata;
  reg     [                 3:0] pstrb;
  reg     [   128*Endpoints-1:0] s_axis_tdata;
  reg     [       Endpoints-1:0] s_axis_tlast;
  reg     [       Endpoints-1:0] s_axis_tvalid;
  wire    [       Endpoints-1:0] s_axis_tready;
  wire    [   128*Endpoints-1:0] m_axis_tdata;
  wire    [    16*Endpoints-1:0] m_axis_tkeep;
  wire    [       Endpoints-1:0] m_axis_tlast;
  wire    [     4*Endpoints-1:0] m_axis_tid;
  wire    [     2*Endpoints-1:0] m_axis_tdest;
  wire    [     3*Endpoints-1:0] m_axis_tuser;
  wire    [       Endpoints-1:0] m_axis_tvalid;
  wire    [   128*Endpoints-1:0] pl_tx_data;
  wire    [Planes*Endpoints-1:0] pl_tx_valid;
  wire    [Planes*Endpoints-1:0] pl_tx_credit;
  wire    [   128*Endpoints-1:0] pl_rx_data;
  wire    [Planes*Endpoints-1:0] pl_rx_valid;
  wire    [Planes*Endpoints-1:0] pl_rx_credit;
  wire    [    32*Endpoints-1:0] prdata;
  wire    [       Endpoints-1:0] pready;
  wire    [       Endpoints-1:0] pslverr;
  wire    [       Endpoints-1:0] fault;
  wire    [       Endpoints-1:0] irq;
  wire    [       32*Planes-1:0] plane_errors;

  reg                            checking;
  reg     [       Endpoints-1:0] apb_busy;
  reg     [                31:0] read_data;
  reg     [       Endpoints-1:0] delivered;
  reg     [       Endpoints-1:0] accepted;
  reg     [                 2:0] beats_seen    [0:Endpoints-1];
  integer                        errors;
  integer                        cycle;
  integer                        waited;
  integer                        ep;
  integer                        beat;
  integer                        check_ep;
  integer                        monitor_ep;
  reg     [               127:0] expected_data;
  reg     [                25:0] expected_side;
  reg     [                25:0] seen_side;

  genvar g_index;
  genvar p_index;
  generate
    for (g_index = 0; g_index < Endpoints; g_index = g_index + 1) begin : g_ep
      rsf_top u_ep (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_axis_tdata (s_axis_tdata[128*g_index+:128]),
          .s_axis_tkeep ({16{1'b1}}),
          .s_axis_tlast (s_axis_tlast[g_index]),
          .s_axis_tdest ((g_index == 0) ? 4'd1 : 4'd0),
          .s_axis_tuser (2'd0),
          .s_axis_tvalid(s_axis_tvalid[g_index]),
          .s_axis_tready(s_axis_tready[g_index]),
          .m_axis_tdata (m_axis_tdata[128*g_index+:128]),
          .m_axis_tkeep (m_axis_tkeep[16*g_index+:16]),
          .m_axis_tlast (m_axis_tlast[g_index]),
          .m_axis_tid   (m_axis_tid[4*g_index+:4]),
          .m_axis_tdest (m_axis_tdest[2*g_index+:2]),
          .m_axis_tuser (m_axis_tuser[3*g_index+:3]),
          .m_axis_tvalid(m_axis_tvalid[g_index]),
          .m_axis_tready(1'b1),
          .pl_tx_data   (pl_tx_data[128*g_index+:128]),
          .pl_tx_valid  (pl_tx_valid[Planes*g_index+:Planes]),
          .pl_tx_credit (pl_tx_credit[Planes*g_index+:Planes]),
          .pl_rx_data   (pl_rx_data[128*g_index+:128]),
          .pl_rx_valid  (pl_rx_valid[Planes*g_index+:Planes]),
          .pl_rx_credit (pl_rx_credit[Planes*g_index+:Planes]),
          .sf_pulse     (1'b0),
          .paddr        (paddr),
          .psel         (psel[g_index]),
          .penable      (penable),
          .pwrite       (pwrite),
          .pwdata       (pwdata),
          .pstrb        (pstrb),
          .pprot        (3'd0),
          .prdata       (prdata[32*g_index+:32]),
          .pready       (pready[g_index]),
          .pslverr      (pslverr[g_index]),
          .latent_fault (1'b0),
          .fault        (fault[g_index]),
          .irq          (irq[g_index])
      );
    end

    // Plane p carries bits 32p+31:32p of each endpoint's plane ports.
    for (p_index = 0; p_index < Planes; p_index = p_index + 1) begin : g_plane
      rsf_gls_plane #(
          .KaTimeout(KaTimeout)
      ) u_plane (
          .clk      (clk),
          .rst_n    (rst_n),
          .tx_data  ({pl_tx_data[128+32*p_index+:32], pl_tx_data[32*p_index+:32]}),
          .tx_valid ({pl_tx_valid[Planes+p_index], pl_tx_valid[p_index]}),
          .tx_credit({pl_tx_credit[Planes+p_index], pl_tx_credit[p_index]}),
          .rx_data  ({pl_rx_data[128+32*p_index+:32], pl_rx_data[32*p_index+:32]}),
          .rx_valid ({pl_rx_valid[Planes+p_index], pl_rx_valid[p_index]}),
          .rx_credit({pl_rx_credit[Planes+p_index], pl_rx_credit[p_index]}),
          .errors   (plane_errors[32*p_index+:32])
      );
    end
  endgenerate

  initial clk = 1'b0;
  always #7.8125 clk = ~clk;

  // Control outputs are low in reset and stay low while the block is
  // disabled. The APB answer is left to the access itself.
  always @(negedge clk) begin
    if (checking) begin
      for (check_ep = 0; check_ep < Endpoints; check_ep = check_ep + 1) begin
        if ({s_axis_tready[check_ep], m_axis_tvalid[check_ep], pl_tx_valid[Planes*check_ep+:Planes],
             pl_rx_credit[Planes*check_ep+:Planes], irq[check_ep], fault[check_ep]} !== 11'd0) begin
          $display(
              "ERROR endpoint %0d at %0t: s_axis_tready %b m_axis_tvalid %b pl_tx_valid %b pl_rx_credit %b irq %b fault %b",
              check_ep, $time, s_axis_tready[check_ep], m_axis_tvalid[check_ep],
              pl_tx_valid[Planes*check_ep+:Planes], pl_rx_credit[Planes*check_ep+:Planes],
              irq[check_ep], fault[check_ep]);
          errors = errors + 1;
        end
        if (!apb_busy[check_ep] && {pready[check_ep], pslverr[check_ep]} !== 2'b00) begin
          $display("ERROR endpoint %0d at %0t: pready %b pslverr %b", check_ep, $time,
                   pready[check_ep], pslverr[check_ep]);
          errors = errors + 1;
        end
      end
    end
  end

  task apb_access;
    input integer target;
    input write;
    input [15:0] addr;
    input [31:0] data;
    begin
      @(negedge clk);
      apb_busy[target] = 1'b1;
      psel[target] = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = addr;
      pwdata = write ? data : 32'd0;
      pstrb = write ? 4'hf : 4'h0;
      @(negedge clk);
      penable = 1'b1;
      cycle   = 0;
      while (pready[target] !== 1'b1 && cycle < AccessLimit) begin
        cycle = cycle + 1;
        @(negedge clk);
      end
      read_data = prdata[32*target+:32];
      if (cycle == AccessLimit) begin
        $display("ERROR endpoint %0d: no pready for the access of %h", target, addr);
        errors = errors + 1;
      end else if (pslverr[target] !== 1'b0) begin
        $display("ERROR endpoint %0d: pslverr on the access of %h", target, addr);
        errors = errors + 1;
      end
      @(posedge clk);
      #1;
      psel[target] = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      @(negedge clk);
      apb_busy[target] = 1'b0;
    end
  endtask

  task apb_check;
    input integer target;
    input [15:0] addr;
    input [31:0] expected;
    begin
      apb_access(target, 1'b0, addr, 32'd0);
      if (read_data !== expected) begin
        $display("ERROR endpoint %0d: read of %h gave %h, expected %h", target, addr, read_data,
                 expected);
        errors = errors + 1;
      end
    end
  endtask

  // Payload beat of the packet that an endpoint sends
  function [127:0] payload;
    input integer source;
    input integer index;
    reg [ 7:0] tag;
    reg [ 7:0] step;
    reg [15:0] pattern;
    begin
      tag = 8'ha0 + source[7:0];
      step = 8'h10 * index[7:0];
      pattern = 16'h5a3c ^ (16'h0111 * index[15:0]);
      payload = {4{tag, step, pattern}};
    end
  endfunction

  // host egress of both endpoints, each expecting the other's packet
  always @(negedge clk) begin
    if (rst_n) begin
      for (monitor_ep = 0; monitor_ep < Endpoints; monitor_ep = monitor_ep + 1) begin
        if (m_axis_tvalid[monitor_ep] === 1'b1 && !delivered[monitor_ep]) begin
          // sideband is tkeep, tlast, tid (the source), tdest and tuser (class 0)
          expected_data = payload(1 - monitor_ep, beats_seen[monitor_ep]);
          expected_side = {
            16'hffff, beats_seen[monitor_ep] == PacketBeats - 1, 4'd1 - monitor_ep[3:0], 5'd0
          };
          seen_side = {
            m_axis_tkeep[16*monitor_ep+:16],
            m_axis_tlast[monitor_ep],
            m_axis_tid[4*monitor_ep+:4],
            m_axis_tdest[2*monitor_ep+:2],
            m_axis_tuser[3*monitor_ep+:3]
          };
          if (m_axis_tdata[128*monitor_ep+:128] !== expected_data || seen_side !== expected_side) begin
            $display("ERROR endpoint %0d beat %0d: data %h sideband %h, expected %h and %h",
                     monitor_ep, beats_seen[monitor_ep], m_axis_tdata[128*monitor_ep+:128],
                     seen_side, expected_data, expected_side);
            errors = errors + 1;
          end
          if (beats_seen[monitor_ep] == PacketBeats - 1) begin
            delivered[monitor_ep] <= 1'b1;
          end
          beats_seen[monitor_ep] <= beats_seen[monitor_ep] + 1'b1;
        end else if (m_axis_tvalid[monitor_ep] === 1'b1) begin
          $display("ERROR endpoint %0d: beat after its one packet", monitor_ep);
          errors = errors + 1;
        end
      end
    end
  end

  initial begin
    errors = 0;
    checking = 1'b0;
    apb_busy = {Endpoints{1'b0}};
    rst_n = 1'b0;
    psel = {Endpoints{1'b0}};
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'd0;
    pwdata = 32'd0;
    pstrb = 4'h0;
    s_axis_tdata = {(128 * Endpoints) {1'b0}};
    s_axis_tlast = {Endpoints{1'b0}};
    s_axis_tvalid = {Endpoints{1'b0}};
    delivered = {Endpoints{1'b0}};
    for (ep = 0; ep < Endpoints; ep = ep + 1) begin
      beats_seen[ep] = 3'd0;
    end

    // reset from X
    repeat (2) @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (IdleCycles) @(posedge clk);

    // register reads while disabled
    apb_check(0, RegId, IdValue);
    apb_check(1, RegId, IdValue);
    apb_check(0, RegCtrl, CtrlReset);
    apb_check(1, RegCtrl, CtrlReset);
    repeat (IdleCycles) @(posedge clk);
    checking = 1'b0;
    $display("reset phase done with %0d errors", errors);

    // endpoints 0 and 1 with short keepalive and quiet periods
    apb_access(0, 1'b1, RegEpId, 32'd0);
    apb_access(1, 1'b1, RegEpId, 32'd1);
    for (ep = 0; ep < Endpoints; ep = ep + 1) begin
      apb_access(ep, 1'b1, RegPeerEn, 32'h3);
      apb_access(ep, 1'b1, RegKaPeriod, 32'd64);
      apb_access(ep, 1'b1, RegQuiet, 32'd64);
      apb_access(ep, 1'b1, RegCtrl, CtrlRun);
    end

    // all planes up and quiet over at both ends
    waited = 0;
    read_data = 32'd0;
    while ((read_data[7:4] !== 4'hf || read_data[1] !== 1'b0) && waited < UpLimit) begin
      repeat (64) @(posedge clk);
      waited = waited + 64;
      apb_access(0, 1'b0, RegStatus, 32'd0);
      if (read_data[7:4] === 4'hf && read_data[1] === 1'b0) begin
        apb_access(1, 1'b0, RegStatus, 32'd0);
      end
    end
    if (waited >= UpLimit) begin
      $display("ERROR planes not up after %0d cycles, status %h", UpLimit, read_data);
      errors = errors + 1;
    end
    $display("planes up after %0d cycles", waited);

    // one packet each way, a beat moving at the rising edge after a falling
    // edge that sees both tvalid and tready
    for (beat = 0; beat < PacketBeats; beat = beat + 1) begin
      @(negedge clk);
      for (ep = 0; ep < Endpoints; ep = ep + 1) begin
        s_axis_tdata[128*ep+:128] = payload(ep, beat);
        s_axis_tlast[ep] = beat == PacketBeats - 1;
        s_axis_tvalid[ep] = 1'b1;
      end
      waited = 0;
      while (s_axis_tvalid != {Endpoints{1'b0}} && waited < AcceptLimit) begin
        #1;
        for (ep = 0; ep < Endpoints; ep = ep + 1) begin
          accepted[ep] = s_axis_tvalid[ep] && s_axis_tready[ep] === 1'b1;
        end
        @(negedge clk);
        s_axis_tvalid = s_axis_tvalid & ~accepted;
        waited = waited + 1;
      end
      if (waited == AcceptLimit) begin
        $display("ERROR beat %0d not accepted, tvalid %b", beat, s_axis_tvalid);
        errors = errors + 1;
      end
    end
    s_axis_tvalid = {Endpoints{1'b0}};

    waited = 0;
    while (delivered != {Endpoints{1'b1}} && waited < DeliverLimit) begin
      @(posedge clk);
      waited = waited + 1;
    end
    if (waited == DeliverLimit) begin
      $display("ERROR packets not delivered after %0d cycles", DeliverLimit);
      errors = errors + 1;
    end
    $display("packets delivered after %0d cycles", waited);

    if (fault !== {Endpoints{1'b0}} || plane_errors !== {(32 * Planes) {1'b0}}) begin
      $display("ERROR fault %b, plane model errors %h", fault, plane_errors);
      errors = errors + 1;
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
