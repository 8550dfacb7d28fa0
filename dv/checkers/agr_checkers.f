agr_sw_alloc_checker.sv
agr_xbar_checker.sv
agr_binds.sv
