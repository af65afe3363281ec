# =============================================================================
# top_shell.tcl : dsk_top glue mapped around unit black boxes
# =============================================================================

# Inputs come from the environment: DSK_FILES (the RTL file list),
# DSK_PARAMS (a file with one line per module, its name and then its
# NAME VALUE pairs, dsk_top first and the black-box units after it),
# DSK_PORTS (the port declarations of each unit netlist), DSK_LIBS, DSK_SDC
# and DSK_SHELL (the netlist written).
set params {}
set fd [open $::env(DSK_PARAMS)]
while {[gets $fd line] >= 0} {
  if {[llength $line] > 0} {
    dict set params [lindex $line 0] [lrange $line 1 end]
  }
}
close $fd
set units [lrange [dict keys $params] 1 end]

set read_args {-D SYNTHESIS --ignore-assertions --top dsk_top}
foreach {name value} [dict get $params dsk_top] {
  lappend read_args -G $name=$value
}
foreach unit $units {
  lappend read_args --blackboxed-module $unit
}
yosys read_slang {*}$read_args {*}$::env(DSK_FILES)
yosys hierarchy -top dsk_top

# -----------------------------------------------------------------------------
# Black boxes
# -----------------------------------------------------------------------------
# Each unit is instanced at least once, and every instance carries the
# parameter values its netlist was synthesized with.
foreach unit $units {
  yosys select -assert-min 1 t:$unit
  foreach {name value} [dict get $params $unit] {
    yosys select -assert-none t:$unit t:$unit r:$name=$value %i %d
  }
}

# Port directions and widths from the unit netlists, and the cells
yosys read_verilog -lib {*}$::env(DSK_PORTS)
foreach lib $::env(DSK_LIBS) {
  yosys read_liberty -lib $lib
}

# -----------------------------------------------------------------------------
# Glue mapping
# -----------------------------------------------------------------------------
# The platform's dont-use cells and tie cells, and the clock period of the
# SDC, as in the flow's synthesis
set fd [open $::env(DSK_SDC)]
if {![regexp -line {^set clock_period\s+([0-9.]+)} [read $fd] match clock_period]} {
  error "top_shell.tcl: no clock_period in $::env(DSK_SDC)"
}
close $fd
set lib_args {}
foreach lib $::env(DSK_LIBS) {
  lappend lib_args -liberty $lib
}
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}

yosys synth -top dsk_top -run coarse:check
yosys dfflibmap {*}$lib_args {*}$dont_use
yosys opt
yosys setundef -zero
yosys abc -D $clock_period {*}$lib_args {*}$dont_use
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys stat {*}$lib_args
yosys check -assert -mapped

# OpenSTA reads no parameter on an instance, so they are removed once
# checked
set boxes t:[join $units " t:"]
set dump $::env(DSK_SHELL).params
yosys dump -o $dump {*}$boxes
set fd [open $dump]
set names {}
foreach {match name} [regexp -all -inline -line {^\s+parameter \\(\S+)} [read $fd]] {
  lappend names $name
}
close $fd
foreach name [lsort -unique $names] {
  yosys setparam -unset $name {*}$boxes
}

yosys write_verilog -noattr -noexpr -nohex -nodec $::env(DSK_SHELL)
