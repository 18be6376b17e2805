[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -f files.f --top fv_rxts_rec
prep -top fv_rxts_rec
# Leave the three crossings' core-side outputs free, so any sequence of
# items, results, statuses and flushes reaches the core side
cutpoint w:dut.sfd_m_valid w:dut.sfd_m_data w:dut.sfd_m_flush w:dut.res_m_valid w:dut.res_m_data w:dut.res_m_flush w:dut.sts_m_valid w:dut.sts_m_data w:dut.sts_m_flush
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
fv_rxts_rec.sv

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
fv_rxts_rec.sv
