# times in picoseconds and loads in femtofarads, as the ASAP7 libraries use
set clock_period 2500
set setup_uncertainty 50
set hold_uncertainty 20

create_clock -name core_clock -period $clock_period [get_ports clk_i]

# The port delays are taken from the registers of the neighbouring units, which sit on the same
# clock tree. Synthesis and the budgets give them against a virtual clock. In layout they count
# from the clock at one register of the unit itself, so that each corner times the ports with
# its own tree. A virtual clock has one latency for all corners and spans both trees, which at
# the fast corner left the ports of the larger units over 100 ps short of hold.
create_clock -name port_clock -period $clock_period
set port_clock [list -clock port_clock]
if {[info exists ::env(PORT_REFERENCE_REGISTER)]} {
  set port_clock [list -clock core_clock -reference_pin [lindex [all_registers -clock_pins] 0]]
}

# jitter and skew before the clock tree exists. Hold takes less, because launch and capture
# share one edge and the propagated clocks carry the skew after clock tree synthesis.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {core_clock port_clock}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {core_clock port_clock}]

# router ports
# The router's own ports face logic outside the block, so each side gets one fifth of the
# period. The minimum of 20 ps is the neighbour's fastest clock-to-output on a direct wire,
# which keeps hold checked on every port, the ports between units included.
set io_max [expr {0.2 * $clock_period}]
set io_min 20

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $io_max {*}$port_clock $inputs
set_input_delay -min $io_min {*}$port_clock $inputs
set_output_delay -max $io_max {*}$port_clock [all_outputs]
set_output_delay -min $io_min {*}$port_clock [all_outputs]

# every port is driven by a buffer and loads one, with about 20 um of wire
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# unit budgets
# A unit laid out alone takes the maximum delays of its ports from the timing of the
# synthesized router (make synth). Its budget file holds the latest arrival at each input and
# the required time at each output, and the pair on the two sides of a crossing net is one time,
# so that the two delays sum to the period less the setup uncertainty, which the capturing unit
# counts. Ports that the file leaves out keep the router's budget above.
if {[info exists ::env(PORT_BUDGETS)]} {
  source $::env(PORT_BUDGETS)
  dict for {port time} $port_arrival {
    if {[llength [get_ports -quiet $port]] == 0} {
      error "budget of $port, which is no port"
    }
    set_input_delay -max $time {*}$port_clock [get_ports $port]
  }
  dict for {port time} $port_required {
    if {[llength [get_ports -quiet $port]] == 0} {
      error "budget of $port, which is no port"
    }
    set_output_delay -max [expr {$clock_period - $setup_uncertainty - $time}] {*}$port_clock \
      [get_ports $port]
  }
}

# Before placement only data pins are timed, because the reset net has no buffer tree yet.
# The layout takes this exception back after placement (pnr_reset.tcl), so that the release
# of the reset is timed at every register from the clock tree on.
set_false_path -from [get_ports rst_ni]
