module agr_sw_alloc_checker
  import agr_pkg::*;
#(
    parameter int unsigned NumClasses = 5
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic       [NumPorts-1:0][  NumVcs-1:0]             eligible_i,
    input logic       [NumPorts-1:0][  NumVcs-1:0][NumPorts-1:0] target_i,
    input logic       [NumPorts-1:0][  NumVcs-1:0][NumClasses-1:0] class_i,
    input logic       [NumPorts-1:0][  NumVcs-1:0]             escape_head_i,
    input logic       [NumPorts-1:0][  NumVcs-1:0]             input_pick_i,
    input logic       [NumPorts-1:0][NumClasses-1:0]           input_class_i,
    input logic       [NumPorts-1:0][NumPorts-1:0]             input_target_i,
    input logic       [NumPorts-1:0]                           input_escape_entry_i,
    input logic       [NumPorts-1:0]                           head_turn_i,
    input logic       [NumPorts-1:0]                           head_asked_i,
    input agr_grant_t [NumPorts-1:0]                           grant_i,
    input logic       [NumPorts-1:0][NumPorts-1:0]             send_input_i
);

  localparam int unsigned ClassControl = 0;
  localparam int unsigned ClassService = 1;

  logic [NumPorts-1:0] control_bid;
  logic [NumPorts-1:0] control_outputs;
  logic [NumPorts-1:0] control_pick;
  logic [NumPorts-1:0] control_granted;
  logic [NumPorts-1:0] refused;

  always_comb begin
    control_bid = '0;
    control_outputs = '0;
    for (int i = 0; i < NumPorts; i++) begin
      control_pick[i] = input_class_i[i][ClassControl] || input_class_i[i][ClassService];
      control_granted[i] = grant_i[i].valid;
      for (int v = 0; v < NumVcs; v++) begin
        if (eligible_i[i][v] && (class_i[i][v][ClassControl] || class_i[i][v][ClassService])) begin
          control_bid[i] = 1'b1;
          control_outputs |= target_i[i][v];
        end
      end
    end
  end

  // refusal of a chosen escape entry for the turn of an eligible escape head
  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      logic head_eligible;
      head_eligible = 1'b0;
      for (int i = 0; i < NumPorts; i++) begin
        for (int v = 0; v < NumVcs; v++) begin
          head_eligible |= eligible_i[i][v] && escape_head_i[i][v] && target_i[i][v][o];
        end
      end
      refused[o] = 1'b0;
      for (int i = 0; i < NumPorts; i++) begin
        refused[o] |= head_turn_i[o] && head_eligible && input_escape_entry_i[i] &&
            input_target_i[i][o];
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  a_control_sent :
  assert property (control_bid != '0 |-> (control_granted & control_pick) != '0);

  for (genvar o = 0; o < NumPorts; o++) begin : g_output
    a_one_input :
    assert property ((send_input_i[o] & (send_input_i[o] - NumPorts'(1))) == '0);
    a_turn_first_cycle :
    assert property (refused[o] |-> !head_asked_i[o]);
    a_turn_once :
    assert property (refused[o] |=> !refused[o]);
    for (genvar i = 0; i < NumPorts; i++) begin : g_input
      a_control_wins :
      assert property (control_outputs[o] && send_input_i[o][i] |-> control_pick[i]);
      a_send_is_grant :
      assert property (send_input_i[o][i] == (grant_i[i].valid && input_target_i[i][o]));
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    a_one_channel :
    assert property ((input_pick_i[i] & (input_pick_i[i] - NumVcs'(1))) == '0);
    a_grant_picked :
    assert property (grant_i[i].valid |-> input_pick_i[i] == NumVcs'(1) << grant_i[i].vc &&
                     eligible_i[i][grant_i[i].vc]);
    a_control_first :
    assert property (control_bid[i] |-> control_pick[i]);
  end

endmodule
