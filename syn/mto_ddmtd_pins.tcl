# DDMTD clock pins

# Group the sampled clock pins
# clk and every rx_clk sit side by side on one edge, so that the wires from
# them to the sampler flops are alike.
set pin_names {}
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[regexp {^(clk|rx_clk.*)$} [$bterm getName]]} {
    lappend pin_names [$bterm getName]
  }
}
if {[llength $pin_names] < 2} {
  error "no clk and rx_clk pins to group"
}
set_io_pin_constraint -group -order -pin_names [lsort $pin_names]
