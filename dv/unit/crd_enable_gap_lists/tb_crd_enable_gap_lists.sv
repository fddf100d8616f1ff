// rsf_crd with fifteen peers on GC windows disabled and enabled again after a few cycles
module tb_crd_enable_gap_lists;
  import crd_tb_pkg::*;

  localparam string TEST_NAME = "crd_enable_gap_lists";
  localparam int COUNT = 16;
  localparam int SETTLE_RUN = 2500;
  localparam bit [15:0] PEER_EN = 16'hFFFF;
  localparam bit [7:0] CLASS_MODE = {RSF_MODE_GC, RSF_MODE_GC, RSF_MODE_GC, RSF_MODE_GC};
  localparam int GAPS[8] = '{2, 3, 5, 7, 9, 12, 16, 20};

  `include "crd_bench.svh"
  `include "unit_end.svh"
  `include "crd_enable_gap.svh"

endmodule
