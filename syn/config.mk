# Stock OpenROAD flow configuration of one unit, run by scripts/pnr.sh from a
# build folder outside the repository with DESIGN_NAME set to the unit
RSF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
RSF_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
RSF_MACROS := RM_IHPSG13_1P_2048x64_c2_bm_bist \
              RM_IHPSG13_1P_512x64_c2_bm_bist \
              RM_IHPSG13_1P_4096x16_c3_bm_bist \
              RM_IHPSG13_1P_4096x8_c3_bm_bist \
              RM_IHPSG13_2P_1024x32_c2_bm_bist \
              RM_IHPSG13_2P_512x32_c2_bm_bist \
              RM_IHPSG13_2P_512x16_c2_bm_bist \
              RM_IHPSG13_2P_64x32_c2 \
              RM_IHPSG13_2P_64x22_c2

export DESIGN_NAME ?= rsf_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(wildcard $(RSF_ROOT)/rtl/lib/*.v) \
                       $(wildcard $(RSF_ROOT)/rtl/ing/*.v $(RSF_ROOT)/rtl/spr/*.v \
                                  $(RSF_ROOT)/rtl/crd/*.v $(RSF_ROOT)/rtl/cal/*.v \
                                  $(RSF_ROOT)/rtl/rob/*.v $(RSF_ROOT)/rtl/rsm/*.v \
                                  $(RSF_ROOT)/rtl/sm/*.v $(RSF_ROOT)/rtl/csr/*.v) \
                       $(RSF_ROOT)/rtl/top/rsf_top.v
export VERILOG_INCLUDE_DIRS = $(RSF_ROOT)/rtl/include
export VERILOG_DEFINES = -DRSF_SRAM_MACROS
export SDC_FILE = $(RSF_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

export CORNERS = slow fast
export ADDITIONAL_LEFS = $(foreach m,$(RSF_MACROS),$(RSF_SRAM)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(RSF_MACROS),$(RSF_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(RSF_MACROS),$(RSF_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(RSF_MACROS),$(RSF_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
export ADDITIONAL_GDS = $(foreach m,$(RSF_MACROS),$(RSF_SRAM)/gds/$(m).gds)

export PDN_TCL = $(RSF_ROOT)/syn/pdn.tcl
export POST_FINAL_REPORT_TCL = $(RSF_ROOT)/syn/pnr_report.tcl
export PRE_CTS_TCL = $(RSF_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(RSF_ROOT)/syn/pnr_repair.tcl
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export CORE_MARGIN = 20
export MACRO_PLACE_HALO = 20 20
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.0
export TNS_END_PERCENT = 100
