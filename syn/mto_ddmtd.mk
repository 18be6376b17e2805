# Marettimo-PTP layout of mto_ddmtd

UNIT        = mto_ddmtd
UNIT_PARAMS = NUM_PORTS 1 DDMTD_LOG2N 14

# Sampled clock pins and sampler flops side by side
export PRE_IO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))mto_ddmtd_pins.tcl
export POST_GLOBAL_PLACE_TCL = $(dir $(DESIGN_CONFIG))mto_ddmtd_sampler.tcl

include $(dir $(DESIGN_CONFIG))unit.mk
