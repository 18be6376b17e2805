# Marettimo-PTP constraints of mto_ddmtd

source $::env(MTO_ROOT)/syn/unit.sdc

# Clocks
create_clock -name clk    -period $clk_period  [get_ports clk]
create_clock -name hclk   -period $hclk_period [get_ports hclk]
create_clock -name rx_clk -period $clk_period  [mto_ports {rx_clk*}]
mto_async {clk hclk rx_clk}

# Ports
set rx_block_ports [mto_ports {rx_rst*}]
set rx_ports       [mto_ports {rx_gray_rise* rx_gray_fall*}]
set h_ports        [mto_ports hrst]
set block_ports    [mto_ports rst]
mto_block_budget rx_clk $rx_block_ports
mto_budget rx_clk $rx_ports
mto_block_budget hclk $h_ports
mto_block_budget clk $block_ports
mto_budget clk [mto_other_ports [concat $rx_block_ports $rx_ports $h_ports $block_ports]]

# RX cycle counter
mto_gray rx_clk {g_port[0].u_rxcnt.*.u_sync.sync_reg[0]*/D} "rx cycle counter"

# DDMTD samplers
# Each sampler flop takes a clock on its D pin. That path is not a timing
# path, so it has no hold check. Its delay from the clock port is bounded to
# keep the constant phase offset small, and the difference between the
# rx_clk and clk sampler paths is held to sampler_skew_max (see unit.sdc) by
# placing both sampler flops side by side next to the grouped clock pins.
set sampler_max [expr {$clk_period / 32.0}]
foreach {bit source} [list 0 [mto_ports {rx_clk*}] 1 [get_ports clk]] {
  set name "ddmtd sampler [get_full_name $source]"
  set sampler [mto_pins "u_sampler.*\[$bit\]*/D"]
  set_max_delay $sampler_max -from $source -to $sampler -comment $name
  set_false_path -hold -to $sampler -comment $name
}

# Gray core-cycle counter copies
# gray_rise and gray_fall must reach the first RX synchronizer flops after
# the samplers can see the clk edge and within T/8 of it, so an RX edge is
# attributed with the phase the samplers measured and the merge windows keep
# their margin. The half-cycle path from cnt_reg into gray_fall is timed by
# the normal falling-edge check.
set gray_window [expr {$clk_period / 8.0}]
foreach copy {rise fall} {
  set to [mto_pins "*u_${copy}_sync.sync_reg\[0\]*/D"]
  set_max_delay $gray_window -from [get_clocks clk] -to $to -comment "gray_$copy copy"
  set_min_delay $sampler_max -from [get_clocks clk] -to $to -comment "gray_$copy copy"
}
