--timescale 1ns/1ps
-F ../../rtl/agr_router.f
-F agr_tb_pkg.f
agr_tb_node.sv
agr_tb_pair.sv
