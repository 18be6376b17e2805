# Marettimo-PTP layout of mto_rxts

UNIT        = mto_rxts
UNIT_PARAMS = TS_FIFO_DEPTH 8

include $(dir $(DESIGN_CONFIG))unit.mk
