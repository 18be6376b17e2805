# Marettimo-PTP layout of mto_ddmtd

UNIT        = mto_ddmtd
UNIT_PARAMS = NUM_PORTS 1 DDMTD_LOG2N 14

include $(dir $(DESIGN_CONFIG))unit.mk
