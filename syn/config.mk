# OpenROAD flow configuration for one Fumitory-MCC block on ASAP7

# Block selection, set by mk/syn.mk
export PLATFORM = asap7
export DESIGN_NAME = $(FM_SYN_TOP)
export DESIGN_NICKNAME = $(FM_SYN_NAME)
export VERILOG_FILES = $(FM_SYN_FILES)
export VERILOG_TOP_PARAMS = $(FM_SYN_PARAMS)
export SDC_FILE = $(FM_SYN_DIR)/fm.sdc

# Front end
# The wrappers pick the fakeram macros and the ICG cell only when these are defined.
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES = -D FM_ASAP7_MACROS -D FM_ASAP7_CELLS
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_MEMORY_MAX_BITS = $(FM_SYN_MEMORY_MAX_BITS)
export SYNTH_HIERARCHICAL = $(FM_SYN_HIERARCHICAL)
# A hierarchical run merges the front end's identical per-instance modules
export SYNTH_CANONICALIZE_TCL = $(if $(FM_SYN_BLOCKS),$(FM_SYN_DIR)/blocks.tcl,$(if \
	$(filter 1,$(FM_SYN_HIERARCHICAL)),$(FM_SYN_DIR)/merge.tcl))

# Blocks read as the timing model and abstract of their own run
export SYNTH_BLACKBOXES = $(FM_SYN_BLOCKS)

# Macros
FM_MACROS = fakeram7_256x32 fakeram7_2048x39 fakeram_256x128 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(FM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) $(FM_SYN_BLOCK_LEFS)
export ADDITIONAL_LIBS = $(foreach macro,$(FM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
# Block models are left out of the Yosys libraries, which would otherwise
# replace the parameterized black box of the front end
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(FM_SYN_BLOCK_LIBS_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(FM_SYN_BLOCK_LIBS_BC)

# Floorplan and placement
ifneq ($(FM_SYN_DIE_AREA),)
export DIE_AREA = $(FM_SYN_DIE_AREA)
export CORE_AREA = $(FM_SYN_CORE_AREA)
else
export CORE_UTILIZATION = $(FM_SYN_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
ifneq ($(FM_SYN_FLOORPLAN),)
export MACRO_PLACEMENT_TCL = $(FM_SYN_FLOORPLAN)
endif
export PLACE_DENSITY = $(FM_SYN_DENSITY)
ifneq ($(FM_SYN_CELL_PAD),)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = $(FM_SYN_CELL_PAD)
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = $(FM_SYN_CELL_PAD)
endif

# Clock tree
ifneq ($(FM_SYN_CTS_ARGS),)
export CTS_ARGS = $(FM_SYN_CTS_ARGS)
endif

# Repair margins in ps
export HOLD_SLACK_MARGIN = $(FM_SYN_HOLD_MARGIN)
export SETUP_SLACK_MARGIN = 0
