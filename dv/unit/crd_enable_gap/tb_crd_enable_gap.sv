// rsf_crd disabled and enabled again after short gaps under full credit traffic
module tb_crd_enable_gap;
  import crd_tb_pkg::*;

  localparam string TEST_NAME = "crd_enable_gap";
  localparam int COUNT = 4;
  localparam int SETTLE_RUN = 2500;
  localparam bit [15:0] PEER_EN = 16'h000F;
  localparam bit [7:0] CLASS_MODE = {RSF_MODE_BE, RSF_MODE_BE, RSF_MODE_GC, RSF_MODE_GC};
  localparam int GAPS[17] = '{7, 9, 12, 16, 20, 24, 28, 31, 33, 36, 40, 44, 63, 64, 65, 100, 300};

  `include "crd_bench.svh"
  `include "unit_end.svh"
  `include "crd_enable_gap.svh"

endmodule
