# Marettimo-PTP unit layout for ASAP7

export PLATFORM        = asap7
export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export MTO_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

# Expand the nested file lists of rtl/mto.f
export VERILOG_FILES := $(addprefix $(MTO_ROOT)/,$(shell cd $(MTO_ROOT) && \
  cat $$(sed -n 's/^-f //p' rtl/mto.f) && grep '\.v$$' rtl/mto.f))
export VERILOG_INCLUDE_DIRS = $(MTO_ROOT)/rtl

# Layout build, only the parameters the unit has
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE           = $(MTO_ROOT)/syn/$(UNIT).sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Corners, slow corner first
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register file macro used by large record FIFOs
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60

# Timing repair
# Hold is repaired with 10 ps of margin at the fast corner so that the
# minimum bounds keep a little slack after extraction.
export HOLD_SLACK_MARGIN      ?= 10
export SETUP_SLACK_MARGIN     ?= 0
export SKIP_INCREMENTAL_REPAIR ?= 0
