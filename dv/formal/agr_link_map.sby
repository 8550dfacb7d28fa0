[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --ignore-timing -DSYNTHESIS agr_pkg.sv agr_ram_1p.sv agr_link_map.sv agr_link_map_formal.sv --top agr_link_map_formal
prep -top agr_link_map_formal
memory_map
opt -fast
add -assume env_ok -if rst_ni
add -assert ok_order -if rst_ni
add -assert ok_data -if rst_ni
add -assert ok_sweep -if rst_ni

[files]
../../rtl/pkg/agr_pkg.sv
../../rtl/common/agr_ram_1p.sv
../../rtl/map/agr_link_map.sv
agr_link_map_formal.sv
