export DESIGN_NAME = phc_top
export DESIGN_NICKNAME = phc_top
export PLATFORM = asap7

export VERILOG_FILES = $(PHC_FILES)
export VERILOG_INCLUDE_DIRS = $(PHC_ROOT)/rtl/include
export SDC_FILE = $(PHC_ROOT)/syn/asap7/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
