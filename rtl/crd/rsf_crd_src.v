// Source side of the credit protocol, one flow per VOQ.
// Each flow keeps its next sequence number and the credit it holds
// (limit - next_seq), so eligibility is a plain magnitude compare. Grants
// from a control cell arrive as four class lanes for one peer and are
// checked against the flow's limit on a checked comparator per lane. A
// resync or a peer restart lets the packet in progress finish, then drops
// the credit, advances the epoch and starts the sync again.
module rsf_crd_src (
    clk,
    rst_n,
    lat,
    tv_req,
    run,
    clear,
    csr_class_mode,
    ing_voq_cells,
    ing_voq_head_len,
    spr_sent_valid,
    spr_sent_voq,
    gnt_valid,
    gnt_peer,
    gnt_lane_valid,
    gnt_lane_resync,
    gnt_lane_epoch,
    gnt_lane_limit,
    restart_valid,
    restart_peer,
    crd_voq_elig,
    crd_voq_next_seq,
    src_req_valid,
    src_req_sync,
    src_req_epoch,
    src_req_end,
    src_trigger,
    src_parity_err,
    src_tvec_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire tv_req;
  input wire run;
  input wire clear;
  input wire [RSF_NUM_CLASSES*RSF_MODE_W-1:0] csr_class_mode;
  input wire [RSF_NUM_VOQ*RSF_VOQ_CNT_W-1:0] ing_voq_cells;
  input wire [RSF_NUM_VOQ*RSF_SIZE_W-1:0] ing_voq_head_len;
  input wire spr_sent_valid;
  input wire [RSF_VOQ_W-1:0] spr_sent_voq;
  input wire gnt_valid;
  input wire [RSF_EP_W-1:0] gnt_peer;
  input wire [RSF_NUM_CLASSES-1:0] gnt_lane_valid;
  input wire [RSF_NUM_CLASSES-1:0] gnt_lane_resync;
  input wire [RSF_NUM_CLASSES*RSF_EPOCH_W-1:0] gnt_lane_epoch;
  input wire [RSF_NUM_CLASSES*RSF_SEQ_W-1:0] gnt_lane_limit;
  input wire restart_valid;
  input wire [RSF_EP_W-1:0] restart_peer;
  output wire [RSF_NUM_VOQ-1:0] crd_voq_elig;
  output wire [RSF_NUM_VOQ*RSF_SEQ_W-1:0] crd_voq_next_seq;
  output wire [RSF_NUM_VOQ-1:0] src_req_valid;
  output wire [RSF_NUM_VOQ-1:0] src_req_sync;
  output wire [RSF_NUM_VOQ*RSF_EPOCH_W-1:0] src_req_epoch;
  output wire [RSF_NUM_VOQ*RSF_SEQ_W-1:0] src_req_end;
  output wire [RSF_NUM_VOQ-1:0] src_trigger;
  output wire src_parity_err;
  output wire src_tvec_err;

  // Flow word: {next_seq, credit, epoch, synced, drain, remaining}
  localparam integer RemainLo = 0;
  localparam integer DrainBit = RSF_SIZE_W;
  localparam integer SyncedBit = RSF_SIZE_W + 1;
  localparam integer EpochLo = RSF_SIZE_W + 2;
  localparam integer CreditLo = EpochLo + RSF_EPOCH_W;
  localparam integer NextLo = CreditLo + RSF_SEQ_W;
  localparam integer FlowW = NextLo + RSF_SEQ_W;

  // Edge flags per flow: {want_sync, busy, stuck}
  localparam integer EdgeW = 3;

  wire [        RSF_NUM_VOQ*FlowW-1:0] flow_q;
  wire [        RSF_NUM_VOQ*FlowW-1:0] flow_d;
  wire [        RSF_NUM_VOQ*EdgeW-1:0] edge_q;
  wire [        RSF_NUM_VOQ*EdgeW-1:0] edge_d;
  wire [              RSF_NUM_VOQ-1:0] elig_d;
  wire [              RSF_NUM_VOQ-1:0] flow_err;
  wire                                 edge_err;
  wire                                 elig_err;

  // Grant lanes
  wire [RSF_NUM_CLASSES*RSF_SEQ_W-1:0] lane_diff;
  wire [          RSF_NUM_CLASSES-1:0] lane_behind;
  wire [          RSF_NUM_CLASSES-1:0] lane_epoch_match;
  wire [          RSF_NUM_CLASSES-1:0] lane_cmp_err;

  genvar c;
  genvar v;

  generate
    for (c = 0; c < RSF_NUM_CLASSES; c = c + 1) begin : g_lane
      wire [  RSF_VOQ_W-1:0] lane_flow;
      wire [  RSF_SEQ_W-1:0] lane_next;
      wire [  RSF_SEQ_W-1:0] lane_credit;
      wire [RSF_EPOCH_W-1:0] lane_epoch;
      wire [  RSF_SEQ_W-1:0] lane_limit_now;
      wire [  RSF_SEQ_W-1:0] unused_equal_diff;
      wire                   unused_equal;
      wire                   unused_done;

      assign lane_flow = {gnt_peer, c[RSF_CLASS_W-1:0]};
      assign lane_next = flow_q[lane_flow*FlowW+NextLo+:RSF_SEQ_W];
      assign lane_credit = flow_q[lane_flow*FlowW+CreditLo+:RSF_SEQ_W];
      assign lane_epoch = flow_q[lane_flow*FlowW+EpochLo+:RSF_EPOCH_W];
      assign lane_limit_now = lane_next + lane_credit;
      assign lane_epoch_match[c] = (lane_epoch == gnt_lane_epoch[c*RSF_EPOCH_W+:RSF_EPOCH_W]);

      rsf_seqcmp_chk u_grant_cmp (
          .clk       (clk),
          .rst_n     (rst_n),
          .lat       (lat),
          .use_valid (gnt_valid & gnt_lane_valid[c]),
          .a         (gnt_lane_limit[c*RSF_SEQ_W+:RSF_SEQ_W]),
          .b         (lane_limit_now),
          .diff      (lane_diff[c*RSF_SEQ_W+:RSF_SEQ_W]),
          .a_behind_b(lane_behind[c]),
          .equal     (unused_equal),
          .tv_req    (tv_req),
          .err       (lane_cmp_err[c]),
          .tv_done   (unused_done)
      );
    end

    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_flow
      localparam integer Class = v % RSF_NUM_CLASSES;
      localparam integer Peer = v / RSF_NUM_CLASSES;

      wire [      FlowW-1:0] word;
      wire [  RSF_SEQ_W-1:0] next_seq;
      wire [  RSF_SEQ_W-1:0] credit;
      wire [RSF_EPOCH_W-1:0] epoch;
      wire                   synced;
      wire                   drain;
      wire [ RSF_SIZE_W-1:0] remaining;
      wire [ RSF_MODE_W-1:0] mode;
      wire [ RSF_SIZE_W-1:0] head_len;
      wire                   cells_any;
      wire                   credit_mode;
      wire                   in_packet;
      wire                   sent;
      wire                   lane_hit;
      wire                   restart_hit;
      wire                   credit_ok;
      wire                   stuck;
      wire                   want_sync;
      reg  [  RSF_SEQ_W-1:0] credit_n;
      reg  [RSF_EPOCH_W-1:0] epoch_n;
      reg                    synced_n;
      reg                    drain_n;
      reg  [ RSF_SIZE_W-1:0] remaining_n;
      reg  [  RSF_SEQ_W-1:0] end_seq;

      assign word = flow_q[v*FlowW+:FlowW];
      assign next_seq = word[NextLo+:RSF_SEQ_W];
      assign credit = word[CreditLo+:RSF_SEQ_W];
      assign epoch = word[EpochLo+:RSF_EPOCH_W];
      assign synced = word[SyncedBit];
      assign drain = word[DrainBit];
      assign remaining = word[RemainLo+:RSF_SIZE_W];

      assign mode = csr_class_mode[Class*RSF_MODE_W+:RSF_MODE_W];
      assign head_len = ing_voq_head_len[v*RSF_SIZE_W+:RSF_SIZE_W];
      assign cells_any = |ing_voq_cells[v*RSF_VOQ_CNT_W+:RSF_VOQ_CNT_W];
      assign credit_mode = (mode == RSF_MODE_GC) || (mode == RSF_MODE_BE);
      assign in_packet = |remaining;
      assign sent = spr_sent_valid && (spr_sent_voq == v[RSF_VOQ_W-1:0]);
      // Grants that reach us during the quiet period were sent to our previous
      // life, so we ignore them.
      assign lane_hit = run && gnt_valid && gnt_lane_valid[Class] &&
                        (gnt_peer == Peer[RSF_EP_W-1:0]);
      assign restart_hit = restart_valid && (restart_peer == Peer[RSF_EP_W-1:0]);

      // credit covers the head packet
      assign credit_ok = !credit[RSF_SEQ_W-1] &&
                         (credit[RSF_SEQ_W-2:0] >= {{(RSF_SEQ_W - 1 - RSF_SIZE_W) {1'b0}}, head_len});

      always @* begin
        credit_n    = credit;
        epoch_n     = epoch;
        synced_n    = synced;
        drain_n     = drain;
        remaining_n = remaining;

        // packet tracking
        if (sent) begin
          remaining_n = in_packet ? remaining - 1'b1 : head_len - 1'b1;
        end

        // grant lane
        if (lane_hit && !drain) begin
          if (synced) begin
            if (gnt_lane_resync[Class] && lane_epoch_match[Class]) begin
              synced_n = 1'b0;
              drain_n  = 1'b1;
            end else if (lane_epoch_match[Class] && !lane_behind[Class]) begin
              credit_n = credit + lane_diff[Class*RSF_SEQ_W+:RSF_SEQ_W];
            end
          end else if (lane_epoch_match[Class] && !gnt_lane_resync[Class]) begin
            synced_n = 1'b1;
            credit_n = credit + lane_diff[Class*RSF_SEQ_W+:RSF_SEQ_W];
          end
        end

        // A cell sent while unsynchronized means spr had already picked the
        // packet when the flow lost its sync, so we let it finish and sync again.
        if (restart_hit || (!synced && !drain && sent)) begin
          synced_n = 1'b0;
          drain_n  = 1'b1;
        end

        // drain done, limit = next_seq
        if (drain && !in_packet && !sent && !restart_hit) begin
          synced_n = 1'b0;
          drain_n  = 1'b0;
          credit_n = {RSF_SEQ_W{1'b0}};
          epoch_n  = epoch + 1'b1;
        end

        credit_n = credit_n - {{(RSF_SEQ_W - 1) {1'b0}}, sent};

        // spr finishes a packet across a disable, so we keep counting it
        if (clear) begin
          credit_n = {RSF_SEQ_W{1'b0}};
          synced_n = 1'b0;
          drain_n  = |remaining_n;
          if (synced && !in_packet) begin
            epoch_n = epoch + 1'b1;
          end
        end
      end

      assign flow_d[v*FlowW+:FlowW] = {
        next_seq + {{(RSF_SEQ_W - 1) {1'b0}}, sent},
        credit_n,
        epoch_n,
        synced_n,
        drain_n,
        remaining_n
      };

      // eligibility and message triggers
      assign elig_d[v] = run && credit_mode && synced && !drain && !in_packet && cells_any &&
                         credit_ok;
      assign stuck = run && credit_mode && synced && !drain && !in_packet && cells_any &&
                     !credit_ok;
      assign want_sync = run && credit_mode && !synced && !drain;
      assign edge_d[v*EdgeW+:EdgeW] = {want_sync, cells_any, stuck};
      assign src_trigger[v] = (want_sync && !edge_q[v*EdgeW+2]) ||
                              (cells_any && !edge_q[v*EdgeW+1]) ||
                              (stuck && !edge_q[v*EdgeW]);

      // request fields
      always @* begin
        if (in_packet) begin
          end_seq = next_seq + {{(RSF_SEQ_W - RSF_SIZE_W) {1'b0}}, remaining};
        end else if (cells_any) begin
          end_seq = next_seq + {{(RSF_SEQ_W - RSF_SIZE_W) {1'b0}}, head_len};
        end else begin
          end_seq = next_seq;
        end
      end

      assign src_req_valid[v] = credit_mode && !drain;
      assign src_req_sync[v] = !synced;
      assign src_req_epoch[v*RSF_EPOCH_W+:RSF_EPOCH_W] = epoch;
      assign src_req_end[v*RSF_SEQ_W+:RSF_SEQ_W] = end_seq;
      assign crd_voq_next_seq[v*RSF_SEQ_W+:RSF_SEQ_W] = next_seq;

      rsf_preg #(
          .WIDTH(FlowW)
      ) u_flow (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (1'b1),
          .d    (flow_d[v*FlowW+:FlowW]),
          .q    (flow_q[v*FlowW+:FlowW]),
          .err  (flow_err[v])
      );
    end
  endgenerate

  rsf_preg #(
      .WIDTH(RSF_NUM_VOQ * EdgeW)
  ) u_edge (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (edge_d),
      .q    (edge_q),
      .err  (edge_err)
  );

  rsf_preg #(
      .WIDTH(RSF_NUM_VOQ)
  ) u_elig (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (elig_d),
      .q    (crd_voq_elig),
      .err  (elig_err)
  );

  assign src_parity_err = (|flow_err) | edge_err | elig_err;
  assign src_tvec_err   = |lane_cmp_err;

endmodule
