// Reference model, peers and checks for the rsf_crd unit testbenches
package crd_tb_pkg;
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  `include "rsf_drop.vh"
  `include "rsf_regs.vh"

  localparam int SEQ_MASK = (1 << RSF_SEQ_W) - 1;
  localparam int EPOCH_MASK = (1 << RSF_EPOCH_W) - 1;
  localparam int CTL_SPACING = 32;
  localparam int ANN_PERIOD = 256;
  localparam int SETTLE = 16;
  localparam int ACK_MAX = 12;
  // Request lanes wait behind frees and the other lanes of a burst of control cells.
  localparam int LANE_SETTLE = 64;
  // Frees sent but still queued in the unit leave it a few cells short of the model.
  localparam int FREE_LAG = 4;
  localparam int RX_SPACING = 4;
  // rsf_spr reports a transmitter waiting for a link credit after this long without one
  localparam int CREDIT_WAIT = 64;

  function automatic int seq_dist(int from, int to);
    return (to - from) & SEQ_MASK;
  endfunction

  // x is ahead of base by 1..2047
  function automatic bit seq_ahead(int x, int base);
    int d = seq_dist(base, x);
    return d >= 1 && d < RSF_SEQ_HALF;
  endfunction

  function automatic int seq_add(int a, int b);
    return (a + b) & SEQ_MASK;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  `include "crd_msg.svh"
  `include "crd_peer.svh"
  `include "crd_env.svh"
endpackage
