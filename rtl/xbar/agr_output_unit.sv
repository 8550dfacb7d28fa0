module agr_output_unit
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    // eject and drain outputs have a plain credit counter on channel 0
    parameter bit Sink = 1'b0,
    // the drain output also takes discarded packets on channel 1, which needs no credit
    parameter bit DiscardChannel = 1'b0,
    parameter type flit_t = agr_flit_t,
    localparam int unsigned CreditWidth = $clog2(Cfg.BufDepth + 1)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // link
    input  logic                                    link_up_i,
    input  logic                                    tx_ready_i,
    input  logic  [     NumVcs-1:0]                 tx_store_ok_i,
    input  logic  [     NumVcs-1:0][FreedWidth-1:0] credit_return_i,
    input  logic                                    credit_reset_i,
    input  logic                                    sink_credit_i,
    // allocation, cycle 2
    output logic  [     NumVcs-1:0]                 avail_o,
    output logic  [     NumVcs-1:0]                 send_ok_o,
    output logic  [CreditWidth-1:0]                 free_credits_o,
    input  logic                                    send_valid_i,
    input  logic  [    VcWidth-1:0]                 send_vc_i,
    input  logic                                    send_new_i,
    input  logic                                    send_tail_i,
    // crossbar, cycle 3
    input  logic                                    xbar_valid_i,
    input  flit_t                                   xbar_flit_i,
    output logic                                    tx_valid_o,
    output flit_t                                   tx_flit_o
);

  // channel of the flit this output would send, known before the grant stands
  logic [NumVcs-1:0] sent_vc;
  logic [NumVcs-1:0] increment;

  // flits sent while the link is down stay in the retry store and take no downstream slot, but
  // a link that is up sends whatever the port's registers say, so its flits always count
  always_comb begin
    sent_vc   = NumVcs'((2 ** VcWidth)'(1) << send_vc_i);
    increment = send_valid_i && link_up_i ? sent_vc : '0;
  end

  if (!Sink) begin : g_torus
    localparam int unsigned Reserved = Cfg.BufReserved;
    localparam int unsigned Shared = Cfg.BufDepth - NumVcs * Cfg.BufReserved;
    // the adaptive channels stop short of the last shared slots, which stay for escape and control
    localparam int unsigned AdaptiveShared = Shared - Cfg.BufEscapeShare;
    localparam logic [NumVcs-1:0] AdaptiveMask = NumVcs'({NumVcs - int'(VcAdaptive0) {1'b1}}) << VcAdaptive0;

    logic [NumVcs-1:0][CreditWidth-1:0] occupancy_q, occupancy_d, occupancy_pre;
    logic [NumVcs-1:0] free_q, free_d;
    logic [NumVcs-1:0] can_send_q, can_send_d;
    logic [NumVcs-1:0] open_q;
    logic down_q;
    logic [NumVcs-1:0] low_now, low_after;
    logic [CreditWidth-1:0] shared_pre;
    logic [CreditWidth-1:0] ranking_shared;
    logic [CreditWidth-1:0] ranking_reserved_free;
    logic shared_now, shared_after;
    logic adaptive_now, adaptive_after;

    // occupancy after this cycle's credits, before this cycle's flit
    always_comb begin
      shared_pre = '0;
      for (int v = 0; v < NumVcs; v++) begin
        if (credit_reset_i || CreditWidth'(credit_return_i[v]) > occupancy_q[v]) begin
          occupancy_pre[v] = '0;
        end else begin
          occupancy_pre[v] = occupancy_q[v] - CreditWidth'(credit_return_i[v]);
        end
        low_now[v]   = occupancy_pre[v] < CreditWidth'(Reserved);
        low_after[v] = occupancy_pre[v] + CreditWidth'(1) < CreditWidth'(Reserved);
        if (!low_now[v]) begin
          shared_pre += occupancy_pre[v] - CreditWidth'(Reserved);
        end
      end
      shared_now     = shared_pre < CreditWidth'(Shared);
      shared_after   = shared_pre + CreditWidth'(1) < CreditWidth'(Shared);
      adaptive_now   = shared_pre < CreditWidth'(AdaptiveShared);
      adaptive_after = shared_pre + CreditWidth'(1) < CreditWidth'(AdaptiveShared);
    end

    // the port ranking reads registered occupancy, a cycle old, to keep the credit return and
    // the grant off its path
    always_comb begin
      ranking_shared = '0;
      ranking_reserved_free = '0;
      for (int v = 0; v < NumVcs; v++) begin
        if (occupancy_q[v] >= CreditWidth'(Reserved)) begin
          ranking_shared += occupancy_q[v] - CreditWidth'(Reserved);
        end else if (AdaptiveMask[v]) begin
          ranking_reserved_free += CreditWidth'(Reserved) - occupancy_q[v];
        end
      end
    end

    // send_valid_i arrives last, so it only selects between precomputed results
    logic [NumVcs-1:0] can_send_idle, can_send_sent;

    // the channel also comes late, so the outcome is worked out for every channel it could be
    logic [NumVcs-1:0][NumVcs-1:0] can_send_each;

    always_comb begin
      can_send_sent = '0;
      for (int v = 0; v < NumVcs; v++) begin
        occupancy_d[v] = increment[v] ? occupancy_pre[v] + CreditWidth'(1) : occupancy_pre[v];
        if (AdaptiveMask[v]) begin
          can_send_idle[v] = low_now[v] || adaptive_now;
        end else begin
          can_send_idle[v] = low_now[v] || shared_now;
        end
        for (int sent = 0; sent < NumVcs; sent++) begin
          if (AdaptiveMask[v]) begin
            can_send_each[sent][v] = (sent == v ? low_after[v] : low_now[v])
                || (low_now[sent] ? adaptive_now : adaptive_after);
          end else begin
            can_send_each[sent][v] = (sent == v ? low_after[v] : low_now[v])
                || (low_now[sent] ? shared_now : shared_after);
          end
        end
      end
      for (int sent = 0; sent < NumVcs; sent++) begin
        can_send_sent |= sent_vc[sent] ? can_send_each[sent] : '0;
      end
      can_send_d = send_valid_i ? can_send_sent : can_send_idle;
    end

    // escape and control flits can fill the shared part past the adaptive limit
    logic [CreditWidth-1:0] ranking_adaptive_free;

    assign ranking_adaptive_free = ranking_shared < CreditWidth'(AdaptiveShared) ?
        CreditWidth'(AdaptiveShared) - ranking_shared : '0;
    assign free_credits_o = ranking_adaptive_free + ranking_reserved_free;

    // channel 0 carries single-flit packets and is never held
    always_comb begin
      free_d = free_q;
      if (send_valid_i && send_tail_i) begin
        free_d = free_q | sent_vc;
      end else if (send_valid_i && send_new_i) begin
        free_d = free_q & ~sent_vc;
      end
      free_d[VcControl] = 1'b1;
    end

    // the merged flop, for both outcomes of the send
    logic [NumVcs-1:0] free_idle, free_sent, open_d;

    always_comb begin
      free_idle = free_q;
      free_sent = send_tail_i ? free_q | sent_vc : send_new_i ? free_q & ~sent_vc : free_q;
      free_idle[VcControl] = 1'b1;
      free_sent[VcControl] = 1'b1;
      open_d = send_valid_i ? free_sent & can_send_sent : free_idle & can_send_idle;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        occupancy_q <= '0;
        free_q <= '1;
        can_send_q <= '1;
        open_q <= '1;
        down_q <= 1'b0;
      end else begin
        occupancy_q <= occupancy_d;
        free_q <= free_d;
        can_send_q <= can_send_d;
        open_q <= open_d;
        down_q <= !link_up_i;
      end
    end

    // free and credit are merged into one flop, because avail_o starts the allocation path
    assign avail_o   = open_q & tx_store_ok_i & {NumVcs{tx_ready_i}};
    // a held packet on a down link goes into the retry store without downstream credit; the
    // link state is taken a cycle late to keep it off the allocation path
    assign send_ok_o = (can_send_q | {NumVcs{down_q}}) & {NumVcs{tx_ready_i}};

    // verilator lint_off UNUSED
    // sink credits have no meaning on a torus output
    logic unused_sink;
    assign unused_sink = sink_credit_i;
    // verilator lint_on UNUSED

    initial begin
      assert (Cfg.BufEscapeShare < Shared)
      else $fatal(1, "agr_output_unit: the adaptive channels must keep a shared slot");
    end

`ifndef SYNTHESIS
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send_valid_i |-> (can_send_q[send_vc_i] || down_q) && tx_ready_i);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send_valid_i && send_new_i |-> free_q[send_vc_i] && tx_store_ok_i[send_vc_i]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send_valid_i && !send_new_i && send_vc_i != VcControl |-> !free_q[send_vc_i]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) send_valid_i |-> send_vc_i < VcWidth'(NumVcs));
    for (genvar v = 0; v < NumVcs; v++) begin : g_checks
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !credit_reset_i |-> CreditWidth'(credit_return_i[v]) <= occupancy_q[v]);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          occupancy_q[v] <= CreditWidth'(Cfg.BufDepth));
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) shared_pre <= CreditWidth'(Shared));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send_valid_i && !down_q && AdaptiveMask[send_vc_i] && !low_now[send_vc_i]
        |-> adaptive_now);
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_q == (free_q & can_send_q));

    cover_shared_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) !shared_now);

    cover_adaptive_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) !adaptive_now && shared_now);

    cover_credit_reset_held :
    cover property (@(posedge clk_i) disable iff (!rst_ni) credit_reset_i && occupancy_q != '0);
`endif
  end else begin : g_sink
    localparam int unsigned SinkWidth = $clog2(Cfg.EjectDepth + 1);

    logic [SinkWidth-1:0] credit_q, credit_d, credit_pre, credit_used;
    logic [1:0] free_q, free_d;
    logic can_send_q, can_send_d;
    logic [1:0] open_q, open_d;
    logic [1:0] free_idle, free_sent;
    logic can_send_idle, can_send_sent;
    logic credit_send, credit_sent;

    // the late send only selects between counts worked out ahead
    assign credit_send = send_valid_i && (!DiscardChannel || send_vc_i == VcControl);
    assign credit_pre = credit_q + SinkWidth'(sink_credit_i);
    assign credit_used = credit_pre - SinkWidth'(1);
    assign credit_d = credit_send ? credit_used : credit_pre;
    assign credit_sent = !DiscardChannel || send_vc_i == VcControl;
    assign can_send_idle = credit_pre != '0;
    assign can_send_sent = credit_sent ? credit_pre > SinkWidth'(1) : can_send_idle;
    assign can_send_d = send_valid_i ? can_send_sent : can_send_idle;

    always_comb begin
      free_d = free_q;
      for (int c = 0; c < 2; c++) begin
        if (send_valid_i && send_vc_i == VcWidth'(c)) begin
          if (send_tail_i) begin
            free_d[c] = 1'b1;
          end else if (send_new_i) begin
            free_d[c] = 1'b0;
          end
        end
      end
      if (!DiscardChannel) begin
        free_d[1] = 1'b1;
      end
    end

    always_comb begin
      free_idle = free_q;
      free_sent = free_q;
      for (int c = 0; c < 2; c++) begin
        if (send_vc_i == VcWidth'(c)) begin
          if (send_tail_i) begin
            free_sent[c] = 1'b1;
          end else if (send_new_i) begin
            free_sent[c] = 1'b0;
          end
        end
      end
      open_d = send_valid_i ? {DiscardChannel && free_sent[1], free_sent[0] && can_send_sent} :
          {DiscardChannel && free_idle[1], free_idle[0] && can_send_idle};
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q <= SinkWidth'(Cfg.EjectDepth);
        free_q <= '1;
        can_send_q <= Cfg.EjectDepth != 0;
        open_q <= {DiscardChannel, Cfg.EjectDepth != 0};
      end else begin
        credit_q <= credit_d;
        free_q <= free_d;
        can_send_q <= can_send_d;
        open_q <= open_d;
      end
    end

    always_comb begin
      avail_o = '0;
      send_ok_o = '0;
      avail_o[VcControl] = open_q[0];
      send_ok_o[VcControl] = can_send_q;
      avail_o[VcEscape] = open_q[1];
      send_ok_o[VcEscape] = DiscardChannel;
    end

    assign free_credits_o = '0;

    // verilator lint_off UNUSED
    // a sink has no link behind it
    logic unused_link;
    assign unused_link = link_up_i ^ tx_ready_i ^ (^tx_store_ok_i) ^ (^credit_return_i)
        ^ credit_reset_i ^ (^increment) ^ (^sent_vc);
    // verilator lint_on UNUSED

`ifndef SYNTHESIS
    assert property (@(posedge clk_i) disable iff (!rst_ni) credit_send |-> can_send_q);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send_valid_i |-> send_vc_i == VcControl || DiscardChannel && send_vc_i == VcEscape);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send_valid_i && send_new_i |-> free_q[send_vc_i[0]]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send_valid_i && !send_new_i |-> !free_q[send_vc_i[0]]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= SinkWidth'(Cfg.EjectDepth));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_q == {DiscardChannel && free_q[1], free_q[0] && can_send_q});
`endif
  end

  // output register, cycle 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_o <= 1'b0;
    end else begin
      tx_valid_o <= xbar_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (xbar_valid_i) begin
      tx_flit_o <= xbar_flit_i;
    end
  end

endmodule
