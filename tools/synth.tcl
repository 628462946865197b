# =============================================================================
# synth.tcl : gatesyn synthesis of one top against one corner
# =============================================================================

# =============================================================================
# Arguments
# =============================================================================
set required {top files sdc out period reset threads libs}
set option(macros) {}
set option(skip) {}
set option(pin_trees) 0
set option(blackboxes) {}
set option(keep) {}
set option(keep_registers) 0
set option(stages) {}

foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    puts stderr "synth: bad argument '$word', expected key=value"
    exit 1
  }
  set option($key) $value
}
foreach key $required {
  if {![info exists option($key)]} {
    puts stderr "synth: missing argument $key="
    exit 1
  }
}

# =============================================================================
# File lists
# =============================================================================
# Nested lists are expanded here because read_rtl takes source files only.
# Paths under -F count from the folder of that list, as the simulator reads
# them. Any other option in a list is refused rather than dropped. Lists of
# simulation models (skip=) are left out, so that the macros are the cells of
# their Liberty files and a missing file is an error, not a model built in
# registers.
proc list_files {list_file skip} {
  if {[file normalize $list_file] in $skip} {
    return {}
  }
  set folder [file dirname $list_file]
  set channel [open $list_file r]
  set text [regsub -all -line {(//|#).*$} [read $channel] {}]
  close $channel

  set files {}
  set index 0
  while {$index < [llength $text]} {
    set word [lindex $text $index]
    incr index
    switch -glob -- $word {
      -F {
        lappend files {*}[list_files [file join $folder [lindex $text $index]] $skip]
        incr index
      }
      -f {
        lappend files {*}[list_files [lindex $text $index] $skip]
        incr index
      }
      -* - +* {
        error "synth: option $word in $list_file is not supported"
      }
      default {
        lappend files [file normalize [file join $folder $word]]
      }
    }
  }
  return $files
}

set skip {}
foreach list_file $option(skip) {
  lappend skip [file normalize $list_file]
}
set sources [list_files $option(files) $skip]
if {[llength $sources] == 0} {
  puts stderr "synth: no sources in $option(files)"
  exit 1
}

# =============================================================================
# Libraries and design
# =============================================================================
# Standard cells first, then the RAM macros and the timing models of units
# that were synthesized apart.
foreach lib [concat $option(libs) $option(macros)] {
  read_liberty $lib
}

set_thread_count $option(threads)

# Registers keep the polarity of the source, without which the equivalence
# check cannot pair them.
set_design_rules -same_polarity
set_reset_inputs $option(reset)

# Nets into many data pins of registers and macros get their buffer trees in
# synthesis, so that the netlist timing sees the load of the macro pins.
set_layout_estimate -figures [list pin_trees $option(pin_trees)]

# Modules named in blackboxes= stay instances without a body. Without a
# timing model their outputs count from 0.4 of the period and their inputs
# are due at 0.6, the split of the unit constraints.
set boxes {}
foreach module $option(blackboxes) {
  lappend boxes -blackbox $module
}

# With keep_registers=1, registers equal to others stay apart, so that copies
# written in the source to drive one group of macro pins each are not joined
# again into one register.
if {$option(keep_registers)} {
  set_keep_registers
}

# Modules named in keep= are built once each and stay as modules of the
# netlist with the ports of the source, so that each is timed once and the
# parent on its own logic.
if {[llength $option(keep)] > 0} {
  set_keep_hierarchy -ports {*}$option(keep)
}
read_rtl -top $option(top) {*}$boxes {*}$sources
read_sdc $option(sdc)

# =============================================================================
# Clock check
# =============================================================================
# The libraries count time in picoseconds. A period written in nanoseconds
# would be taken as a clock of under 2 ps, so the run stops instead.
set clocks [get_clocks *]
if {[llength $clocks] != 1} {
  puts stderr "synth: expected one clock in $option(sdc), found [llength $clocks]"
  exit 1
}
set period [get_property [lindex $clocks 0] period]
if {abs($period - $option(period)) > 0.5} {
  puts stderr "synth: clock period $period of $option(sdc) is not $option(period) (library time unit)"
  exit 1
}

# =============================================================================
# Synthesis
# =============================================================================
# The inner stages guide the equivalence check and leave the netlist as it is.
if {$option(stages) ne {}} {
  synthesize -stages $option(stages)
} else {
  synthesize
}

# =============================================================================
# Netlist and reports
# =============================================================================
set out $option(out)
write_netlist $out/$option(top).v

report_results > $out/results.rpt
report_wns >> $out/results.rpt
report_tns >> $out/results.rpt
report_checks -path_count 20 > $out/timing.rpt
report_checks -path_count 2000 -format end > $out/endpoints.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage -flat > $out/area.rpt
report_design_area >> $out/area.rpt

