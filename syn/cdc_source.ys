# Sources in CLOCK
select -set own_CLOCK @seq w:CLOCK %co1:+[C,CLK,WR_CLK,RD_CLK,rclk,wclk] %i
select -set from_CLOCK @own_CLOCK @fifo_mem %d %co1:+[Q,rdata_out] w:* %i w:RESET %u
select -set cone_CLOCK @from_CLOCK %coe*
select -set mem_cone_CLOCK @own_CLOCK @fifo_mem %i %co1:+[RD_DATA] w:* %i %coe*
