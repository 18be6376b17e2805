# Marettimo-PTP unit constraints

# Times are in ps
set clk_period  2560
set ddmtd_log2n 14
set hclk_period [expr {$clk_period / (1.0 - pow(2.0, -$ddmtd_log2n))}]

# DDMTD sampler skew
# A port's phase is its sampler's view of rx_clk less the sampler's view of
# clk, so any difference between the two sampler paths, hclk skew included,
# is a constant error in every timestamp of the port. It changes with the
# corner, so RX_LAT cannot trim it. It is kept to T/512 (5 ps), a tenth of
# the 50 ps timestamp budget. OpenSTA cannot bound the difference of two
# paths, so the sign-off measures it at both corners.
set sampler_skew_max [expr {$clk_period / 512.0}]

# Port budget between units
# The two sides of a port between units share the period after the wire
# allowance, which also covers the clock skew between the units. Each side
# constrains a port with the other side's share as its external delay.
# A cfg_ port comes straight from a configuration flop of mto_regs, and
# so do the record FIFO pops of mto_regs and the TOD commands from mto_servo
# and mto_regs, so their sender keeps a short share and the receiver gets
# the rest. Every other port is split evenly. The minimum delays promise and
# assume one external clock-to-Q.
set wire_allowance [expr {$clk_period / 10.0}]
set flop_share     [expr {$clk_period / 5.0}]
set even_share     [expr {($clk_period - $wire_allowance) / 2.0}]
set in_min         50
set out_min        [expr {-$in_min}]

# A unit port wired straight to a block port keeps the block's own budget
# of a quarter period outside the block
set block_max     [expr {$clk_period / 4.0}]
set block_out_min 0

# External delays of the two port classes between units
set flop_in_max  [expr {$wire_allowance + $flop_share}]
set flop_out_max [expr {$clk_period - $flop_share}]
set even_max     [expr {$clk_period - $even_share}]
set flop_ports   {cfg_* *fifo_pop* *slew_valid *slew_add* *align_valid *align_move* *trim_valid
                  *trim *trim\[*\] *step_valid *step_sec* *step_ns* *step_frac* *pstep_add*}

# Sender's clock tree
# Every port is timed from or to the clock arrival at one flop of the unit
# in the port's domain (the reference pin), not from the ideal edge at the
# clock port. In the assembled block the sender's flops sit behind a clock
# tree that is balanced with the receiver's, so the unit's own insertion
# delay at each corner stands for the sender's. Without it hold repair pads
# every input path by the whole insertion delay, and the maximum budgets of
# the outputs grow by the same amount. Before clock tree synthesis both
# arrivals are ideal and the budgets are unchanged.
proc mto_reference_pin {clock} {
  set names {}
  foreach pin [all_registers -clock $clock -clock_pins] {
    lappend names [get_full_name $pin]
  }
  if {[llength $names] == 0} {
    error "no flop of $clock for the reference pin"
  }
  return [get_pins [lindex [lsort $names] 0]]
}

# Fanout limit
# The ASAP7 libraries give none, so every unit sets its own.
set max_fanout 32
set_max_fanout $max_fanout [current_design]

# Look up pins and stop when a pattern matches nothing
proc mto_pins {pattern} {
  set pins [get_pins -quiet $pattern]
  if {[llength $pins] == 0} {
    error "no pins match $pattern"
  }
  return $pins
}

# Look up ports and stop when a pattern matches nothing
proc mto_ports {patterns} {
  set ports {}
  foreach pattern $patterns {
    set matched [get_ports -quiet $pattern]
    if {[llength $matched] == 0} {
      error "no ports match $pattern"
    }
    set ports [concat $ports $matched]
  }
  return $ports
}

# Apply the port budget of one clock
proc mto_budget {clock ports} {
  global flop_in_max flop_out_max even_max in_min out_min flop_ports
  set reference [mto_reference_pin $clock]
  set groups [dict create]
  foreach port $ports {
    set class even
    foreach pattern $flop_ports {
      if {[string match $pattern [get_full_name $port]]} {
        set class flop
      }
    }
    dict lappend groups "$class [get_property $port direction]" $port
  }
  dict for {key group} $groups {
    lassign $key class direction
    if {$direction eq "input"} {
      set max [expr {$class eq "flop" ? $flop_in_max : $even_max}]
      set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $group
      set_input_delay -max $max -clock $clock -reference_pin $reference $group
      set_input_delay -min $in_min -clock $clock -reference_pin $reference $group
    } else {
      set max [expr {$class eq "flop" ? $flop_out_max : $even_max}]
      set_load 3.9 $group
      set_output_delay -max $max -clock $clock -reference_pin $reference $group
      set_output_delay -min $out_min -clock $clock -reference_pin $reference $group
    }
  }
}

# Apply the block budget to ports wired straight to block ports
proc mto_block_budget {clock ports} {
  global block_max in_min block_out_min
  set reference [mto_reference_pin $clock]
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $port
      set_input_delay -max $block_max -clock $clock -reference_pin $reference $port
      set_input_delay -min $in_min -clock $clock -reference_pin $reference $port
    } else {
      set_load 3.9 $port
      set_output_delay -max $block_max -clock $clock -reference_pin $reference $port
      set_output_delay -min $block_out_min -clock $clock -reference_pin $reference $port
    }
  }
}

# Every data port that no other clock claims
proc mto_other_ports {claimed} {
  set names {}
  foreach port $claimed {
    lappend names [get_full_name $port]
  }
  set ports {}
  foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
    if {[lsearch -exact $names [get_full_name $port]] < 0} {
      lappend ports $port
    }
  }
  return $ports
}

# Bound every crossing between two clocks
# Every crossing goes through a wrapper of rtl/common or a Gray counter, so
# only the data path is timed, within one destination period. A floor of
# zero replaces the hold check. set_clock_groups is not used because it
# would also remove the named bounds.
proc mto_async {clocks} {
  global clk_period
  foreach from $clocks {
    foreach to $clocks {
      if {$from ne $to} {
        set_max_delay $clk_period -ignore_clock_latency \
          -from [get_clocks $from] -to [get_clocks $to] -comment "async $from to $to"
        set_min_delay 0 -ignore_clock_latency \
          -from [get_clocks $from] -to [get_clocks $to] -comment "async $from to $to"
      }
    }
  }
}

# Bound the skew between the bits of a Gray pointer or counter
proc mto_gray {from pattern name} {
  global clk_period
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks $from] \
    -to [mto_pins $pattern] -comment $name
}
