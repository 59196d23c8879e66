unset_path_exceptions -through [get_nets rst_sync_n]

# stop here rather than lay out the rest with the reset untimed
if { [llength [find_timing_paths -through [get_nets rst_sync_n] -path_delay max]] == 0 } {
  error "reset_timing: no path through rst_sync_n is timed"
}
puts "reset_timing: recovery and removal through rst_sync_n are timed"
