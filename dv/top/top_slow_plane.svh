// Plane delays and source load of the slow plane cases

localparam int SOURCE = 1;
localparam int SLOW = 3;
localparam int SLOW_MIN = 190;
localparam int SLOW_MAX = 200;
localparam int FAST_MIN = 20;
localparam int FAST_MAX = 30;
localparam int MIN_LEN = 1024;
localparam int MAX_LEN = 2048;
localparam int QUEUE_DEPTH = 8;
localparam int POLL = 16;

// The includer declares LOAD_DEST and LOAD_CLASSES ahead of this file
bit load_on;

initial
  forever begin
    wait (load_on);
    tb_top.h.top_up(SOURCE, QUEUE_DEPTH, MIN_LEN, MAX_LEN, 16'h1 << LOAD_DEST, LOAD_CLASSES);
    tb_top.h.wait_cycles(POLL);
  end
