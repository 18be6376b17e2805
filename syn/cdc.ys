# Clock domain crossing check of the flattened design

# Flatten, keep every flop and memory, split flops and bitwise logic into
# single bits, and give each bit its own wire and
# each wire connection outside the clock nets its own buffer, so that a cone
# follows single bits
hierarchy -check -top mto_top
proc
flatten
memory_collect
opt_clean
simplemap t:$dff t:$mux t:$and t:$or t:$xor t:$xnor t:$not
splitnets -ports -format _
opt_clean
select -set clocks w:clk w:hclk w:rx_clk w:rx_clk_*
insbuf w:* @clocks %a %d

# Name the sequential cells, reset inputs and allowed crossing ends
select -set seq t:$_DFF_* t:$mem_v2 t:fakeregfile_*
select -set fifo_mem t:$mem_v2 n:*_fifo.mem %i
select -set resets w:rst w:hrst w:rx_rst w:rx_rst_*
select -set sync_first w:*.sync_reg_0
select -set word_capture w:*_sync.out_reg*

# Find the clocks used as data, which only the DDMTD sampler flops may take
select -set sampled @clocks %co1:-[C,CLK,WR_CLK,RD_CLK,rclk,wclk] w:* %d
select -set sampler_flop w:u_ddmtd.u_sampler.sample_reg* %ci1:+[Q] t:$_DFF_* %i
log cdc: hclk kind ddmtd_sampler
select -list @sampled %co1:+[Q] w:* %i
log cdc: hclk kind clock_as_data
select -list @sampled @sampler_flop %d
