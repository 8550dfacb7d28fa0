[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --ignore-timing -DSYNTHESIS agr_pkg.sv agr_rr_arbiter.sv agr_reconfig_record.sv agr_reconfig_send.sv agr_reconfig_events.sv agr_reconfig_map.sv agr_reconfig_epoch.sv agr_reconfig_defer.sv agr_reconfig.sv agr_record_formal.sv --top agr_record_formal
prep -top agr_record_formal
add -assume env_ok -if rst_ni
add -assume env_record_room -if rst_ni
add -assert ok_unique -if rst_ni
add -assert ok_defer -if rst_ni
add -assert ok_capacity -if rst_ni
add -assert ok_map_tracked -if rst_ni
add -assert ok_mapped -if rst_ni
add -assert ok_lookup -if rst_ni

[files]
../../rtl/pkg/agr_pkg.sv
../../rtl/alloc/agr_rr_arbiter.sv
../../rtl/reconfig/agr_reconfig_record.sv
../../rtl/reconfig/agr_reconfig_send.sv
../../rtl/reconfig/agr_reconfig_events.sv
../../rtl/reconfig/agr_reconfig_map.sv
../../rtl/reconfig/agr_reconfig_epoch.sv
../../rtl/reconfig/agr_reconfig_defer.sv
../../rtl/reconfig/agr_reconfig.sv
agr_record_formal.sv
