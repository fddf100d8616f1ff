// Plane transmitter for one link. The selector loads a whole cell three
// cycles after the slot start, and beat 0 leaves in the next cycle. We take
// the stamp from the timebase while beat 0 is on the wire and register the
// header CRC with it, so beat 1 also comes from flops. Link credits, the
// credit stall timer and the keepalive timer of the plane live here too.
module rsf_spr_tx (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sm_latent,
    input  wire         sm_kill,
    input  wire         csr_enable,
    input  wire [ 15:0] csr_ka_period,
    input  wire [ 15:0] csr_ka_timeout,
    input  wire [ 23:0] cal_stamp,
    input  wire         pl_tx_credit,
    input  wire         link_restart,
    input  wire         load,
    input  wire         load_keepalive,
    input  wire [ 23:0] load_hdr_top,
    input  wire [  7:0] load_flags,
    input  wire [511:0] load_payload,
    output wire [ 31:0] pl_tx_data,
    output wire         pl_tx_valid,
    output wire         tx_credit_avail,
    output wire         tx_stall,
    output wire         tx_ka_due,
    output wire [ 15:0] tx_ka_count,
    output wire         tx_err
);

  `include "rsf_params.vh"
  `include "rsf_cell.vh"

  localparam integer BeatW = RSF_PHASE_W;
  localparam integer HdrTopW = RSF_HDR_BITS - RSF_HDR_SEQ_LO;
  localparam integer FlagsW = RSF_HDR_SOP - RSF_HDR_CRC_HI;
  localparam integer StampLoW = RSF_HDR_BITS / 2 - RSF_HDR_TS_LO;
  localparam integer LastBeatNum = RSF_CELL_BEATS - 1;
  localparam [BeatW-1:0] LastBeat = LastBeatNum[BeatW-1:0];
  localparam [BeatW-1:0] FirstPayloadBeat = RSF_HDR_BEATS[BeatW-1:0];
  localparam [RSF_LINK_CRD_W-1:0] MaxCredits = RSF_RX_BUF_CELLS[RSF_LINK_CRD_W-1:0];
  localparam [RSF_TMO_W-1:0] TimerMax = {RSF_TMO_W{1'b1}};

  wire                      busy_q;
  reg                       busy_d;
  wire [         BeatW-1:0] beat_q;
  reg  [         BeatW-1:0] beat_d;
  wire [       HdrTopW-1:0] hdr_top_q;
  wire [        FlagsW-1:0] flags_q;
  wire [      StampLoW-1:0] stamp_lo_q;
  wire [               7:0] crc_q;
  wire [               7:0] crc_d;
  reg  [ RSF_CELL_BITS-1:0] shift_q;
  wire [RSF_LINK_CRD_W-1:0] credit_q;
  reg  [RSF_LINK_CRD_W-1:0] credit_d;
  wire [     RSF_TMO_W-1:0] stall_timer_q;
  wire [     RSF_TMO_W-1:0] stall_timer_d;
  wire [     RSF_TMO_W-1:0] ka_timer_q;
  wire [     RSF_TMO_W-1:0] ka_timer_d;
  wire [     RSF_TMO_W-1:0] ka_count_q;
  wire                      beat0;
  wire                      beat1;
  reg  [    RSF_LINK_W-1:0] beat_data;
  wire [               7:0] err_vec;

  // Beat counter
  always @* begin
    busy_d = busy_q;
    beat_d = beat_q;
    if (load) begin
      busy_d = 1'b1;
      beat_d = {BeatW{1'b0}};
    end else if (busy_q) begin
      if (beat_q == LastBeat) begin
        busy_d = 1'b0;
        beat_d = {BeatW{1'b0}};
      end else begin
        beat_d = beat_q + 1'b1;
      end
    end
  end

  rsf_preg #(
      .WIDTH(1)
  ) u_busy (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (busy_d),
      .q    (busy_q),
      .err  (err_vec[0])
  );

  rsf_preg #(
      .WIDTH(BeatW)
  ) u_beat (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (beat_d),
      .q    (beat_q),
      .err  (err_vec[1])
  );

  assign beat0 = busy_q && (beat_q == {BeatW{1'b0}});
  assign beat1 = busy_q && (beat_q == {{(BeatW - 1) {1'b0}}, 1'b1});

  // Header fields
  rsf_preg #(
      .WIDTH(HdrTopW + FlagsW)
  ) u_hdr (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (load),
      .d    ({load_hdr_top, load_flags}),
      .q    ({hdr_top_q, flags_q}),
      .err  (err_vec[2])
  );

  // Stamp and header CRC, taken while beat 0 is on the wire
  rsf_crc8 #(
      .DATA_W(RSF_HDR_CRC_DATA_W)
  ) u_crc8 (
      .data({hdr_top_q, cal_stamp, flags_q}),
      .lat (sm_latent),
      .crc (crc_d)
  );

  rsf_preg #(
      .WIDTH(StampLoW + 8)
  ) u_stamp (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (beat0),
      .d    ({cal_stamp[StampLoW-1:0], crc_d}),
      .q    ({stamp_lo_q, crc_q}),
      .err  (err_vec[3])
  );

  // Payload shift register
  always @(posedge clk) begin
    if (load) begin
      shift_q <= load_payload;
    end else if (busy_q && (beat_q >= FirstPayloadBeat)) begin
      shift_q <= {{RSF_LINK_W{1'b0}}, shift_q[RSF_CELL_BITS-1:RSF_LINK_W]};
    end
  end

  // Link output
  always @* begin
    if (beat0) begin
      beat_data = {hdr_top_q, cal_stamp[RSF_TS_W-1:StampLoW]};
    end else if (beat1) begin
      beat_data = {stamp_lo_q, flags_q, crc_q};
    end else begin
      beat_data = shift_q[RSF_LINK_W-1:0];
    end
  end

  // sm_kill cuts the link at once, even in mid-cell
  assign pl_tx_valid = busy_q & ~sm_kill;
  assign pl_tx_data  = busy_q ? beat_data : {RSF_LINK_W{1'b0}};

  // Link credits
  always @* begin
    credit_d = credit_q;
    if (link_restart) begin
      credit_d = {RSF_LINK_CRD_W{1'b0}};
    end else if (pl_tx_credit && !load) begin
      if (credit_q != MaxCredits) begin
        credit_d = credit_q + 1'b1;
      end
    end else if (load && !pl_tx_credit) begin
      credit_d = credit_q - 1'b1;
    end
  end

  rsf_preg #(
      .WIDTH(RSF_LINK_CRD_W)
  ) u_credit (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (credit_d),
      .q    (credit_q),
      .err  (err_vec[4])
  );

  assign tx_credit_avail = (credit_q != {RSF_LINK_CRD_W{1'b0}});

  // Credit stall timer
  assign stall_timer_d = (!csr_enable || tx_credit_avail) ? {RSF_TMO_W{1'b0}} :
                         (stall_timer_q == TimerMax) ? stall_timer_q : stall_timer_q + 1'b1;

  rsf_preg #(
      .WIDTH(RSF_TMO_W)
  ) u_stall_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (stall_timer_d),
      .q    (stall_timer_q),
      .err  (err_vec[5])
  );

  assign tx_stall = (stall_timer_q >= csr_ka_timeout);

  // Keepalive period timer and count
  assign ka_timer_d = (load && load_keepalive) ? {RSF_TMO_W{1'b0}} :
                      (ka_timer_q == TimerMax) ? ka_timer_q : ka_timer_q + 1'b1;

  rsf_preg #(
      .WIDTH(RSF_TMO_W)
  ) u_ka_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (ka_timer_d),
      .q    (ka_timer_q),
      .err  (err_vec[6])
  );

  rsf_preg #(
      .WIDTH(RSF_TMO_W)
  ) u_ka_count (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (load & load_keepalive),
      .d    (ka_count_q + 1'b1),
      .q    (ka_count_q),
      .err  (err_vec[7])
  );

  assign tx_ka_due   = (ka_timer_q >= csr_ka_period);
  assign tx_ka_count = ka_count_q;

  assign tx_err      = |err_vec;

endmodule
