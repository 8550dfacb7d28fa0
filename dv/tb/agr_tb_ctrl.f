--timescale 1ns/1ps
-F ../../rtl/agr_router.f
-F ../checkers/agr_checkers.f
-F agr_tb_pkg.f
../link_tb/agr_link_bfm_pkg.sv
agr_tb_node.sv
agr_tb_ctrl.sv
