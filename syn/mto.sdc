# Marettimo-PTP timing constraints

# Times are in ps. ORFS takes the first clk_period as the ABC target.
set clk_period  2560
set ddmtd_log2n 14

# Find bit p of a per-port signal
# With NUM_PORTS = 1 the netlist has scalar ports, which a bit select would
# not match.
proc mto_port_bit {name p} {
  foreach port [concat [all_inputs] [all_outputs]] {
    set port_name [get_full_name $port]
    if {$port_name eq "$name\[$p\]" || ($port_name eq $name && $p == 0)} {
      return $port
    }
  }
  error "no port for bit $p of $name"
}

# Find pins inside a unit instance
# Synthesis keeps the units as hierarchy, so the unit instance and the flat
# path inside it are joined by the hierarchy divider. A flat netlist joins
# them with a dot.
proc mto_unit_pins {unit path} {
  set pins [get_pins -quiet "$unit/$path"]
  if {[llength $pins] == 0} {
    set pins [get_pins -quiet "$unit.$path"]
  }
  if {[llength $pins] == 0} {
    error "no pins match $path in $unit"
  }
  return $pins
}

# Clocks
set hclk_period [expr {$clk_period / (1.0 - pow(2.0, -$ddmtd_log2n))}]
set num_ports 0
foreach port [all_inputs] {
  if {[regexp {^rx_clk(\[[0-9]+\])?$} [get_full_name $port]]} {
    incr num_ports
  }
}

create_clock -name clk  -period $clk_period  [get_ports clk]
create_clock -name hclk -period $hclk_period [get_ports hclk]

set rx_clocks {}
for {set p 0} {$p < $num_ports} {incr p} {
  create_clock -name rx_clk$p -period $clk_period [mto_port_bit rx_clk $p]
  lappend rx_clocks rx_clk$p
}
set all_clocks [concat clk hclk $rx_clocks]

# Port budget
# The logic outside the block is assumed to use a quarter period on each side
# of every port. The minimum input delay is an external clock-to-Q.
set io_max [expr {$clk_period / 4.0}]
set in_min 50
set out_min 0

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]

proc mto_port_delays {clock inputs outputs} {
  global io_max in_min out_min
  if {[llength $inputs] > 0} {
    set_input_delay -max $io_max -clock $clock $inputs
    set_input_delay -min $in_min -clock $clock $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $io_max -clock $clock $outputs
    set_output_delay -min $out_min -clock $clock $outputs
  }
}

# Core clock ports
mto_port_delays clk \
  [get_ports {rst s_tx_data[*] s_tx_ctrl[*] s_apb_psel s_apb_penable s_apb_pwrite
              s_apb_paddr[*] s_apb_pwdata[*] s_apb_pstrb[*] s_apb_pprot[*]
              m_ffw_ready}] \
  [get_ports {m_tx_data[*] m_tx_ctrl[*] s_apb_prdata[*] s_apb_pready
              s_apb_pslverr m_ffw_valid m_ffw_data[*] pps per_out irq
              m_tod_sec[*] m_tod_ns[*] m_tod_frac[*]}]

# Link status
# link_up is asynchronous and enters a two-flop synchronizer. It is given
# the core budget so that the wire to the first flop stays bounded.
for {set p 0} {$p < $num_ports} {incr p} {
  mto_port_delays clk [mto_port_bit link_up $p] {}
}

# Helper reset
mto_port_delays hclk [get_ports hrst] {}

# RX ports, each on its own recovered clock
proc mto_bits {name lsb width} {
  set ports {}
  for {set b $lsb} {$b < $lsb + $width} {incr b} {
    lappend ports [get_ports "$name\[$b\]"]
  }
  return $ports
}

for {set p 0} {$p < $num_ports} {incr p} {
  mto_port_delays rx_clk$p \
    [concat [mto_port_bit rx_rst $p] [mto_bits s_rx_data [expr {64 * $p}] 64] \
       [mto_bits s_rx_ctrl [expr {8 * $p}] 8]] \
    [concat [mto_bits m_rx_data [expr {64 * $p}] 64] \
       [mto_bits m_rx_ctrl [expr {8 * $p}] 8]]
}

# Asynchronous crossings
# clk, hclk and every rx_clk are mutually asynchronous. Every crossing goes
# through mto_sync_bit, mto_sync_word, mto_async_fifo or a Gray counter, so
# only the data path is timed. It is bounded by one destination period, and
# a floor of zero replaces the hold check. set_clock_groups is not used
# because it would also remove the bounds below.
foreach from $all_clocks {
  foreach to $all_clocks {
    if {$from ne $to} {
      set_max_delay $clk_period -ignore_clock_latency \
        -from [get_clocks $from] -to [get_clocks $to] -comment "async $from to $to"
      set_min_delay 0 -ignore_clock_latency \
        -from [get_clocks $from] -to [get_clocks $to] -comment "async $from to $to"
    }
  }
}

# Gray pointers and counters
# Every mto_async_fifo writes in rx_clk and reads in clk, and the RX cycle
# counter is sampled into clk. Bound the skew between Gray bits to one
# destination period, so a sampled value is off by at most one step.
for {set p 0} {$p < $num_ports} {incr p} {
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks rx_clk$p] \
    -to [mto_unit_pins "g_port\[$p\].u_rxts" "*.u_wgray_sync.sync_reg\[0\]*/D"] \
    -comment "fifo write pointer $p"
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks clk] \
    -to [mto_unit_pins "g_port\[$p\].u_rxts" "*.u_rgray_sync.sync_reg\[0\]*/D"] \
    -comment "fifo read pointer $p"
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks rx_clk$p] \
    -to [mto_unit_pins u_ddmtd "g_port\[$p\].u_rxcnt.*.u_sync.sync_reg\[0\]*/D"] \
    -comment "rx cycle counter $p"
}

# DDMTD samplers
# Each sampler flop takes a clock on its D pin. That path is not a timing
# path, so it has no hold check, but its delay from the clock pin is bounded
# so that the constant phase offset it adds stays small.
set sampler_max [expr {$clk_period / 32.0}]
for {set b 0} {$b <= $num_ports} {incr b} {
  if {$b < $num_ports} {
    set source [mto_port_bit rx_clk $b]
  } else {
    set source [get_ports clk]
  }
  set name "ddmtd sampler [get_full_name $source]"
  set sampler [mto_unit_pins u_ddmtd "u_sampler.*\[$b\]*/D"]
  set_max_delay $sampler_max -from $source -to $sampler -comment $name
  set_false_path -hold -to $sampler -comment $name
}

# DDMTD sampler skew
# A port's phase is its sampler's view of rx_clk less the sampler's view of
# clk, so any difference between the two sampler paths, hclk skew included,
# is a constant error in every timestamp of the port. It changes with the
# corner, so RX_LAT cannot trim it. It is kept to T/512 (5 ps), a tenth of
# the 50 ps timestamp budget. OpenSTA cannot bound the difference of two
# paths, so the unit sign-off of mto_ddmtd measures it at both corners, with
# the sampled clock pins grouped and the sampler flops placed side by side.
set sampler_skew_max [expr {$clk_period / 512.0}]

# Gray core-cycle counter copies
# gray_rise and gray_fall must reach the first RX synchronizer flops after
# the samplers can see the clk edge and within T/8 of it, so an RX edge is
# attributed with the phase the samplers measured and the merge windows keep
# their margin. The half-cycle path from cnt_reg into gray_fall is timed by
# the normal falling-edge check.
set gray_window [expr {$clk_period / 8.0}]
foreach copy {rise fall} {
  set to [mto_unit_pins u_ddmtd "*.u_${copy}_sync.sync_reg\[0\]*/D"]
  set_max_delay $gray_window -from [get_clocks clk] -to $to -comment "gray_$copy copy"
  set_min_delay $sampler_max -from [get_clocks clk] -to $to -comment "gray_$copy copy"
}
