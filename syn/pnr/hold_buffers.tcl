# =============================================================================
# hold_buffers.tcl : wider hold-buffer allowance for the repair steps
# =============================================================================
# Sourced before clock tree synthesis and global routing. Every repair call
# of the flow goes through repair_timing_helper, so the allowance is added
# there.
if { [info commands dsk_repair_timing_base] eq "" } {
  rename repair_timing_helper dsk_repair_timing_base
  proc repair_timing_helper { args } {
    dsk_repair_timing_base {*}$args \
      -max_buffer_percent $::env(DSK_HOLD_BUFFER_PERCENT)
  }
}
