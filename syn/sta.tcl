# =============================================================================
# sta.tcl : slow-corner timing of one synthesized unit
# =============================================================================

# Inputs come from the environment: DSK_TOP, DSK_NETLIST, DSK_LIBS, DSK_SDC
# and DSK_REPORT_DIR. The standard cells are read first, because their
# picosecond units then apply to the SDC.
foreach lib $::env(DSK_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DSK_NETLIST)
link_design $::env(DSK_TOP)

set dsk_time_reset 0
source $::env(DSK_SDC)

set report_dir $::env(DSK_REPORT_DIR)
set path_count 40

# -----------------------------------------------------------------------------
# Summary (worst_slack answers in ps, a path slack in seconds)
# -----------------------------------------------------------------------------
set worst [worst_slack -max]
set tns [total_negative_slack -max]
set failing 0
foreach path [find_timing_paths -path_delay max -group_path_count 100000 \
                -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max 0] {
  incr failing
}

set summary [open $report_dir/timing_summary.txt w]
puts $summary "wns_ps [format %.1f $worst]"
puts $summary "tns_ps [format %.1f $tns]"
puts $summary "failing_endpoints $failing"
close $summary

# -----------------------------------------------------------------------------
# Worst paths, one per endpoint
# -----------------------------------------------------------------------------
set table [open $report_dir/timing_paths.tsv w]
puts $table "slack_ps\tlevels\tstart\tend"
foreach path [find_timing_paths -path_delay max -group_path_count $path_count \
                -endpoint_path_count 1 -unique_paths_to_endpoint] {
  set pins [[$path path] pins]
  set cells {}
  foreach pin $pins {
    set inst [$pin instance]
    if {$inst ne "NULL"} {
      lappend cells [get_full_name $inst]
    }
  }
  set levels [expr {max(0, [llength [lsort -unique $cells]] - 1)}]
  set slack [format %.1f [expr {[$path slack] * 1e12}]]
  set start [get_full_name [lindex $pins end]]
  set end [get_full_name [lindex $pins 0]]
  puts $table "$slack\t$levels\t$start\t$end"
}
close $table

report_checks -path_delay max -group_path_count 10 -fields {fanout} \
  -digits 1 > $report_dir/timing_detail.txt
