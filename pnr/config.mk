# One piece of the design through the stock OpenROAD flow on ASAP7. BV_PNR_UNIT names its module,
# elaborated with its default parameters, which are those of the default build, or ends in
# _reduced for the module with the configuration of the reduced build (bv_pkg, BvReducedCfg).
export PLATFORM = asap7
export DESIGN_NICKNAME = $(BV_PNR_UNIT)
export DESIGN_NAME = $(patsubst %_reduced,%,$(BV_PNR_UNIT))
ifneq ($(DESIGN_NAME),$(BV_PNR_UNIT))
export VERILOG_TOP_PARAMS = Cfg bv_pkg::BvReducedCfg
endif

export VERILOG_FILES = $(addprefix $(BV_ROOT)/,$(filter-out +incdir+%,$(file < $(BV_ROOT)/rtl/bv_vpu.f)))
export VERILOG_INCLUDE_DIRS = $(BV_ROOT)/rtl/pkg
export VERILOG_DEFINES = -D BV_ASAP7_MACROS
export SDC_FILE = $(BV_ROOT)/pnr/bv_pnr.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The LROB of bv_mem_if is the one RAM that maps to a macro, and its two macros are placed by
# the flow's macro placer
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export ADDER_MAP_FILE =

# Setup at the slow corner and hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The register file has more pins (7,432 at the reduced size) than the die's edge holds at the
# default spacing of two tracks
ifeq ($(BV_PNR_UNIT),bv_vrf_reduced)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The reset synchronizer's ten cells get a fixed die, because one sized by utilization has no
# row wide enough for its registers
ifeq ($(BV_PNR_UNIT),bv_rst_sync)
export DIE_AREA = 0 0 30 30
export CORE_AREA = 5 5 25 25
else
export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.55

# Setup is repaired to 50 ps above zero before routing, to leave room for the difference between
# the global route's estimate and the extracted parasitics
export SETUP_SLACK_MARGIN = 50

# Worst slack per corner after extraction, for pnr/bv_pnr_check.py
export POST_FINAL_REPORT_TCL = $(BV_ROOT)/pnr/bv_corner_slack.tcl
