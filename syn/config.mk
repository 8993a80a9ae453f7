# Synthesis of rbl_top for ASAP7 with the stock OpenROAD flow

export DESIGN_NAME = rbl_top
export DESIGN_NICKNAME = rbl
export PLATFORM = asap7

# Read the shipped build list, the common list first
RBL_RTL := $(shell cd $(RBL_ROOT) && grep -v '^-f' rtl/rbl_common.f && grep -v '^-f' rtl/rbl.f)
export VERILOG_FILES = $(addprefix $(RBL_ROOT)/,$(RBL_RTL))
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE = $(RBL_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Map for area, because the 122 ns cycle leaves wide margin
export ABC_AREA = 1

# Let Yosys keep the 512 x 15 sine table of the excision tracker (7,680 bits), which is a constant
# table that maps to gates, above the flow's 4,096-bit limit for inferred memories
export SYNTH_MEMORY_MAX_BITS = 7680

# rbl_ram_sp places the lifting histories and the node RAMs on the 2048 x 39 macro, and the FIR
# histories and the node words past 2,048 on the 128 x 64 macro
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
