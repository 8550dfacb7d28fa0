module agr_table_mgr_checker
  import agr_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   commit_i,
    input agr_epoch_t                             commit_epoch_i,
    input agr_table_state_t                       state_i,
    input agr_table_state_t [NumTableCopies-1:0]  copy_state_i
);

  logic active_bank;
  logic commit_ok;

  assign active_bank = state_i.active_bank;
  assign commit_ok = commit_i && state_i.bank[!active_bank].state == BankReady &&
      state_i.bank[!active_bank].epoch == commit_epoch_i;

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  a_one_active :
  assert property (state_i.bank[!active_bank].state != BankActive);
  a_swap_at_commit :
  assert property (commit_ok |=> state_i.swap && state_i.active_bank != $past(active_bank) &&
                   state_i.bank[state_i.active_bank].state == BankActive &&
                   state_i.bank[state_i.active_bank].epoch == $past(commit_epoch_i));
  a_swap_only_at_commit :
  assert property (!commit_ok |=> !state_i.swap && state_i.active_bank == $past(active_bank));

  for (genvar c = 0; c < NumTableCopies; c++) begin : g_copy
    a_copy_same :
    assert property (copy_state_i[c] == state_i);
  end

endmodule
