module agr_reconfig
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type req_t = agr_alloc_req_t,
    parameter type grant_t = agr_grant_t,
    parameter type xbar_in_t = agr_xbar_in_t,
    parameter type flit_t = agr_flit_t,
    parameter type map_op_t = agr_map_op_t,
    parameter type map_field_t = agr_map_field_t,
    localparam int unsigned LostWidth = 5,
    localparam int unsigned CounterWidth = Cfg.CounterWidth
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // only the coordinates, torus size, protocol and resend time-out are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  agr_csr_cfg_t                                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  agr_epoch_t                                         active_epoch_i,
    input  logic                                               active_valid_i,
    input  logic                                               raise_valid_i,
    input  agr_epoch_t                                         raise_epoch_i,
    // links
    input  logic             [NumTorusPorts-1:0]               live_ports_i,
    input  agr_link_status_t [NumTorusPorts-1:0]               link_status_i,
    input  logic             [NumTorusPorts-1:0]               link_down_i,
    input  logic             [NumTorusPorts-1:0][SeqWidth-1:0] last_rx_seq_i,
    input  logic             [NumTorusPorts-1:0]               fault_declare_i,
    output logic             [NumTorusPorts-1:0]               link_declare_o,
    output logic             [NumTorusPorts-1:0]               far_notice_o,
    output logic             [NumTorusPorts-1:0][SeqWidth-1:0] far_seq_o,
    // control flits of the torus inputs, stage 1
    input  logic             [NumTorusPorts-1:0]               control_valid_i,
    input  flit_t            [NumTorusPorts-1:0]               control_flit_i,
    // input 7 of the switch
    input  logic             [NumTorusPorts-1:0]               control_avail_i,
    output req_t                                               alloc_req_o,
    input  grant_t                                             grant_i,
    output xbar_in_t                                           xbar_o,
    // link map
    output logic                                               map_op_valid_o,
    input  logic                                               map_op_ready_i,
    output map_op_t                                            map_op_o,
    input  logic                                               map_op_done_i,
    input  map_field_t                                         map_op_field_i,
    input  map_field_t       [NumTorusPorts-1:0]               map_op_row_i,
    // window, events
    output agr_window_t                                        window_o,
    // notices and declarations taken by the window this cycle, for the protocol selector
    output logic             [  NumTorusPorts:0]               heard_o,
    output logic                                               declared_o,
    output logic                                               second_epoch_o,
    output logic                                               flood_busy_o,
    output agr_event_t                                         event_o,
    input  logic                                               event_ready_i,
    output logic             [    LostWidth-1:0]               event_lost_o,
    output logic             [ CounterWidth-1:0]               deferred_o
);

  localparam int unsigned NumNew = NumTorusPorts + 3;
  localparam int unsigned LookupSlot = NumTorusPorts;
  localparam int unsigned DeclareSlot = NumTorusPorts + 1;
  localparam int unsigned OwedSlot = NumTorusPorts + 2;
  localparam int unsigned NumDefer = NumTorusPorts + 1;
  localparam int unsigned CountWidth = $clog2(Cfg.RecordDepth + 1);

  // helpers, each reads only some bits of its argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_key(agr_notice_t a, agr_notice_t b);
    return a.epoch == b.epoch && a.origin == b.origin && a.origin_port == b.origin_port;
  endfunction

  function automatic agr_notice_t notice_of(agr_control_flit_t flit);
    agr_notice_t notice;
    notice.epoch = flit.epoch;
    notice.origin = flit.origin;
    notice.origin_port = flit.origin_port;
    notice.fault = flit.fault;
    notice.last_seq = flit.last_seq;
    return notice;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // epochs, none active before the first commit
  agr_epoch_t active;
  logic active_valid;
  logic window_open;
  logic window_was_open;
  agr_protocol_e protocol;
  agr_epoch_t report;
  agr_epoch_t report_next;
  logic report_valid;
  logic report_far;

  assign active = active_epoch_i;
  assign active_valid = active_valid_i;

  // neighbour on every port, with the torus wraparound
  agr_node_t [NumTorusPorts-1:0] neighbour;

  for (genvar p = 0; p < NumTorusPorts; p++) begin : g_neighbour
    assign neighbour[p] = torus_neighbour(cfg_i.node, PortWidth'(p), cfg_i.dim_last);
  end

  // arrivals
  agr_control_flit_t [NumTorusPorts-1:0] arrival_flit;
  agr_notice_t [NumTorusPorts-1:0] arrival;
  logic [NumTorusPorts-1:0] arrival_notice;
  logic [NumTorusPorts-1:0] arrival_ack;
  logic [NumTorusPorts-1:0] arrival_ahead;
  logic [NumTorusPorts-1:0] arrival_hit;
  logic [NumTorusPorts-1:0] arrival_twin;
  logic [NumTorusPorts-1:0] arrival_resend;
  logic [NumTorusPorts-1:0] arrival_first;
  logic deferring;
  logic [NumTorusPorts-1:0] arrival_lookup;
  logic [NumTorusPorts-1:0] arrival_slot;
  logic [NumTorusPorts-1:0] arrival_refused;
  logic [NumTorusPorts-1:0] arrival_new;
  logic [NumTorusPorts-1:0] arrival_seen;
  logic [NumTorusPorts-1:0] arrival_old;
  logic [NumTorusPorts-1:0] arrival_recorded;
  logic [NumTorusPorts-1:0] arrival_full;
  logic [NumTorusPorts-1:0] arrival_accepted;

  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      arrival_flit[p] = agr_control_flit_t'(control_flit_i[p].data);
      arrival[p] = notice_of(arrival_flit[p]);
      arrival_notice[p] = control_valid_i[p] && arrival_flit[p].kind == ControlNotice;
      arrival_ack[p] = control_valid_i[p] && arrival_flit[p].kind == ControlAck;
      arrival_ahead[p] = !active_valid || epoch_ahead(arrival[p].epoch, active);
      arrival_resend[p] = arrival_flit[p].resend;
      // while the node defers every copy that misses is looked up
      arrival_first[p] = !arrival_resend[p] && !deferring;
    end
    // a first copy seen on a lower port, or on any other port for a looked-up copy, makes a
    // copy seen
    for (int p = 0; p < NumTorusPorts; p++) begin
      arrival_twin[p] = 1'b0;
      for (int q = 0; q < NumTorusPorts; q++) begin
        if (q != p && (q < p || !arrival_first[p])) begin
          arrival_twin[p] |= arrival_notice[q] && arrival_first[q] &&
              same_key(arrival[q], arrival[p]);
        end
      end
    end
  end

  assign arrival_new = arrival_notice & arrival_ahead & ~arrival_hit & ~arrival_twin &
      arrival_first;
  assign arrival_seen = arrival_notice & arrival_ahead & (arrival_hit | arrival_twin);
  assign arrival_old = arrival_notice & ~arrival_ahead;
  assign arrival_lookup = arrival_notice & arrival_ahead & ~arrival_hit & ~arrival_twin &
      ~arrival_first;

  // declarations
  logic [NumTorusPorts-1:0] closed_q, closed_d;
  logic [NumTorusPorts-1:0] closed;
  logic [NumTorusPorts-1:0] closed_early;
  logic [NumTorusPorts-1:0] declare_now;
  logic [NumTorusPorts-1:0] declare_soft;
  logic [NumTorusPorts-1:0] declare_far;
  logic [NumTorusPorts-1:0] declare_link;
  logic [NumTorusPorts-1:0] link_declare_q;
  logic [NumTorusPorts-1:0] declare_far_q;
  logic [NumTorusPorts-1:0] declare_drop;
  logic [NumTorusPorts-1:0] settle_q;
  logic [NumTorusPorts-1:0] waiting_q, waiting_d;
  logic [NumTorusPorts-1:0] up_q;
  logic [NumTorusPorts-1:0] far_pending_q;
  logic [NumTorusPorts-1:0] far_capture;
  logic [NumTorusPorts-1:0][SeqWidth-1:0] far_seq_q;
  agr_fault_kind_e [NumTorusPorts-1:0] fault_q;
  logic [NumTorusPorts-1:0] fixed_q;
  agr_epoch_t [NumTorusPorts-1:0] fixed_epoch_q;
  logic [NumTorusPorts-1:0] far_done_q;
  logic [NumTorusPorts:0][NumTorusPorts-1:0] names_far;
  logic [NumTorusPorts-1:0] far_seen;
  logic [NumTorusPorts-1:0] far_new;
  agr_notice_t [NumTorusPorts-1:0] far_notice;

  // notices heard in this cycle, the arrivals and a decided lookup
  agr_notice_t [NumTorusPorts:0] heard;
  logic [NumTorusPorts:0] heard_accepted;
  logic [NumTorusPorts:0] heard_recorded;
  agr_notice_t decide_key;
  logic decide_valid;
  logic decide_new;
  logic decide_seen;
  logic decide_accepted;
  logic [PortWidth-1:0] decide_port;

  assign heard = {decide_key, arrival};
  assign heard_accepted = {decide_accepted, arrival_accepted};

  // the far end of local port l is the neighbour there, on the opposite port
  always_comb begin
    for (int l = 0; l < NumTorusPorts; l++) begin
      far_seen[l] = 1'b0;
      far_new[l] = 1'b0;
      far_notice[l] = '0;
      for (int p = NumTorusPorts; p >= 0; p--) begin
        names_far[p][l] = heard[p].origin == neighbour[l] &&
            heard[p].origin_port == port_opposite(PortWidth'(l));
        if (heard_accepted[p] && names_far[p][l]) begin
          far_seen[l] = 1'b1;
          far_new[l] |= heard_recorded[p];
          far_notice[l] = heard[p];
        end
      end
    end
  end

  assign declare_link = link_down_i & ~closed_q;
  assign declare_soft = fault_declare_i & ~closed_q & ~declare_link & live_ports_i;
  assign declare_far = far_new & ~closed_q & ~declare_link & ~declare_soft & live_ports_i;
  assign declare_now = declare_link | declare_soft | declare_far;
  assign closed = closed_q | declare_now;

  // The choice of what to send, the request, the ports of new entries and the drop of queued
  // notices and owed acknowledgments see this cycle's link and software declarations, but a
  // far-end declaration only from the next cycle, because it waits for the record lookup. A
  // control flit granted in that cycle reaches the link after its declaration has taken it
  // down, so it is never transmitted.
  assign closed_early = closed_q | declare_link | declare_soft;
  assign declare_drop = declare_link | declare_soft | declare_far_q;

  // a port closes at its declaration and opens again when its link comes up after training
  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      closed_d[p] = closed[p] && !(link_status_i[p].up && !up_q[p]);
    end
  end

  // The notice of a software or far-end declaration is recorded two cycles later, once the
  // link is down and its last accepted sequence number can no longer move.
  logic [NumTorusPorts-1:0] declare_ready;
  logic [NumTorusPorts-1:0] declare_pick;
  logic declare_valid;
  logic declare_merge;
  agr_notice_t declare_notice;
  logic [NumTorusPorts-1:0] declare_ports;
  logic [NumNew-1:0] alloc_ok;
  logic [NumNew-1:0] taken;
  logic declare_held;
  logic declare_done;
  logic full_logged_q;

  // Before the first commit the node has no epoch to give its own notice, so the notice waits
  // for the far end's, which the far end's recovery needs, or for the first commit.
  logic [NumTorusPorts-1:0] declare_due;
  logic [NumTorusPorts-1:0] declare_hold;
  logic [NumTorusPorts-1:0] held_q;

  assign declare_due   = waiting_q | settle_q | declare_link | held_q;
  assign declare_hold  = active_valid ? '0 : ~(fixed_q & ~declare_link);
  assign declare_ready = declare_due & ~declare_hold;
  assign declare_pick  = declare_ready & (~declare_ready + NumTorusPorts'(1));
  assign declare_valid = |declare_ready;

  always_comb begin
    agr_fault_kind_e fault;
    logic fixed;
    agr_epoch_t fixed_epoch;
    logic [PortWidth-1:0] port;
    fault = FaultSoftware;
    fixed = 1'b0;
    fixed_epoch = '0;
    port = '0;
    for (int p = NumTorusPorts - 1; p >= 0; p--) begin
      if (declare_pick[p]) begin
        port = PortWidth'(p);
        fault = declare_link[p] ? link_status_i[p].cause : fault_q[p];
        fixed = !declare_link[p] && fixed_q[p];
        fixed_epoch = fixed_epoch_q[p];
      end
    end
    // the epoch comes from the registered pending and raised epochs, which keeps the record
    // lookup of the declared key off the path through this cycle's arrivals
    declare_merge = !fixed && report_far;
    declare_notice.epoch = fixed ? fixed_epoch : declare_merge ? report : report_next;
    declare_notice.origin = cfg_i.node;
    declare_notice.origin_port = port;
    declare_notice.fault = fault;
    declare_notice.last_seq = last_rx_seq_i[port];
    declare_ports = live_ports_i & ~closed_early & ~declare_pick;
  end

  assign declare_done = alloc_ok[DeclareSlot] || declare_held;

  always_comb begin
    waiting_d = declare_ready & closed;
    if (declare_done) begin
      waiting_d &= ~declare_pick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '0;
      link_declare_q <= '0;
      declare_far_q <= '0;
      settle_q <= '0;
      waiting_q <= '0;
      held_q <= '0;
      far_done_q <= '0;
      far_pending_q <= '0;
      up_q <= '0;
      full_logged_q <= 1'b0;
    end else begin
      closed_q <= closed_d;
      link_declare_q <= declare_soft | declare_far;
      declare_far_q <= declare_far;
      settle_q <= link_declare_q;
      waiting_q <= waiting_d;
      held_q <= declare_due & declare_hold & closed_d;
      far_done_q <= (far_done_q | far_notice_o) & closed_d;
      far_pending_q <= (far_pending_q | far_capture) & ~far_notice_o & closed_d;
      for (int p = 0; p < NumTorusPorts; p++) begin
        up_q[p] <= link_status_i[p].up;
      end
      if (declare_done) begin
        full_logged_q <= 1'b0;
      end else if (declare_valid) begin
        full_logged_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (declare_now[p]) begin
        fault_q[p] <= declare_link[p] ? link_status_i[p].cause : FaultSoftware;
        fixed_q[p] <= declare_far[p];
        fixed_epoch_q[p] <= far_notice[p].epoch;
      end else if (held_q[p] && far_new[p]) begin
        fixed_q[p] <= 1'b1;
        fixed_epoch_q[p] <= far_notice[p].epoch;
      end
      if (far_capture[p]) begin
        far_seq_q[p] <= far_notice[p].last_seq;
      end
    end
  end

  assign link_declare_o = link_declare_q;

  // The far end's notice is passed on once per down episode, and only after the link has
  // gone down, because a far-end declaration reaches the link a cycle later.
  always_comb begin
    for (int l = 0; l < NumTorusPorts; l++) begin
      far_capture[l]  = far_seen[l] && closed[l] && !far_done_q[l] && !far_pending_q[l];
      far_notice_o[l] = far_pending_q[l] && !link_status_i[l].up && !link_declare_q[l];
    end
  end

  assign far_seq_o = far_seq_q;

  // record
  logic [NumNew-1:0] alloc_valid;
  agr_notice_t [NumNew-1:0] alloc_notice;
  logic [NumNew-1:0][NumTorusPorts-1:0] alloc_ports;
  logic [NumNew-1:0][NumTorusPorts-1:0] alloc_taken;
  logic [NumTorusPorts-1:0] ready_ports;
  logic [NumTorusPorts-1:0] send_ports;
  logic [NumTorusPorts-1:0] avail_q;
  logic [NumTorusPorts-1:0] ack_seen;
  logic [NumNew-1:0] lookup_hit;
  logic [NumNew-1:0] record_hit;
  logic [NumNew-1:0] queue_hit;
  logic [NumNew-1:0] alloc_owed;
  logic [CountWidth-1:0] record_free;
  logic owed_valid;

  agr_notice_t owed_notice;
  logic record_valid;
  agr_notice_t record_notice;
  logic [NumTorusPorts-1:0] record_ports;
  logic record_retire;
  logic record_resend;
  logic record_take;
  logic [NumTorusPorts-1:0] expected_ports;
  logic [NumTorusPorts-1:0] queued_ports;
  logic [NumTorusPorts-1:0] resend_ports;
  logic done_valid;
  agr_notice_t done_notice;
  logic [NumTorusPorts-1:0] done_sent;
  logic [NumTorusPorts-1:0] done_return;
  logic [NumTorusPorts-1:0] busy_ports;
  logic [CountWidth-1:0] record_used;
  logic [Cfg.RecordDepth-1:0] entry_written;
  agr_notice_t [Cfg.RecordDepth-1:0] entry_notice;
  logic [Cfg.RecordDepth-1:0] entry_busy;
  logic free_hold;

  // A declaration can leave an entry with no port to wait for while the declared link still
  // delivers the flits it took. No entry is freed in those cycles, so that a neighbour's first
  // copy arriving then still finds its entry.
  assign free_hold = |(declare_drop | link_declare_q | settle_q);

  // The choice takes channel-0 credit as it stood a cycle earlier, so that the output state
  // drives few loads here. A port chosen without a credit leaves the flit in allocation, which
  // checks the credit of the cycle itself.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= '0;
    end else begin
      avail_q <= control_avail_i;
    end
  end

  assign ready_ports = avail_q & live_ports_i & ~closed_early;
  assign send_ports = control_avail_i & live_ports_i & ~closed_early;
  assign ack_seen = arrival_ack & ~closed_early;

  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      alloc_valid[p]  = arrival_new[p];
      alloc_notice[p] = arrival[p];
      alloc_ports[p]  = live_ports_i & ~closed_early & ~(NumTorusPorts'(1) << p);
    end
    alloc_valid[LookupSlot]   = decide_new;
    alloc_notice[LookupSlot]  = decide_key;
    alloc_ports[LookupSlot]   = live_ports_i & ~closed_early & ~(NumTorusPorts'(1) << decide_port);
    alloc_valid[DeclareSlot]  = declare_valid && !declare_held;
    alloc_notice[DeclareSlot] = declare_notice;
    alloc_ports[DeclareSlot]  = declare_ports;
    alloc_valid[OwedSlot]     = owed_valid && !lookup_hit[OwedSlot];
    alloc_notice[OwedSlot]    = owed_notice;
    alloc_ports[OwedSlot]     = live_ports_i & ~closed_early;
    alloc_owed                = NumNew'(1) << OwedSlot;
  end

  assign lookup_hit = record_hit | queue_hit;

  assign arrival_hit = lookup_hit[NumTorusPorts-1:0];
  assign declare_held = lookup_hit[DeclareSlot];
  assign arrival_recorded = taken[NumTorusPorts-1:0];
  assign arrival_full = arrival_new & ~arrival_recorded;
  assign arrival_accepted = arrival_notice & arrival_ahead & ~arrival_full & ~arrival_lookup;
  assign heard_recorded = {taken[LookupSlot], arrival_recorded};
  assign decide_accepted = decide_valid && (!active_valid || epoch_ahead(
      decide_key.epoch, active
  )) && !(decide_new && !taken[LookupSlot]);

  // resends that missed the record go to their port's lookup slot, or are refused when it is
  // occupied
  logic [NumTorusPorts-1:0] slot_busy;
  logic map_busy;
  logic defer_write_valid;
  map_op_t defer_write_op;
  logic defer_write_issue;
  logic defer_write_done;
  logic owed_op_valid;
  map_op_t owed_op;
  logic owed_op_issue;
  logic owed_op_done;
  logic [NumDefer-1:0] deferred;
  logic defer_busy;

  assign arrival_slot = arrival_lookup & ~slot_busy & ~declare_drop;
  assign arrival_refused = arrival_lookup & slot_busy;

  agr_reconfig_map #(
      .Cfg        (Cfg),
      .map_op_t   (map_op_t),
      .map_field_t(map_field_t)
  ) u_map (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active),
      .active_valid_i (active_valid),
      .dim_last_i     (cfg_i.dim_last),
      .entry_written_i(entry_written),
      .entry_notice_i (entry_notice),
      .entry_busy_o   (entry_busy),
      .slot_take_i    (arrival_slot),
      .slot_notice_i  (arrival),
      .slot_drop_i    (declare_drop),
      .slot_busy_o    (slot_busy),
      .decide_key_o   (decide_key),
      .decide_hit_i   (lookup_hit[LookupSlot]),
      .arrival_i      (arrival),
      .arrival_new_i  (arrival_new),
      .decide_valid_o (decide_valid),
      .decide_port_o  (decide_port),
      .decide_new_o   (decide_new),
      .decide_seen_o  (decide_seen),
      .defer_valid_i  (defer_write_valid),
      .defer_op_i     (defer_write_op),
      .defer_issue_o  (defer_write_issue),
      .defer_done_o   (defer_write_done),
      .owed_valid_i   (owed_op_valid),
      .owed_op_i      (owed_op),
      .owed_issue_o   (owed_op_issue),
      .owed_done_o    (owed_op_done),
      .map_op_valid_o (map_op_valid_o),
      .map_op_ready_i (map_op_ready_i),
      .map_op_o       (map_op_o),
      .map_op_done_i  (map_op_done_i),
      .map_op_field_i (map_op_field_i),
      .busy_o         (map_busy)
  );

  // deferral of new notices the record cannot take, and their forward from the map
  agr_notice_t [NumNew-1:0] lookup_key;

  assign lookup_key = {owed_notice, declare_notice, decide_key, arrival};
  assign taken[NumNew-1:NumDefer] = alloc_ok[NumNew-1:NumDefer];

  agr_reconfig_defer #(
      .Cfg        (Cfg),
      .map_op_t   (map_op_t),
      .map_field_t(map_field_t),
      .NumCand    (NumDefer),
      .NumLookup  (NumNew)
  ) u_defer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active),
      .dim_last_i     (cfg_i.dim_last),
      .cand_valid_i   (alloc_valid[NumDefer-1:0]),
      .cand_recorded_i(alloc_ok[NumDefer-1:0]),
      .cand_notice_i  (alloc_notice[NumDefer-1:0]),
      .record_free_i  (record_free),
      .push_o         (deferred),
      .taken_o        (taken[NumDefer-1:0]),
      .lookup_i       (lookup_key),
      .lookup_hit_o   (queue_hit),
      .new_valid_i    (alloc_valid[OwedSlot-1:0]),
      .write_valid_o  (defer_write_valid),
      .write_op_o     (defer_write_op),
      .write_issue_i  (defer_write_issue),
      .write_done_i   (defer_write_done),
      .owed_op_valid_o(owed_op_valid),
      .owed_op_o      (owed_op),
      .owed_op_issue_i(owed_op_issue),
      .owed_op_done_i (owed_op_done),
      .owed_row_i     (map_op_row_i),
      .owed_valid_o   (owed_valid),
      .owed_notice_o  (owed_notice),
      .owed_hit_i     (lookup_hit[OwedSlot]),
      .owed_recorded_i(alloc_ok[OwedSlot]),
      .deferring_o    (deferring),
      .busy_o         (defer_busy),
      .count_o        (deferred_o)
  );

  agr_reconfig_record #(
      .Cfg     (Cfg),
      .NumAlloc(NumNew)
  ) u_record (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active),
      .active_valid_i  (active_valid),
      .lookup_i        (lookup_key),
      .lookup_hit_o    (record_hit),
      .ack_valid_i     (ack_seen),
      .ack_i           (arrival),
      .alloc_valid_i   (alloc_valid),
      .alloc_notice_i  (alloc_notice),
      .alloc_queued_i  (alloc_ports),
      .alloc_owed_i    (alloc_owed),
      .alloc_ok_o      (alloc_ok),
      .free_o          (record_free),
      .alloc_taken_i   (alloc_taken),
      .ready_ports_i   (ready_ports),
      .select_valid_o  (record_valid),
      .select_notice_o (record_notice),
      .select_ports_o  (record_ports),
      .select_retire_o (record_retire),
      .select_resend_o (record_resend),
      .take_i          (record_take),
      .done_valid_i    (done_valid),
      .done_i          (done_notice),
      .done_sent_i     (done_sent),
      .done_return_i   (done_return),
      .drop_ports_i    (declare_drop),
      .resend_ports_i  (resend_ports),
      .expected_ports_o(expected_ports),
      .queued_ports_o  (queued_ports),
      .used_o          (record_used),
      .written_o       (entry_written),
      .notice_o        (entry_notice),
      .map_busy_i      (entry_busy | {Cfg.RecordDepth{free_hold}})
  );

  // sending
  logic [NumTorusPorts-1:0] ack_owed;
  logic [NumTorusPorts-1:0] late_ack_owed;
  logic [NumTorusPorts-1:0] sent_ports;

  assign ack_owed = arrival_notice & ~arrival_full & ~arrival_lookup & ~closed_early;
  assign late_ack_owed = (decide_seen || taken[LookupSlot]) ?
      (NumTorusPorts'(1) << decide_port) & ~closed_early : '0;

  agr_reconfig_send #(
      .req_t    (req_t),
      .grant_t  (grant_t),
      .xbar_in_t(xbar_in_t),
      .NumNew   (NumNew)
  ) u_send (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .resend_timeout_i (cfg_i.resend_timeout),
      .active_i         (active),
      .active_valid_i   (active_valid),
      .live_ports_i     (live_ports_i),
      .ready_ports_i    (ready_ports),
      .send_ports_i     (send_ports),
      .closed_ports_i   (closed),
      .request_closed_i (closed_early),
      .declare_now_i    (declare_drop),
      .ack_owed_i       (ack_owed),
      .ack_notice_i     (arrival),
      .ack_seen_i       (ack_seen),
      .late_ack_owed_i  (late_ack_owed),
      .late_ack_notice_i(decide_key),
      .record_valid_i   (record_valid),
      .record_notice_i  (record_notice),
      .record_ports_i   (record_ports),
      .record_retire_i  (record_retire),
      .record_resend_i  (record_resend),
      .record_take_o    (record_take),
      .expected_ports_i (expected_ports),
      .resend_ports_o   (resend_ports),
      .done_valid_o     (done_valid),
      .done_notice_o    (done_notice),
      .done_sent_o      (done_sent),
      .done_return_o    (done_return),
      .busy_ports_o     (busy_ports),
      .new_valid_i      (alloc_ok & ~alloc_owed),
      .new_notice_i     (alloc_notice),
      .new_ports_i      (alloc_ports),
      .new_taken_o      (alloc_taken),
      .alloc_req_o      (alloc_req_o),
      .grant_i          (grant_i),
      .xbar_o           (xbar_o),
      .sent_ports_o     (sent_ports)
  );

  // flood busy, a notice of the record still to send or to be acknowledged on an open port, a
  // declaration still to be recorded, a map write not done or a lookup slot in use
  logic flood_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flood_busy_q <= 1'b0;
    end else begin
      flood_busy_q <= |((queued_ports | expected_ports | busy_ports) & live_ports_i & ~closed_q) ||
          |(link_declare_q | settle_q | waiting_q) || map_busy || defer_busy;
    end
  end

  assign flood_busy_o = flood_busy_q;

  // window and pending epoch
  agr_epoch_t [OwedSlot-1:0] new_epoch;

  always_comb begin
    for (int k = 0; k < OwedSlot; k++) begin
      new_epoch[k] = alloc_notice[k].epoch;
    end
  end

  // The epoch unit takes the new notices a cycle after they are recorded or deferred, which keeps
  // the record's room compare off its pending epoch. The owed path's notices raised the epoch
  // when they were deferred.
  logic [OwedSlot-1:0] new_valid_q;
  agr_epoch_t [OwedSlot-1:0] new_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_valid_q <= '0;
    end else begin
      new_valid_q <= taken[OwedSlot-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    new_epoch_q <= new_epoch;
  end

  // a commit in between can leave a registered notice behind the active epoch
  logic [OwedSlot-1:0] new_ahead;

  always_comb begin
    for (int k = 0; k < OwedSlot; k++) begin
      new_ahead[k] = new_valid_q[k] && (!active_valid || epoch_ahead(new_epoch_q[k], active));
    end
  end

  agr_reconfig_epoch #(
      .NumNew(OwedSlot)
  ) u_epoch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .active_i         (active),
      .active_valid_i   (active_valid),
      .protocol_i       (cfg_i.protocol),
      .raise_valid_i    (raise_valid_i),
      .raise_epoch_i    (raise_epoch_i),
      .new_valid_i      (new_ahead),
      .new_epoch_i      (new_epoch_q),
      .window_open_o    (window_open),
      .window_was_open_o(window_was_open),
      .protocol_o       (protocol),
      .report_o         (report),
      .report_next_o    (report_next),
      .report_valid_o   (report_valid),
      .report_far_o     (report_far),
      .second_epoch_o   (second_epoch_o)
  );

  assign heard_o = new_ahead[LookupSlot:0];
  assign declared_o = new_ahead[DeclareSlot];

  assign window_o = '{
          open: window_open,
          protocol: protocol,
          pending: report,
          pending_valid: report_valid
      };

  // events, several per cycle into a short queue
  agr_reconfig_events u_events (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .active_i          (active),
      .pending_i         (report),
      .window_open_i     (window_open),
      .window_was_open_i (window_was_open),
      .protocol_i        (protocol),
      .arrival_i         (arrival),
      .arrival_new_i     (arrival_new),
      .arrival_full_i    (arrival_full),
      .arrival_deferred_i(deferred[NumTorusPorts-1:0]),
      .arrival_refused_i (arrival_refused),
      .resend_ports_i    (resend_ports),
      .lookup_new_i      (decide_new),
      .lookup_recorded_i (alloc_ok[LookupSlot]),
      .lookup_deferred_i (deferred[LookupSlot]),
      .lookup_port_i     (decide_port),
      .lookup_notice_i   (decide_key),
      .declare_valid_i   (declare_valid),
      .declare_held_i    (declare_held),
      .declare_recorded_i(alloc_ok[DeclareSlot]),
      .declare_logged_i  (full_logged_q),
      .declare_merge_i   (declare_merge),
      .declare_notice_i  (declare_notice),
      .event_o           (event_o),
      .event_ready_i     (event_ready_i),
      .event_lost_o      (event_lost_o)
  );

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (record_used <= CountWidth'(Cfg.RecordDepth))
  else $error("agr_reconfig: record over capacity");

  assert property ((declare_soft & declare_far) == '0)
  else $error("agr_reconfig: one port declared twice in a cycle");

  assert property (xbar_o.valid |-> xbar_o.flit.vc == VcControl && xbar_o.flit.ftype == FlitHeadTail)
  else $error("agr_reconfig: control flit off channel 0 or longer than one flit");

  assert property ((sent_ports & ~control_avail_i) == '0)
  else $error("agr_reconfig: control flit sent without channel-0 credit");

  assert property ((sent_ports & closed_early) == '0)
  else $error("agr_reconfig: control flit sent on a declared port");

  assert property ((u_record.retire & entry_busy) == '0)
  else $error("agr_reconfig: record entry freed before its map writes were done");

  assert property (decide_valid |-> $onehot({decide_seen, decide_new}))
  else $error("agr_reconfig: lookup decided in two ways");

  assert property ($onehot0(declare_pick))
  else $error("agr_reconfig: two declarations recorded in one cycle");

  assert property ((link_declare_o & ~closed_q) == '0)
  else $error("agr_reconfig: link declared without closing its port");

  // before the first commit
  assert property (window_o.open |-> active_valid)
  else $error("agr_reconfig: window open before the first commit");

  assert property (alloc_valid[DeclareSlot] && !active_valid |->
                   |(declare_pick & fixed_q & ~declare_link))
  else $error("agr_reconfig: own notice with an epoch of its own before the first commit");

  assert property ((held_q & ~closed_q) == '0)
  else $error("agr_reconfig: declaration waits on a port that is open");

  assert property (!active_valid |-> arrival_old == '0)
  else $error("agr_reconfig: notice taken as old before the first commit");

  for (genvar p = 0; p < NumTorusPorts; p++) begin : g_arrival_checks
    // every control flit is taken in its cycle as exactly one kind
    assert property (control_valid_i[p] |-> !$isunknown(arrival_flit[p].kind))
    else $error("agr_reconfig: control flit of unknown kind");
    assert property (control_valid_i[p] |-> $onehot0(
        {arrival_new[p], arrival_seen[p], arrival_old[p], arrival_lookup[p], arrival_ack[p]}
    ))
    else $error("agr_reconfig: control flit taken in two ways");
    assert property (arrival_notice[p] |-> $onehot(
        {arrival_new[p], arrival_seen[p], arrival_old[p], arrival_lookup[p]}
    ))
    else $error("agr_reconfig: notice neither new, seen, old nor looked up");
    assert property (far_notice_o[p] |-> !far_done_q[p])
    else $error("agr_reconfig: second far notice in one down episode");
    assert property (far_notice_o[p] |=> !far_notice_o[p])
    else $error("agr_reconfig: far notice longer than one cycle");
  end

  // cover points
  logic [NumTorusPorts-1:0] arrival_three_ahead;
  logic [NumTorusPorts-1:0] arrival_joins;
  logic [NumTorusPorts-1:0] both_ends;
  agr_epoch_t [NumTorusPorts-1:0] declared_epoch_q;

  // epoch of the own notice of each declared port, to tell a far end that declared with it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      declared_epoch_q <= '0;
    end else begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (declare_done && declare_pick[p]) begin
          declared_epoch_q[p] <= declare_notice.epoch;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      arrival_three_ahead[p] = arrival_new[p] && arrival[p].epoch - active == agr_epoch_t'(3);
      arrival_joins[p] = arrival_new[p] && window_open && arrival[p].epoch == report;
      both_ends[p] = far_new[p] && closed_q[p] && !fixed_q[p] && !waiting_q[p] &&
          far_notice[p].epoch == declared_epoch_q[p];
    end
  end

  cover_record_refused :
  cover property (|arrival_full);
  cover_epoch_merge :
  cover property (alloc_ok[DeclareSlot] && declare_merge);
  cover_far_end_declare :
  cover property (|declare_far);
  cover_both_ends_declared :
  cover property (|both_ends);
  cover_notice_three_ahead :
  cover property (|arrival_three_ahead);
  cover_notice_joins_epoch :
  cover property (|arrival_joins);
  cover_notice_twins :
  cover property (|(arrival_notice & arrival_twin));
  cover_lookup_seen :
  cover property (decide_seen && epoch_ahead(decide_key.epoch, active));
  cover_lookup_new :
  cover property (alloc_ok[LookupSlot]);
  cover_lookup_refused :
  cover property (|arrival_refused);
  cover_held_declare_far :
  cover property (|(held_q & far_new));
  cover_held_declare_commit :
  cover property (|held_q && active_valid);
  cover_full_record_freed :
  cover property (record_used == CountWidth'(Cfg.RecordDepth) &&
                  |(u_record.retire & ~u_record.behind & ~u_record.stale_q));
`endif

endmodule
