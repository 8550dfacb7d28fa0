module agr_output_unit_formal
  import agr_pkg::*;
(
    input logic                                clk_i,
    input logic                                live_i,
    input logic                                tx_ready_i,
    input logic [NumVcs-1:0]                   tx_store_ok_i,
    input logic [NumVcs-1:0][FreedWidth-1:0]   credit_return_i,
    input logic                                credit_reset_i,
    input logic                                send_valid_i,
    input logic [VcWidth-1:0]                  send_vc_i,
    input logic                                send_new_i,
    input logic                                send_tail_i
);

  // two reserved slots per channel and four shared ones, the last two of them kept from the
  // adaptive channels
  function automatic agr_cfg_t small_cfg();
    agr_cfg_t cfg;
    cfg = AgrDefaultCfg;
    cfg.BufDepth = 14;
    cfg.BufReserved = 2;
    cfg.BufEscapeShare = 2;
    return cfg;
  endfunction

  localparam agr_cfg_t Cfg = small_cfg();
  localparam int unsigned Depth = Cfg.BufDepth;
  localparam int unsigned Reserved = Cfg.BufReserved;
  localparam int unsigned Shared = Depth - NumVcs * Reserved;
  localparam int unsigned AdaptiveShared = Shared - Cfg.BufEscapeShare;
  localparam int unsigned CreditWidth = $clog2(Depth + 1);

  typedef logic [7:0] small_flit_t;

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  logic [NumVcs-1:0] avail;
  logic [NumVcs-1:0] send_ok;
  logic [CreditWidth-1:0] free_credits;
  logic tx_valid;
  small_flit_t tx_flit;

  agr_output_unit #(
      .Cfg   (Cfg),
      .Sink  (1'b0),
      .flit_t(small_flit_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_up_i      (live_i),
      .tx_ready_i     (tx_ready_i),
      .tx_store_ok_i  (tx_store_ok_i),
      .credit_return_i(credit_return_i),
      .credit_reset_i (credit_reset_i),
      .sink_credit_i  (1'b0),
      .avail_o        (avail),
      .send_ok_o      (send_ok),
      .free_credits_o (free_credits),
      .send_valid_i   (send_valid_i),
      .send_vc_i      (send_vc_i),
      .send_new_i     (send_new_i),
      .send_tail_i    (send_tail_i),
      .xbar_valid_i   (1'b0),
      .xbar_flit_i    ('0),
      .tx_valid_o     (tx_valid),
      .tx_flit_o      (tx_flit)
  );

  // downstream buffer: flits received and not yet returned as credits, per channel
  logic [NumVcs-1:0][CreditWidth-1:0] held_q;
  logic live_q;
  logic down_sent_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
      live_q <= 1'b0;
      down_sent_q <= 1'b0;
    end else begin
      live_q <= live_i;
      down_sent_q <= send_valid_i && !live_i;
      for (int v = 0; v < NumVcs; v++) begin
        held_q[v] <= (credit_reset_i ? '0 : held_q[v] - CreditWidth'(credit_return_i[v]))
                   + CreditWidth'(send_valid_i && live_i && send_vc_i == VcWidth'(v));
      end
    end
  end

  // environment: the allocator sends only where send_ok allows, credits return only for held
  // flits, and a link comes up only with a credit reset
  always_comb begin
    if (rst_ni) begin
      assume (!send_valid_i || (send_vc_i < VcWidth'(NumVcs) && send_ok[send_vc_i]));
      assume (!(live_i && !live_q) || credit_reset_i);
      for (int v = 0; v < NumVcs; v++) begin
        assume (credit_reset_i || 32'(credit_return_i[v]) <= 32'(held_q[v]));
      end
    end
  end

  // the downstream buffer never overflows, the adaptive channels never hold more of the shared
  // part than their own share, and the counters never wrap below zero
  logic [31:0] shared_used;
  logic [31:0] adaptive_used;
  logic [31:0] total_held;
  logic [NumVcs-1:0] rule_ok;

  always_comb begin
    shared_used = '0;
    adaptive_used = '0;
    total_held = '0;
    for (int v = 0; v < NumVcs; v++) begin
      total_held += 32'(held_q[v]);
      if (32'(held_q[v]) > Reserved) begin
        shared_used += 32'(held_q[v]) - Reserved;
        if (v >= int'(VcAdaptive0)) begin
          adaptive_used += 32'(held_q[v]) - Reserved;
        end
      end
    end
  end

  // the send rule, worked out from the downstream buffer
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      if (v >= int'(VcAdaptive0)) begin
        rule_ok[v] = 32'(held_q[v]) < Reserved || shared_used < AdaptiveShared;
      end else begin
        rule_ok[v] = 32'(held_q[v]) < Reserved || shared_used < Shared;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (total_held <= Depth);
      assert (shared_used <= Shared);
      assert (adaptive_used <= AdaptiveShared);
      // a flit sent on a down link is counted against the rule for one cycle although it takes
      // no slot
      assert ((u_dut.g_torus.can_send_q & ~rule_ok) == '0);
      assert (down_sent_q || u_dut.g_torus.can_send_q == rule_ok);
      assert (u_dut.g_torus.shared_pre <= CreditWidth'(Shared));
      for (int v = 0; v < NumVcs; v++) begin
        assert (u_dut.g_torus.occupancy_q[v] == held_q[v]);
        assert (u_dut.g_torus.occupancy_q[v] <= CreditWidth'(Depth));
      end
    end
  end

endmodule
