+incdir+.
+incdir+../model
agr_tb_pkg.sv
agr_tb_clock_if.sv
agr_tb_reset_if.sv
agr_tb_apb_if.sv
agr_tb_axis_if.sv
agr_tb_axi_if.sv
agr_tb_phy_if.sv
