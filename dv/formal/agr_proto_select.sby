[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --ignore-timing -DSYNTHESIS agr_pkg.sv agr_proto_select.sv agr_proto_select_formal.sv --top agr_proto_select_formal
prep -top agr_proto_select_formal
memory_map
opt -fast
add -assume env_ok -if rst_ni
add -assert ok_severity -if rst_ni
add -assert ok_protocol -if rst_ni
add -assert ok_class -if rst_ni

[files]
../../rtl/pkg/agr_pkg.sv
../../rtl/reconfig/agr_proto_select.sv
agr_proto_select_formal.sv
