# Marettimo-PTP sign-off of one unit layout

set unit       $::env(UNIT)
set layout_dir $::env(LAYOUT_DIR)
set results    $layout_dir/results/asap7/$unit/base
set reports    $layout_dir/reports/asap7/$unit/base
set lib_dir    $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set summary    [open $layout_dir/signoff.txt w]
set sta_prefix layout-sta
source $::env(MTO_ROOT)/syn/sta_procs.tcl

# Check that a flow output exists
proc need {file} {
  if {![file exists $file] || [file size $file] == 0} {
    error "layout-sta: $file is missing or empty"
  }
  return $file
}

# Print a figure and keep it as a miss when it fails its limit
# A slack printed as -0.0 is negative, so the text is judged and not the
# number.
set misses {}
proc judge {line} {
  global misses
  say $line
  set value [lindex $line end]
  if {([lindex $line 0] in {setup hold bound} && [string match -* $value]) ||
      ([lindex $line 0] in {drc antenna unrouted max_slew max_capacitance max_fanout} &&
       $value > 0)} {
    lappend misses $line
  }
}

read_corners $lib_dir

# Read the routed design and its extracted parasitics
puts "layout-sta: read $results/6_final.odb"
read_db [need $results/6_final.odb]
# Retime under the unit's constraints of this commit when asked, else take
# the constraints the flow ran with
if {[info exists ::env(LAYOUT_RETIME)] && $::env(LAYOUT_RETIME) ne ""} {
  puts "layout-sta: retime with syn/$unit.sdc of $::env(LAYOUT_RETIME)"
  read_sdc [need $::env(MTO_ROOT)/syn/$unit.sdc]
  set channel [open $layout_dir/retime.txt w]
  puts $channel $::env(LAYOUT_RETIME)
  close $channel
} else {
  read_sdc [need $results/6_final.sdc]
  file delete $layout_dir/retime.txt
}

# Apply the unit fanout limit, also to runs whose constraints lacked it
source $::env(MTO_ROOT)/syn/unit.sdc
if {$unit eq "mto_ddmtd" &&
    (![info exists sampler_skew_max] || ![string is double -strict $sampler_skew_max])} {
  error "layout-sta: sampler_skew_max is not set in syn/unit.sdc"
}
set_propagated_clock [all_clocks]
foreach corner {WC BC} {
  read_spef -corner $corner [need $results/6_final.spef]
}

# Count cells, flops and area without fill, tap and antenna cells
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set cells 0
set area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  if {[string match ENDCAP* $type] || $type in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
say "cells $cells"
say "flops [llength [all_registers -edge_triggered -cells]]"
say [format "area %.1f" $area]
say [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# Worst setup and hold slack of every clock at both corners
set clocks {}
foreach clock [all_clocks] {
  lappend clocks [get_name $clock]
}
foreach corner {WC BC} {
  foreach clock [lsort $clocks] {
    judge [format "setup %s %s %.1f" $corner $clock \
             [worst "setup $clock" -path_delay max -corner $corner -path_group $clock]]
    judge [format "hold %s %s %.1f" $corner $clock \
             [worst "hold $clock" -path_delay min -corner $corner -path_group $clock]]
  }
}

# Clock insertion delay over the flops of each clock and both corners
# The earlier edge at a clock pin is the one that left the clock port at
# time zero, whether or not the tree inverts it.
foreach clock [lsort $clocks] {
  set pins [all_registers -clock $clock -clock_pins]
  if {[llength $pins] == 0} {
    error "layout-sta: no flop of $clock"
  }
  set early 1e30
  set late -1e30
  foreach pin $pins {
    set early [expr {min($early, [get_property $pin arrival_min_rise],
                                 [get_property $pin arrival_min_fall])}]
    set late [expr {max($late, min([get_property $pin arrival_max_rise],
                                   [get_property $pin arrival_max_fall]))}]
  }
  say [format "insertion min %s %.1f" $clock $early]
  say [format "insertion max %s %.1f" $clock $late]
}

# Named bounds
# The Gray copies and the samplers are in the DDMTD unit only.
set bounds {}
if {$unit eq "mto_ddmtd"} {
  set gray [concat [get_pins {*u_rise_sync.sync_reg[0]*/D}] \
              [get_pins {*u_fall_sync.sync_reg[0]*/D}]]
  set sampler [get_pins {u_sampler.*/D}]
  if {[llength $gray] == 0 || [llength $sampler] == 0} {
    error "layout-sta: no Gray copy or sampler pins"
  }
  lappend bounds gray_max max $gray gray_min min $gray sampler_max max $sampler
}
foreach {name delay pins} $bounds {
  set slack 1e30
  foreach corner {WC BC} {
    set slack [expr {min($slack, [worst $name -path_delay $delay -corner $corner -to $pins])}]
  }
  judge [format "bound %s %.1f" $name $slack]
}

# DDMTD sampler skew
# Sampler bit p takes rx_clk[p] and the bit above the ports takes clk. The
# offset of a sampler is the delay of a clock edge from its port to D less
# the hclk arrival at the flop. A port's skew is its offset less that of
# clk, at the edge of larger magnitude.
if {$unit eq "mto_ddmtd"} {
  set sampled {}
  foreach port [get_ports rx_clk*] {
    if {[regexp {^rx_clk(?:\[(\d+)\])?$} [get_full_name $port] -> index]} {
      dict set sampled [expr {$index eq "" ? 0 : $index}] $port
    }
  }
  if {[dict size $sampled] == 0} {
    error "layout-sta: no rx_clk port"
  }
  set rx_names [lsort -integer [dict keys $sampled]]
  set bits [concat $rx_names [llength $rx_names]]
  dict set sampled clk [get_ports clk]
  set skew_worst 0.0
  foreach corner {WC BC} {
    set offsets {}
    foreach name [concat $rx_names clk] bit $bits {
      set data [get_pins "u_sampler.*\[$bit\]*/D"]
      set clock_pin [get_pins -quiet -of_objects [get_cells -quiet -of_objects $data] \
                       -filter "is_register_clock"]
      if {[llength $data] != 1 || [llength $clock_pin] != 1} {
        error "layout-sta: no single sampler flop for bit $bit"
      }
      set clock_arrival [clock_pin_arrival hclk $clock_pin $corner]
      foreach edge {rise fall} {
        set arrival [edge_arrival [dict get $sampled $name] $edge $data $corner]
        dict set offsets $name $edge [expr {$arrival - $clock_arrival}]
      }
    }
    foreach name $rx_names {
      set skew 0.0
      foreach edge {rise fall} {
        set value [expr {[dict get $offsets $name $edge] - [dict get $offsets clk $edge]}]
        if {abs($value) > abs($skew)} {
          set skew $value
        }
      }
      set skew_worst [expr {max($skew_worst, abs($skew))}]
      say [format "sampler_skew %s %s %.1f" $corner $name $skew]
    }
  }
  judge [format "bound sampler_skew %.1f" [expr {$sampler_skew_max - $skew_worst}]]
}

# Electrical checks over both corners
if {![::tcl::mathfunc::finite [sta::max_fanout_check_limit]] ||
    [sta::max_fanout_check_limit] > $max_fanout} {
  error "layout-sta: no fanout limit"
}
judge "max_slew [sta::max_slew_violation_count]"
judge "max_capacitance [sta::max_capacitance_violation_count]"
judge "max_fanout [sta::max_fanout_violation_count]"

# Antenna check of the routed wires
set antenna_nets [check_antennas -report_file $layout_dir/antenna.rpt]
judge "antenna $antenna_nets"

# Signal nets without routed wire
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} ||
      [$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  set wire [$net getWire]
  if {$wire eq "NULL" || [$wire count] == 0} {
    lappend unrouted [$net getName]
  }
}
set channel [open $layout_dir/unrouted.rpt w]
puts -nonewline $channel [join [lsort $unrouted] \n]
close $channel
judge "unrouted [llength $unrouted]"

# Routing violations left by the detailed router
# The report lists every violation and is empty when there is none. The
# router's last count in its log must agree with it.
set drc_file $reports/5_route_drc.rpt
if {![file exists $drc_file]} {
  error "layout-sta: $drc_file is missing"
}
set channel [open $drc_file]
set drc [regexp -all -line {^\s*violation type:} [read $channel]]
close $channel
set channel [open [need $layout_dir/logs/asap7/$unit/base/5_2_route.log]]
set counts [regexp -all -inline {Number of violations = (\d+)} [read $channel]]
close $channel
if {[llength $counts] == 0 || [lindex $counts end] != $drc} {
  error "layout-sta: the router's last count does not match $drc_file"
}
judge "drc $drc"

# Hold buffers inserted by every repair step of the flow
# A repair step either reports the buffers it inserted or that it found no
# violation, so the clock tree step must say one of the two.
set hold_buffers 0
set cts_said 0
foreach log [glob -nocomplain $layout_dir/logs/asap7/$unit/base/*.log] {
  set channel [open $log]
  set text [read $channel]
  close $channel
  foreach {line count} [regexp -all -inline {Inserted (\d+) hold buffers} $text] {
    incr hold_buffers $count
  }
  if {[string match *4_1_cts.log $log] &&
      [regexp {Inserted \d+ hold buffers|No hold violations found} $text]} {
    set cts_said 1
  }
}
if {!$cts_said} {
  error "layout-sta: the clock tree log reports no hold repair"
}
say "hold_buffers $hold_buffers"

# Detailed reports
puts "layout-sta: write the reports"
check_setup -verbose > $layout_dir/check.rpt
foreach corner {WC BC} {
  set suffix [string tolower $corner]
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    -fields {slew cap fanout} -digits 1 > $layout_dir/setup_$suffix.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    -digits 1 > $layout_dir/hold_$suffix.rpt
}
report_check_types -max_slew -max_capacitance -max_fanout -violators > $layout_dir/electrical.rpt

# Stop on any miss once every report is written
# The count closes the summary, so a run that stopped early has none.
if {[file size $layout_dir/check.rpt] != 0} {
  lappend misses "unclocked or unconstrained points, see $layout_dir/check.rpt"
}
say "misses [llength $misses]"
close $summary
if {[llength $misses] > 0} {
  foreach line $misses {
    puts "layout-sta: miss $line"
  }
  puts "layout-sta: $unit is not signed off, summary in $layout_dir/signoff.txt"
  exit 1
}
puts "layout-sta: $unit signed off, summary in $layout_dir/signoff.txt"
