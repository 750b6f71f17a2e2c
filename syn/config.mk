export DESIGN_NAME = $(or $(SEA_TOP),sea_top)
export DESIGN_NICKNAME = $(DESIGN_NAME)_$(SEA_CORNER)
export PLATFORM = asap7

export VERILOG_FILES = $(SEA_VERILOG_FILES)
export VERILOG_DEFINES = -D SEA_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(SEA_TOP_PARAMS)
export SDC_FILE = $(SEA_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 1

# macros come from their liberty as blackboxes, never from the simulation models
export ADDITIONAL_LEFS = $(foreach macro,$(SEA_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SEA_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
