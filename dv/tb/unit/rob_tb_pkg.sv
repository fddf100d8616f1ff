// Reference model and checks for the rsf_rob unit testbenches
package rob_tb_pkg;
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  `include "rsf_drop.vh"

  localparam int SEQ_MASK = (1 << RSF_SEQ_W) - 1;
  localparam int DROP_UNSYNCED = RSF_DROP_ROB_UNSYNCED - RSF_DROP_ROB_UNSYNCED;
  localparam int DROP_WINDOW = RSF_DROP_ROB_WINDOW - RSF_DROP_ROB_UNSYNCED;
  localparam int DROP_DUPLICATE = RSF_DROP_ROB_DUPLICATE - RSF_DROP_ROB_UNSYNCED;
  localparam int DROP_RESYNC = RSF_DROP_ROB_RESYNC - RSF_DROP_ROB_UNSYNCED;

  function automatic int seq_dist(int from, int to);
    return (to - from) & SEQ_MASK;
  endfunction

  function automatic int seq_add(int a, int b);
    return (a + b) & SEQ_MASK;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  `include "rob_env.svh"
endpackage
