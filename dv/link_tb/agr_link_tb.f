--timescale 1ns/1ps
-F ../../rtl/agr_router.f
-F ../checkers/agr_checkers.f
agr_link_bfm_pkg.sv
agr_link_tb.sv
