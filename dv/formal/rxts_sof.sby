[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 14
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -f files.f --top fv_rxts_sof
prep -top fv_rxts_sof
# Leave the parser's frame outputs free, so any frame sequence within its
# contract reaches the RX side, and leave the write side of the item and
# result crossings free, so a write can be refused in any cycle
cutpoint w:dut.sof w:dut.sof_lane w:dut.eof w:dut.status w:dut.event_msg w:dut.msg
cutpoint w:dut.sfd_s_ready w:dut.sfd_s_flush w:dut.res_s_ready w:dut.res_s_flush
opt_clean

[files]
../../rtl/mto_defs.vh
../../rtl/common/mto_crc_step.v
../../rtl/common/mto_crc64.v
../../rtl/common/mto_ptp_field.v
../../rtl/common/mto_ptp_parser.v
../../rtl/common/mto_sync_bit.v
../../rtl/common/mto_async_fifo.v
../../rtl/common/mto_sync_fifo.v
../../rtl/common/mto_ram_1r1w.v
../../rtl/common/mto_rec_fifo.v
../../rtl/mto_rxts.v
fv_rxts_sof.sv

[file files.f]
+incdir+.
-D FORMAL
mto_crc_step.v
mto_crc64.v
mto_ptp_field.v
mto_ptp_parser.v
mto_sync_bit.v
mto_async_fifo.v
mto_sync_fifo.v
mto_ram_1r1w.v
mto_rec_fifo.v
mto_rxts.v
fv_rxts_sof.sv
