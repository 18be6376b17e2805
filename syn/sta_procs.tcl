# Marettimo-PTP timing procs

# Print a summary line and add it to the summary file
proc say {line} {
  global summary sta_prefix
  puts "$sta_prefix: $line"
  puts $summary $line
}

# Read the slow and fast corner libraries
proc read_corners {lib_dir} {
  global sta_prefix
  define_corners WC BC
  foreach {corner process} {WC SS BC FF} {
    puts "$sta_prefix: read the $corner libraries"
    foreach name [list AO_RVT_${process}_nldm_211120.lib.gz \
                       INVBUF_RVT_${process}_nldm_220122.lib.gz \
                       OA_RVT_${process}_nldm_211120.lib.gz \
                       SEQ_RVT_${process}_nldm_220123.lib \
                       SIMPLE_RVT_${process}_nldm_211120.lib.gz] {
      read_liberty -corner $corner $lib_dir/asap7sc7p5t_$name
    }
    read_liberty -corner $corner $lib_dir/fakeregfile_64x64.lib
  }
}

# Worst slack of the paths selected by the arguments, in ps
proc worst {what args} {
  global sta_prefix
  set path_ends [find_timing_paths {*}$args -group_path_count 1 -endpoint_path_count 1]
  if {[llength $path_ends] == 0} {
    error "$sta_prefix: no timed path for $what"
  }
  set slack [expr {1e30}]
  foreach path_end $path_ends {
    set slack [expr {min($slack, [$path_end slack] * 1e12)}]
  }
  return $slack
}

# Late arrival at a pin of one edge of a clock used as data, in ps
# The edge is counted from the time it leaves the clock port.
proc edge_arrival {port edge pin corner} {
  global sta_prefix
  set path_ends [find_timing_paths -unconstrained -corner $corner -path_delay max \
                   -${edge}_from $port -to $pin]
  if {[llength $path_ends] != 1} {
    error "$sta_prefix: no $edge path from [get_full_name $port] to [get_full_name $pin] at $corner"
  }
  set path [[lindex $path_ends 0] path]
  return [expr {([$path arrival] - [[$path start_path] arrival]) * 1e12}]
}

# Late arrival of a clock at the rising clock pin of a flop, in ps
# OpenSTA gives no arrival of one corner at a pin, so the path tags at the
# pin are read instead. A tag begins with its index, corner, transition and
# clock.
proc clock_pin_arrival {clock pin corner} {
  global sta_prefix
  set arrivals {}
  foreach vertex [sta::Pin_vertices $pin] {
    if {$vertex eq "NULL"} {
      continue
    }
    set iterator [$vertex path_iterator rise max]
    while {[$iterator has_next]} {
      set path [$iterator next]
      if {[regexp {^\S+ (\S+) \S+ (\S+) } [$path tag] -> tag_corner tag_clock] &&
          $tag_corner eq $corner && $tag_clock eq $clock} {
        lappend arrivals [expr {([$path arrival] - [[$path start_path] arrival]) * 1e12}]
      }
    }
    $iterator finish
  }
  if {[llength $arrivals] != 1} {
    error "$sta_prefix: no single $clock arrival at [get_full_name $pin] at $corner"
  }
  return [lindex $arrivals 0]
}
