// Credit packets for the slot selector. We ask rsf_crd for a go on one VOQ
// at a time, keep the packet in progress and one more packet that rsf_crd
// has already charged, and number the cells from the sequence number of the
// go. The selector tells us when it sends the next cell. The VOQ in progress
// can be charged for the packet behind it once rsf_ing has found that
// packet's length, and until then BE VOQs get no go while a GC VOQ is marked.
module rsf_spr_credit (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sm_latent,
    input  wire        sm_kill,
    input  wire        csr_enable,
    input  wire [ 7:0] csr_class_mode,
    input  wire [63:0] ing_voq_nonempty,
    input  wire [63:0] ing_voq_sched,
    input  wire [63:0] mode_wait,
    input  wire [63:0] crd_voq_elig,
    input  wire [63:0] crd_voq_more,
    input  wire        crd_go_done,
    input  wire        crd_go_ok,
    input  wire [11:0] crd_go_seq,
    input  wire [ 5:0] crd_go_len,
    input  wire        crd_quiet,
    input  wire [ 3:0] plane_active,
    input  wire [63:0] peer_credit_mask,
    input  wire        take_data,
    output wire        spr_go_valid,
    output wire [ 5:0] spr_go_voq,
    output wire        pkt_active,
    output wire [ 5:0] pkt_voq,
    output wire [11:0] pkt_seq,
    output wire        credit_err
);

  `include "rsf_params.vh"
  `include "rsf_cell.vh"

  localparam integer LenW = RSF_SIZE_W;
  localparam [LenW-1:0] LenOne = 1;

  // Packet in progress and the one granted behind it
  wire                      pkt_active_q;
  reg                       pkt_active_d;
  wire    [  RSF_VOQ_W-1:0] pkt_voq_q;
  reg     [  RSF_VOQ_W-1:0] pkt_voq_d;
  wire    [  RSF_SEQ_W-1:0] pkt_seq_q;
  reg     [  RSF_SEQ_W-1:0] pkt_seq_d;
  wire    [       LenW-1:0] pkt_left_q;
  reg     [       LenW-1:0] pkt_left_d;
  wire                      next_valid_q;
  reg                       next_valid_d;
  wire    [  RSF_VOQ_W-1:0] next_voq_q;
  wire    [  RSF_SEQ_W-1:0] next_seq_q;
  wire    [       LenW-1:0] next_len_q;
  wire                      pkt_last;
  wire                      go_granted;

  // Go request
  reg     [RSF_NUM_VOQ-1:0] gc_voq;
  reg     [RSF_NUM_VOQ-1:0] dest_reachable;
  reg     [RSF_NUM_VOQ-1:0] granted_voq;
  wire    [RSF_NUM_VOQ-1:0] candidate;
  wire    [RSF_NUM_VOQ-1:0] candidate_gc_q;
  wire    [RSF_NUM_VOQ-1:0] candidate_be_q;
  wire    [  RSF_VOQ_W-1:0] gc_idx;
  wire    [  RSF_VOQ_W-1:0] be_idx;
  wire                      gc_any;
  wire                      be_any;
  wire                      gc_hold_d;
  wire                      gc_hold_q;
  wire                      go_issue;
  wire                      go_valid_q;
  wire                      go_busy_q;
  wire                      go_busy_d;
  wire    [  RSF_VOQ_W-1:0] go_voq_q;
  wire    [            6:0] err_vec;
  integer                   class_index;

  // Go request candidates
  always @* begin
    for (class_index = 0; class_index < RSF_NUM_VOQ; class_index = class_index + 1) begin
      gc_voq[class_index] = (csr_class_mode[RSF_MODE_W*(class_index%RSF_NUM_CLASSES)+:RSF_MODE_W] ==
                             RSF_MODE_GC);
      dest_reachable[class_index] =
          |(peer_credit_mask[RSF_NUM_PLANES*(class_index/RSF_NUM_CLASSES)+:RSF_NUM_PLANES] &
            plane_active);
      granted_voq[class_index] = go_granted && (go_voq_q == class_index[RSF_VOQ_W-1:0]);
    end
  end

  // The candidates are registered to keep the wide arbiters off the input
  // paths. The hint of a VOQ that has just been granted shows the charge a
  // cycle later, so the VOQ is left out for that cycle. A VOQ held at a mode
  // change gets no go, since the go charges the packet and commits us to
  // sending it.
  assign candidate = crd_voq_elig & ing_voq_nonempty & ~ing_voq_sched & ~mode_wait &
                     dest_reachable & ~granted_voq;

  // The hold is registered with the candidates, so a GC VOQ whose next head
  // has just been judged is seen in the same cycle as the end of its hold. A
  // granted GC go holds at once, because rsf_crd shows it a cycle later.
  assign gc_hold_d = (|(crd_voq_more & gc_voq)) || (go_granted && gc_voq[go_voq_q]);

  rsf_preg #(
      .WIDTH(2 * RSF_NUM_VOQ + 1)
  ) u_candidate (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({candidate & gc_voq, candidate & ~gc_voq, gc_hold_d}),
      .q    ({candidate_gc_q, candidate_be_q, gc_hold_q}),
      .err  (err_vec[6])
  );

  rsf_spr_pick u_pick_gc (
      .clk    (clk),
      .rst_n  (rst_n),
      .lat    (sm_latent),
      .req    (candidate_gc_q),
      .advance(go_issue & gc_any),
      .idx    (gc_idx),
      .any    (gc_any),
      .err    (err_vec[0])
  );

  rsf_spr_pick u_pick_be (
      .clk    (clk),
      .rst_n  (rst_n),
      .lat    (sm_latent),
      .req    (candidate_be_q),
      .advance(go_issue & ~gc_any),
      .idx    (be_idx),
      .any    (be_any),
      .err    (err_vec[1])
  );

  // One go outstanding, and only while no granted packet is waiting
  assign go_issue = csr_enable && !sm_kill && !crd_quiet && !go_busy_q && !next_valid_q &&
                    (gc_any || (be_any && !gc_hold_q));
  assign go_busy_d = csr_enable && (go_issue || (go_busy_q && !crd_go_done));

  rsf_preg #(
      .WIDTH(2 + RSF_VOQ_W)
  ) u_go (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({go_issue, go_busy_d, go_issue ? (gc_any ? gc_idx : be_idx) : go_voq_q}),
      .q    ({go_valid_q, go_busy_q, go_voq_q}),
      .err  (err_vec[2])
  );

  assign spr_go_valid = go_valid_q;
  assign spr_go_voq = go_voq_q;

  // Packet progress
  assign go_granted = crd_go_done && crd_go_ok && go_busy_q && csr_enable &&
                      (crd_go_len != {LenW{1'b0}});
  assign pkt_last = take_data && (pkt_left_q == LenOne);

  always @* begin
    pkt_active_d = pkt_active_q;
    pkt_voq_d    = pkt_voq_q;
    pkt_seq_d    = pkt_seq_q;
    pkt_left_d   = pkt_left_q;
    next_valid_d = next_valid_q;
    if (take_data) begin
      pkt_seq_d  = pkt_seq_q + 1'b1;
      pkt_left_d = pkt_left_q - 1'b1;
    end
    if (pkt_last || !pkt_active_q) begin
      if (next_valid_q) begin
        pkt_active_d = 1'b1;
        pkt_voq_d    = next_voq_q;
        pkt_seq_d    = next_seq_q;
        pkt_left_d   = next_len_q;
        next_valid_d = 1'b0;
      end else if (go_granted) begin
        pkt_active_d = 1'b1;
        pkt_voq_d    = go_voq_q;
        pkt_seq_d    = crd_go_seq;
        pkt_left_d   = crd_go_len;
      end else begin
        pkt_active_d = 1'b0;
      end
    end else if (go_granted) begin
      next_valid_d = 1'b1;
    end
    if (!csr_enable) begin
      pkt_active_d = 1'b0;
      next_valid_d = 1'b0;
    end
  end

  rsf_preg #(
      .WIDTH(1 + RSF_VOQ_W + RSF_SEQ_W + LenW)
  ) u_pkt (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({pkt_active_d, pkt_voq_d, pkt_seq_d, pkt_left_d}),
      .q    ({pkt_active_q, pkt_voq_q, pkt_seq_q, pkt_left_q}),
      .err  (err_vec[3])
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_next_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (next_valid_d),
      .q    (next_valid_q),
      .err  (err_vec[4])
  );

  rsf_preg #(
      .WIDTH(RSF_VOQ_W + RSF_SEQ_W + LenW)
  ) u_next (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (go_granted),
      .d    ({go_voq_q, crd_go_seq, crd_go_len}),
      .q    ({next_voq_q, next_seq_q, next_len_q}),
      .err  (err_vec[5])
  );

  assign pkt_active = pkt_active_q;
  assign pkt_voq = pkt_voq_q;
  assign pkt_seq = pkt_seq_q;
  assign credit_err = |err_vec;

endmodule
