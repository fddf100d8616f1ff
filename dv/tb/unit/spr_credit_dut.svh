// rsf_spr_credit under test, classes 0 and 1 GC and 2 and 3 BE, all peers on all planes

logic        clk;
logic        rst_n;
logic [63:0] elig;
logic [63:0] more;
logic [63:0] nonempty;
logic        go_done;
logic        go_ok;
logic [11:0] go_seq;
logic [ 5:0] go_len;
logic        take_data;
logic        go_valid;
logic [ 5:0] go_voq;
logic        pkt_active;
logic [ 5:0] pkt_voq;
logic [11:0] pkt_seq;
logic        credit_err;

initial clk = 1'b0;
always #5 clk = ~clk;

rsf_spr_credit dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .sm_latent       (1'b0),
    .sm_kill         (1'b0),
    .csr_enable      (1'b1),
    .csr_class_mode  (8'b00_00_01_01),
    .ing_voq_nonempty(nonempty),
    .ing_voq_sched   (64'h0),
    .mode_wait       (64'h0),
    .crd_voq_elig    (elig),
    .crd_voq_more    (more),
    .crd_go_done     (go_done),
    .crd_go_ok       (go_ok),
    .crd_go_seq      (go_seq),
    .crd_go_len      (go_len),
    .crd_quiet       (1'b0),
    .plane_active    (4'hF),
    .peer_credit_mask({64{1'b1}}),
    .take_data       (take_data),
    .spr_go_valid    (go_valid),
    .spr_go_voq      (go_voq),
    .pkt_active      (pkt_active),
    .pkt_voq         (pkt_voq),
    .pkt_seq         (pkt_seq),
    .credit_err      (credit_err)
);
