# times in picoseconds, as the ASAP7 libraries use
set clock_period 2500
set io_max [expr {0.2 * $clock_period}]
set io_min 20

create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# the reset is asserted asynchronously and released through the reset synchronizer
set_false_path -from [get_ports rst_ni]
