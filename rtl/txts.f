rtl/mto_txts_edit.v
rtl/mto_txts.v
