set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count 8

read_rtl -top $top -f $::env(SYNTH_LIST)
read_sdc $::env(SYNTH_SDC)
synthesize

report_results
report_checks -path_count 20 -format end
report_checks -path_count 3
report_cell_usage
write_netlist $out/$top.v
