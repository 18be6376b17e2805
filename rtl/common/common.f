rtl/common/mto_sync_bit.v
rtl/common/mto_sync_word.v
rtl/common/mto_async_fifo.v
rtl/common/mto_sync_fifo.v
rtl/common/mto_rec_fifo.v
rtl/common/mto_ram_1r1w.v
rtl/common/mto_crc_step.v
rtl/common/mto_crc64.v
rtl/common/mto_ptp_field.v
rtl/common/mto_ptp_parser.v
