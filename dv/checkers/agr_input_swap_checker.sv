module agr_input_swap_checker
  import agr_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input agr_table_state_t                    table_state_i,
    input agr_alloc_req_t   [NumVcs-1:0]       alloc_req_i,
    input agr_grant_t                          grant_i
);

  logic [NumVcs-1:0] head_grant;
  logic [NumVcs-1:0] escape_offer;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      head_grant[v] = grant_i.valid && grant_i.vc == VcWidth'(v) && !alloc_req_i[v].held;
      escape_offer[v] = alloc_req_i[v].valid && !alloc_req_i[v].held &&
          alloc_req_i[v].route.escape && alloc_req_i[v].route.esc_valid;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  for (genvar v = 0; v < NumVcs; v++) begin : g_channel
    a_packet_after_grant :
    assert property (head_grant[v] && !alloc_req_i[v].tail |=> alloc_req_i[v].held &&
                     alloc_req_i[v].route.bank == $past(alloc_req_i[v].route.bank) &&
                     alloc_req_i[v].route.epoch == $past(alloc_req_i[v].route.epoch) &&
                     alloc_req_i[v].out_port == $past(grant_i.out_port) &&
                     alloc_req_i[v].out_vc == $past(grant_i.out_vc));
    a_packet_held :
    assert property (alloc_req_i[v].held ##1 alloc_req_i[v].held |->
                     $stable(alloc_req_i[v].route.bank) && $stable(alloc_req_i[v].route.epoch) &&
                     $stable(alloc_req_i[v].out_port) && $stable(alloc_req_i[v].out_vc));
    a_held_after_grant :
    assert property (!alloc_req_i[v].held ##1 alloc_req_i[v].held |-> $past(head_grant[v]));
    a_no_escape_grant_at_swap :
    assert property (table_state_i.swap |-> !(escape_offer[v] && grant_i.valid &&
                                             grant_i.vc == VcWidth'(v)));
  end

endmodule
