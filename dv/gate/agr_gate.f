--timescale 1ns/1ps
+define+AGR_GATE_LEVEL
../../rtl/pkg/agr_pkg.sv
agr_gate_macros.sv
-F ../tb/agr_tb_pkg.f
agr_gate_x_check.sv
agr_gate_reset_tb.sv
../tb/agr_tb_node.sv
../tb/agr_tb_pair.sv
