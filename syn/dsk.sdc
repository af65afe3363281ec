# =============================================================================
# dsk.sdc : clock and port timing of every unit
# =============================================================================

# ASAP7 Liberty units are picoseconds.
set clock_period 3000.0

create_clock -name core_clock -period $clock_period [get_ports i_clk]

# -----------------------------------------------------------------------------
# Unit boundary budgets
# -----------------------------------------------------------------------------
# A signal between two units is timed in two runs, once at the output of
# the unit that drives it and once at the input of the unit that takes it.
# Each class below gives the latest arrival and the earliest change that
# the receiving unit assumes (input_max, input_min) and the output delays
# that hold the driving unit to them (output_max, output_min). The two
# halves of a path then add up to at most one period. A path from a unit
# input to a unit output has no time left, so every unit output comes from
# a register through a few gates. The ports of dsk_top take the same
# budgets (interface specification, section 2.3).
#
# Reset, stop and flush reach every unit and gate readies and valids on
# their way out, so that no port takes a transfer in a cycle of reset, stop
# or flush. They cross earlier: dsk_cmd drives o_stop and o_flush from
# flops of their own, and the gate behind them has 300 ps.
set budget(data,input_max)     [expr {0.30 * $clock_period}]
set budget(data,input_min)     [expr {0.05 * $clock_period}]
set budget(data,output_max)    [expr {0.70 * $clock_period}]
set budget(data,output_min)    [expr {-0.05 * $clock_period}]
set budget(control,input_max)  [expr {0.20 * $clock_period}]
set budget(control,input_min)  [expr {0.05 * $clock_period}]
set budget(control,output_max) [expr {0.80 * $clock_period}]
set budget(control,output_min) [expr {-0.05 * $clock_period}]

# The budgets must compose: the driver settles by period - output_max, no
# later than the receiver assumes, and changes no earlier than
# -output_min, no earlier than the receiver assumes.
foreach class {data control} {
  if {$clock_period - $budget($class,output_max) > $budget($class,input_max)} {
    error "dsk.sdc: $class outputs settle after the arrival that inputs assume"
  }
  if {-$budget($class,output_min) < $budget($class,input_min)} {
    error "dsk.sdc: $class outputs may change before the earliest arrival that inputs assume"
  }
}

set control_inputs  [get_ports -quiet {i_rst_n i_stop i_flush}]
set control_outputs [get_ports -quiet {o_stop o_flush}]
set data_inputs     [all_inputs -no_clocks]
set data_outputs    [all_outputs]

set_input_delay  -max $budget(data,input_max)  -clock core_clock $data_inputs
set_input_delay  -min $budget(data,input_min)  -clock core_clock $data_inputs
set_output_delay -max $budget(data,output_max) -clock core_clock $data_outputs
set_output_delay -min $budget(data,output_min) -clock core_clock $data_outputs
if {[llength $control_inputs] > 0} {
  set_input_delay -max $budget(control,input_max) -clock core_clock $control_inputs
  set_input_delay -min $budget(control,input_min) -clock core_clock $control_inputs
}
if {[llength $control_outputs] > 0} {
  set_output_delay -max $budget(control,output_max) -clock core_clock $control_outputs
  set_output_delay -min $budget(control,output_min) -clock core_clock $control_outputs
}

# -----------------------------------------------------------------------------
# Submodule runs
# -----------------------------------------------------------------------------
# A submodule laid out alone sits inside its unit, where its boundary
# signals are timed whole by the unit's synthesis run and by the assembled
# timing run of dsk_top. Its own run gives its outputs 30% of the period
# as its inputs have, an estimate that does not compose, so a submodule
# layout signs off its internal paths only.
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
  set_output_delay -max [expr {0.30 * $clock_period}] -clock core_clock $data_outputs
  set_output_delay -min 0.0 -clock core_clock $data_outputs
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
