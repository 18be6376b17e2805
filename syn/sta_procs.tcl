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
