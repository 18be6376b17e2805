[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -f files.f --top fv_txts_edit
prep -top fv_txts_edit
# Leave both CRCs and the edit value free, so the FCS and field octets take
# any value
prove: cutpoint w:dut.orig_crc w:dut.new_crc w:dut.edit_value
opt_clean

[files]
../../rtl/mto_defs.vh
../../rtl/common/mto_crc_step.v
../../rtl/common/mto_crc64.v
../../rtl/mto_txts_edit.v
fv_txts_edit.sv

[file files.f]
+incdir+.
mto_crc_step.v
mto_crc64.v
mto_txts_edit.v
fv_txts_edit.sv
