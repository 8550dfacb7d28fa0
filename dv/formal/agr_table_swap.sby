[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --ignore-timing -DSYNTHESIS agr_pkg.sv agr_ram_1p.sv agr_ram_1r1w.sv agr_event_queue.sv agr_table_mgr.sv agr_route_compute.sv agr_deadlock_detector.sv agr_input_buffer.sv agr_input_depart.sv agr_input_route.sv agr_input_unit.sv agr_table_swap_formal.sv --top agr_table_swap_formal
prep -top agr_table_swap_formal
memory_map
opt -fast
add -assume env_ok -if rst_ni
add -assert ok_banks -if rst_ni
add -assert ok_route_bank -if rst_ni
add -assert ok_packet -if rst_ni
add -assert ok_control -if rst_ni

[files]
../../rtl/pkg/agr_pkg.sv
../../rtl/common/agr_ram_1p.sv
../../rtl/common/agr_ram_1r1w.sv
../../rtl/table/agr_table_mgr.sv
../../rtl/route/agr_route_compute.sv
../../rtl/deadlock/agr_deadlock_detector.sv
../../rtl/input/agr_input_buffer.sv
../../rtl/common/agr_event_queue.sv
../../rtl/input/agr_input_depart.sv
../../rtl/input/agr_input_route.sv
../../rtl/input/agr_input_unit.sv
agr_table_swap_formal.sv
