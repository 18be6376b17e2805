rtl/mto_txts.v
