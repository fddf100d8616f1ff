// Double-buffered calendar of rsf_cal: bank swap, clearing sweep, look-ahead
// reads and the APB port to the shadow bank.
// Each plane's next entry is read one slot ahead in a fixed phase of the
// grid, and APB uses the cycles left over. After reset a sweep zeroes both
// banks, and a shadow access ahead of the sweep first has its 16-word block
// cleared.
module rsf_cal_table (
    clk,
    rst_n,
    lat,
    phase,
    slot,
    move,
    sf_last,
    csr_cal_wr_valid,
    csr_cal_addr,
    csr_cal_wr_data,
    csr_cal_rd_valid,
    csr_cal_swap_arm,
    bank,
    swapped,
    entry,
    rd_ready,
    rd_data,
    entry_error,
    err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_regs.vh"
  `include "rsf_drop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EntryBusW = RSF_NUM_PLANES * RSF_CAL_ENTRY_W;
  localparam integer SlotLastInt = RSF_SLOTS - 1;
  localparam [RSF_SLOT_W-1:0] SlotLast = SlotLastInt[RSF_SLOT_W-1:0];
  localparam [RSF_SLOT_W-1:0] SlotOne = 1;
  localparam [RSF_SLOT_W-1:0] SlotTwo = 2;
  localparam [RSF_NUM_PLANES-1:0] FirstPlane = 1;
  localparam integer ClearBlockW = 4;
  localparam integer ClearIndexW = RSF_CAL_AW - 1 - ClearBlockW;
  localparam integer NumClearBlocks = 1 << ClearIndexW;
  localparam [NumClearBlocks-1:0] OneBlock = 1;
  localparam integer NumErr = 13;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire [RSF_PHASE_W-1:0] phase;
  input wire [RSF_SLOT_W-1:0] slot;
  input wire move;
  input wire sf_last;
  input wire csr_cal_wr_valid;
  input wire [RSF_CAL_AW-2:0] csr_cal_addr;
  // Bit 7 of a written entry is the parity field, which we make here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RSF_CAL_ENTRY_W-1:0] csr_cal_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire csr_cal_rd_valid;
  input wire csr_cal_swap_arm;
  output wire bank;
  output wire swapped;
  output wire [EntryBusW-1:0] entry;
  output wire rd_ready;
  output wire [RSF_CAL_ENTRY_W-1:0] rd_data;
  output wire entry_error;
  output wire err;

  wire [         NumErr-1:0] reg_err;

  wire                       take_point;
  wire                       take_now;
  wire                       take_q;
  wire                       take_d;
  wire                       flip;
  wire                       bank_q;
  wire                       swapped_q;

  wire                       init_done_q;
  wire [     RSF_CAL_AW-1:0] init_addr_q;
  wire                       init_step;
  wire                       init_write;
  wire                       init_shadow_done;
  wire                       apb_valid;
  wire                       apb_allowed;
  wire [    ClearIndexW-1:0] apb_block;
  wire [    ClearIndexW-1:0] sweep_block;
  wire [ NumClearBlocks-1:0] block_clear_q;
  wire                       demand_start;
  wire                       demand_q;
  wire                       demand_write;
  wire                       demand_last;
  wire [    ClearIndexW-1:0] demand_block_q;
  wire [    ClearBlockW-1:0] demand_word_q;
  wire [ RSF_NUM_PLANES-1:0] look_hit;
  wire                       look_issue;
  wire [ RSF_NUM_PLANES-1:0] look_valid_q;
  wire [ RSF_NUM_PLANES-1:0] look_valid_d;
  reg  [    RSF_PLANE_W-1:0] look_plane;
  reg  [     RSF_SLOT_W-1:0] look_slot;
  wire                       read_bank;
  wire                       apb_issue;
  wire                       ack_q;
  wire                       entry_parity_ok;
  wire                       entry_bad;
  wire                       entry_bad_q;
  wire [RSF_CAL_ENTRY_W-1:0] write_entry;

  wire                       ram_en;
  wire                       ram_we;
  wire [     RSF_CAL_AW-1:0] ram_addr;
  wire [RSF_CAL_ENTRY_W-1:0] ram_wdata;
  wire [RSF_CAL_ENTRY_W-1:0] ram_rdata;

  // bank swap
  // The swap is decided at plane 0's read for slot 0, the first read of the
  // next superframe, and an arm that comes later waits one more superframe.
  assign take_point = look_hit[0] & (slot == SlotLast - 1'b1);
  assign take_now = take_point & csr_cal_swap_arm & init_done_q;
  assign flip = (sf_last & take_q) | (move & (take_q | (csr_cal_swap_arm & init_done_q)));
  assign take_d = (take_q | take_now) & ~sf_last & ~move;

  rsf_preg #(
      .WIDTH(1)
  ) u_take (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (take_d),
      .q    (take_q),
      .err  (reg_err[0])
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (bank_q ^ flip),
      .q    (bank_q),
      .err  (reg_err[1])
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_swapped (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (flip),
      .q    (swapped_q),
      .err  (reg_err[2])
  );

  // calendar clear after reset
  // Both banks are zeroed after reset, shadow bank first, and no swap or
  // look-ahead read happens before the sweep ends. A shadow access whose word
  // the sweep has not reached yet would wait thousands of cycles, so we clear
  // that word's block at once and mark it, and the sweep later skips marked
  // blocks. An access inside the block being swept waits for the sweep.
  assign apb_valid = csr_cal_wr_valid | csr_cal_rd_valid;
  assign apb_block = csr_cal_addr[RSF_CAL_AW-2:ClearBlockW];
  assign sweep_block = init_addr_q[RSF_CAL_AW-2:ClearBlockW];
  assign init_shadow_done = init_addr_q[RSF_CAL_AW-1];
  assign apb_allowed = init_done_q | init_shadow_done |
                       (csr_cal_addr < init_addr_q[RSF_CAL_AW-2:0]) | block_clear_q[apb_block];

  assign init_step = ~init_done_q & ~apb_issue & ~demand_q;
  assign init_write = init_step & (init_shadow_done | ~block_clear_q[sweep_block]);

  rsf_preg #(
      .WIDTH(1)
  ) u_init_done (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (init_step),
      .d    (&init_addr_q),
      .q    (init_done_q),
      .err  (reg_err[3])
  );

  rsf_preg #(
      .WIDTH(RSF_CAL_AW)
  ) u_init_addr (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (init_step),
      .d    (init_addr_q + 1'b1),
      .q    (init_addr_q),
      .err  (reg_err[4])
  );

  // block clear on demand
  assign demand_start = apb_valid & ~apb_allowed & ~demand_q & (apb_block != sweep_block);
  assign demand_write = demand_q & ~apb_issue;
  assign demand_last  = demand_write & (&demand_word_q);

  rsf_preg #(
      .WIDTH(1)
  ) u_demand (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (demand_start | (demand_q & ~demand_last)),
      .q    (demand_q),
      .err  (reg_err[5])
  );

  rsf_preg #(
      .WIDTH(ClearIndexW)
  ) u_demand_block (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (demand_start),
      .d    (apb_block),
      .q    (demand_block_q),
      .err  (reg_err[6])
  );

  rsf_preg #(
      .WIDTH(ClearBlockW)
  ) u_demand_word (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (demand_write),
      .d    (demand_word_q + 1'b1),
      .q    (demand_word_q),
      .err  (reg_err[7])
  );

  rsf_preg #(
      .WIDTH(NumClearBlocks)
  ) u_block_clear (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (demand_last),
      .d    (block_clear_q | (OneBlock << demand_block_q)),
      .q    (block_clear_q),
      .err  (reg_err[8])
  );

  // look-ahead reads
  // Plane p reads in the cycle before its slot start, so plane 0 reads two
  // slots ahead. A realignment skips that read, so we fetch plane 0's slot 1
  // in the realigning cycle instead.
  genvar plane;
  generate
    for (plane = 0; plane < RSF_NUM_PLANES; plane = plane + 1) begin : g_look
      localparam integer ReadPhaseInt =
          (RSF_PLANE_OFFSET * plane + RSF_SLOT_CYCLES - 1) % RSF_SLOT_CYCLES;
      localparam [RSF_PHASE_W-1:0] ReadPhase = ReadPhaseInt[RSF_PHASE_W-1:0];
      assign look_hit[plane] = (phase == ReadPhase);
    end
  endgenerate

  integer index;
  always @* begin
    look_plane = {RSF_PLANE_W{1'b0}};
    look_slot  = slot + 1'b1;
    for (index = 0; index < RSF_NUM_PLANES; index = index + 1) begin
      if (look_hit[index]) begin
        look_plane = index[RSF_PLANE_W-1:0];
        if (index == 0) begin
          look_slot = slot + SlotTwo;
        end
      end
    end
    if (move) begin
      look_plane = {RSF_PLANE_W{1'b0}};
      look_slot  = SlotOne;
    end
  end

  // Before the sweep ends no read is issued, so nothing may be taken from the
  // RAM output, which still holds whatever was read last or nothing at all.
  assign look_issue = ((|look_hit) | move) & init_done_q;
  assign look_valid_d = {RSF_NUM_PLANES{look_issue}} & (move ? FirstPlane : look_hit);
  assign read_bank = move ? (bank_q ^ flip) : (bank_q ^ (take_q | take_now));

  rsf_preg #(
      .WIDTH(RSF_NUM_PLANES)
  ) u_look_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (look_valid_d),
      .q    (look_valid_q),
      .err  (reg_err[9])
  );

  // APB shadow-bank access
  // Held off between the swap decision and the boundary, when the shadow bank
  // is already being read for the new superframe.
  assign apb_issue = apb_valid & apb_allowed & ~(|look_hit) & ~take_q & ~take_now & ~move & ~ack_q;

  rsf_preg #(
      .WIDTH(1)
  ) u_ack (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (apb_issue),
      .q    (ack_q),
      .err  (reg_err[10])
  );

  assign write_entry = {
    (^csr_cal_wr_data[RSF_CAL_VALID:0]) ^ lat, csr_cal_wr_data[RSF_CAL_VALID:0]
  };

  // calendar RAM
  assign ram_en = init_write | demand_write | look_issue | apb_issue;
  assign ram_we = init_write | demand_write | (apb_issue & csr_cal_wr_valid);
  assign ram_addr = apb_issue ? {~bank_q, csr_cal_addr} :
                    look_issue ? {read_bank, look_plane, look_slot} :
                    demand_q ? {~bank_q, demand_block_q, demand_word_q} :
                    {~init_shadow_done, init_addr_q[RSF_CAL_AW-2:0]};
  assign ram_wdata = apb_issue ? write_entry : {RSF_CAL_ENTRY_W{1'b0}};

  rsf_ram_sp #(
      .DEPTH (RSF_CAL_WORDS),
      .WIDTH (RSF_CAL_ENTRY_W),
      .ADDR_W(RSF_CAL_AW)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // entry registers
  // An entry with bad parity is replaced by an invalid one. A realignment
  // clears every entry, and slot 0 after it stays empty on all planes.
  assign entry_parity_ok = ~(^ram_rdata);
  assign entry_bad = (|look_valid_q) & ~entry_parity_ok;

  // The parity flag leaves through a flop because the macro's read data
  // comes late in the cycle. ECC1 never raises fault, so a cycle later is
  // harmless.
  rsf_preg #(
      .WIDTH(1)
  ) u_entry_bad (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (entry_bad),
      .q    (entry_bad_q),
      .err  (reg_err[NumErr-2])
  );

  wire [RSF_NUM_PLANES-1:0] entry_err;

  generate
    for (plane = 0; plane < RSF_NUM_PLANES; plane = plane + 1) begin : g_entry
      wire [RSF_CAL_ENTRY_W-1:0] entry_q;

      rsf_preg #(
          .WIDTH(RSF_CAL_ENTRY_W)
      ) u_entry (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (look_valid_q[plane] | move),
          .d    ((move | ~entry_parity_ok) ? {RSF_CAL_ENTRY_W{1'b0}} : ram_rdata),
          .q    (entry_q),
          .err  (entry_err[plane])
      );

      assign entry[plane*RSF_CAL_ENTRY_W+:RSF_CAL_ENTRY_W] = entry_q;
    end
  endgenerate


  assign reg_err[NumErr-1] = |entry_err;

  assign bank = bank_q;
  assign swapped = swapped_q;
  assign rd_ready = ack_q;
  assign rd_data = ram_rdata;
  assign entry_error = entry_bad_q;
  assign err = |reg_err;

endmodule
