--timescale 1ns/1ps
../../rtl/pkg/agr_pkg.sv
../../rtl/common/agr_ram_1p.sv
../../rtl/table/agr_table_queue.sv
../../rtl/table/agr_table_traverse.sv
-F ../tb/agr_tb_pkg.f
agr_tb_traverse.sv
agr_tb_traverse_tail.sv
