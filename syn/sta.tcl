# Marettimo-PTP timing after synthesis

set synth_dir [expr {[info exists ::env(SYNTH_DIR)] ? $::env(SYNTH_DIR) : "build/synth"}]
set netlist   $synth_dir/results/asap7/mto/base/1_2_yosys.v
set stat_file $synth_dir/reports/asap7/mto/base/synth_stat.txt
set lib_dir   $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set summary   [open $synth_dir/sta_summary.txt w]
set sta_prefix sta
source syn/sta_procs.tcl

# Take a number from a report or stop
proc figure {text pattern what} {
  if {![regexp $pattern $text -> value] || ![string is double -strict $value]} {
    error "sta: no figure for $what"
  }
  return $value
}

suppress_msg 1111 1212

# Cell count and area from Yosys
set stat_channel [open $stat_file]
set stat [read $stat_channel]
close $stat_channel

# Take the totals of the kept unit hierarchy
set hierarchy_start [string first "=== design hierarchy ===" $stat]
if {$hierarchy_start < 0} {
  error "sta: no design hierarchy section in $stat_file"
}
set stat [string range $stat $hierarchy_start end]
say "cells [figure $stat {\n\s*(\d+)\s+\S+\s+cells\n} cells]"
say "area [figure $stat {Chip area for top module '\\mto_top': ([0-9.]+)} area] um2"
say "sequential area [figure $stat {used for sequential elements: ([0-9.]+)} {sequential area}] um2"

read_corners $lib_dir

puts "sta: read $netlist"
read_verilog $netlist
link_design mto_top
read_sdc syn/mto.sdc

# Keep the reset nets ideal
# The resets are synchronous and fan out to thousands of D-pin cones. They
# are buffered during placement, so here their nets are ideal and their
# paths form a group of their own, reported apart from the clocks.
set reset_ports {}
foreach port [all_inputs] {
  if {[regexp {^(rst|hrst|rx_rst(\[[0-9]+\])?)$} [get_full_name $port]]} {
    lappend reset_ports $port
  }
}
set_ideal_network $reset_ports
group_path -name reset -from $reset_ports

# Worst setup slack of every clock at the slow corner
set groups {}
foreach clock [all_clocks] {
  lappend groups [get_name $clock]
}
set groups [concat [lsort $groups] reset]
foreach group $groups {
  say [format "setup WC %-20s %8.1f ps" $group \
         [worst $group -path_delay max -corner WC -path_group $group]]
}
report_tns -max -digits 1 > $synth_dir/sta_tns.rpt
set channel [open $synth_dir/sta_tns.rpt]
set tns_text [read $channel]
close $channel
say "setup WC total negative slack [figure $tns_text {tns max (-?[0-9.]+)} tns] ps"

# Named bounds and the half-cycle path
set rise_sync [mto_unit_pins u_ddmtd "*.u_rise_sync.sync_reg\[0\]*/D"]
set fall_sync [mto_unit_pins u_ddmtd "*.u_fall_sync.sync_reg\[0\]*/D"]
set sampler   [mto_unit_pins u_ddmtd "u_sampler.*/D"]
set gray_fall [mto_unit_pins u_ddmtd "gray_fall*/D"]
foreach corner {WC BC} {
  foreach {name delay pins} [list \
      "gray_rise max" max $rise_sync "gray_rise min" min $rise_sync \
      "gray_fall max" max $fall_sync "gray_fall min" min $fall_sync \
      "sampler max" max $sampler "half-cycle gray_fall" max $gray_fall] {
    say [format "bound %s %-20s %8.1f ps" $corner $name \
           [worst $name -path_delay $delay -corner $corner -to $pins]]
  }
}

# Worst hold slack of every clock
foreach corner {WC BC} {
  foreach group $groups {
    say [format "hold %s %-21s %8.1f ps" $corner $group \
           [worst $group -path_delay min -corner $corner -path_group $group]]
  }
}

# Ten worst setup paths, over every group and within clk
proc worst_ten {title args} {
  say $title
  set ranked {}
  foreach path_end [find_timing_paths -path_delay max -corner WC {*}$args] {
    set start [[[$path_end path] start_path] pin]
    lappend ranked [list [expr {[$path_end slack] * 1e12}] \
                      [get_full_name $start] [get_full_name [$path_end pin]]]
  }
  if {[llength $ranked] == 0} {
    error "sta: no paths for $title"
  }
  foreach path [lrange [lsort -real -index 0 $ranked] 0 9] {
    say [format "  %8.1f ps  %s -> %s" {*}$path]
  }
}

worst_ten "ten worst setup paths at WC" -group_path_count 10 -endpoint_path_count 1
worst_ten "ten worst setup paths of clk at WC" -path_group clk -group_path_count 10 \
  -endpoint_path_count 1

# Detailed reports
puts "sta: write the reports"
check_setup -verbose > $synth_dir/sta_check.rpt
report_checks -path_delay max -corner WC -group_path_count 10 \
  -fields {slew cap fanout} -digits 1 > $synth_dir/sta_setup_wc.rpt
foreach corner {WC BC} {
  set suffix [string tolower $corner]
  report_checks -path_delay min -corner $corner -group_path_count 10 \
    -digits 1 > $synth_dir/sta_hold_$suffix.rpt
  report_checks -path_delay min_max -corner $corner -to [concat $rise_sync $fall_sync] \
    -digits 1 > $synth_dir/sta_gray_$suffix.rpt
}
report_checks -path_delay max -corner WC -to $sampler -group_path_count 9 \
  -digits 1 > $synth_dir/sta_sampler_wc.rpt
report_checks -path_delay max -corner WC -to $gray_fall -digits 1 \
  > $synth_dir/sta_half_cycle_wc.rpt
close $summary

# Check that every report has a path and the constraints are complete
foreach name {setup_wc hold_wc hold_bc gray_wc gray_bc sampler_wc half_cycle_wc} {
  set file $synth_dir/sta_$name.rpt
  if {![file exists $file] || [file size $file] == 0} {
    error "sta: $file is missing or empty"
  }
}
if {[file size $synth_dir/sta_check.rpt] != 0} {
  error "sta: unclocked or unconstrained points, see $synth_dir/sta_check.rpt"
}
puts "sta: done, summary in $synth_dir/sta_summary.txt"
