// AXI4-Stream port checker, bound on the endpoint host ports
module rsf_axis_sva #(
    parameter int DATA_W = 128,
    parameter int KEEP_W = 16,
    parameter int ID_W = 4,
    parameter int DEST_W = 2,
    parameter int USER_W = 3,
    parameter int MAX_BEATS = 128,
    parameter bit DUT_IS_SOURCE = 1,
    parameter bit CHECK_TUSER = 1
) (
    input wire clk,
    input wire rst_n,
    input wire kill,
    input wire tvalid,
    input wire tready,
    input wire [DATA_W-1:0] tdata,
    input wire [KEEP_W-1:0] tkeep,
    input wire tlast,
    input wire [ID_W-1:0] tid,
    input wire [DEST_W-1:0] tdest,
    input wire [USER_W-1:0] tuser
);
  localparam int STREAM_W = ID_W + DEST_W;
  localparam int NUM_STREAMS = 1 << STREAM_W;

  wire [STREAM_W-1:0] stream = {tid, tdest};
  wire beat = tvalid && tready;

  // Handshake. The fail-silent kill withdraws a beat in the cycle it rises.
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid || kill);
  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> kill || $stable(
      {tdata, tkeep, tlast, tid, tdest, tuser}
  ));
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid) && !$isunknown(tready));
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tkeep, tlast, tid, tdest, tuser}
  ));

  // Abort flag of the egress port, low on the ingress port
  wire abort = CHECK_TUSER && tuser[USER_W-1];

  // Byte qualifiers, full beats except the last one of a packet, which an abort leaves empty. On
  // the ingress port they are host rules, which a test breaks on purpose to see the packet dropped.
  if (DUT_IS_SOURCE) begin : g_keep
    a_keep_full :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> &tkeep);
    a_keep_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid && tlast && !abort |->
                     tkeep[0] && ((tkeep & (tkeep + 1'b1)) == '0));
  end
  a_abort_null :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && abort |-> tkeep == '0);

  // Nothing moves in reset, checked from the second edge for the reason given in rsf_apb_sva
  if (DUT_IS_SOURCE) begin : g_source
    a_reset_quiet :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !tvalid);
  end else begin : g_sink
    a_reset_quiet :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !tready);
  end

  // Class in tuser matches tdest, abort only on a last beat
  if (CHECK_TUSER) begin : g_tuser
    a_tuser_class :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tuser[DEST_W-1:0] == tdest);
    a_abort_last :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid && tuser[USER_W-1] |-> tlast);
  end

  // Open packets per (tid, tdest) stream
  logic [7:0] beats_q[NUM_STREAMS];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) beats_q[s] <= '0;
    end else if (beat) begin
      beats_q[stream] <= tlast ? 8'd0 : beats_q[stream] + 8'd1;
    end
  end

  // Giant packets from the host are dropped at ingress, so only the egress port is bounded
  if (DUT_IS_SOURCE) begin : g_length
    a_packet_length :
    assert property (@(posedge clk) disable iff (!rst_n) beat |-> beats_q[stream] < MAX_BEATS);
  end

  // An abort closes a packet that is open on its own stream
  a_abort_open :
  assert property (@(posedge clk) disable iff (!rst_n) beat && abort |-> beats_q[stream] != '0);

  // Beats that cut into an open packet of another stream of the same tid, counted for the tests
  // that must show such interleaving
  logic other_open;
  logic [31:0] cut_ins_q;
  always @(*) begin
    other_open = 1'b0;
    for (int d = 0; d < (1 << DEST_W); d++)
    if (d != int'(tdest) && beats_q[{tid, DEST_W'(d)}] != '0) other_open = 1'b1;
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cut_ins_q <= '0;
    else if (beat && other_open) cut_ins_q <= cut_ins_q + 32'd1;
  end
endmodule
