[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions -DSYNTHESIS agr_pkg.sv agr_rr_arbiter.sv agr_prio_arbiter.sv agr_vc_alloc.sv agr_sw_alloc.sv agr_xbar.sv agr_output_unit.sv agr_switch.sv agr_switch_formal.sv --top agr_switch_formal
prep -top agr_switch_formal
add -assume env_ok -if rst_ni
add -assert ok_one_grant -if rst_ni
add -assert ok_control -if rst_ni
add -assert ok_turn -if rst_ni
add -assert ok_xbar -if rst_ni

[files]
../../rtl/pkg/agr_pkg.sv
../../rtl/alloc/agr_rr_arbiter.sv
../../rtl/alloc/agr_prio_arbiter.sv
../../rtl/alloc/agr_vc_alloc.sv
../../rtl/alloc/agr_sw_alloc.sv
../../rtl/xbar/agr_xbar.sv
../../rtl/xbar/agr_output_unit.sv
../../rtl/alloc/agr_switch.sv
agr_switch_formal.sv
