# =============================================================================
# sta_top.tcl : slow-corner timing of dsk_top over unit netlists
# =============================================================================

# Inputs come from the environment: DSK_SHELL, DSK_NETLISTS, DSK_UNITS,
# DSK_LIBS, DSK_SDC and DSK_REPORT_DIR.
foreach lib $::env(DSK_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DSK_SHELL)
foreach netlist $::env(DSK_NETLISTS) {
  read_verilog $netlist
}

# -----------------------------------------------------------------------------
# Link
# -----------------------------------------------------------------------------
# OpenSTA only warns about a missing module, port or width and then links a
# black box, so every message of the link fails the run.
sta::redirect_string_begin
set link_failed [catch {link_design dsk_top} link_error]
set messages [sta::redirect_string_end]
puts -nonewline $messages
if {$link_failed} {
  puts "FAIL link: $link_error"
  exit 1
}
if {[regexp {(?i)warning|error} $messages]} {
  puts "FAIL link: messages above"
  set link_failed 1
}

# Every top-level instance is a library cell or a linked unit
set units $::env(DSK_UNITS)
set unit_of {}
foreach inst [get_cells *] {
  set name [get_full_name $inst]
  set ref [get_property $inst ref_name]
  if {[lsearch -exact $units $ref] >= 0 && ![$inst is_leaf]} {
    dict set unit_of $name $ref
  } elseif {[lsearch -exact $units $ref] >= 0 || [$inst liberty_cell] eq "NULL"} {
    puts "FAIL unresolved black box $name ($ref)"
    set link_failed 1
  }
}
foreach unit $units {
  if {$unit ni [dict values $unit_of]} {
    puts "FAIL no linked instance of $unit"
    set link_failed 1
  }
}
if {$link_failed} {
  exit 1
}
puts "linked units: [dict size $unit_of] instances of [llength $units] units"

set ::env(DSK_TOP) dsk_top
set dsk_time_reset 0
source $::env(DSK_SDC)

# Before placement the clocks are ideal, so a flop that drives a port of
# dsk_top changes after its clock-to-Q alone, short of the 150 ps minimum
# that the clock tree's latency meets in layout (make pnr-UNIT times those
# ports). Hold is checked here between registers of the block only.
set_false_path -hold -to [all_outputs]
set_false_path -hold -from [all_inputs -no_clocks]

set report_dir $::env(DSK_REPORT_DIR)
set path_count 1000
set path_limit 100000

# A combinational loop through the units would be broken silently, so it
# fails the run. Unconstrained endpoints are listed only.
sta::redirect_string_begin
check_setup -verbose -unconstrained_endpoints -loops
set messages [sta::redirect_string_end]
puts -nonewline $messages
if {[regexp {(?i)combinational loop} $messages]} {
  puts "FAIL combinational loop"
  exit 1
}

# -----------------------------------------------------------------------------
# Path helpers
# -----------------------------------------------------------------------------
# Unit instance of a pin, or top for the glue and the ports
proc pin_unit {pin} {
  set head [lindex [split [get_full_name $pin] /] 0]
  if {[dict exists $::unit_of $head]} {
    return $head
  }
  return top
}

# Port of the unit instance that a leaf pin's net reaches, climbing through
# the submodules of a hierarchical unit
proc unit_port {pin} {
  set net [$pin net]
  while {$net ne "NULL"} {
    set terms [$net term_iterator]
    set port NULL
    if {[$terms has_next]} {
      set port [[$terms next] pin]
    }
    $terms finish
    if {$port eq "NULL"} {
      return "[pin_unit $pin]/?"
    }
    if {[[[$port instance] parent] parent] eq "NULL"} {
      return [get_full_name $port]
    }
    set net [$port net]
  }
  return "[pin_unit $pin]/?"
}

# One row per path: slack, levels, start, end, the units passed in order
# and the unit ports crossed
proc path_row {path_end} {
  set path [$path_end path]
  set start [[$path start_path] pin]
  set pins [lreverse [$path pins]]
  set pins [lrange $pins [lsearch -exact $pins $start] end]
  set end [lindex $pins end]
  set cells {}
  set route [pin_unit $start]
  set ports {}
  set previous {}
  foreach pin $pins {
    set inst [$pin instance]
    if {$inst ne "NULL" && [$inst is_leaf]} {
      lappend cells [get_full_name $inst]
    }
    set unit [pin_unit $pin]
    if {$previous ne {} && $unit ne [pin_unit $previous]} {
      if {[pin_unit $previous] ne "top"} {
        lappend ports [unit_port $previous]
      }
      if {$unit ne "top"} {
        lappend ports [unit_port $pin]
      }
      lappend route $unit
    }
    set previous $pin
  }
  set ends [list [get_full_name [$start instance]] [get_full_name [$end instance]]]
  set levels 0
  foreach cell [lsort -unique $cells] {
    if {$cell ni $ends} {
      incr levels
    }
  }
  set slack [format %.1f [expr {[$path_end slack] * 1e12}]]
  return [join [list $slack $levels [get_full_name $start] [get_full_name $end] \
                  [join $route ">"] [join $ports " "]] "\t"]
}

# -----------------------------------------------------------------------------
# Setup and hold
# -----------------------------------------------------------------------------
# Each table holds every failing endpoint, or the worst ones when none fails.
set summary_lines {}
foreach {check delay} {setup max hold min} {
  set worst [worst_slack -$delay]
  set tns [total_negative_slack -$delay]
  set failing [find_timing_paths -path_delay $delay -group_path_count $path_limit \
                 -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max 0]
  set rows $failing
  if {[llength $rows] < $path_count} {
    set rows [find_timing_paths -path_delay $delay -group_path_count $path_count \
                -endpoint_path_count 1 -unique_paths_to_endpoint]
  }

  set table [open $report_dir/timing_$check.tsv w]
  puts $table "slack_ps\tlevels\tstart\tend\tunits\tports"
  set worst_of {}
  set count_of {}
  foreach path_end $rows {
    set row [path_row $path_end]
    puts $table $row
    lassign [split $row \t] slack - - - - ports
    regsub -all {\[[0-9]+\](?= |$)} $ports {} ports
    if {$ports ne ""} {
      dict incr count_of $ports
      if {![dict exists $worst_of $ports] || $slack < [dict get $worst_of $ports]} {
        dict set worst_of $ports $slack
      }
    }
  }
  close $table

  # Unit ports crossed, bits merged, with the worst slack and path count
  set entries {}
  dict for {ports slack} $worst_of {
    lappend entries [list $slack [dict get $count_of $ports] $ports]
  }
  set table [open $report_dir/timing_${check}_crossings.tsv w]
  puts $table "slack_ps\tpaths\tports"
  foreach entry [lsort -real -index 0 $entries] {
    puts $table [join $entry \t]
  }
  close $table

  report_checks -path_delay $delay -group_path_count 10 -fields {fanout} \
    -digits 1 > $report_dir/timing_${check}_detail.txt

  lappend summary_lines "${check}_wns_ps [format %.1f $worst]" \
    "${check}_tns_ps [format %.1f $tns]" \
    "${check}_failing_endpoints [llength $failing]"
}

# The summary is written last, so a run that stops early leaves none
set summary [open $report_dir/timing_summary.txt w]
puts $summary [join $summary_lines \n]
close $summary
puts [join $summary_lines \n]
