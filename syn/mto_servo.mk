# Marettimo-PTP layout of mto_servo

UNIT        = mto_servo
UNIT_PARAMS = NUM_PORTS 1 DDMTD_LOG2N 14

include $(dir $(DESIGN_CONFIG))unit.mk
