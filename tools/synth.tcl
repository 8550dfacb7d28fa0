set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set thread_count 8
if {[info exists ::env(SYNTH_THREADS)]} {
  set thread_count $::env(SYNTH_THREADS)
}
set_thread_count $thread_count

# The units that are laid out alone keep their ports as written in the whole router, each built
# where it stands with the times of the whole, so that the port budgets can be read at their pins.
if {[info exists ::env(SYNTH_KEEP)]} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP)
}

# an equivalence check compares stored values, so no register may hold its complement
set stage_args {}
if {[info exists ::env(SYNTH_STAGES)]} {
  set_design_rules -same_polarity
  set stage_args [list -stages $::env(SYNTH_STAGES)]
}

# file list entries are relative to the list
set list_file $::env(SYNTH_LIST)
set list_dir [file dirname $list_file]
set sources {}
set handle [open $list_file]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  lappend sources [file join $list_dir $line]
}
close $handle
read_rtl -top $top {*}$sources
# a unit's port budgets come from the build folder
set sdc_args {}
if {[info exists ::env(PORT_BUDGETS)]} {
  set sdc_args [list -read_dir [file dirname $::env(PORT_BUDGETS)]]
}
read_sdc {*}$sdc_args $::env(SYNTH_SDC)
synthesize {*}$stage_args

report_results
report_checks -path_count 20 -format end
report_checks -path_count 3

# worst endpoint of every unit of the whole router, so that the worst unit does not hide the
# others
if {[info exists ::env(SYNTH_UNIT_CELLS)]} {
  foreach unit $::env(SYNTH_UNIT_CELLS) {
    set cells [get_cells -quiet -hierarchical -regexp "^${unit}\[./\].*"]
    if {[llength $cells] == 0} {
      error "no cells of unit $unit"
    }
    puts "unit $unit"
    report_checks -path_count 3 -format end -to $cells
  }
}
report_cell_usage
write_netlist $out/$top.v
