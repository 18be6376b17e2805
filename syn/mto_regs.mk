# Marettimo-PTP layout of mto_regs

UNIT        = mto_regs
UNIT_PARAMS = NUM_PORTS 1 DDMTD_LOG2N 14 TS_FIFO_DEPTH 8

include $(dir $(DESIGN_CONFIG))unit.mk
