// Top-level testbench classes
package rsf_tb_pkg;
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  `include "rsf_drop.vh"
  `include "rsf_regs.vh"

  localparam int TB_NUM_EP = 4;
  localparam int TB_NUM_PLANES = 4;
  localparam int TB_NUM_FLOWS = RSF_NUM_EP * RSF_NUM_EP * RSF_NUM_CLASSES;
  localparam int TB_SEQ_MOD = 1 << RSF_SEQ_W;

  // units in the order of FAULT_STATUS
  localparam string TB_UNIT_NAME[RSF_NUM_UNITS] = '{
      "ing",
      "spr",
      "crd",
      "cal",
      "rob",
      "rsm",
      "sm",
      "csr"
  };

  typedef class rsf_scoreboard;
  typedef class rsf_ref_model;

  `include "rsf_tb_util.svh"
  `include "rsf_packet.svh"
  `include "rsf_ctl_stale.svh"
  `include "rsf_ref_model.svh"
  `include "rsf_scoreboard.svh"
  `include "rsf_join_watch.svh"
  `include "rsf_plane_model.svh"
  `include "rsf_host_driver.svh"
  `include "rsf_host_monitor.svh"
  `include "rsf_pulse_gen.svh"
  `include "rsf_apb_master.svh"
endpackage
