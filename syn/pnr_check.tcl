# =============================================================================
# pnr_check.tcl : routed nets and corner slacks of one finished unit
# =============================================================================

# Inputs come from the environment: DSK_RESULTS, DSK_WC_LIBS, DSK_BC_LIBS.
define_corners WC BC
foreach lib $::env(DSK_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(DSK_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(DSK_RESULTS)/6_final.odb
read_sdc $::env(DSK_RESULTS)/6_final.sdc
read_spef $::env(DSK_RESULTS)/6_final.spef
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Cells and routing
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set cells 0
set macros 0
set placed_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight]}]
  if {[$master isBlock]} {
    incr macros
    set placed_area [expr {$placed_area + $area}]
  } elseif {![regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    incr cells
    set placed_area [expr {$placed_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]

set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

puts "cells $cells"
puts "macros $macros"
puts "unrouted_nets $unrouted"
puts "utilization [format %.1f [expr {100.0 * $placed_area / $core_area}]]"

# -----------------------------------------------------------------------------
# Slack at each corner
# -----------------------------------------------------------------------------
foreach corner {WC BC} {
  puts "setup_$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts "hold_$corner [format %.1f [worst_slack -min -corner $corner]]"
}
