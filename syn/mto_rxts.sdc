# Marettimo-PTP constraints of mto_rxts

source $::env(MTO_ROOT)/syn/unit.sdc

# Clocks
create_clock -name clk    -period $clk_period [get_ports clk]
create_clock -name rx_clk -period $clk_period [get_ports rx_clk]
mto_async {clk rx_clk}

# Ports
set rx_block_ports [mto_ports {rx_rst s_rx_data* s_rx_ctrl* m_rx_data* m_rx_ctrl*}]
set rx_ports       [mto_ports {rx_gray_rise* rx_gray_fall*}]
set block_ports    [mto_ports rst]
mto_block_budget rx_clk $rx_block_ports
mto_budget rx_clk $rx_ports
mto_block_budget clk $block_ports
mto_budget clk [mto_other_ports [concat $rx_block_ports $rx_ports $block_ports]]

# Gray pointers
# Every mto_async_fifo writes in rx_clk and reads in clk. Bound the skew
# between Gray bits to one destination period, so a sampled value is off by
# at most one step.
mto_gray rx_clk {*u_wgray_sync.sync_reg[0]*/D} "fifo write pointer"
mto_gray clk {*u_rgray_sync.sync_reg[0]*/D} "fifo read pointer"
