--timescale 1ns/1ps
-F ../../rtl/agr_router.f
-F ../tb/agr_tb_pkg.f
+incdir+.
agr_tb_net_pkg.sv
../tb/agr_tb_node.sv
agr_tb_net.sv
