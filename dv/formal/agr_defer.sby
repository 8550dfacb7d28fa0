[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --ignore-timing -DSYNTHESIS agr_pkg.sv agr_reconfig_defer.sv agr_defer_formal.sv --top agr_defer_formal
prep -top agr_defer_formal
add -assume env_ok -if rst_ni
add -assert ok_reset
add -assert ok_structure -if rst_q
add -assert ok_kept -if rst_q
add -assert ok_vector -if rst_q
add -assert ok_queue -if rst_q

[files]
../../rtl/pkg/agr_pkg.sv
../../rtl/reconfig/agr_reconfig_defer.sv
agr_defer_formal.sv
