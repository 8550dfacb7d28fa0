[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang --ignore-assertions --ignore-timing -DSYNTHESIS agr_pkg.sv agr_ram_1p.sv agr_table_queue.sv agr_table_queue_formal.sv --top agr_table_queue_formal
prep -top agr_table_queue_formal
memory_map
opt -fast
add -assume env_ok -if rst_ni
add -assert ok_bound -if rst_ni
add -assert ok_order -if rst_ni
add -assert ok_count -if rst_ni

[files]
../../rtl/pkg/agr_pkg.sv
../../rtl/common/agr_ram_1p.sv
../../rtl/table/agr_table_queue.sv
agr_table_queue_formal.sv
