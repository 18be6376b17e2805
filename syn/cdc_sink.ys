# Crossings into CLOCK
# A FIFO memory is read without a clock by the other side, so only its
# write ports count as ends of a crossing.
select -set hit_cell OTHERS %co1:-[C,CLK,WR_CLK,RD_CLK,rclk,wclk] @own_CLOCK %i @fifo_mem %d
select -set hit_fifo OTHERS %co1:+[WR_ADDR,WR_DATA,WR_EN] @own_CLOCK %i @fifo_mem %i
select -set hit @hit_cell @hit_fifo %u %co1:+[Q,RD_DATA,rdata_out] w:* %i
select -set hit_mem MEMS %co1:-[C,CLK,WR_CLK,RD_CLK,rclk,wclk] @own_CLOCK %i %co1:+[Q,RD_DATA,rdata_out] w:* %i

# List each crossing by kind
log cdc: CLOCK kind gray_pointer
select -list @hit w:*gray_sync.sync_reg_0 %i
log cdc: CLOCK kind gray_copy
select -list @hit w:*_rise_sync.sync_reg_0 w:*_fall_sync.sync_reg_0 %u %i
log cdc: CLOCK kind gray_counter
select -list @hit w:*u_rxcnt.*.sync_reg_0 %i
log cdc: CLOCK kind bit_sync
select -list @hit @sync_first %i w:*gray_sync.* w:*_rise_sync.* w:*_fall_sync.* w:*u_rxcnt.* %u %u %u %d
log cdc: CLOCK kind word_sync
select -list @hit @word_capture %i
log cdc: CLOCK kind fifo_data
select -list @hit_mem
log cdc: CLOCK kind other
select -set bad_CLOCK @hit @sync_first @word_capture %u %d
select -list @bad_CLOCK
