module agr_sw_alloc
  import agr_pkg::*;
#(
    parameter type grant_t = agr_grant_t,
    parameter int unsigned NumClasses = 5
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // bids of every input channel
    input  logic   [NumPorts-1:0][  NumVcs-1:0]                 eligible_i,
    input  logic   [NumPorts-1:0][  NumVcs-1:0][  NumPorts-1:0] target_i,
    input  logic   [NumPorts-1:0][  NumVcs-1:0][   VcWidth-1:0] out_vc_i,
    input  logic   [NumPorts-1:0][  NumVcs-1:0][NumClasses-1:0] class_i,
    input  logic   [NumPorts-1:0][  NumVcs-1:0]                 nonminimal_i,
    input  logic   [NumPorts-1:0][  NumVcs-1:0]                 phase_down_i,
    input  logic   [NumPorts-1:0][  NumVcs-1:0]                 new_i,
    input  logic   [NumPorts-1:0][  NumVcs-1:0]                 tail_i,
    input  logic   [NumPorts-1:0][  NumVcs-1:0]                 escape_i,
    output grant_t [NumPorts-1:0]                               grant_o,
    // per output, for the crossbar select and the output state
    output logic   [NumPorts-1:0]                               send_valid_o,
    output logic   [NumPorts-1:0][NumPorts-1:0]                 send_input_o,
    output logic   [NumPorts-1:0][ VcWidth-1:0]                 send_vc_o,
    output logic   [NumPorts-1:0]                               send_new_o,
    output logic   [NumPorts-1:0]                               send_tail_o
);

  localparam int unsigned ClassControl = 0;
  localparam int unsigned ClassEscEntry = 2;
  localparam int unsigned ClassSpeculative = 4;

  // round-robin masks, one per class at every arbiter
  logic [NumPorts-1:0][NumClasses-1:0][NumVcs-1:0] input_mask_q, input_mask_d;
  logic [NumPorts-1:0][NumClasses-1:0][NumPorts-1:0] output_mask_q, output_mask_d;
  logic [NumPorts-1:0] control_mask_q, control_mask_d;

  // Escape heads in their turn keep an order of their own at every output, because entries
  // granted between them would move a shared order past the same waiting head every time.
  logic [NumPorts-1:0][NumPorts-1:0] head_mask_q, head_mask_d;

  function automatic logic [NumVcs-1:0] after_vc(logic [NumVcs-1:0] grant);
    return ~(grant | (grant - NumVcs'(1)));
  endfunction

  function automatic logic [NumPorts-1:0] after_port(logic [NumPorts-1:0] grant);
    return ~(grant | (grant - NumPorts'(1)));
  endfunction

  // Escape heads and escape entries take turns on a free escape channel. Entries outrank
  // speculative heads, so without the turn a stream of entries would starve packets that are
  // already on the escape channel, and those have no timer.
  logic [NumPorts-1:0] head_turn_q, head_turn_d;
  logic [NumPorts-1:0] head_asked_q, head_asked_d;
  logic [NumPorts-1:0][NumVcs-1:0] escape_head;
  logic [NumPorts-1:0][NumVcs-1:0] escape_entry;
  logic [NumPorts-1:0][NumVcs-1:0][NumClasses-1:0] bid_class;

  // An entry refused at the output must not be chosen at its input either, or the input keeps
  // choosing it and a held flit or escape head behind it at the same input is never sent. The
  // refusal reads last cycle's escape heads, to keep the bid OR tree off the input arbiter.
  always_comb begin
    head_asked_d = '0;
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        escape_head[i][v]  = escape_i[i][v] && class_i[i][v][ClassSpeculative];
        escape_entry[i][v] = escape_i[i][v] && class_i[i][v][ClassEscEntry];
        head_asked_d |= escape_head[i][v] ? target_i[i][v] : '0;
        bid_class[i][v] = class_i[i][v];
        if (escape_head[i][v] && |(target_i[i][v] & head_turn_q)) begin
          bid_class[i][v] = '0;
          bid_class[i][v][ClassEscEntry] = 1'b1;
        end
        if (escape_entry[i][v] && |(target_i[i][v] & head_turn_q & head_asked_q)) begin
          bid_class[i][v] = '0;
        end
      end
    end
  end

  // input stage
  logic [NumPorts-1:0][NumVcs-1:0] input_pick;
  logic [NumPorts-1:0][NumClasses-1:0] input_class;
  logic [NumPorts-1:0] input_any;
  logic [NumPorts-1:0][NumPorts-1:0] input_target;
  logic [NumPorts-1:0] input_escape_head;
  logic [NumPorts-1:0] input_escape_entry;

  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    logic [NumClasses-1:0][NumVcs-1:0] requests;

    always_comb begin
      for (int c = 0; c < NumClasses; c++) begin
        for (int v = 0; v < NumVcs; v++) begin
          requests[c][v] = eligible_i[i][v] && bid_class[i][v][c];
        end
      end
    end

    agr_prio_arbiter #(
        .NumReq    (NumVcs),
        .NumClasses(NumClasses)
    ) u_arbiter (
        .req_i  (requests),
        .mask_i (input_mask_q[i]),
        .grant_o(input_pick[i]),
        .class_o(input_class[i])
    );

    assign input_any[i] = |input_pick[i];
    assign input_escape_head[i] = |(input_pick[i] & escape_head[i]);
    assign input_escape_entry[i] = |(input_pick[i] & escape_entry[i]);

    always_comb begin
      input_target[i] = '0;
      for (int v = 0; v < NumVcs; v++) begin
        input_target[i] |= input_pick[i][v] ? target_i[i][v] : '0;
      end
    end
  end

  // output stage, control flits share one pointer so a multicast cannot be split forever
  logic [NumPorts-1:0][  NumPorts-1:0] output_win;
  logic [NumPorts-1:0][NumClasses-1:0] output_class;

  for (genvar o = 0; o < NumPorts; o++) begin : g_output
    logic [NumClasses-1:0][NumPorts-1:0] requests;
    logic [NumClasses-1:0][NumPorts-1:0] masks;
    logic drop_entries;

    always_comb begin
      // taken from the bids rather than the input picks, so that it runs beside the input stage
      drop_entries = 1'b0;
      for (int i = 0; i < NumPorts; i++) begin
        for (int v = 0; v < NumVcs; v++) begin
          drop_entries |= head_turn_q[o] && eligible_i[i][v] && escape_head[i][v] &&
              target_i[i][v][o];
        end
      end
      for (int c = 0; c < NumClasses; c++) begin
        for (int i = 0; i < NumPorts; i++) begin
          requests[c][i] = input_target[i][o] && input_class[i][c]
              && !(drop_entries && input_escape_entry[i]);
        end
        masks[c] = (c == ClassControl) ? control_mask_q : output_mask_q[o][c];
      end
      if (drop_entries) begin
        masks[ClassEscEntry] = head_mask_q[o];
      end
    end

    agr_prio_arbiter #(
        .NumReq    (NumPorts),
        .NumClasses(NumClasses)
    ) u_arbiter (
        .req_i  (requests),
        .mask_i (masks),
        .grant_o(output_win[o]),
        .class_o(output_class[o])
    );

    // an input loses its choice to the turn for one cycle at most
    logic refused;
    always_comb begin
      refused = 1'b0;
      for (int i = 0; i < NumPorts; i++) begin
        refused |= drop_entries && input_escape_entry[i] && input_target[i][o];
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) refused |=> !refused);
  end

  // an input is granted when it won every output it asked for
  logic [NumPorts-1:0] granted;

  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      granted[i] = input_any[i];
      for (int o = 0; o < NumPorts; o++) begin
        if (input_target[i][o] && !output_win[o][i]) begin
          granted[i] = 1'b0;
        end
      end
    end
  end

  // picked channel of every input
  grant_t [NumPorts-1:0] input_grant;
  logic   [NumPorts-1:0] input_tail;

  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      input_grant[i] = '0;
      input_tail[i]  = 1'b0;
      for (int v = 0; v < NumVcs; v++) begin
        if (input_pick[i][v]) begin
          input_grant[i].vc = VcWidth'(v);
          input_grant[i].out_vc = out_vc_i[i][v];
          input_grant[i].new_channel = new_i[i][v];
          input_grant[i].nonminimal = nonminimal_i[i][v];
          input_grant[i].phase_down = phase_down_i[i][v];
          input_tail[i] = tail_i[i][v];
        end
      end
      for (int o = NumPorts - 1; o >= 0; o--) begin
        if (input_target[i][o]) begin
          input_grant[i].out_port = PortWidth'(o);
        end
      end
    end
  end

  // grants to the inputs
  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      grant_o[i] = input_grant[i];
      grant_o[i].valid = granted[i];
    end
  end

  // what every output sends
  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      send_input_o[o] = output_win[o] & granted;
      send_valid_o[o] = |send_input_o[o];
      send_vc_o[o] = '0;
      send_new_o[o] = 1'b0;
      send_tail_o[o] = 1'b0;
      for (int i = 0; i < NumPorts; i++) begin
        if (output_win[o][i]) begin
          send_vc_o[o] |= input_grant[i].out_vc;
          send_new_o[o] |= input_grant[i].new_channel;
          send_tail_o[o] |= input_tail[i];
        end
      end
    end
  end

  // pointers move past the winner only when the grant stands
  logic [NumPorts-1:0] control_requests;
  logic [NumPorts-1:0] control_first;

  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      control_requests[i] = input_class[i][ClassControl];
    end
  end

  agr_rr_arbiter #(
      .NumReq(NumPorts)
  ) u_control_first (
      .req_i  (control_requests),
      .mask_i (control_mask_q),
      .grant_o(control_first)
  );

  always_comb begin
    input_mask_d = input_mask_q;
    head_turn_d  = head_turn_q;
    for (int o = 0; o < NumPorts; o++) begin
      for (int i = 0; i < NumPorts; i++) begin
        if (send_input_o[o][i] && input_escape_entry[i]) begin
          head_turn_d[o] = 1'b1;
        end else if (send_input_o[o][i] && input_escape_head[i]) begin
          head_turn_d[o] = 1'b0;
        end
      end
    end
    output_mask_d  = output_mask_q;
    head_mask_d    = head_mask_q;
    control_mask_d = control_mask_q;
    for (int i = 0; i < NumPorts; i++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (granted[i] && input_class[i][c]) begin
          input_mask_d[i][c] = after_vc(input_pick[i]);
        end
      end
    end
    for (int o = 0; o < NumPorts; o++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (send_valid_o[o] && output_class[o][c]) begin
          if (c == ClassEscEntry && |(send_input_o[o] & input_escape_head)) begin
            head_mask_d[o] = after_port(output_win[o]);
          end else begin
            output_mask_d[o][c] = after_port(output_win[o]);
          end
        end
      end
    end
    if (|control_requests) begin
      control_mask_d = after_port(control_first);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_mask_q <= '1;
      output_mask_q <= '1;
      head_mask_q <= '1;
      control_mask_q <= '1;
      head_turn_q <= '0;
      head_asked_q <= '0;
    end else begin
      input_mask_q <= input_mask_d;
      output_mask_q <= output_mask_d;
      head_mask_q <= head_mask_d;
      control_mask_q <= control_mask_d;
      head_turn_q <= head_turn_d;
      head_asked_q <= head_asked_d;
    end
  end

  // assertions
  for (genvar i = 0; i < NumPorts; i++) begin : g_input_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(input_pick[i]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        input_class[i][ClassControl] |-> granted[i] || !control_first[i]);
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_output_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(send_input_o[o]));
  end

`ifndef SYNTHESIS
  // a control request held at an input comes first within one round of the ports
  localparam int unsigned WaitWidth = $clog2(NumPorts + 1);

  logic [NumPorts-1:0][WaitWidth-1:0] control_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_wait_q <= '0;
    end else begin
      for (int i = 0; i < NumPorts; i++) begin
        control_wait_q[i] <= (control_requests[i] && !control_first[i]) ?
            control_wait_q[i] + 1'b1 : '0;
      end
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_control_wait_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        control_wait_q[i] < WaitWidth'(NumPorts));
  end

  // cover points
  localparam int unsigned ClassHeld = 3;

  logic turn_to_entry;
  logic turn_to_head;
  logic entry_over_held;

  always_comb begin
    turn_to_entry = 1'b0;
    turn_to_head = 1'b0;
    entry_over_held = 1'b0;
    for (int o = 0; o < NumPorts; o++) begin
      for (int i = 0; i < NumPorts; i++) begin
        turn_to_entry |= send_input_o[o][i] && input_escape_entry[i] && head_asked_q[o];
        turn_to_head |= send_input_o[o][i] && input_escape_head[i] && head_turn_q[o];
      end
    end
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        entry_over_held |= input_escape_entry[i] && granted[i] && eligible_i[i][v] &&
            class_i[i][v][ClassHeld];
      end
    end
  end

  cover_turn_entry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) turn_to_entry);
  cover_turn_head :
  cover property (@(posedge clk_i) disable iff (!rst_ni) turn_to_head);
  cover_entry_over_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entry_over_held);

`endif

endmodule
