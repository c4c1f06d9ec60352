# Stock flow configuration of nd_fabric_debug on IHP SG13G2.
# ND_ROOT and ND_VERILOG_FILES come from syn/run_synth.sh.

export DESIGN_NAME = nd_fabric_debug
export DESIGN_NICKNAME ?= nd_fabric_debug
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(ND_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(ND_ROOT)/rtl/include
export VERILOG_DEFINES = -D ND_SG13G2_MACRO
export SDC_FILE = $(ND_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_SLANG_ARGS = --unroll-limit=100000
export SYNTH_HIERARCHICAL ?= 1
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# trace buffer macros
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM = RM_IHPSG13_1P_2048x64_c2_bm_bist
export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(SRAM).lef
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM)_fast_1p32V_m55C.lib
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(SRAM).gds

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.6
export TNS_END_PERCENT = 100
