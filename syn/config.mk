# Marettimo-PTP synthesis for ASAP7

export PLATFORM        = asap7
export DESIGN_NAME     = mto_top
export DESIGN_NICKNAME = mto

export MTO_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

# Expand the nested file lists of rtl/mto.f
export VERILOG_FILES := $(addprefix $(MTO_ROOT)/,$(shell cd $(MTO_ROOT) && \
  cat $$(sed -n 's/^-f //p' rtl/mto.f) && grep '\.v$$' rtl/mto.f))
export VERILOG_INCLUDE_DIRS = $(MTO_ROOT)/rtl

# Default build
MTO_NUM_PORTS     ?= 4
MTO_DDMTD_LOG2N   ?= 14
MTO_TS_FIFO_DEPTH ?= 16
export VERILOG_TOP_PARAMS = NUM_PORTS $(MTO_NUM_PORTS) DDMTD_LOG2N $(MTO_DDMTD_LOG2N) \
                            TS_FIFO_DEPTH $(MTO_TS_FIFO_DEPTH)

export SDC_FILE = $(MTO_ROOT)/syn/mto.sdc

# Units kept as hierarchy
# The stat then gives cells and area for each unit. The read_slang front end
# names every instance's module after its path, hence the escaped dollar.
MTO_PORTS := $(shell seq 0 $$(($(MTO_NUM_PORTS) - 1)))
export SYNTH_KEEP_MODULES = $(foreach unit,regs tod servo exch ddmtd,mto_$(unit)$$mto_top.u_$(unit)) \
  $(foreach p,$(MTO_PORTS),mto_rxts$$mto_top.g_port[$(p)].u_rxts mto_txts$$mto_top.g_port[$(p)].u_txts)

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
