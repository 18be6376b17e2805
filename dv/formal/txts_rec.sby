[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -f files.f --top fv_txts_rec
prep -top fv_txts_rec
# Leave the parser's frame outputs free, so any frame sequence within its
# contract reaches the slots
cutpoint w:dut.sof w:dut.sof_lane w:dut.eof w:dut.status w:dut.event_msg w:dut.msg w:dut.one_step w:dut.one_step_off
opt_clean

[files]
../../rtl/mto_defs.vh
../../rtl/common/mto_crc_step.v
../../rtl/common/mto_crc64.v
../../rtl/common/mto_ptp_field.v
../../rtl/common/mto_ptp_parser.v
../../rtl/common/mto_sync_fifo.v
../../rtl/common/mto_ram_1r1w.v
../../rtl/common/mto_rec_fifo.v
../../rtl/mto_txts_edit.v
../../rtl/mto_txts.v
fv_txts_rec.sv

[file files.f]
+incdir+.
-D FORMAL
mto_crc_step.v
mto_crc64.v
mto_ptp_field.v
mto_ptp_parser.v
mto_sync_fifo.v
mto_ram_1r1w.v
mto_rec_fifo.v
mto_txts_edit.v
mto_txts.v
fv_txts_rec.sv
