# Flow hook before clock tree synthesis and global routing: hold repair may add buffers up to
# half the unit's cells, where the resizer stops at a fifth; a small unit whose ports drive RAM
# write pins (50 ps hold) needs more than a fifth.
rename repair_timing_helper km_flow_repair_timing_helper
proc repair_timing_helper {args} { km_flow_repair_timing_helper -max_buffer_percent 50 {*}$args }
