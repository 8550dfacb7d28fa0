module agr_switch
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type req_t = agr_alloc_req_t,
    parameter type grant_t = agr_grant_t,
    parameter type xbar_in_t = agr_xbar_in_t,
    parameter type flit_t = agr_flit_t
) (
    input  logic                                                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input  logic                                                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  agr_csr_cfg_t                                                 cfg_i,
    input  logic         [NumTorusPorts-1:0]                             live_ports_i,
    input  logic         [NumTorusPorts-1:0]                             link_up_i,
    input  req_t         [     NumPorts-1:0][NumVcs-1:0]                 alloc_req_i,
    output grant_t       [     NumPorts-1:0]                             grant_o,
    input  xbar_in_t     [     NumPorts-1:0]                             xbar_i,
    output logic         [NumTorusPorts-1:0]                             tx_valid_o,
    output flit_t        [NumTorusPorts-1:0]                             tx_flit_o,
    input  logic         [NumTorusPorts-1:0]                             tx_ready_i,
    input  logic         [NumTorusPorts-1:0][NumVcs-1:0]                 tx_store_ok_i,
    input  logic         [NumTorusPorts-1:0][NumVcs-1:0][FreedWidth-1:0] credit_return_i,
    input  logic         [NumTorusPorts-1:0]                             credit_reset_i,
    output logic                                                         eject_valid_o,
    output flit_t                                                        eject_flit_o,
    input  logic                                                         eject_credit_i,
    output logic                                                         drain_valid_o,
    output flit_t                                                        drain_flit_o,
    input  logic                                                         drain_credit_i,
    // channel 0 of every torus output free with a credit, for the controller's requests
    output logic         [NumTorusPorts-1:0]                             control_avail_o
);

  localparam int unsigned NumClasses = 5;
  localparam int unsigned CreditWidth = $clog2(Cfg.BufDepth + 1);

  logic [NumPorts-1:0][NumVcs-1:0] avail;
  logic [NumPorts-1:0][NumVcs-1:0] send_ok;
  logic [NumPorts-1:0][CreditWidth-1:0] free_credits;
  logic [NumTorusPorts-1:0][NumTorusPorts-1:0] better_q, better_d;

  logic [NumPorts-1:0][NumVcs-1:0] eligible;
  logic [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0] target;
  logic [NumPorts-1:0][NumVcs-1:0][VcWidth-1:0] out_vc;
  logic [NumPorts-1:0][NumVcs-1:0][NumClasses-1:0] bid_class;
  logic [NumPorts-1:0][NumVcs-1:0] nonminimal;
  logic [NumPorts-1:0][NumVcs-1:0] phase_down;
  logic [NumPorts-1:0][NumVcs-1:0] bid_new;
  logic [NumPorts-1:0][NumVcs-1:0] bid_tail;
  logic [NumPorts-1:0][NumVcs-1:0] bid_escape;

  logic [NumPorts-1:0] send_valid;
  logic [NumPorts-1:0][NumPorts-1:0] send_input;
  logic [NumPorts-1:0][VcWidth-1:0] send_vc;
  logic [NumPorts-1:0] send_new;
  logic [NumPorts-1:0] send_tail;

  // output channel choice
  agr_vc_alloc #(
      .req_t     (req_t),
      .NumClasses(NumClasses)
  ) u_vc_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_req_i (alloc_req_i),
      .live_ports_i(live_ports_i),
      .avail_i     (avail),
      .send_ok_i   (send_ok),
      .better_i    (better_q),
      .eligible_o  (eligible),
      .target_o    (target),
      .out_vc_o    (out_vc),
      .class_o     (bid_class),
      .nonminimal_o(nonminimal),
      .phase_down_o(phase_down),
      .escape_o    (bid_escape)
  );

  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        bid_new[i][v]  = !alloc_req_i[i][v].held;
        bid_tail[i][v] = alloc_req_i[i][v].tail;
      end
    end
  end

  // switch arbitration
  agr_sw_alloc #(
      .grant_t   (grant_t),
      .NumClasses(NumClasses)
  ) u_sw_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .eligible_i  (eligible),
      .target_i    (target),
      .out_vc_i    (out_vc),
      .class_i     (bid_class),
      .nonminimal_i(nonminimal),
      .phase_down_i(phase_down),
      .new_i       (bid_new),
      .tail_i      (bid_tail),
      .escape_i    (bid_escape),
      .grant_o     (grant_o),
      .send_valid_o(send_valid),
      .send_input_o(send_input),
      .send_vc_o   (send_vc),
      .send_new_o  (send_new),
      .send_tail_o (send_tail)
  );

  // crossbar
  logic  [NumPorts-1:0] xbar_valid;
  flit_t [NumPorts-1:0] xbar_flit;
  logic  [NumPorts-1:0] out_valid;
  flit_t [NumPorts-1:0] out_flit;

  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      xbar_valid[i] = xbar_i[i].valid;
      xbar_flit[i]  = xbar_i[i].flit;
    end
  end

  agr_xbar #(
      .NumIn (NumPorts),
      .NumOut(NumPorts),
      .flit_t(flit_t)
  ) u_xbar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sel_valid_i(send_valid),
      .sel_i      (send_input),
      .sel_vc_i   (send_vc),
      .in_valid_i (xbar_valid),
      .in_flit_i  (xbar_flit),
      .out_valid_o(out_valid),
      .out_flit_o (out_flit)
  );

  // output units
  logic  [NumPorts-1:0] port_valid;
  flit_t [NumPorts-1:0] port_flit;

  for (genvar o = 0; o < NumPorts; o++) begin : g_output
    localparam bit Sink = o >= NumTorusPorts;

    logic link_up;
    logic tx_ready;
    logic [NumVcs-1:0] tx_store_ok;
    logic [NumVcs-1:0][FreedWidth-1:0] credit_return;
    logic credit_reset;
    logic sink_credit;

    if (Sink) begin : g_sink_link
      assign link_up = 1'b1;
      assign tx_ready = 1'b1;
      assign tx_store_ok = '1;
      assign credit_return = '0;
      assign credit_reset = 1'b0;
      assign sink_credit = (o == PortNode) ? eject_credit_i : drain_credit_i;
    end else begin : g_torus_link
      assign link_up = link_up_i[o];
      assign tx_ready = tx_ready_i[o];
      assign tx_store_ok = tx_store_ok_i[o];
      assign credit_return = credit_return_i[o];
      assign credit_reset = credit_reset_i[o];
      assign sink_credit = 1'b0;
    end

    agr_output_unit #(
        .Cfg           (Cfg),
        .Sink          (Sink),
        .DiscardChannel(o == PortService),
        .flit_t        (flit_t)
    ) u_output (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .link_up_i      (link_up),
        .tx_ready_i     (tx_ready),
        .tx_store_ok_i  (tx_store_ok),
        .credit_return_i(credit_return),
        .credit_reset_i (credit_reset),
        .sink_credit_i  (sink_credit),
        .avail_o        (avail[o]),
        .send_ok_o      (send_ok[o]),
        .free_credits_o (free_credits[o]),
        .send_valid_i   (send_valid[o]),
        .send_vc_i      (send_vc[o]),
        .send_new_i     (send_new[o]),
        .send_tail_i    (send_tail[o]),
        .xbar_valid_i   (out_valid[o]),
        .xbar_flit_i    (out_flit[o]),
        .tx_valid_o     (port_valid[o]),
        .tx_flit_o      (port_flit[o])
    );
  end

  assign tx_valid_o = port_valid[NumTorusPorts-1:0];
  assign tx_flit_o = port_flit[NumTorusPorts-1:0];
  assign eject_valid_o = port_valid[PortNode];
  assign eject_flit_o = port_flit[PortNode];
  assign drain_valid_o = port_valid[PortService];
  assign drain_flit_o = port_flit[PortService];

  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      control_avail_o[p] = avail[p][VcControl];
    end
  end

  // port ranking by free adaptive credits, ties to the lower port
  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      better_d[p][p] = 1'b1;
      for (int q = p + 1; q < NumTorusPorts; q++) begin
        better_d[p][q] = free_credits[p] >= free_credits[q];
        better_d[q][p] = !better_d[p][q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        for (int q = 0; q < NumTorusPorts; q++) begin
          better_q[p][q] <= p <= q;
        end
      end
    end else begin
      better_q <= better_d;
    end
  end

  // verilator lint_off UNUSED
  // configuration is not needed by allocation yet
  agr_csr_cfg_t unused_cfg;
  assign unused_cfg = cfg_i;
  // verilator lint_on UNUSED

  for (genvar p = 0; p < NumTorusPorts; p++) begin : g_rank_checks
    for (genvar q = 0; q < NumTorusPorts; q++) begin : g_pair
      if (p != q) begin : g_distinct
        assert property (@(posedge clk_i) disable iff (!rst_ni) better_q[p][q] != better_q[q][p]);
      end
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_request_checks
    for (genvar v = 0; v < NumVcs; v++) begin : g_channel
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          alloc_req_i[i][v].valid && !alloc_req_i[i][v].held |-> alloc_req_i[i][v].head);
      if ((i < NumTorusPorts || i == int'(PortService)) && v == int'(VcControl)) begin : g_control
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            alloc_req_i[i][v].valid |-> alloc_req_i[i][v].head && alloc_req_i[i][v].tail);
      end
    end
  end

endmodule
