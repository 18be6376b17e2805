# Marettimo-PTP layout of mto_txts

UNIT        = mto_txts
UNIT_PARAMS = TS_FIFO_DEPTH 8

include $(dir $(DESIGN_CONFIG))unit.mk
