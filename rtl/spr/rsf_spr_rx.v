// Plane receiver for one link. Its two cells of buffer are a shift register
// that assembles the arriving cell and a head register that holds a whole
// cell for the output arbiter, so no entry needs a write or read multiplexer.
// The header CRC-8 is checked as beat 1 arrives and the payload CRC-16 runs
// four bytes per beat, so each cell carries its verdict flags. A burst that
// ends early is still committed, marked bad, so that its credit goes back.
// Link credit return and the silence timer of the plane live here too.
module rsf_spr_rx (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sm_latent,
    input  wire         csr_enable,
    input  wire [ 15:0] csr_ka_period,
    input  wire [ 15:0] csr_ka_timeout,
    input  wire [ 31:0] pl_rx_data,
    input  wire         pl_rx_valid,
    output wire         pl_rx_credit,
    input  wire         plane_down,
    input  wire         link_restart,
    input  wire         ka_due,
    input  wire         ka_sent,
    input  wire         head_pop,
    output wire         head_valid,
    output wire [ 63:0] head_hdr,
    output wire [511:0] head_data,
    output wire         head_frame_ok,
    output wire         head_hdr_ok,
    output wire         head_crc16_ok,
    output wire         rx_quiet,
    output wire         rx_silent,
    output wire         rx_err
);

  `include "rsf_params.vh"
  `include "rsf_cell.vh"

  localparam integer BeatW = RSF_PHASE_W;
  localparam integer FlagW = 3;
  localparam integer HalfW = RSF_LINK_W / 2;
  localparam integer LastBeatNum = RSF_CELL_BEATS - 1;
  localparam [BeatW-1:0] LastBeat = LastBeatNum[BeatW-1:0];
  localparam [BeatW-1:0] FirstPayloadBeat = RSF_HDR_BEATS[BeatW-1:0];
  localparam [BeatW-1:0] HdrLowBeat = 1;
  localparam [RSF_LINK_CRD_W-1:0] AllCredits = RSF_RX_BUF_CELLS[RSF_LINK_CRD_W-1:0];
  localparam [RSF_TMO_W-1:0] TimerMax = {RSF_TMO_W{1'b1}};
  localparam [15:0] CrcInit = 16'hFFFF;

  // Burst state
  wire [         BeatW-1:0] beat_q;
  reg  [         BeatW-1:0] beat_d;
  wire                      discard_q;
  reg                       discard_d;
  wire [    RSF_LINK_W-1:0] hdr_hi_q;
  wire                      hdr_ok_q;
  wire [              15:0] crc_run_q;
  wire [              15:0] crc_run_d;

  // Buffer
  reg  [  RSF_HDR_BITS-1:0] asm_hdr_q;
  reg  [ RSF_CELL_BITS-1:0] asm_data_q;
  wire [         FlagW-1:0] asm_flags_q;
  wire                      asm_full_q;
  wire                      asm_full_d;
  wire                      asm_shift;
  reg  [  RSF_HDR_BITS-1:0] head_hdr_q;
  reg  [ RSF_CELL_BITS-1:0] head_data_q;
  wire [         FlagW-1:0] head_flags_q;
  wire                      head_valid_q;
  wire                      head_valid_d;
  wire                      transfer;
  wire                      full;

  // Credits and silence
  wire [RSF_LINK_CRD_W-1:0] pending_q;
  reg  [RSF_LINK_CRD_W-1:0] pending_d;
  wire                      pulse_q;
  wire                      pulse_d;
  wire                      advertised_q;
  wire                      advertise;
  wire [     RSF_TMO_W-1:0] silence_q;
  wire [     RSF_TMO_W-1:0] silence_d;
  wire                      readvertise;
  wire                      quiet_q;
  wire                      quiet_held_q;
  wire                      quiet_held_d;
  wire                      silent_q;

  wire                      flush;
  wire                      in_burst;
  wire                      write_ok;
  wire                      beat_hdr_lo;
  wire                      beat_last;
  wire                      burst_short;
  wire                      commit;
  wire [         FlagW-1:0] commit_flags;
  wire [               7:0] hdr_crc;
  wire [              15:0] crc_init;
  wire [    RSF_LINK_W-1:0] crc_chunk;
  wire [              15:0] crc_word;
  wire [              15:0] crc_last;
  wire [              10:0] err_vec;

  assign flush       = link_restart | ~csr_enable;
  assign in_burst    = (beat_q != {BeatW{1'b0}});
  assign beat_hdr_lo = pl_rx_valid && (beat_q == HdrLowBeat);
  assign beat_last   = pl_rx_valid && (beat_q == LastBeat);
  assign burst_short = !pl_rx_valid && in_burst;

  // A burst that starts on a full buffer is dropped whole, because its
  // sender had no credit for it
  assign write_ok    = !flush && (in_burst ? !discard_q : !full);

  // Beat count and discard flag
  always @* begin
    beat_d    = beat_q;
    discard_d = discard_q;
    if (pl_rx_valid) begin
      beat_d = (beat_q == LastBeat) ? {BeatW{1'b0}} : beat_q + 1'b1;
      if (!in_burst) begin
        discard_d = !write_ok;
      end else if (flush) begin
        discard_d = 1'b1;
      end
    end else begin
      beat_d    = {BeatW{1'b0}};
      discard_d = 1'b0;
    end
  end

  rsf_preg #(
      .WIDTH(BeatW + 1)
  ) u_beat (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({beat_d, discard_d}),
      .q    ({beat_q, discard_q}),
      .err  (err_vec[0])
  );

  // Header check on beat 1
  rsf_crc8 #(
      .DATA_W(RSF_HDR_CRC_DATA_W)
  ) u_hdr_crc (
      .data({hdr_hi_q, pl_rx_data[RSF_LINK_W-1:RSF_HDR_CRC_HI+1]}),
      .lat (sm_latent),
      .crc (hdr_crc)
  );

  rsf_preg #(
      .WIDTH(RSF_LINK_W)
  ) u_hdr_hi (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (pl_rx_valid && !in_burst),
      .d    (pl_rx_data),
      .q    (hdr_hi_q),
      .err  (err_vec[1])
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_hdr_ok (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (beat_hdr_lo),
      .d    (hdr_crc == pl_rx_data[RSF_HDR_CRC_HI:RSF_HDR_CRC_LO]),
      .q    (hdr_ok_q),
      .err  (err_vec[2])
  );

  // Running CRC-16. A CRC with start value I over a message equals the
  // CRC-16/CCITT-FALSE of the message with (I ^ 0xFFFF) added into its first
  // two bytes, so we chain the standard generator one beat at a time.
  assign crc_init  = (beat_q == FirstPayloadBeat) ? CrcInit : crc_run_q;
  assign crc_chunk = pl_rx_data ^ {{HalfW{1'b0}}, crc_init[7:0] ^ 8'hFF, crc_init[15:8] ^ 8'hFF};

  rsf_crc16 #(
      .DATA_BYTES(4)
  ) u_crc_word (
      .data(crc_chunk),
      .lat (sm_latent),
      .crc (crc_word)
  );

  rsf_crc16 #(
      .DATA_BYTES(2)
  ) u_crc_last (
      .data(crc_chunk[HalfW-1:0]),
      .lat (sm_latent),
      .crc (crc_last)
  );

  assign crc_run_d = crc_word;

  rsf_preg #(
      .WIDTH(16)
  ) u_crc_run (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (pl_rx_valid && (beat_q >= FirstPayloadBeat)),
      .d    (crc_run_d),
      .q    (crc_run_q),
      .err  (err_vec[3])
  );

  // Commit
  assign commit = write_ok && (beat_last || burst_short);
  assign commit_flags = {beat_last, hdr_ok_q, crc_last == pl_rx_data[RSF_LINK_W-1:HalfW]};

  // Assembly of the arriving cell. A flush clears the occupancy flags, so
  // the data registers need only the burst's own discard flag, which keeps
  // the plane state off their enables.
  assign asm_shift = pl_rx_valid && !discard_q && (beat_q >= FirstPayloadBeat);

  always @(posedge clk) begin
    if (beat_hdr_lo && !discard_q) begin
      asm_hdr_q <= {hdr_hi_q, pl_rx_data};
    end
    if (asm_shift) begin
      asm_data_q <= {pl_rx_data, asm_data_q[RSF_CELL_BITS-1:RSF_LINK_W]};
    end
  end

  // A full assembly register moves to the head as soon as the head is free.
  // The sender has no credit while both are full, so no burst can overwrite
  // it before the move.
  assign full = asm_full_q && head_valid_q;
  assign transfer = asm_full_q && (!head_valid_q || head_pop);
  assign asm_full_d = !flush && (commit || (asm_full_q && !transfer));
  assign head_valid_d = !flush && (transfer || (head_valid_q && !head_pop));

  rsf_preg #(
      .WIDTH(FlagW)
  ) u_asm_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (commit),
      .d    (commit_flags),
      .q    (asm_flags_q),
      .err  (err_vec[4])
  );

  rsf_preg #(
      .WIDTH(FlagW)
  ) u_head_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (transfer),
      .d    (asm_flags_q),
      .q    (head_flags_q),
      .err  (err_vec[5])
  );

  rsf_preg #(
      .WIDTH(2)
  ) u_occupancy (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({asm_full_d, head_valid_d}),
      .q    ({asm_full_q, head_valid_q}),
      .err  (err_vec[6])
  );

  always @(posedge clk) begin
    if (transfer) begin
      head_hdr_q  <= asm_hdr_q;
      head_data_q <= asm_data_q;
    end
  end

  assign head_valid = head_valid_q;
  assign head_hdr = head_hdr_q;
  assign head_data = head_data_q;
  assign head_frame_ok = head_flags_q[2];
  assign head_hdr_ok = head_flags_q[1];
  assign head_crc16_ok = head_flags_q[0];

  // Silence timer. The compares are taken on the next count and registered,
  // which gives the same flags a cycle sooner in the path to the plane state.
  // A link restart starts the count again because it advertises the buffer
  // itself. Otherwise a plane that went down on a credit stall would
  // advertise a second time a few cycles later, once its input also timed out.
  assign readvertise = plane_down && silent_q;
  assign silence_d = (pl_rx_valid || !csr_enable || link_restart || readvertise) ?
                     {RSF_TMO_W{1'b0}} :
                     (silence_q == TimerMax) ? silence_q : silence_q + 1'b1;

  rsf_preg #(
      .WIDTH(RSF_TMO_W)
  ) u_silence (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (silence_d),
      .q    (silence_q),
      .err  (err_vec[7])
  );

  // Once a keepalive is due on a quiet input, the plane stays quiet for the
  // selector until that keepalive is loaded. A cell that arrives in the
  // meantime must not send the keepalive back behind control and data.
  assign quiet_held_d = csr_enable && !ka_sent && (quiet_held_q || (quiet_q && ka_due));

  rsf_preg #(
      .WIDTH(3)
  ) u_silence_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({silence_d >= csr_ka_period, silence_d >= csr_ka_timeout, quiet_held_d}),
      .q    ({quiet_q, silent_q, quiet_held_q}),
      .err  (err_vec[10])
  );

  assign rx_quiet  = quiet_q || quiet_held_q;
  assign rx_silent = silent_q;

  // Credit return. We advertise the whole buffer after enable, at a link
  // restart and at every silence timeout while the plane is down.
  assign advertise = csr_enable && (!advertised_q || link_restart || readvertise);
  assign pulse_d   = csr_enable && (pending_q != {RSF_LINK_CRD_W{1'b0}});

  always @* begin
    pending_d = pending_q;
    if (!csr_enable) begin
      pending_d = {RSF_LINK_CRD_W{1'b0}};
    end else if (advertise) begin
      pending_d = AllCredits;
    end else if (head_pop && !pulse_d) begin
      pending_d = (pending_q == AllCredits) ? pending_q : pending_q + 1'b1;
    end else if (pulse_d && !head_pop) begin
      pending_d = pending_q - 1'b1;
    end
  end

  rsf_preg #(
      .WIDTH(RSF_LINK_CRD_W)
  ) u_pending (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (pending_d),
      .q    (pending_q),
      .err  (err_vec[8])
  );

  rsf_preg #(
      .WIDTH(2)
  ) u_credit_out (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({pulse_d, csr_enable}),
      .q    ({pulse_q, advertised_q}),
      .err  (err_vec[9])
  );

  assign pl_rx_credit = pulse_q;

  assign rx_err       = |err_vec;

endmodule
