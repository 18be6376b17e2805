# Marettimo-PTP layout of mto_tod

UNIT        = mto_tod
UNIT_PARAMS = DDMTD_LOG2N 14

include $(dir $(DESIGN_CONFIG))unit.mk
