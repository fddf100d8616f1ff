// Host port and spr side stimulus for the rsf_ing unit testbenches

localparam int GO_LAT = 4;

// The cell buffer's free list is built one cell a cycle after reset, so we hold off the host
// port for 2,100 cycles.
task automatic release_reset();
  repeat (5) @(negedge clk);
  rst_n = 1;
  repeat (2100) @(negedge clk);
endtask

task automatic drive_beat(int dest, int class_index, int bytes, int beat, logic [127:0] data);
  int beats = (bytes + 15) / 16;
  int left = bytes - beat * 16;
  s_axis_tvalid = 1;
  s_axis_tdest  = 4'(dest);
  s_axis_tuser  = 2'(class_index);
  s_axis_tlast  = beat == beats - 1;
  s_axis_tkeep  = left >= 16 ? 16'hFFFF : 16'((1 << left) - 1);
  s_axis_tdata  = data;
endtask

// Offers one packet. held returns the first beat that waited more than limit cycles for
// tready, left on the port, or -1 once the packet is taken whole. A negative limit waits as
// long as it takes. Beats carry random words, or their own beat number when numbered is set.
task automatic offer_packet(int dest, int class_index, int bytes, int limit, output int held,
                            input bit numbered = 0);
  int beats = (bytes + 15) / 16;
  int waited;
  held = -1;
  for (int beat = 0; beat < beats; beat++) begin
    @(negedge clk);
    if (numbered) drive_beat(dest, class_index, bytes, beat, {4{32'(beat)}});
    else drive_beat(dest, class_index, bytes, beat, {4{$urandom}});
    #1;
    waited = 0;
    while (!s_axis_tready) begin
      if (waited == limit) begin
        held = beat;
        return;
      end
      @(negedge clk);
      #1;
      waited++;
    end
  end
  @(negedge clk);
  s_axis_tvalid = 0;
endtask

task automatic send_packet(int dest, int class_index, int bytes, bit numbered = 0);
  int held;
  offer_packet(dest, class_index, bytes, -1, held, numbered);
endtask

// Credit packets of class 0 until only the given number of cells is free, nothing served
task automatic fill_buffer(int cells_left);
  int held;
  while (dut.free_cells > 40) begin
    offer_packet(1, 0, 2048, 1000, held);
    if (held >= 0) fail("credit packet held with room in the buffer");
    repeat (20) @(negedge clk);
  end
  while (dut.free_cells > cells_left) begin
    offer_packet(2, 0, 64, 1000, held);
    if (held >= 0) fail("credit packet held with room in the buffer");
    repeat (20) @(negedge clk);
  end
endtask

// A go for the head of a VOQ, answered ok GO_LAT cycles later as rsf_crd does
task automatic give_go(int voq);
  @(negedge clk);
  spr_go_valid = 1;
  spr_go_voq   = 6'(voq);
  @(negedge clk);
  spr_go_valid = 0;
  repeat (GO_LAT - 1) @(negedge clk);
  crd_go_done = 1;
  crd_go_ok   = 1;
  @(negedge clk);
  crd_go_done = 0;
  crd_go_ok   = 0;
endtask

// A one-cycle pop, then gap cycles with none
task automatic pop_cell(int voq, logic [1:0] tag, int gap);
  @(negedge clk);
  spr_pop_valid = 1;
  spr_pop_voq   = 6'(voq);
  spr_pop_tag   = tag;
  @(negedge clk);
  spr_pop_valid = 0;
  repeat (gap) @(negedge clk);
endtask
