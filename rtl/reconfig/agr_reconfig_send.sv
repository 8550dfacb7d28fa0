module agr_reconfig_send
  import agr_pkg::*;
#(
    parameter type notice_t = agr_notice_t,
    parameter type req_t = agr_alloc_req_t,
    parameter type grant_t = agr_grant_t,
    parameter type xbar_in_t = agr_xbar_in_t,
    parameter int unsigned NumNew = NumTorusPorts + 1,
    parameter int unsigned AckDepth = 4
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic       [ TimeoutWidth-1:0]                    resend_timeout_i,
    input  agr_epoch_t                                        active_i,
    input  logic                                              active_valid_i,
    input  logic       [NumTorusPorts-1:0]                    live_ports_i,
    // channel 0 free with a credit on a live port that is not declared, a cycle ago and now
    input  logic       [NumTorusPorts-1:0]                    ready_ports_i,
    input  logic       [NumTorusPorts-1:0]                    send_ports_i,
    // ports declared now or before
    input  logic       [NumTorusPorts-1:0]                    closed_ports_i,
    // the same without this cycle's far-end declarations, for the request
    input  logic       [NumTorusPorts-1:0]                    request_closed_i,
    input  logic       [NumTorusPorts-1:0]                    declare_now_i,
    // acknowledgments owed and received
    input  logic       [NumTorusPorts-1:0]                    ack_owed_i,
    input  notice_t    [NumTorusPorts-1:0]                    ack_notice_i,
    input  logic       [NumTorusPorts-1:0]                    ack_seen_i,
    // acknowledgment owed by a lookup decided in this cycle, queued after the arrival's
    input  logic       [NumTorusPorts-1:0]                    late_ack_owed_i,
    input  notice_t                                           late_ack_notice_i,
    // oldest queued notice of the record
    input  logic                                              record_valid_i,
    input  notice_t                                           record_notice_i,
    input  logic       [NumTorusPorts-1:0]                    record_ports_i,
    input  logic                                              record_retire_i,
    input  logic                                              record_resend_i,
    output logic                                              record_take_o,
    input  logic       [NumTorusPorts-1:0]                    expected_ports_i,
    output logic       [NumTorusPorts-1:0]                    resend_ports_o,
    // notice in allocation, the ports it was sent on and those it goes back to the record for
    output logic                                              done_valid_o,
    output notice_t                                           done_notice_o,
    output logic       [NumTorusPorts-1:0]                    done_sent_o,
    output logic       [NumTorusPorts-1:0]                    done_return_o,
    output logic       [NumTorusPorts-1:0]                    busy_ports_o,
    // notices recorded in this cycle, which may go out at once
    input  logic       [       NumNew-1:0]                    new_valid_i,
    input  notice_t    [       NumNew-1:0]                    new_notice_i,
    input  logic       [       NumNew-1:0][NumTorusPorts-1:0] new_ports_i,
    output logic       [       NumNew-1:0][NumTorusPorts-1:0] new_taken_o,
    // input 7 of the switch
    output req_t                                              alloc_req_o,
    // verilator lint_off UNUSEDSIGNAL
    // a multicast grant names no single output, only its valid bit is used
    input  grant_t                                            grant_i,
    // verilator lint_on UNUSEDSIGNAL
    output xbar_in_t                                          xbar_o,
    output logic       [NumTorusPorts-1:0]                    sent_ports_o
);

  localparam int unsigned AckPtrWidth = $clog2(AckDepth);
  localparam int unsigned AckCountWidth = $clog2(AckDepth + 1);

  function automatic agr_control_flit_t control_flit(notice_t notice, agr_control_kind_e kind);
    agr_control_flit_t flit;
    flit = '0;
    flit.kind = kind;
    flit.epoch = notice.epoch;
    flit.origin = notice.origin;
    flit.origin_port = notice.origin_port;
    flit.fault = notice.fault;
    flit.last_seq = notice.last_seq;
    return flit;
  endfunction

  // chosen flit, in allocation
  logic req_valid_q;
  logic req_notice_q;
  logic [NumTorusPorts-1:0] req_ports_q;

  // acknowledgments owed, one queue per port
  notice_t [NumTorusPorts-1:0][AckDepth-1:0] ack_queue_q;
  logic [NumTorusPorts-1:0][AckPtrWidth-1:0] ack_head_q;
  logic [NumTorusPorts-1:0][AckPtrWidth-1:0] ack_tail_q;
  logic [NumTorusPorts-1:0][AckCountWidth-1:0] ack_count_q;
  logic [NumTorusPorts-1:0] ack_accepted;
  logic [NumTorusPorts-1:0] ack_push;
  logic [NumTorusPorts-1:0] late_accepted;
  logic [NumTorusPorts-1:0] late_push;
  logic [NumTorusPorts-1:0] ack_pop;
  logic [NumTorusPorts-1:0] ack_waiting;

  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      ack_accepted[p] = ack_owed_i[p] && ack_count_q[p] != AckCountWidth'(AckDepth);
      ack_push[p] = ack_accepted[p] && !declare_now_i[p];
      late_accepted[p] = late_ack_owed_i[p] &&
          ack_count_q[p] + AckCountWidth'(ack_push[p]) < AckCountWidth'(AckDepth);
      late_push[p] = late_accepted[p] && !declare_now_i[p];
      // an acknowledgment in allocation leaves its queue only when it is granted
      ack_waiting[p] = ack_count_q[p] != '0 && ready_ports_i[p] &&
          !(req_valid_q && !req_notice_q && req_ports_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_head_q  <= '0;
      ack_tail_q  <= '0;
      ack_count_q <= '0;
    end else begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (declare_now_i[p]) begin
          ack_head_q[p]  <= '0;
          ack_tail_q[p]  <= '0;
          ack_count_q[p] <= '0;
        end else begin
          ack_tail_q[p] <= ack_tail_q[p] + AckPtrWidth'(ack_push[p]) + AckPtrWidth'(late_push[p]);
          if (ack_pop[p]) begin
            ack_head_q[p] <= ack_head_q[p] + AckPtrWidth'(1);
          end
          ack_count_q[p] <= ack_count_q[p] + AckCountWidth'(ack_push[p]) +
              AckCountWidth'(late_push[p]) - AckCountWidth'(ack_pop[p]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (ack_push[p]) begin
        ack_queue_q[p][ack_tail_q[p]] <= ack_notice_i[p];
      end
      if (late_push[p]) begin
        ack_queue_q[p][ack_tail_q[p]+AckPtrWidth'(ack_push[p])] <= late_ack_notice_i;
      end
    end
  end

  // round robin over ports with an acknowledgment to send
  logic [NumTorusPorts-1:0] ack_mask_q;
  logic [NumTorusPorts-1:0] ack_pick;

  agr_rr_arbiter #(
      .NumReq(NumTorusPorts)
  ) u_ack_arbiter (
      .req_i  (ack_waiting),
      .mask_i (ack_mask_q),
      .grant_o(ack_pick)
  );

  // first notice recorded in this cycle that can go out
  logic [NumNew-1:0] new_ready;
  logic [NumNew-1:0] new_pick;

  always_comb begin
    for (int k = 0; k < NumNew; k++) begin
      new_ready[k] = new_valid_i[k] && |(new_ports_i[k] & ready_ports_i);
    end
    new_pick = new_ready & (~new_ready + NumNew'(1));
  end

  // request register, stage 2
  agr_control_flit_t req_flit;
  agr_control_flit_t base_flit_q;
  notice_t [NumNew-1:0] new_notice_q;
  logic [NumNew-1:0] new_pick_q;
  logic [NumTorusPorts-1:0] req_ports;
  logic [NumTorusPorts-1:0] req_failed;
  logic [NumTorusPorts-1:0] req_left;
  logic req_done;
  logic load;
  logic choose_record, choose_new, choose_ack;
  logic [NumTorusPorts-1:0] new_ports_taken;

  // A commit that drops the notice's entry withdraws the request in the same cycle, so the
  // notice's epoch is kept in a register of its own for the compare. A notice taken from an entry
  // dropped in the cycle it was chosen is withdrawn by a flag, because the next active epoch says
  // nothing about that entry.
  agr_epoch_t req_epoch_q;
  agr_epoch_t new_epoch;

  always_comb begin
    new_epoch = '0;
    for (int k = 0; k < NumNew; k++) begin
      new_epoch |= new_pick[k] ? new_notice_i[k].epoch : '0;
    end
  end

  logic req_gone_q;
  logic req_dropped;

  assign req_dropped = req_notice_q && (req_gone_q || (active_valid_i && !epoch_ahead(
      req_epoch_q, active_i
  )));

  // The request names the chosen ports from registers, because the allocator's arbiters all wait
  // on it. A port without a credit in this cycle stops the grant for one cycle. It leaves the
  // request, its notice goes back to the record and its acknowledgment stays in the queue, and
  // the rest is asked for again in the next cycle, so no port holds the others longer. Nothing
  // is chosen in that cycle, so that no younger notice can pass the one going back. A port that
  // is no longer live or is declared leaves in the same way.
  assign req_ports = req_valid_q && !req_dropped ?
      req_ports_q & ~request_closed_i & live_ports_i : '0;
  assign req_failed = req_ports & ~send_ports_i;
  assign req_done = grant_i.valid || req_ports == '0;
  assign load = !req_valid_q || req_done;
  assign req_left = req_dropped ? req_ports_q : req_ports_q & ~send_ports_i;

  assign choose_record = record_valid_i;
  assign choose_new = !record_valid_i && |new_ready;
  assign choose_ack = !record_valid_i && !(|new_ready) && |ack_waiting;
  assign record_take_o = load && choose_record;

  always_comb begin
    for (int k = 0; k < NumNew; k++) begin
      new_taken_o[k] = (load && choose_new && new_pick[k]) ? new_ports_i[k] & ready_ports_i : '0;
    end
    new_ports_taken = '0;
    for (int k = 0; k < NumNew; k++) begin
      new_ports_taken |= new_taken_o[k];
    end
    for (int p = 0; p < NumTorusPorts; p++) begin
      ack_pop[p] = grant_i.valid && !req_notice_q && req_ports[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_notice_q <= 1'b0;
      req_ports_q  <= '0;
      req_gone_q   <= 1'b0;
      ack_mask_q   <= '1;
    end else if (!load) begin
      req_ports_q <= req_ports_q & ~req_left;
    end else begin
      req_valid_q  <= choose_record || choose_new || choose_ack;
      req_notice_q <= !choose_ack;
      req_ports_q  <= '0;
      req_gone_q   <= choose_record && record_retire_i;
      if (choose_record) begin
        req_ports_q <= record_ports_i;
      end else if (choose_new) begin
        req_ports_q <= new_ports_taken;
      end else if (choose_ack) begin
        req_ports_q <= ack_pick;
        ack_mask_q  <= ~((ack_pick << 1) - NumTorusPorts'(1));
      end
    end
  end

  // new notices are kept whole and chosen after the register, which keeps the record
  // lookup behind new_pick off the path into the flit data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_pick_q <= '0;
    end else if (load) begin
      new_pick_q <= choose_new ? new_pick : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      new_notice_q <= new_notice_i;
      req_epoch_q  <= record_valid_i ? record_notice_i.epoch : new_epoch;
      if (record_valid_i) begin
        base_flit_q <= control_flit(record_notice_i, ControlNotice);
        base_flit_q.resend <= record_resend_i;
      end else begin
        for (int p = 0; p < NumTorusPorts; p++) begin
          if (ack_pick[p]) begin
            base_flit_q <= control_flit(ack_queue_q[p][ack_head_q[p]], ControlAck);
          end
        end
      end
    end
  end

  always_comb begin
    req_flit = base_flit_q;
    for (int k = 0; k < NumNew; k++) begin
      if (new_pick_q[k]) begin
        req_flit = control_flit(new_notice_q[k], ControlNotice);
      end
    end
  end

  always_comb begin
    alloc_req_o = '0;
    alloc_req_o.valid = req_valid_q && req_ports != '0;
    alloc_req_o.head = 1'b1;
    alloc_req_o.tail = 1'b1;
    alloc_req_o.route.min_ports = req_ports;
  end

  assign sent_ports_o = grant_i.valid ? req_ports : '0;

  // the record sets the sent ports expected and queues the others again, except declared ones
  always_comb begin
    done_valid_o = req_valid_q && req_notice_q;
    done_notice_o = '0;
    done_notice_o.epoch = req_flit.epoch;
    done_notice_o.origin = req_flit.origin;
    done_notice_o.origin_port = req_flit.origin_port;
    done_notice_o.fault = req_flit.fault;
    done_notice_o.last_seq = req_flit.last_seq;
    done_sent_o = done_valid_o ? sent_ports_o : '0;
    done_return_o = done_valid_o ? req_left & ~request_closed_i : '0;
  end

  // a notice withdrawn by this cycle's commit counts as its entry does, until the cycle ends
  assign busy_ports_o = done_valid_o && !req_gone_q ? req_ports_q : '0;

  // crossbar, stage 3
  logic xbar_valid_q;
  agr_control_flit_t xbar_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xbar_valid_q <= 1'b0;
    end else begin
      xbar_valid_q <= grant_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_i.valid) begin
      xbar_flit_q <= req_flit;
    end
  end

  always_comb begin
    xbar_o = '0;
    xbar_o.valid = xbar_valid_q;
    xbar_o.flit.ftype = FlitHeadTail;
    xbar_o.flit.vc = VcControl;
    xbar_o.flit.data = xbar_flit_q;
  end

  // resend timers, restarted by every notice sent and acknowledgment received on the port
  logic [NumTorusPorts-1:0][TimeoutWidth-1:0] timer_q;

  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      resend_ports_o[p] = expected_ports_i[p] && live_ports_i[p] && !closed_ports_i[p] &&
          resend_timeout_i != '0 && timer_q[p] >= resend_timeout_i - TimeoutWidth'(1) &&
          !(req_notice_q && sent_ports_o[p]) && !ack_seen_i[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (!expected_ports_i[p] || !live_ports_i[p] || closed_ports_i[p] || resend_ports_o[p] ||
            (req_notice_q && sent_ports_o[p]) || ack_seen_i[p]) begin
          timer_q[p] <= '0;
        end else if (timer_q[p] != '1) begin
          timer_q[p] <= timer_q[p] + TimeoutWidth'(1);
        end
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property ($onehot0({choose_record, choose_new, choose_ack}))
  else $error("agr_reconfig_send: more than one source chosen");

  assert property (grant_i.valid |-> alloc_req_o.valid)
  else $error("agr_reconfig_send: grant without a request");

  assert property (alloc_req_o.valid && !grant_i.valid |=> req_valid_q && $stable(req_flit))
  else $error("agr_reconfig_send: request changed before its grant");

  assert property (alloc_req_o.valid && req_failed == '0 |-> grant_i.valid)
  else $error("agr_reconfig_send: request refused while every port it names can send");

  assert property (req_valid_q && !load |=> (req_ports_q & ~$past(req_ports_q)) == '0)
  else $error("agr_reconfig_send: port added to a waiting request");

  assert property (req_dropped |-> !alloc_req_o.valid)
  else $error("agr_reconfig_send: notice of a dropped entry still in allocation");

  assert property (done_valid_o && !load |=> (req_ports_q & ~$past(send_ports_i)) == '0)
  else $error("agr_reconfig_send: port that cannot send kept in a waiting request");

  assert property ((done_sent_o & done_return_o) == '0)
  else $error("agr_reconfig_send: notice both sent and queued again on a port");

  assert property (record_take_o |-> (record_ports_i & ~ready_ports_i) == '0)
  else $error("agr_reconfig_send: notice taken for a port that cannot send");

  assert property ((sent_ports_o & ~send_ports_i) == '0)
  else $error("agr_reconfig_send: control flit sent without channel-0 credit");

  for (genvar p = 0; p < NumTorusPorts; p++) begin : g_port_checks
    assert property (ack_count_q[p] <= AckCountWidth'(AckDepth))
    else $error("agr_reconfig_send: acknowledgment queue overrun");
    assert property (ack_pop[p] |-> ack_count_q[p] != '0)
    else $error("agr_reconfig_send: pop of an empty acknowledgment queue");
  end

  assert property ($onehot0(new_pick))
  else $error("agr_reconfig_send: two new notices picked");

  assert property ($onehot0(new_pick_q))
  else $error("agr_reconfig_send: two new notices held");
`endif

endmodule
