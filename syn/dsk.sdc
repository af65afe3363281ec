# =============================================================================
# dsk.sdc : clock and port timing of every unit
# =============================================================================

# ASAP7 Liberty units are picoseconds.
set clock_period 3000.0

create_clock -name core_clock -period $clock_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]

# -----------------------------------------------------------------------------
# Unit boundary
# -----------------------------------------------------------------------------
# A signal between two units is timed in two runs, so both runs take the
# same boundary time. The driving unit must settle its output by
# boundary_max and may not change it before boundary_min. The receiving unit
# takes its input to arrive at those times. The two halves of a path then
# add up to one period, which leaves an input-to-output path through a unit
# no time at all, so every unit output comes from a register through at
# most a few gates. The ports of dsk_top take the same budget.
set boundary_max [expr {0.30 * $clock_period}]
set boundary_min [expr {0.05 * $clock_period}]

set_input_delay  -max $boundary_max -clock core_clock $data_inputs
set_input_delay  -min $boundary_min -clock core_clock $data_inputs
set_output_delay -max [expr {$clock_period - $boundary_max}] -clock core_clock [all_outputs]
set_output_delay -min [expr {-$boundary_min}] -clock core_clock [all_outputs]

# Reset, stop and flush reach every unit and gate valids and readies on
# their way out, so that no port takes a transfer in a cycle of reset, stop
# or flush. They cross the boundary earlier: dsk_cmd drives o_stop and
# o_flush from flops by control_max, and i_rst_n must arrive at dsk_top by
# control_max (interface specification, section 2.3), which leaves the gate
# behind them 300 ps of the output budget.
set control_max [expr {0.20 * $clock_period}]
set control_inputs  [get_ports -quiet {i_rst_n i_stop i_flush}]
set control_outputs [get_ports -quiet {o_stop o_flush}]
if {[llength $control_inputs] > 0} {
  set_input_delay -max $control_max -clock core_clock $control_inputs
}
if {[llength $control_outputs] > 0} {
  set_output_delay -max [expr {$clock_period - $control_max}] -clock core_clock $control_outputs
}

# -----------------------------------------------------------------------------
# Submodule runs
# -----------------------------------------------------------------------------
# A submodule laid out alone sits inside its unit, where its boundary
# signals are timed whole by the unit's synthesis run and by the assembled
# timing run of dsk_top. Its own run gives its outputs the same 30% as its
# inputs, an estimate that does not compose, so a submodule layout signs off
# its internal paths only.
set dsk_units {dsk_top dsk_cmd dsk_axi dsk_coord dsk_window dsk_part dsk_sched
               dsk_rowcache dsk_pe dsk_pe_cluster dsk_acc dsk_wb}
if {[info exists ::env(DESIGN_NAME)]} {
  set dsk_design $::env(DESIGN_NAME)
} elseif {[info exists ::env(DSK_TOP)]} {
  set dsk_design $::env(DSK_TOP)
} else {
  error "dsk.sdc: neither DESIGN_NAME nor DSK_TOP names the design"
}
if {[lsearch -exact $dsk_units $dsk_design] < 0} {
  set_output_delay -max $boundary_max -clock core_clock [all_outputs]
  set_output_delay -min 0.0 -clock core_clock [all_outputs]
}

# -----------------------------------------------------------------------------
# Reset before placement
# -----------------------------------------------------------------------------
# The reset net reaches every control flop and is buffered only once cells
# are placed, so the timing run on the unplaced netlist sets dsk_time_reset
# to 0 and its reset paths are false. The layout flow times them.
if {![info exists dsk_time_reset]} {
  set dsk_time_reset 1
}
set reset_ports [get_ports -quiet i_rst_n]
if {!$dsk_time_reset && [llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
