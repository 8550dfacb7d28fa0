--timescale 1ns/1ps
-F ../../rtl/agr_router.f
-F ../checkers/agr_checkers.f
-F ../tb/agr_tb_pkg.f
agr_drain_tb_pkg.sv
agr_drain_tb.sv
