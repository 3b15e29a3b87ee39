# worst WC setup path through a port: from an input, to an output, or "" where none is timed
proc worst_port_path {port} {
  if {[get_property $port direction] eq "input"} {
    return [lindex [find_timing_paths -from $port -path_delay max -scenes WC \
      -group_path_count 1 -endpoint_path_count 1] 0]
  }
  return [lindex [find_timing_paths -to $port -path_delay max -scenes WC \
    -group_path_count 1 -endpoint_path_count 1] 0]
}
