# Unit layout of Roblin-ECG for ASAP7 with the stock OpenROAD flow

ifeq ($(RBL_UNIT),)
  $(error RBL_UNIT names the unit to lay out, for example RBL_UNIT=rbl_tree_engine)
endif

# Units laid out at the reduced size of rbl_pnr_pkg, through a wrapper of this folder
RBL_REDUCED = rbl_model_store rbl_tree_engine

ifneq ($(filter $(RBL_UNIT),$(RBL_REDUCED)),)
  export DESIGN_NAME = rbl_pnr_$(patsubst rbl_%,%,$(RBL_UNIT))
else
  export DESIGN_NAME = $(RBL_UNIT)
endif
export DESIGN_NICKNAME = $(RBL_UNIT)
export PLATFORM = asap7

# Read the shipped build list, the common list first, then the reduced configuration and wrappers
RBL_RTL := $(shell cd $(RBL_ROOT) && grep -v '^-f' rtl/rbl_common.f && grep -v '^-f' rtl/rbl.f)
RBL_WRAPPERS = rbl_pnr_pkg.sv rbl_pnr_model_store.sv rbl_pnr_tree_engine.sv
export VERILOG_FILES = $(addprefix $(RBL_ROOT)/,$(RBL_RTL)) \
  $(addprefix $(RBL_ROOT)/syn/pnr/,$(RBL_WRAPPERS))
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE = $(RBL_ROOT)/syn/pnr/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export ABC_AREA = 1

# Let Yosys keep the 512 x 15 sine table of the excision tracker (7,680 bits), which is a constant
# table that maps to gates, above the flow's 4,096-bit limit for inferred memories
export SYNTH_MEMORY_MAX_BITS = 7680

# rbl_ram_sp places the lifting histories and the node RAMs on the 2048 x 39 macro and the FIR
# histories on the 128 x 64 macro. The 16 node words past the macro of the reduced model store stay
# in flops.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
export MACRO_PLACE_HALO = 2 2

# The fakeram macros have an abstract view only, so their cells stay empty in the GDS
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.20

# Repair hold to 25 ps past zero, because the extracted clock tree after routing is up to 20 ps
# faster at the fast corner than the estimate that the repair sees, which shows on output ports
export HOLD_SLACK_MARGIN = 25
export PRE_CTS_TCL = $(RBL_ROOT)/syn/pnr/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(RBL_ROOT)/syn/pnr/repair_limit.tcl

# Report routed nets and the worst paths of each corner for syn/pnr_report.sh
export POST_FINAL_REPORT_TCL = $(RBL_ROOT)/syn/pnr/final_checks.tcl
