--timescale 1ns/1ps
../../rtl/pkg/agr_pkg.sv
../../rtl/common/agr_ram_1p.sv
../../rtl/map/agr_link_map.sv
../../rtl/table/agr_table_mgr.sv
../../rtl/table/agr_table_queue.sv
../../rtl/table/agr_table_traverse.sv
../../rtl/table/agr_table_compute.sv
agr_tb_compute_ctrl.sv
