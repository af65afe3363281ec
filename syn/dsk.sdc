# =============================================================================
# dsk.sdc : clock and port timing of every unit
# =============================================================================

# ASAP7 Liberty units are picoseconds.
set clock_period 3000.0

# Port budgets as fractions of the period
set input_max  [expr {0.30 * $clock_period}]
set input_min  [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.00 * $clock_period}]

create_clock -name core_clock -period $clock_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock core_clock $data_inputs
set_input_delay  -min $input_min  -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# Reset before placement
#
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
