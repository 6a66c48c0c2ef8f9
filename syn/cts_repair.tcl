# Timing repair after the clock tree, with the unit's own hold buffer limit

repair_timing_helper -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)

# Legalize the new buffers
set result [catch { detailed_placement } message]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after hold repair: $message"
}
check_placement -verbose
