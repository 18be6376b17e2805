# DDMTD sampler placement

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

# Find the sampler flops
set samplers {}
foreach inst [$block getInsts] {
  if {[string match {u_sampler.*} [$inst getName]]} {
    lappend samplers $inst
  }
}
if {[llength $samplers] < 2} {
  error "no DDMTD sampler flops"
}

# Take the middle of the sampled clock pins
set x_sum 0
set y_sum 0
set pins 0
foreach bterm [$block getBTerms] {
  if {[regexp {^(clk|rx_clk.*)$} [$bterm getName]]} {
    set box [$bterm getBBox]
    incr x_sum [expr {([$box xMin] + [$box xMax]) / 2}]
    incr y_sum [expr {([$box yMin] + [$box yMax]) / 2}]
    incr pins
  }
}
if {$pins < 2} {
  error "no clk and rx_clk pins"
}

# Pull the point into the core
set core   [$block getCoreArea]
set margin [expr {2 * $dbu}]
set x [expr {min(max($x_sum / $pins, [$core xMin] + $margin), [$core xMax] - $margin)}]
set y [expr {min(max($y_sum / $pins, [$core yMin] + $margin), [$core yMax] - $margin)}]

# Put every sampler there
# Detailed placement spreads them into neighbouring sites. Side by side they
# share an hclk leaf and see alike wires from the clock pins, which keeps
# the sampler skew within sampler_skew_max. They are not marked dont_touch,
# because clock tree synthesis moves their D pins onto the tree.
foreach inst $samplers {
  $inst setLocation $x $y
  $inst setPlacementStatus PLACED
  puts "ddmtd sampler [$inst getName] at [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]"
}
