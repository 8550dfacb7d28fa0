# times in picoseconds, as the ASAP7 libraries use
set clock_period 2500

# port budgets
# The same constraints serve the whole router and each unit laid out alone. A unit's inputs
# come from a neighbouring unit's register through at most that unit's port logic, and its
# outputs feed the neighbour's logic ahead of a register, so each side gets one fifth of the
# period. The minimum of 20 ps is the neighbour's fastest clock-to-output on a direct wire,
# which keeps hold checked on every port.
set io_max [expr {0.2 * $clock_period}]
set io_min 20

create_clock -name core_clock -period $clock_period [get_ports clk_i]

# The port delays are taken from the registers of the neighbouring units, which sit on the same
# clock tree. They are given against a virtual clock that layout aligns with this unit's own
# tree, so that the insertion delay of the tree does not count against hold at the inputs.
create_clock -name port_clock -period $clock_period

# jitter and skew before the clock tree exists. Hold takes less, because launch and capture
# share one edge and the propagated clocks carry the skew after clock tree synthesis.
set_clock_uncertainty -setup 50 [get_clocks {core_clock port_clock}]
set_clock_uncertainty -hold 20 [get_clocks {core_clock port_clock}]

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $io_max -clock port_clock $inputs
set_input_delay -min $io_min -clock port_clock $inputs
set_output_delay -max $io_max -clock port_clock [all_outputs]
set_output_delay -min $io_min -clock port_clock [all_outputs]

# Before placement only data pins are timed, because the reset net has no buffer tree yet.
# The layout takes this exception back after placement (pnr_reset.tcl), so that the release
# of the reset is timed at every register from the clock tree on.
set_false_path -from [get_ports rst_ni]
