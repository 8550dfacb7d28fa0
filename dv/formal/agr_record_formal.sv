module agr_record_formal
  import agr_pkg::*;
(
    input logic                                                clk_i,
    input agr_csr_cfg_t                                        cfg_i,
    input agr_epoch_t                                          active_i,
    input logic                                                active_valid_i,
    input logic              [NumTorusPorts-1:0]               live_ports_i,
    input agr_link_status_t  [NumTorusPorts-1:0]               link_status_i,
    input logic              [NumTorusPorts-1:0]               link_down_i,
    input logic              [NumTorusPorts-1:0][SeqWidth-1:0] last_rx_seq_i,
    input logic              [NumTorusPorts-1:0]               fault_declare_i,
    input logic              [NumTorusPorts-1:0]               control_valid_i,
    input agr_control_flit_t [NumTorusPorts-1:0]               control_word_i,
    input logic              [NumTorusPorts-1:0]               control_avail_i,
    input logic                                                grant_valid_i,
    input logic                                                event_ready_i,
    input logic                                                raise_valid_i,
    input agr_epoch_t                                          raise_epoch_i,
    input logic                                                map_op_ready_i,
    input logic                                                map_op_done_i,
    input agr_map_field_t                                      map_op_field_i,
    input agr_map_row_t                                        map_op_row_i
);

  // four entries and a map of 16 rows
  function automatic agr_cfg_t small_cfg();
    agr_cfg_t cfg;
    cfg = AgrDefaultCfg;
    cfg.RecordDepth = 4;
    cfg.TableDepth = 16;
    return cfg;
  endfunction

  localparam agr_cfg_t Cfg = small_cfg();
  localparam int unsigned Depth = Cfg.RecordDepth;
  localparam int unsigned NumNew = NumTorusPorts + 3;
  localparam int unsigned QueueDepth = 4;
  localparam logic [1:0] TagEntry = 2'd0;
  localparam logic [1:0] TagLookup = 2'd1;
  localparam logic [1:0] TagDefer = 2'd2;
  localparam logic [1:0] TagOwed = 2'd3;
  localparam int unsigned Slots = Depth + NumNew;

  typedef logic [NumTorusPorts-1:0] ports_t;

  logic rst_ni = 1'b0;
  logic rst_q = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
    rst_q  <= rst_ni;
  end

  agr_flit_t [NumTorusPorts-1:0] control_flit;
  agr_grant_t grant;
  agr_alloc_req_t alloc_req;
  agr_xbar_in_t xbar;
  agr_window_t window;
  logic flood_busy;
  agr_event_t event_out;
  logic [NumTorusPorts-1:0] link_declare;
  logic [NumTorusPorts-1:0] far_notice;
  logic [NumTorusPorts-1:0][SeqWidth-1:0] far_seq;
  logic [4:0] event_lost;
  logic map_op_valid;
  agr_map_op_t map_op;
  logic [31:0] deferred_count;

  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      control_flit[p] = '0;
      control_flit[p].ftype = FlitHeadTail;
      control_flit[p].vc = VcWidth'(VcControl);
      control_flit[p].data = control_word_i[p];
    end
    grant = '0;
    grant.valid = grant_valid_i;
  end

  agr_reconfig #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .active_epoch_i (active_i),
      .active_valid_i (active_valid_i),
      .raise_valid_i  (raise_valid_i),
      .raise_epoch_i  (raise_epoch_i),
      .live_ports_i   (live_ports_i),
      .link_status_i  (link_status_i),
      .link_down_i    (link_down_i),
      .last_rx_seq_i  (last_rx_seq_i),
      .fault_declare_i(fault_declare_i),
      .link_declare_o (link_declare),
      .far_notice_o   (far_notice),
      .far_seq_o      (far_seq),
      .control_valid_i(control_valid_i),
      .control_flit_i (control_flit),
      .control_avail_i(control_avail_i),
      .alloc_req_o    (alloc_req),
      .grant_i        (grant),
      .xbar_o         (xbar),
      .map_op_valid_o (map_op_valid),
      .map_op_ready_i (map_op_ready_i),
      .map_op_o       (map_op),
      .map_op_done_i  (map_op_done_i),
      .map_op_field_i (map_op_field_i),
      .map_op_row_i   (map_op_row_i),
      .window_o       (window),
      .flood_busy_o   (flood_busy),
      .event_o        (event_out),
      .event_ready_i  (event_ready_i),
      .event_lost_o   (event_lost),
      .deferred_o     (deferred_count)
  );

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


  // record and send state, an entry dropped by a commit and waiting for the map no longer kept
  logic [Depth-1:0] held;
  logic [Depth-1:0] kept;
  agr_notice_t [Depth-1:0] held_notice;
  logic [NumNew-1:0] staged;
  agr_notice_t [NumNew-1:0] staged_notice;
  logic [NumNew-1:0][Depth-1:0] staged_target;
  logic in_alloc;
  agr_notice_t alloc_notice;
  ports_t alloc_ports;
  ports_t declared;
  ports_t drop;

  assign held = u_dut.u_record.valid_q;
  assign kept = held & ~u_dut.u_record.stale_q;
  assign held_notice = u_dut.u_record.notice_q;
  assign staged = u_dut.u_record.stage_valid_q;
  assign staged_notice = u_dut.u_record.stage_notice_q;
  assign in_alloc = u_dut.u_send.req_valid_q && u_dut.u_send.req_notice_q;
  assign alloc_notice = u_dut.done_notice;
  assign alloc_ports = in_alloc ? u_dut.u_send.req_ports_q : '0;
  assign declared = u_dut.closed_q;
  assign drop = u_dut.declare_drop;

  always_comb begin
    for (int s = 0; s < NumNew; s++) begin
      staged_target[s] = '0;
      for (int r = 0; r < NumNew; r++) begin
        if (u_dut.u_record.rank_slot_q[r][s]) begin
          staged_target[s] |= u_dut.u_record.free_slot_q[r];
        end
      end
    end
  end

  // every held and staged notice with the ports it is pending on, queued, in allocation or sent
  // and expected
  logic [Slots-1:0] slot_valid;
  agr_notice_t [Slots-1:0] slot_notice;
  ports_t [Slots-1:0] slot_queued;
  ports_t [Slots-1:0] slot_pending;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      slot_valid[i] = kept[i];
      slot_notice[i] = held_notice[i];
      slot_queued[i] = u_dut.u_record.queued_q[i];
      slot_pending[i] = u_dut.u_record.queued_q[i] | u_dut.u_record.expected_q[i];
    end
    for (int s = 0; s < NumNew; s++) begin
      slot_valid[Depth+s] = staged[s];
      slot_notice[Depth+s] = staged_notice[s];
      slot_queued[Depth+s] = u_dut.u_record.stage_queued_q[s];
      slot_pending[Depth+s] = u_dut.u_record.stage_queued_q[s];
    end
    for (int a = 0; a < Slots; a++) begin
      if (in_alloc && same_key(slot_notice[a], alloc_notice)) begin
        slot_pending[a] |= alloc_ports;
      end
    end
  end

  // arrivals as the specification classifies them
  agr_notice_t [NumTorusPorts-1:0] arrival;
  ports_t arrival_notice;
  ports_t arrival_ack;
  ports_t arrival_new;
  ports_t arrival_lookup;

  // deferral queue
  logic [QueueDepth-1:0] queued;
  agr_notice_t [QueueDepth-1:0] queued_notice;
  logic deferring;

  assign queued = u_dut.u_defer.queue_valid_q;
  assign queued_notice = u_dut.u_defer.queue_notice_q;
  assign deferring = u_dut.deferring;

  // a first copy on a lower port, or on any other port for a looked-up copy, makes a copy seen,
  // and a copy that misses is looked up when it is a resend or the node defers
  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      arrival[p] = notice_of(control_word_i[p]);
      arrival_notice[p] = control_valid_i[p] && control_word_i[p].kind == ControlNotice;
      arrival_ack[p] = control_valid_i[p] && control_word_i[p].kind == ControlAck;
    end
    for (int p = 0; p < NumTorusPorts; p++) begin
      arrival_new[p] = arrival_notice[p] &&
          (!active_valid_i || epoch_ahead(arrival[p].epoch, active_i));
      for (int a = 0; a < Slots; a++) begin
        arrival_new[p] &= !(slot_valid[a] && same_key(slot_notice[a], arrival[p]));
      end
      for (int e = 0; e < QueueDepth; e++) begin
        arrival_new[p] &= !(queued[e] && same_key(queued_notice[e], arrival[p]));
      end
      for (int q = 0; q < NumTorusPorts; q++) begin
        if (q != p && (q < p || control_word_i[p].resend || deferring)) begin
          arrival_new[p] &= !(arrival_notice[q] && !control_word_i[q].resend && !deferring &&
                              same_key(arrival[q], arrival[p]));
        end
      end
      arrival_lookup[p] = arrival_new[p] && (control_word_i[p].resend || deferring);
      arrival_new[p] &= !control_word_i[p].resend && !deferring;
    end
  end

  // Environment: the configuration is fixed, a table once active stays active, and the switch grants input 7 only when every
  // port its request names has a channel-0 credit. A first copy of a notice naming this node as
  // its origin and ahead of the active epoch comes back only while the node holds it, because
  // only this node records such a notice first, and a lookup of such a notice finds it in the
  // map, which the node wrote before it freed the entry. The map completes only operations it
  // has taken.
  (* keep *) logic env_ok;
  agr_csr_cfg_t cfg_q;
  logic active_valid_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
    active_valid_q <= active_valid_i;
  end

  always_comb begin
    env_ok = !rst_q || cfg_i == cfg_q;
    env_ok &= !rst_q || !active_valid_q || active_valid_i;
    env_ok &= !grant_valid_i ||
        (alloc_req.valid && (alloc_req.route.min_ports & ~control_avail_i) == '0);
    env_ok &= !map_op_done_i || u_dut.u_map.tag_count_q != '0;
    if (u_dut.u_map.head_key.origin == cfg_i.node) begin
      env_ok &= map_op_field_i.origin && map_op_field_i.notice_epoch == u_dut.u_map.head_key.epoch;
    end
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (arrival_notice[p] && !control_word_i[p].resend && arrival[p].origin == cfg_i.node &&
          (!active_valid_i || epoch_ahead(arrival[p].epoch, active_i))) begin
        logic found;
        found = 1'b0;
        for (int a = 0; a < Slots; a++) begin
          found |= slot_valid[a] && same_key(slot_notice[a], arrival[p]);
        end
        env_ok &= found;
      end
    end
  end

  // The record proofs keep the deferral unit empty: no new notice meets a full record, so none
  // is deferred and no row is owed. The deferral unit is proved on its own in agr_defer, and
  // with it the induction did not finish within the proofs' time limit.
  (* keep *) logic env_record_room;

  assign env_record_room = u_dut.u_defer.used_q == '0 && u_dut.u_defer.vector_q == '0 &&
      u_dut.u_defer.state_q == 3'd0 && !u_dut.u_defer.found_valid_q;

  // ports on which a notice stops being pending in this cycle, a declared port for good
  function automatic ports_t released(agr_notice_t notice, ports_t drops, ports_t acks,
                                      agr_notice_t [NumTorusPorts-1:0] keys);
    ports_t result;
    result = drops;
    for (int p = 0; p < NumTorusPorts; p++) begin
      result[p] |= acks[p] && same_key(notice, keys[p]);
    end
    return result;
  endfunction

  // a key is held at most once
  (* keep *) logic ok_unique;

  always_comb begin
    ok_unique = 1'b1;
    for (int a = 0; a < Slots; a++) begin
      for (int b = a + 1; b < Slots; b++) begin
        ok_unique &= !(slot_valid[a] && slot_valid[b] && same_key(slot_notice[a], slot_notice[b]));
      end
      for (int e = 0; e < QueueDepth; e++) begin
        ok_unique &= !(slot_valid[a] && queued[e] && same_key(slot_notice[a], queued_notice[e]));
      end
    end
    for (int e = 0; e < QueueDepth; e++) begin
      for (int f = e + 1; f < QueueDepth; f++) begin
        ok_unique &= !(queued[e] && queued[f] && same_key(queued_notice[e], queued_notice[f]));
      end
    end
    // a looked-up notice of this node waiting for its decision was found in the map
    if (u_dut.u_map.pend_valid_q && u_dut.u_map.pend_key_q.origin == cfg_i.node) begin
      ok_unique &= u_dut.u_map.pend_seen_q;
    end
  end

  // The record never holds more than its entries, and a staged notice goes to exactly one free
  // entry. The free count and the ranked free entries are invariants the induction needs.
  (* keep *) logic ok_capacity;

  logic [Depth-1:0] ranked;
  logic [NumNew-1:0][Depth-1:0] rank_expected;
  int unsigned used;

  assign ranked = ~held & ~u_dut.u_record.retired_q;

  always_comb begin
    int unsigned seen;
    seen = 0;
    rank_expected = '0;
    for (int i = 0; i < Depth; i++) begin
      for (int r = 0; r < NumNew; r++) begin
        if (ranked[i] && seen == r) begin
          rank_expected[r][i] = 1'b1;
        end
      end
      seen += 32'(ranked[i]);
    end
    used = $countones(held) + $countones(staged);
  end

  always_comb begin
    ok_capacity = used <= Depth && 32'(u_dut.u_record.used_o) == used;
    ok_capacity &= 32'(u_dut.u_record.free_count_q) + used +
        $countones(u_dut.u_record.retired_q) == Depth;
    ok_capacity &= (u_dut.u_record.retired_q & held) == '0;
    ok_capacity &= (u_dut.u_record.stale_q & ~held) == '0;
    ok_capacity &= u_dut.u_record.free_slot_q == rank_expected;
    for (int r = 0; r < NumNew; r++) begin
      ok_capacity &= $countones(u_dut.u_record.rank_slot_q[r]) <= 1;
      ok_capacity &= u_dut.u_record.rank_written_q[r] == |u_dut.u_record.rank_slot_q[r];
      if (r > 0) begin
        ok_capacity &= !u_dut.u_record.rank_written_q[r] || u_dut.u_record.rank_written_q[r-1];
      end
    end
    for (int s = 0; s < NumNew; s++) begin
      logic [NumNew-1:0] ranks;
      for (int r = 0; r < NumNew; r++) begin
        ranks[r] = u_dut.u_record.rank_slot_q[r][s];
      end
      ok_capacity &= $countones(ranks) == 32'(staged[s]);
      // staged notices keep the order of their slots in the ranks
      if (staged[s]) begin
        int unsigned below;
        below = 0;
        for (int t = 0; t < s; t++) begin
          below += 32'(staged[t]);
        end
        ok_capacity &= ranks[below];
      end
      if (staged[s]) begin
        ok_capacity &= $countones(staged_target[s] & ~held) == 1;
      end
    end
    for (int i = 0; i < Depth; i++) begin
      if (!held[i] && !u_dut.u_record.retired_q[i]) begin
        ok_capacity &= u_dut.u_record.queued_q[i] == '0 && u_dut.u_record.expected_q[i] == '0;
      end
    end
  end

  // A notice in allocation has the epoch register of its flit and the key of a held or staged
  // notice, unless it was taken from an entry dropped in that cycle, whose key is then held no
  // more. An acknowledgment in allocation names at most one port. The held entries are in a
  // strict order of age, so that the oldest one is chosen whenever one is queued.
  (* keep *) logic ok_request;

  always_comb begin
    logic found;
    found = 1'b0;
    for (int a = 0; a < Slots; a++) begin
      found |= slot_valid[a] && same_key(slot_notice[a], alloc_notice);
    end
    ok_request = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      for (int j = 0; j < Depth; j++) begin
        if (i != j && held[i] && held[j]) begin
          ok_request &= u_dut.u_record.older_q[i][j] != u_dut.u_record.older_q[j][i];
          for (int k = 0; k < Depth; k++) begin
            if (k != i && k != j && held[k] && u_dut.u_record.older_q[i][j] &&
                u_dut.u_record.older_q[j][k]) begin
              ok_request &= u_dut.u_record.older_q[i][k];
            end
          end
        end
      end
    end
    if (in_alloc) begin
      ok_request &= u_dut.u_send.req_epoch_q == alloc_notice.epoch;
      ok_request &= found != u_dut.u_send.req_gone_q;
    end
    if (u_dut.u_send.req_valid_q && !u_dut.u_send.req_notice_q) begin
      ok_request &= $countones(u_dut.u_send.req_ports_q) <= 1;
    end
  end

  // Every arriving control flit is taken in its cycle. A new notice is recorded unless the
  // held and staged entries, those dropped a cycle ago and the new notices of lower ports fill
  // the record, and no other notice is recorded. A notice that is recorded, already held or
  // behind owes an acknowledgment on an undeclared port whose queue has room.
  (* keep *) logic ok_consumed;

  always_comb begin
    int unsigned taken;
    ok_consumed = 1'b1;
    taken = used + $countones(u_dut.u_record.retired_q);
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (arrival_new[p] && !u_dut.alloc_ok[p]) begin
        ok_consumed &= taken >= Depth;
      end
      ok_consumed &= !u_dut.alloc_ok[p] || arrival_new[p];
      ok_consumed &= !u_dut.alloc_ok[p] ||
          same_key(u_dut.u_record.alloc_notice_i[p], arrival[p]);
      ok_consumed &= !u_dut.deferred[p] || arrival_new[p] && !u_dut.alloc_ok[p] && taken >= Depth;
      if (arrival_notice[p] && !(arrival_new[p] && !u_dut.alloc_ok[p] && !u_dut.deferred[p]) &&
          !arrival_lookup[p] &&
          !u_dut.closed_early[p] && !drop[p] &&
          u_dut.u_send.ack_count_q[p] != 3'd4) begin
        ok_consumed &= u_dut.u_send.ack_push[p];
      end
      taken += 32'(u_dut.alloc_ok[p]);
    end
  end

  // A held notice stays, with its key, until its epoch is no longer ahead of the active one. A
  // port stays pending on it until that port acknowledges it or is declared. A new notice is
  // pending on every port it was queued for, through the stage and into its entry.
  ports_t [Slots-1:0] pending_q;
  ports_t [Slots-1:0] release_q;
  logic [Slots-1:0] valid_q;
  agr_notice_t [Slots-1:0] notice_q;
  logic [Depth-1:0] retire_q;
  logic [NumNew-1:0][Depth-1:0] target_q;
  logic [NumNew-1:0] alloc_ok_q;
  agr_notice_t [NumNew-1:0] new_notice_q;
  ports_t [NumNew-1:0] new_ports_q;
  ports_t drop_q;
  (* keep *) logic ok_pending;

  always_ff @(posedge clk_i) begin
    valid_q <= slot_valid;
    notice_q <= slot_notice;
    pending_q <= slot_pending;
    for (int a = 0; a < Slots; a++) begin
      release_q[a] <= released(slot_notice[a], drop | declared, arrival_ack, arrival);
    end
    retire_q <= u_dut.u_record.retire | u_dut.u_record.behind;
    target_q <= staged_target;
    alloc_ok_q <= u_dut.alloc_ok;
    new_notice_q <= u_dut.alloc_notice;
    new_ports_q <= u_dut.alloc_ports;
    drop_q <= drop;
  end

  always_comb begin
    ok_pending = 1'b1;
    if (rst_q) begin
      for (int i = 0; i < Depth; i++) begin
        if (valid_q[i] && !retire_q[i]) begin
          ok_pending &= kept[i] && same_key(held_notice[i], notice_q[i]);
          ok_pending &= (pending_q[i] & ~release_q[i] & ~slot_pending[i]) == '0;
        end
      end
      for (int s = 0; s < NumNew; s++) begin
        if (valid_q[Depth+s]) begin
          for (int i = 0; i < Depth; i++) begin
            if (target_q[s][i]) begin
              ok_pending &= kept[i] && same_key(held_notice[i], notice_q[Depth+s]);
              ok_pending &= (pending_q[Depth+s] & ~release_q[Depth+s] & ~slot_pending[i]) == '0;
            end
          end
        end
        if (alloc_ok_q[s]) begin
          ok_pending &= staged[s] && same_key(staged_notice[s], new_notice_q[s]);
          ok_pending &= (new_ports_q[s] & ~drop_q & ~slot_pending[Depth+s]) == '0;
        end
      end
    end
  end

  // Ages by the specification, older entries first, and entries written in one cycle in the
  // order of their new-notice slots (arrival port, then the declaration).
  logic [Depth-1:0][Depth-1:0] older_q;
  logic [Depth-1:0] written;
  logic [Depth-1:0][NumNew-1:0] written_from;

  always_comb begin
    written = '0;
    written_from = '0;
    for (int r = 0; r < NumNew; r++) begin
      for (int i = 0; i < Depth; i++) begin
        if (u_dut.u_record.rank_written_q[r] && u_dut.u_record.free_slot_q[r][i]) begin
          written[i] = 1'b1;
          written_from[i] |= u_dut.u_record.rank_slot_q[r];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      for (int j = 0; j < Depth; j++) begin
        if (written[i] && written[j]) begin
          older_q[i][j] <= written_from[i] < written_from[j];
        end else if (written[i]) begin
          older_q[i][j] <= 1'b0;
        end else if (written[j]) begin
          older_q[i][j] <= 1'b1;
        end
      end
    end
  end

  function automatic logic slot_older(int unsigned a, int unsigned b,
                                      logic [Depth-1:0][Depth-1:0] ages);
    if (a < Depth && b < Depth) begin
      return ages[a][b];
    end
    return a < b;
  endfunction

  // Each port gets its notices oldest first, and an acknowledgment only when no recorded notice
  // is queued for it.
  (* keep *) logic ok_order;

  always_comb begin
    ok_order = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      for (int j = 0; j < Depth; j++) begin
        if (i != j && held[i] && held[j]) begin
          ok_order &= older_q[i][j] != older_q[j][i];
          ok_order &= older_q[i][j] == u_dut.u_record.older_q[i][j];
        end
      end
    end
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (u_dut.record_take && u_dut.record_ports[p]) begin
        for (int a = 0; a < Slots; a++) begin
          if (slot_valid[a] && same_key(slot_notice[a], u_dut.record_notice)) begin
            for (int b = 0; b < Slots; b++) begin
              if (b != a && slot_valid[b] && slot_queued[b][p]) begin
                ok_order &= !slot_older(b, a, older_q);
              end
            end
          end
        end
      end
      for (int k = 0; k < NumNew; k++) begin
        if (u_dut.alloc_taken[k][p]) begin
          for (int a = 0; a < Slots; a++) begin
            ok_order &= !(slot_valid[a] && slot_queued[a][p]);
          end
          for (int j = 0; j < k; j++) begin
            ok_order &= !(u_dut.alloc_ok[j] && !u_dut.alloc_owed[j] && u_dut.alloc_ports[j][p]);
          end
        end
      end
      if (u_dut.u_send.load && u_dut.u_send.choose_ack && u_dut.u_send.ack_pick[p]) begin
        for (int a = 0; a < Slots; a++) begin
          ok_order &= !(slot_valid[a] && slot_queued[a][p]);
        end
        // a notice of the owed path is queued from the next cycle
        for (int k = 0; k < NumNew; k++) begin
          ok_order &= !(u_dut.alloc_ok[k] && !u_dut.alloc_owed[k] && u_dut.alloc_ports[k][p]);
        end
      end
    end
  end

  // FLOOD_BUSY follows, a cycle later, every recorded notice queued, in allocation or expected
  // on a live port that is not declared, and every map write not done or lookup slot in use
  logic busy_cause_q;
  (* keep *) logic ok_busy;

  always_ff @(posedge clk_i) begin
    busy_cause_q <= u_dut.map_busy || u_dut.defer_busy;
    for (int a = 0; a < Slots; a++) begin
      if (slot_valid[a] && (slot_pending[a] & live_ports_i & ~declared) != '0) begin
        busy_cause_q <= 1'b1;
      end
    end
  end

  assign ok_busy = !rst_q || !busy_cause_q || flood_busy;

  // and clear a cycle after none is, and no declaration waits to be recorded
  logic declaring_q;
  (* keep *) logic ok_busy_only;

  always_ff @(posedge clk_i) begin
    declaring_q <= |(u_dut.link_declare_q | u_dut.settle_q | u_dut.waiting_q);
  end

  assign ok_busy_only = !rst_q || !flood_busy || busy_cause_q || declaring_q;

  // Map side. Every operation the map takes is kept here in order until it is done, and each
  // entry notes which of its two writes, as this harness works them out, the map has completed.
  localparam int unsigned TagDepth = 4;

  function automatic agr_node_t far_node(agr_node_t node, logic [PortWidth-1:0] port,
                                         agr_node_t last);
    agr_node_t result;
    logic [CoordWidth-1:0] coord;
    logic [CoordWidth-1:0] limit;
    result = node;
    coord = port < 2 ? node.x : port < 4 ? node.y : node.z;
    limit = port < 2 ? last.x : port < 4 ? last.y : last.z;
    if (port[0] == 1'b0) begin
      coord = coord == limit ? '0 : coord + 1'b1;
    end else begin
      coord = coord == '0 ? limit : coord - 1'b1;
    end
    if (port < 2) begin
      result.x = coord;
    end else if (port < 4) begin
      result.y = coord;
    end else if (port < 6) begin
      result.z = coord;
    end
    return result;
  endfunction

  function automatic agr_map_op_t write_of(agr_notice_t notice, logic far_end, agr_node_t last);
    agr_map_op_t op;
    op = '0;
    op.kind = MapWrite;
    op.epoch = notice.epoch;
    op.fault = notice.fault;
    op.last_seq = notice.last_seq;
    op.origin = !far_end;
    op.row = far_end ? far_node(notice.origin, notice.origin_port, last) : notice.origin;
    op.port = far_end ? {notice.origin_port[PortWidth-1:1], !notice.origin_port[0]} :
        notice.origin_port;
    return op;
  endfunction

  // a write is known by its field, epoch and origin bit, whatever origin part it carries
  function automatic logic same_write(agr_map_op_t a, agr_map_op_t b);
    return a.kind == b.kind && a.row == b.row && a.port == b.port && a.epoch == b.epoch &&
        a.origin == b.origin;
  endfunction

  agr_map_op_t [TagDepth-1:0] taken_op_q;
  logic [1:0] taken_head_q;
  logic [1:0] taken_tail_q;
  logic [2:0] taken_count_q;
  logic [Depth-1:0][1:0] mapped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_head_q  <= '0;
      taken_tail_q  <= '0;
      taken_count_q <= '0;
      mapped_q      <= '0;
    end else begin
      if (map_op_valid && map_op_ready_i) begin
        taken_op_q[taken_tail_q] <= map_op;
        taken_tail_q <= taken_tail_q + 1'b1;
      end
      if (map_op_done_i) begin
        taken_head_q <= taken_head_q + 1'b1;
        for (int i = 0; i < Depth; i++) begin
          for (int k = 0; k < 2; k++) begin
            if (held[i] && same_write(taken_op_q[taken_head_q], write_of(held_notice[i], k[0], cfg_i.dim_last)))
            begin
              mapped_q[i][k] <= 1'b1;
            end
          end
        end
      end
      taken_count_q <= taken_count_q + 3'(map_op_valid && map_op_ready_i) - 3'(map_op_done_i);
      for (int i = 0; i < Depth; i++) begin
        if (u_dut.entry_written[i]) begin
          mapped_q[i] <= '0;
        end
        if (u_dut.u_record.written_owed[i]) begin
          mapped_q[i] <= 2'b11;
        end
      end
    end
  end

  // no entry is freed before the map has completed both of its writes
  (* keep *) logic ok_mapped;

  always_comb begin
    ok_mapped = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      ok_mapped &= !u_dut.u_record.retire[i] || mapped_q[i] == 2'b11;
    end
  end

  // What the induction needs: the operations taken match the controller's tags, each write in
  // flight or in the operation register is its entry's and appears once, and a write is done
  // only once the map completed it.
  (* keep *) logic ok_map_tracked;

  always_comb begin
    logic [Depth-1:0][1:0] seen;
    ports_t looked;
    seen = '0;
    looked = '0;
    ok_map_tracked = taken_head_q == u_dut.u_map.tag_head_q &&
        taken_tail_q == u_dut.u_map.tag_tail_q && taken_count_q == u_dut.u_map.tag_count_q;
    ok_map_tracked &= taken_count_q <= TagDepth;
    ok_map_tracked &= taken_tail_q == taken_head_q + taken_count_q[1:0];
    ok_map_tracked &= !u_dut.u_map.op_valid_q || taken_count_q < TagDepth;
    for (int t = 0; t < TagDepth; t++) begin
      logic [1:0] slot;
      slot = taken_head_q + 2'(t);
      if (t < taken_count_q) begin
        if (u_dut.u_map.tag_q[slot].kind == TagLookup) begin
          ok_map_tracked &= taken_op_q[slot].kind == MapLookup;
          ok_map_tracked &= u_dut.u_map.tag_q[slot].index < 5'(NumTorusPorts);
          for (int p = 0; p < NumTorusPorts; p++) begin
            if (u_dut.u_map.tag_q[slot].index == 5'(p) && u_dut.u_map.tag_q[slot].live) begin
              ok_map_tracked &= u_dut.u_map.slot_valid_q[p] && u_dut.u_map.slot_issued_q[p] &&
                  !looked[p];
              looked[p] = 1'b1;
            end
          end
        end else if (u_dut.u_map.tag_q[slot].kind == TagEntry) begin
          for (int i = 0; i < Depth; i++) begin
            if (u_dut.u_map.tag_q[slot].index == 5'(i)) begin
              for (int k = 0; k < 2; k++) begin
                if (u_dut.u_map.tag_q[slot].far_end == k[0]) begin
                  ok_map_tracked &= held[i] && u_dut.u_map.undone_q[i][k] &&
                      !u_dut.u_map.unissued_q[i][k] && !seen[i][k] &&
                      same_write(taken_op_q[slot], write_of(held_notice[i], k[0], cfg_i.dim_last));
                  seen[i][k] = 1'b1;
                end
              end
            end
          end
          ok_map_tracked &= u_dut.u_map.tag_q[slot].index < 5'(Depth);
        end
      end
    end
    if (u_dut.u_map.op_valid_q) begin
      if (u_dut.u_map.op_tag_q.kind == TagLookup) begin
        ok_map_tracked &= u_dut.u_map.op_q.kind == MapLookup;
        ok_map_tracked &= u_dut.u_map.op_tag_q.index < 5'(NumTorusPorts);
        for (int p = 0; p < NumTorusPorts; p++) begin
          if (u_dut.u_map.op_tag_q.index == 5'(p) && u_dut.u_map.op_tag_q.live) begin
            ok_map_tracked &= u_dut.u_map.slot_valid_q[p] && u_dut.u_map.slot_issued_q[p] &&
                !looked[p];
            looked[p] = 1'b1;
          end
        end
      end else if (u_dut.u_map.op_tag_q.kind == TagEntry) begin
        ok_map_tracked &= u_dut.u_map.op_tag_q.index < 5'(Depth);
        for (int i = 0; i < Depth; i++) begin
          if (u_dut.u_map.op_tag_q.index == 5'(i)) begin
            for (int k = 0; k < 2; k++) begin
              if (u_dut.u_map.op_tag_q.far_end == k[0]) begin
                ok_map_tracked &= held[i] && u_dut.u_map.undone_q[i][k] &&
                    !u_dut.u_map.unissued_q[i][k] && !seen[i][k] &&
                    same_write(u_dut.u_map.op_q, write_of(held_notice[i], k[0], cfg_i.dim_last));
              end
            end
          end
        end
      end
    end
    // a lookup whose field returned waits one cycle for its decision
    if (u_dut.u_map.pend_valid_q) begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (u_dut.u_map.pend_slot_q == 3'(p)) begin
          ok_map_tracked &= u_dut.u_map.slot_valid_q[p] && u_dut.u_map.slot_issued_q[p] &&
              !looked[p];
          looked[p] = 1'b1;
        end
      end
      ok_map_tracked &= u_dut.u_map.pend_slot_q < 3'(NumTorusPorts);
    end
    // an issued slot has exactly one live lookup, and an unissued one none
    ok_map_tracked &= looked == (u_dut.u_map.slot_valid_q & u_dut.u_map.slot_issued_q);
    ok_map_tracked &= (u_dut.u_map.slot_issued_q & ~u_dut.u_map.slot_valid_q) == '0;
    for (int i = 0; i < Depth; i++) begin
      ok_map_tracked &= (u_dut.u_map.unissued_q[i] & ~u_dut.u_map.undone_q[i]) == '0;
      if (held[i]) begin
        ok_map_tracked &= (~u_dut.u_map.undone_q[i] & ~mapped_q[i]) == '0;
      end else begin
        ok_map_tracked &= u_dut.u_map.undone_q[i] == '0;
      end
    end
  end

  // The deferral unit's own state, which the induction needs: the queue is a ring from its head,
  // the deferral writes in flight are the queue's next halves, and the owed path's operation in
  // flight matches its state.
  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);
  localparam int unsigned Groups = 4;

  (* keep *) logic ok_defer;

  always_comb begin
    logic [QueuePtrWidth:0] head_pos;
    logic [QueuePtrWidth:0] issue_pos;
    int unsigned writes;
    int unsigned owed_ops;
    head_pos = {u_dut.u_defer.head_q, u_dut.u_defer.head_far_q};
    issue_pos = {u_dut.u_defer.issue_q, u_dut.u_defer.issue_far_q};
    ok_defer = 32'(u_dut.u_defer.used_q) <= QueueDepth;
    ok_defer &= 32'(u_dut.u_map.tag_count_q) <= TagDepth &&
        u_dut.u_map.tag_tail_q == 2'(u_dut.u_map.tag_head_q + 2'(u_dut.u_map.tag_count_q)) &&
        (!u_dut.u_map.op_valid_q || 32'(u_dut.u_map.tag_count_q) < TagDepth);
    for (int i = 0; i < QueueDepth; i++) begin
      ok_defer &= queued[QueuePtrWidth'(u_dut.u_defer.head_q + QueuePtrWidth'(i))] ==
          (i < 32'(u_dut.u_defer.used_q));
    end
    ok_defer &= u_dut.u_defer.tail_q ==
        QueuePtrWidth'(u_dut.u_defer.head_q + QueuePtrWidth'(u_dut.u_defer.used_q));
    writes = 0;
    owed_ops = 0;
    for (int t = 0; t < TagDepth; t++) begin
      if (t < 32'(u_dut.u_map.tag_count_q)) begin
        writes += 32'(u_dut.u_map.tag_q[2'(u_dut.u_map.tag_head_q + 2'(t))].kind == TagDefer);
        owed_ops += 32'(u_dut.u_map.tag_q[2'(u_dut.u_map.tag_head_q + 2'(t))].kind == TagOwed);
      end
    end
    if (u_dut.u_map.op_valid_q) begin
      writes += 32'(u_dut.u_map.op_tag_q.kind == TagDefer);
      owed_ops += 32'(u_dut.u_map.op_tag_q.kind == TagOwed);
    end
    ok_defer &= issue_pos - head_pos == (QueuePtrWidth + 1)'(writes);
    ok_defer &= (writes + 32'(u_dut.u_defer.head_far_q)) / 2 <= 32'(u_dut.u_defer.used_q) &&
        32'(u_dut.u_defer.unissued_q) ==
        32'(u_dut.u_defer.used_q) - (writes + 32'(u_dut.u_defer.head_far_q)) / 2;
    ok_defer &= !u_dut.u_defer.issue_far_q || u_dut.u_defer.unissued_q != '0;
    ok_defer &= u_dut.u_defer.state_q <= 3'd4;
    ok_defer &= owed_ops == 32'(u_dut.u_defer.state_q == 3'd1 && u_dut.u_defer.owed_op_sent_q ||
                                u_dut.u_defer.state_q == 3'd4);
    ok_defer &= u_dut.u_defer.state_q != 3'd3 || !u_dut.u_defer.owed_op_sent_q;
    ok_defer &= !u_dut.u_defer.current_valid_q || u_dut.u_defer.state_q == 3'd2;
    ok_defer &= u_dut.u_defer.state_q == 3'd0 || u_dut.u_defer.vector_q[u_dut.u_defer.owed_row_q];
    for (int g = 0; g < Groups; g++) begin
      ok_defer &= u_dut.u_defer.group_any_q[g] == |u_dut.u_defer.vector_q[4*g+:4];
    end
  end

  // No notice is lost on the lookup path: a resend that misses the record takes its port's free
  // slot or is refused, neither of them acknowledged, and a decided lookup is acknowledged
  // exactly when it is seen or recorded.
  ports_t lookup_taken_q;
  agr_notice_t [NumTorusPorts-1:0] lookup_notice_q;
  (* keep *) logic ok_lookup;

  always_ff @(posedge clk_i) begin
    lookup_taken_q  <= u_dut.arrival_slot;
    lookup_notice_q <= arrival;
  end

  always_comb begin
    logic [PortWidth-1:0] port;
    port = u_dut.decide_port;
    ok_lookup = arrival_lookup == u_dut.arrival_lookup;
    ok_lookup &= u_dut.arrival_slot == (arrival_lookup & ~u_dut.slot_busy & ~drop);
    ok_lookup &= (u_dut.u_send.ack_push & arrival_lookup) == '0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (rst_q && lookup_taken_q[p]) begin
        ok_lookup &= u_dut.u_map.slot_valid_q[p] &&
            same_key(u_dut.u_map.slot_notice_q[p], lookup_notice_q[p]);
      end
    end
    if (u_dut.decide_valid) begin
      ok_lookup &= (u_dut.late_ack_owed != '0) == (u_dut.decide_seen || u_dut.taken[NumTorusPorts])
          || u_dut.closed_early[port];
      ok_lookup &= !u_dut.alloc_ok[NumTorusPorts] || u_dut.decide_new;
    end else begin
      ok_lookup &= u_dut.late_ack_owed == '0 && !u_dut.alloc_ok[NumTorusPorts];
    end
  end

endmodule
