agr_sw_alloc_checker.sv
agr_xbar_checker.sv
agr_table_mgr_checker.sv
agr_input_swap_checker.sv
agr_input_route_checker.sv
agr_drain_checker.sv
agr_input_control_checker.sv
agr_record_checker.sv
agr_binds.sv
