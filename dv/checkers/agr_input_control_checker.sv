module agr_input_control_checker
  import agr_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      rx_valid_i,
    input agr_flit_t rx_flit_i,
    input logic      control_keep_i,
    input logic      control_valid_i,
    input agr_flit_t control_flit_i,
    input logic      write_valid_i
);

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  a_control_consumed :
  assert property (rx_valid_i && rx_flit_i.vc == VcControl && !control_keep_i |->
                   control_valid_i && control_flit_i == rx_flit_i && !write_valid_i);

endmodule
