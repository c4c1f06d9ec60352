# Stock flow configuration of nd_fabric_debug and its units on IHP SG13G2.
# ND_ROOT, ND_UNIT, ND_TOP, ND_PARAMS and ND_VERILOG_FILES come from
# syn/run_synth.sh and syn/run_pnr.sh.

export DESIGN_NAME = $(ND_TOP)
export DESIGN_NICKNAME = $(ND_UNIT)
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(ND_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(ND_ROOT)/rtl/include
export VERILOG_DEFINES = -D ND_SG13G2_MACRO
export VERILOG_TOP_PARAMS = $(ND_PARAMS)
export SDC_FILE = $(ND_ROOT)/syn/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Instance caching lets every instance with the same parameters share one
# module, so each module is mapped once instead of once per instance.
export SYNTH_SLANG_ARGS = --unroll-limit=100000 --disable-instance-caching=false
export SYNTH_HIERARCHICAL = 1
export OPENROAD_HIERARCHICAL = 1

# timing corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT = 100

# trace buffer macros
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM = RM_IHPSG13_1P_2048x64_c2_bm_bist
export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(SRAM).lef
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM)_fast_1p32V_m55C.lib
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(SRAM).gds

# floorplan and power grid
export PDN_TCL = $(ND_ROOT)/syn/pdn.tcl
export PRE_CTS_TCL = $(ND_ROOT)/syn/pre_cts.tcl
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.6
export CORE_UTILIZATION = 40

# The sink is placed by hand because both macros have every signal pin on
# their bottom edge. They sit side by side along the top of the core with
# the logic in the strip below them.
ifeq ($(ND_UNIT),sink)
  unexport CORE_UTILIZATION
  export DIE_AREA = 0 0 1730 1000
  export CORE_AREA = 20 20 1710 980
  export MACRO_PLACEMENT_TCL = $(ND_ROOT)/syn/macro_place.tcl
  export MACRO_PLACE_HALO = 20 20
  # The macros' data inputs need 0.87 ns of hold at the slow corner, and
  # routing took 0.22 ns of the default margin there, so repair with more.
  export HOLD_SLACK_MARGIN = 0.35
endif

# The monitor's flop arrays and the event unit's histograms and CRC are
# dense in wires. At 40 % the event unit still had 18,546 router violations
# in the second detailed routing pass, so both get more room.
ifneq ($(filter $(ND_UNIT),monitor event),)
  export CORE_UTILIZATION = 30
endif

# At 30 % the event unit still did not finish detailed routing, with Metal2
# shorts and spacing errors at the pins of its small many-input gates (CRC,
# histogram logic). The platform puts Metal2 tracks on a 0.42 um pitch while
# those pins sit on the 0.48 um site grid, so the unit takes tracks on the
# site grid. Padding spreads the gates too, because the placer packs logic to
# PLACE_DENSITY whatever the core size. The monitor, built from the same
# cells, ended its first detailed routing pass on the platform tracks with
# 49,599 violations, so it takes the same tracks and padding.
ifneq ($(filter $(ND_UNIT),monitor event),)
  export MAKE_TRACKS = $(ND_ROOT)/syn/make_tracks.tcl
  export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
  export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif

# Fill cells only, because the decap cells break rule M1.b.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
