module agr_input_route_checker
  import agr_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input agr_table_state_t  table_state_i,
    input logic              route_used_i,
    input agr_route_word_t   word_i,
    input agr_route_t        route_i
);

  logic table_valid;
  logic bank_legal;

  assign table_valid = table_state_i.bank[table_state_i.active_bank].state == BankActive;
  assign bank_legal = route_i.bank == table_state_i.active_bank ||
      (table_state_i.bank[route_i.bank].state == BankReady && word_i.escape &&
       table_state_i.bank[route_i.bank].epoch[EpochWidth-1:0] == word_i.epoch);

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  a_route_bank :
  assert property (route_used_i && table_valid && !route_i.discard |-> bank_legal);

endmodule
