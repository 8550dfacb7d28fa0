module agr_switch_formal
  import agr_pkg::*;
(
    input logic                                                         clk_i,
    input logic            [NumTorusPorts-1:0]                          live_ports_i,
    input logic            [NumTorusPorts-1:0]                          link_up_i,
    input agr_alloc_req_t  [     NumPorts-1:0][NumVcs-1:0]              alloc_req_i,
    input agr_flit_t       [     NumPorts-1:0]                          flit_i,
    input logic            [NumTorusPorts-1:0]                          tx_ready_i,
    input logic            [NumTorusPorts-1:0][NumVcs-1:0]              tx_store_ok_i,
    input logic            [NumTorusPorts-1:0][NumVcs-1:0][FreedWidth-1:0] credit_return_i,
    input logic            [NumTorusPorts-1:0]                          credit_reset_i,
    input logic                                                         eject_credit_i,
    input logic                                                         drain_credit_i
);

  localparam int unsigned ClassControl = 0;
  localparam int unsigned ClassService = 1;

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  agr_grant_t   [NumPorts-1:0] grant;
  agr_xbar_in_t [NumPorts-1:0] xbar_in;
  logic         [NumPorts-1:0] granted_q;

  logic [NumTorusPorts-1:0] tx_valid;
  agr_flit_t [NumTorusPorts-1:0] tx_flit;
  logic eject_valid;
  agr_flit_t eject_flit;
  logic drain_valid;
  agr_flit_t drain_flit;
  logic [NumTorusPorts-1:0] control_avail;

  // every input sends its flit in the cycle after its grant
  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      xbar_in[i] = '0;
      xbar_in[i].valid = granted_q[i];
      xbar_in[i].flit = flit_i[i];
    end
  end

  agr_switch u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          ('0),
      .live_ports_i   (live_ports_i),
      .link_up_i      (link_up_i),
      .alloc_req_i    (alloc_req_i),
      .grant_o        (grant),
      .xbar_i         (xbar_in),
      .tx_valid_o     (tx_valid),
      .tx_flit_o      (tx_flit),
      .tx_ready_i     (tx_ready_i),
      .tx_store_ok_i  (tx_store_ok_i),
      .credit_return_i(credit_return_i),
      .credit_reset_i (credit_reset_i),
      .eject_valid_o  (eject_valid),
      .eject_flit_o   (eject_flit),
      .eject_credit_i (eject_credit_i),
      .drain_valid_o  (drain_valid),
      .drain_flit_o   (drain_flit),
      .drain_credit_i (drain_credit_i),
      .control_avail_o(control_avail)
  );

  // environment: a new request is a head, and control channels carry single flits that never
  // hold an output channel
  (* keep *) logic env_ok;

  always_comb begin
    env_ok = 1'b1;
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (alloc_req_i[i][v].valid && !alloc_req_i[i][v].held && !alloc_req_i[i][v].head) begin
          env_ok = 1'b0;
        end
        if ((i < NumTorusPorts || i == int'(PortService)) && v == int'(VcControl) &&
            alloc_req_i[i][v].valid && (alloc_req_i[i][v].held || !alloc_req_i[i][v].head ||
            !alloc_req_i[i][v].tail)) begin
          env_ok = 1'b0;
        end
      end
    end
  end

  // allocation state, read from the allocator
  logic [NumPorts-1:0][NumPorts-1:0] send_input;
  logic [NumPorts-1:0][NumVcs-1:0] input_pick;
  logic [NumPorts-1:0][NumPorts-1:0] input_target;
  logic [NumPorts-1:0][4:0] input_class;
  logic [NumPorts-1:0][NumVcs-1:0] eligible;
  logic [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0] target;
  logic [NumPorts-1:0][NumVcs-1:0][4:0] bid_class;
  logic [NumPorts-1:0] input_escape_entry;
  logic [NumPorts-1:0][NumVcs-1:0] escape_head;
  logic [NumPorts-1:0] head_turn;
  logic [NumPorts-1:0] head_asked;

  assign send_input = u_dut.u_sw_alloc.send_input_o;
  assign input_pick = u_dut.u_sw_alloc.input_pick;
  assign input_target = u_dut.u_sw_alloc.input_target;
  assign input_class = u_dut.u_sw_alloc.input_class;
  assign eligible = u_dut.eligible;
  assign target = u_dut.target;
  assign bid_class = u_dut.bid_class;
  assign input_escape_entry = u_dut.u_sw_alloc.input_escape_entry;
  assign escape_head = u_dut.u_sw_alloc.escape_head;
  assign head_turn = u_dut.u_sw_alloc.head_turn_q;
  assign head_asked = u_dut.u_sw_alloc.head_asked_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumPorts; i++) begin
      granted_q[i] <= rst_ni && grant[i].valid;
    end
  end

  // one grant per output and per input, to a requesting channel
  (* keep *) logic ok_one_grant;

  always_comb begin
    ok_one_grant = 1'b1;
    for (int o = 0; o < NumPorts; o++) begin
      ok_one_grant &= (send_input[o] & (send_input[o] - NumPorts'(1))) == '0;
    end
    for (int i = 0; i < NumPorts; i++) begin
      ok_one_grant &= (input_pick[i] & (input_pick[i] - NumVcs'(1))) == '0;
      if (grant[i].valid) begin
        ok_one_grant &= input_pick[i] == NumVcs'(1) << grant[i].vc;
        ok_one_grant &= alloc_req_i[i][grant[i].vc].valid && eligible[i][grant[i].vc];
      end
      for (int o = 0; o < NumPorts; o++) begin
        ok_one_grant &= send_input[o][i] == (grant[i].valid && input_target[i][o]);
      end
    end
  end

  // control flits win their inputs and outputs, and one is sent whenever one can be
  logic [NumPorts-1:0] control_eligible;
  logic [NumPorts-1:0] control_outputs;
  logic any_control_grant;
  (* keep *) logic ok_control;

  always_comb begin
    control_outputs = '0;
    control_eligible = '0;
    any_control_grant = 1'b0;
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (eligible[i][v] && (bid_class[i][v][ClassControl] || bid_class[i][v][ClassService])) begin
          control_eligible[i] = 1'b1;
          control_outputs |= target[i][v];
        end
      end
      any_control_grant |= grant[i].valid &&
          (input_class[i][ClassControl] || input_class[i][ClassService]);
    end
    ok_control = control_eligible == '0 || any_control_grant;
    for (int i = 0; i < NumPorts; i++) begin
      ok_control &= !control_eligible[i] ||
          input_class[i][ClassControl] || input_class[i][ClassService];
    end
    for (int o = 0; o < NumPorts; o++) begin
      for (int i = 0; i < NumPorts; i++) begin
        ok_control &= !(control_outputs[o] && send_input[o][i]) ||
            input_class[i][ClassControl] || input_class[i][ClassService];
      end
    end
  end

  // an escape entry chosen at its input is refused at an output for the escape turn only in the
  // first cycle an escape head asks for that output
  logic [NumPorts-1:0] refused;
  logic [NumPorts-1:0] refused_q;
  (* keep *) logic ok_turn;

  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      logic head_eligible;
      head_eligible = 1'b0;
      for (int i = 0; i < NumPorts; i++) begin
        for (int v = 0; v < NumVcs; v++) begin
          head_eligible |= eligible[i][v] && escape_head[i][v] && target[i][v][o];
        end
      end
      refused[o] = 1'b0;
      for (int i = 0; i < NumPorts; i++) begin
        refused[o] |= head_turn[o] && head_eligible && input_escape_entry[i] &&
            input_target[i][o];
      end
    end
    ok_turn = (refused & head_asked) == '0 && (refused & refused_q) == '0;
  end

  always_ff @(posedge clk_i) begin
    refused_q <= rst_ni ? refused : '0;
  end

  // the crossbar delivers each granted flit to every output it won, one cycle later
  logic [NumPorts-1:0][NumPorts-1:0] send_input_q;
  logic [NumPorts-1:0] send_valid_q;
  logic [NumPorts-1:0][VcWidth-1:0] send_vc_q;
  (* keep *) logic ok_xbar;

  always_ff @(posedge clk_i) begin
    send_input_q <= rst_ni ? send_input : '0;
    send_valid_q <= rst_ni ? u_dut.u_sw_alloc.send_valid_o : '0;
    send_vc_q <= u_dut.u_sw_alloc.send_vc_o;
  end

  always_comb begin
    ok_xbar = 1'b1;
    for (int o = 0; o < NumPorts; o++) begin
      ok_xbar &= u_dut.out_valid[o] == send_valid_q[o];
      ok_xbar &= !u_dut.out_valid[o] || u_dut.out_flit[o].vc == send_vc_q[o];
      for (int i = 0; i < NumPorts; i++) begin
        if (send_input_q[o][i]) begin
          ok_xbar &= u_dut.out_flit[o].data == flit_i[i].data;
          ok_xbar &= u_dut.out_flit[o].ftype == flit_i[i].ftype;
        end
      end
    end
  end

endmodule
