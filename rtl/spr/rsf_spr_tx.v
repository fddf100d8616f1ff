// Plane transmitter for one link. The selector loads a whole cell three
// cycles after the slot start, and beat 0 leaves in the next cycle. Every
// beat is registered before the pin, so beat 0 carries the stamp's high byte
// predicted one cycle ahead, and beat 1 takes the low bits and the header
// CRC while beat 0 is on the wire. The CRC-16 of a control or keepalive cell
// runs four bytes per beat and replaces the top half of the last beat. Link
// credits, the credit stall timer and the keepalive timer of the plane live
// here too.
module rsf_spr_tx (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sm_latent,
    input  wire         sm_kill,
    input  wire         csr_enable,
    input  wire [ 15:0] csr_ka_period,
    input  wire [ 15:0] csr_ka_timeout,
    input  wire [ 23:0] cal_stamp,
    input  wire [ 23:0] send_stamp,
    input  wire         pl_tx_credit,
    input  wire         link_restart,
    input  wire         load,
    input  wire         load_keepalive,
    input  wire         load_crc16,
    input  wire         load_timebase,
    input  wire [ 23:0] load_hdr_top,
    input  wire [  7:0] load_flags,
    input  wire [511:0] load_payload,
    output wire [ 31:0] pl_tx_data,
    output wire         pl_tx_valid,
    output wire         tx_credit_avail,
    output wire         tx_free,
    output wire         tx_stall,
    output wire         tx_credit_wait,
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
  localparam integer StampHiW = RSF_TS_W - StampLoW;
  localparam integer ShiftW = RSF_CELL_BITS + RSF_LINK_W;
  localparam integer HalfW = RSF_LINK_W / 2;
  localparam [BeatW-1:0] FirstPayloadBeat = 1;
  localparam [15:0] CrcInit = 16'hFFFF;
  localparam integer LastBeatNum = RSF_CELL_BEATS - 1;
  localparam [BeatW-1:0] LastBeat = LastBeatNum[BeatW-1:0];
  localparam [BeatW-1:0] CrcBeat = LastBeat - 1'b1;
  localparam integer LoadLead = 4;
  localparam integer FreeBeatNum = LastBeatNum - LoadLead;
  localparam [BeatW-1:0] FreeBeat = FreeBeatNum[BeatW-1:0];
  localparam [RSF_LINK_CRD_W-1:0] MaxCredits = RSF_RX_BUF_CELLS[RSF_LINK_CRD_W-1:0];
  localparam [RSF_TMO_W-1:0] TimerMax = {RSF_TMO_W{1'b1}};
  localparam [RSF_TMO_W-1:0] CreditWaitCycles = 16'd64;

  wire                      busy_q;
  reg                       busy_d;
  wire [         BeatW-1:0] beat_q;
  wire                      crc16_q;
  wire [              15:0] crc_run_q;
  wire [              15:0] crc_init;
  wire [    RSF_LINK_W-1:0] crc_chunk;
  wire [              15:0] crc_word;
  wire [              15:0] crc_last;
  wire                      crc_out;
  reg  [         BeatW-1:0] beat_d;
  wire [       HdrTopW-1:0] hdr_top_q;
  wire [        FlagsW-1:0] flags_q;
  wire [      StampHiW-1:0] stamp_hi_q;
  wire [      StampHiW-1:0] stamp_hi_next;
  wire                      timebase_q;
  wire [      RSF_TS_W-1:0] stamp_now;
  wire [               7:0] crc_d;
  reg  [        ShiftW-1:0] shift_q;
  wire [RSF_LINK_CRD_W-1:0] credit_q;
  reg  [RSF_LINK_CRD_W-1:0] credit_d;
  wire [     RSF_TMO_W-1:0] stall_timer_q;
  wire [     RSF_TMO_W-1:0] stall_timer_d;
  wire                      stall_q;
  wire                      credit_wait_q;
  wire [     RSF_TMO_W-1:0] ka_timer_q;
  wire [     RSF_TMO_W-1:0] ka_timer_d;
  wire [     RSF_TMO_W-1:0] ka_count_q;
  wire                      beat0;
  wire                      payload_next;
  reg  [    RSF_LINK_W-1:0] beat_data;
  reg  [    RSF_LINK_W-1:0] data_q;
  wire [               8:0] err_vec;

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

  // Free for a load LoadLead cycles from now, which may come with the last beat
  assign tx_free = !busy_q || (beat_q >= FreeBeat);
  assign payload_next = busy_q && (beat_q != {BeatW{1'b0}}) && (beat_q != LastBeat);

  // Scheduled cells and keepalives are stamped from the timebase, credit and
  // control cells from the send time. The high byte of the stamp leaves a cycle before the clock shows it.
  // Only a timebase load or realignment in that cycle makes it differ.
  assign stamp_now = (load ? load_timebase : timebase_q) ? cal_stamp : send_stamp;
  assign stamp_hi_next = stamp_now[RSF_TS_W-1:StampLoW] + (&stamp_now[StampLoW-1:0]);

  // Header fields
  rsf_preg #(
      .WIDTH(HdrTopW + FlagsW + StampHiW + 2)
  ) u_hdr (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (load),
      .d    ({load_hdr_top, load_flags, stamp_hi_next, load_crc16, load_timebase}),
      .q    ({hdr_top_q, flags_q, stamp_hi_q, crc16_q, timebase_q}),
      .err  (err_vec[2])
  );

  // Header CRC, while beat 0 is on the wire
  rsf_crc8 #(
      .DATA_W(RSF_HDR_CRC_DATA_W)
  ) u_crc8 (
      .data({hdr_top_q, stamp_hi_q, stamp_now[StampLoW-1:0], flags_q}),
      .lat (sm_latent),
      .crc (crc_d)
  );

  // Payload shift register. It shifts in every cycle, so it has no hold
  // multiplexer, and the spare word at the bottom covers the beat-1 cycle.
  always @(posedge clk) begin
    if (load) begin
      shift_q <= {load_payload, {RSF_LINK_W{1'b0}}};
    end else begin
      shift_q <= {{RSF_LINK_W{1'b0}}, shift_q[ShiftW-1:RSF_LINK_W]};
    end
  end

  // Running CRC-16 over the payload words as they are registered, chained
  // one word at a time the same way as in the receiver
  assign crc_init = (beat_q == FirstPayloadBeat) ? CrcInit : crc_run_q;
  assign crc_chunk = shift_q[RSF_LINK_W-1:0] ^
                     {{HalfW{1'b0}}, crc_init[7:0] ^ 8'hFF, crc_init[15:8] ^ 8'hFF};

  rsf_crc16 #(
      .DATA_BYTES(4)
  ) u_crc_word (
      .data(crc_chunk),
      .lat (1'b0),
      .crc (crc_word)
  );

  rsf_crc16 #(
      .DATA_BYTES(2)
  ) u_crc_last (
      .data(crc_chunk[HalfW-1:0]),
      .lat (sm_latent),
      .crc (crc_last)
  );

  rsf_preg #(
      .WIDTH(16)
  ) u_crc_run (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (payload_next),
      .d    (crc_word),
      .q    (crc_run_q),
      .err  (err_vec[7])
  );

  assign crc_out = crc16_q && (beat_q == CrcBeat);

  // Next beat on the link
  always @* begin
    if (load) begin
      beat_data = {load_hdr_top, stamp_hi_next};
    end else if (beat0) begin
      beat_data = {stamp_now[StampLoW-1:0], flags_q, crc_d};
    end else if (crc_out) begin
      beat_data = {crc_last, shift_q[HalfW-1:0]};
    end else if (payload_next) begin
      beat_data = shift_q[RSF_LINK_W-1:0];
    end else begin
      beat_data = {RSF_LINK_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= {RSF_LINK_W{1'b0}};
    end else begin
      data_q <= beat_data;
    end
  end

  // The data register runs in step with busy_q. sm_kill cuts the link at
  // once, even in mid-cell.
  assign pl_tx_valid = busy_q & ~sm_kill;
  assign pl_tx_data  = data_q;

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
      .err  (err_vec[3])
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
      .err  (err_vec[4])
  );

  // A healthy link returns a credit within about 14 cycles of a cell's end,
  // so after 64 cycles without one we tell rsf_crd to keep control cells off
  // the plane, long before KA_TIMEOUT takes it down.
  rsf_preg #(
      .WIDTH(2)
  ) u_stall (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({stall_timer_d >= csr_ka_timeout, stall_timer_d >= CreditWaitCycles}),
      .q    ({stall_q, credit_wait_q}),
      .err  (err_vec[8])
  );

  assign tx_stall = stall_q;
  assign tx_credit_wait = credit_wait_q;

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
      .err  (err_vec[5])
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
      .err  (err_vec[6])
  );

  assign tx_ka_due   = (ka_timer_q >= csr_ka_period);
  assign tx_ka_count = ka_count_q;

  assign tx_err      = |err_vec;

endmodule
