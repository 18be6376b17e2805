# Marettimo-PTP layout of mto_exch

UNIT        = mto_exch
UNIT_PARAMS = NUM_PORTS 1

include $(dir $(DESIGN_CONFIG))unit.mk
