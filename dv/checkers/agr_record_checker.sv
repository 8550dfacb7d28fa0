module agr_record_checker
  import agr_pkg::*;
#(
    parameter type notice_t = agr_notice_t,
    parameter int unsigned Depth = 32,
    parameter int unsigned NumAlloc = NumTorusPorts + 1,
    parameter int unsigned CountWidth = 6,
    parameter int unsigned AckCountWidth = 3,
    parameter int unsigned AckDepth = 4,
    parameter int unsigned QueueDepth = 4,
    localparam int unsigned Slots = Depth + NumAlloc
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input agr_epoch_t                                          active_i,
    input logic                                                active_valid_i,
    input logic    [NumTorusPorts-1:0]                         live_ports_i,
    input logic    [NumTorusPorts-1:0]                         declared_i,
    input logic    [NumTorusPorts-1:0]                         closed_early_i,
    input logic    [NumTorusPorts-1:0]                         drop_ports_i,
    input logic    [NumTorusPorts-1:0]                         control_valid_i,
    input agr_flit_t [NumTorusPorts-1:0]                       control_flit_i,
    // record
    input logic    [   Depth-1:0]                              valid_i,
    input notice_t [   Depth-1:0]                              notice_i,
    input logic    [   Depth-1:0][NumTorusPorts-1:0]           queued_i,
    input logic    [   Depth-1:0][NumTorusPorts-1:0]           expected_i,
    input logic    [   Depth-1:0]                              retire_i,
    input logic    [   Depth-1:0]                              retired_i,
    input logic    [   Depth-1:0]                              stale_i,
    input logic    [   Depth-1:0]                              behind_i,
    input logic    [   Depth-1:0]                              map_busy_i,
    input logic    [   Depth-1:0]                              written_i,
    input logic    [   Depth-1:0]                              written_owed_i,
    // deferral queue
    input logic                                                deferring_i,
    input logic    [QueueDepth-1:0]                            queue_valid_i,
    input notice_t [QueueDepth-1:0]                            queue_notice_i,
    input logic    [NumTorusPorts-1:0]                         deferred_i,
    // link map operations
    input agr_node_t                                           dim_last_i,
    input logic                                                map_op_valid_i,
    input logic                                                map_op_ready_i,
    input agr_map_op_t                                         map_op_i,
    input logic                                                map_op_done_i,
    input logic    [NumAlloc-1:0]                              stage_valid_i,
    input notice_t [NumAlloc-1:0]                              stage_notice_i,
    input logic    [NumAlloc-1:0][NumTorusPorts-1:0]           stage_queued_i,
    input logic    [NumAlloc-1:0][   Depth-1:0]                free_slot_i,
    input logic    [NumAlloc-1:0][NumAlloc-1:0]                rank_slot_i,
    input logic    [NumAlloc-1:0]                              rank_written_i,
    input logic    [NumAlloc-1:0]                              alloc_ok_i,
    input notice_t [NumAlloc-1:0]                              alloc_notice_i,
    input logic    [NumAlloc-1:0]                              alloc_owed_i,
    input logic    [NumAlloc-1:0][NumTorusPorts-1:0]           alloc_queued_i,
    input logic    [NumAlloc-1:0][NumTorusPorts-1:0]           alloc_taken_i,
    input logic                                                take_i,
    input notice_t                                             select_notice_i,
    input logic    [NumTorusPorts-1:0]                         select_ports_i,
    input logic    [CountWidth-1:0]                            used_i,
    // send
    input logic                                                in_alloc_i,
    input notice_t                                             alloc_flit_i,
    input logic    [NumTorusPorts-1:0]                         alloc_ports_i,
    input agr_epoch_t                                          alloc_epoch_i,
    input logic                                                alloc_gone_i,
    input logic                                                ack_request_i,
    input logic    [   Depth-1:0][   Depth-1:0]                older_i,
    input logic    [NumTorusPorts-1:0]                         ack_chosen_i,
    input logic    [NumTorusPorts-1:0]                         ack_push_i,
    input logic    [NumTorusPorts-1:0][AckCountWidth-1:0]      ack_count_i,
    input logic                                                lookup_new_i,
    input logic                                                declaring_i,
    input logic                                                map_waiting_i,
    input logic                                                flood_busy_i
);

  typedef logic [NumTorusPorts-1:0] ports_t;

  function automatic logic same_key(notice_t a, notice_t b);
    return a.epoch == b.epoch && a.origin == b.origin && a.origin_port == b.origin_port;
  endfunction

  // An entry dropped by a commit may wait for its map writes, and is no longer held from then.
  logic [Depth-1:0] held;
  logic [Depth-1:0] dropped;

  assign held = valid_i & ~stale_i;
  assign dropped = retire_i | behind_i;

  // held and staged notices, with the ports each is queued, in allocation or expected on
  logic [Slots-1:0] slot_valid;
  notice_t [Slots-1:0] slot_notice;
  ports_t [Slots-1:0] slot_queued;
  ports_t [Slots-1:0] slot_pending;
  ports_t [Slots-1:0] slot_released;
  logic [NumAlloc-1:0][Depth-1:0] stage_target;

  // arrivals
  agr_control_flit_t [NumTorusPorts-1:0] arrival_flit;
  notice_t [NumTorusPorts-1:0] arrival;
  ports_t arrival_notice;
  ports_t arrival_ack;
  ports_t arrival_new;
  ports_t arrival_resend;
  ports_t arrival_lookup;

  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      arrival_flit[p] = agr_control_flit_t'(control_flit_i[p].data);
      arrival[p] = '0;
      arrival[p].epoch = arrival_flit[p].epoch;
      arrival[p].origin = arrival_flit[p].origin;
      arrival[p].origin_port = arrival_flit[p].origin_port;
      arrival_notice[p] = control_valid_i[p] && arrival_flit[p].kind == ControlNotice;
      arrival_resend[p] = arrival_flit[p].resend;
      arrival_ack[p] = control_valid_i[p] && arrival_flit[p].kind == ControlAck;
    end

    for (int i = 0; i < Depth; i++) begin
      slot_valid[i] = held[i];
      slot_notice[i] = notice_i[i];
      slot_queued[i] = queued_i[i];
      slot_pending[i] = queued_i[i] | expected_i[i];
    end
    for (int s = 0; s < NumAlloc; s++) begin
      slot_valid[Depth+s] = stage_valid_i[s];
      slot_notice[Depth+s] = stage_notice_i[s];
      slot_queued[Depth+s] = stage_queued_i[s];
      slot_pending[Depth+s] = stage_queued_i[s];
      stage_target[s] = '0;
      for (int r = 0; r < NumAlloc; r++) begin
        if (rank_slot_i[r][s]) begin
          stage_target[s] |= free_slot_i[r];
        end
      end
    end
    for (int a = 0; a < Slots; a++) begin
      if (in_alloc_i && same_key(slot_notice[a], alloc_flit_i)) begin
        slot_pending[a] |= alloc_ports_i;
      end
      slot_released[a] = drop_ports_i | declared_i;
      for (int p = 0; p < NumTorusPorts; p++) begin
        slot_released[a][p] |= arrival_ack[p] && same_key(slot_notice[a], arrival[p]);
      end
    end

    // a first copy on a lower port, or on any other port for a looked-up copy, makes a copy
    // seen, and while the node defers every copy that misses is looked up
    for (int p = 0; p < NumTorusPorts; p++) begin
      arrival_new[p] = arrival_notice[p] &&
          (!active_valid_i || epoch_ahead(arrival[p].epoch, active_i));
      for (int a = 0; a < Slots; a++) begin
        arrival_new[p] &= !(slot_valid[a] && same_key(slot_notice[a], arrival[p]));
      end
      for (int e = 0; e < QueueDepth; e++) begin
        arrival_new[p] &= !(queue_valid_i[e] && same_key(queue_notice_i[e], arrival[p]));
      end
      for (int q = 0; q < NumTorusPorts; q++) begin
        if (q != p && (q < p || arrival_resend[p] || deferring_i)) begin
          arrival_new[p] &= !(arrival_notice[q] && !arrival_resend[q] && !deferring_i &&
                              same_key(arrival[q], arrival[p]));
        end
      end
      arrival_lookup[p] = arrival_new[p] && (arrival_resend[p] || deferring_i);
      arrival_new[p] &= !arrival_resend[p] && !deferring_i;
    end
  end

  // record full for the new notice of each slot, counting entries dropped a cycle ago, dropped
  // entries still waiting for the map and the new notices of lower slots
  logic [NumAlloc-1:0] full_before;

  always_comb begin
    int unsigned taken;
    taken = $countones(valid_i) + $countones(stage_valid_i) + $countones(retired_i);
    for (int k = 0; k < NumAlloc; k++) begin
      full_before[k] = taken >= Depth;
      taken += 32'(alloc_ok_i[k]);
    end
  end

  // ages by write, entries written together in the order of their new-notice slots
  logic [Depth-1:0][Depth-1:0] older_q;
  logic [Depth-1:0] written;
  logic [Depth-1:0][NumAlloc-1:0] written_from;

  always_comb begin
    written = '0;
    written_from = '0;
    for (int r = 0; r < NumAlloc; r++) begin
      for (int i = 0; i < Depth; i++) begin
        if (rank_written_i[r] && free_slot_i[r][i]) begin
          written[i] = 1'b1;
          written_from[i] |= rank_slot_i[r];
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

  // an older notice queued on a port that a notice is taken for, or any notice queued on a port
  // that a new notice or an acknowledgment is chosen for
  ports_t passed;
  logic busy_cause;

  always_comb begin
    passed = '0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (take_i && select_ports_i[p]) begin
        for (int a = 0; a < Slots; a++) begin
          if (slot_valid[a] && same_key(slot_notice[a], select_notice_i)) begin
            for (int b = 0; b < Slots; b++) begin
              if (b != a && slot_valid[b] && slot_queued[b][p]) begin
                passed[p] |= (a < Depth && b < Depth) ? older_q[b][a] : b < a;
              end
            end
          end
        end
      end
      for (int k = 0; k < NumAlloc; k++) begin
        if (alloc_taken_i[k][p]) begin
          for (int a = 0; a < Slots; a++) begin
            passed[p] |= slot_valid[a] && slot_queued[a][p];
          end
          for (int j = 0; j < k; j++) begin
            passed[p] |= alloc_ok_i[j] && !alloc_owed_i[j] && alloc_queued_i[j][p];
          end
        end
      end
      if (ack_chosen_i[p]) begin
        for (int a = 0; a < Slots; a++) begin
          passed[p] |= slot_valid[a] && slot_queued[a][p];
        end
        // a notice of the owed path is queued from the next cycle
        for (int k = 0; k < NumAlloc; k++) begin
          passed[p] |= alloc_ok_i[k] && !alloc_owed_i[k] && alloc_queued_i[k][p];
        end
      end
    end
    busy_cause = 1'b0;
    for (int a = 0; a < Slots; a++) begin
      busy_cause |= slot_valid[a] && (slot_pending[a] & live_ports_i & ~declared_i) != '0;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  a_capacity :
  assert property (used_i <= CountWidth'(Depth) &&
                   32'(used_i) == $countones(valid_i) + $countones(stage_valid_i));

  for (genvar a = 0; a < Slots; a++) begin : g_slot
    for (genvar b = a + 1; b < Slots; b++) begin : g_pair
      a_key_once :
      assert property (!(slot_valid[a] && slot_valid[b] &&
                         same_key(slot_notice[a], slot_notice[b])));
    end
    for (genvar e = 0; e < QueueDepth; e++) begin : g_queue
      a_key_once_deferred :
      assert property (!(slot_valid[a] && queue_valid_i[e] &&
                         same_key(slot_notice[a], queue_notice_i[e])));
    end
  end

  for (genvar e = 0; e < QueueDepth; e++) begin : g_queue
    for (genvar f = e + 1; f < QueueDepth; f++) begin : g_pair
      a_deferred_once :
      assert property (!(queue_valid_i[e] && queue_valid_i[f] &&
                         same_key(queue_notice_i[e], queue_notice_i[f])));
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    a_entry_kept :
    assert property (held[i] && !dropped[i] |=> held[i] &&
                     same_key(notice_i[i], $past(notice_i[i])));
    a_entry_pending :
    assert property (held[i] && !dropped[i] |=>
                     ($past(slot_pending[i] & ~slot_released[i]) & ~slot_pending[i]) == '0);
    // no recorded notice leaves the record before both of its map writes are done
    a_entry_mapped :
    assert property (retire_i[i] |-> !map_busy_i[i]);
    a_entry_freed :
    assert property (retire_i[i] |-> stale_i[i] || behind_i[i] || slot_pending[i] == '0);
  end

  for (genvar s = 0; s < NumAlloc; s++) begin : g_stage
    a_stage_slot_free :
    assert property (stage_valid_i[s] |-> $onehot(stage_target[s] & ~valid_i));
    a_new_entry_pending :
    assert property (alloc_ok_i[s] |=> stage_valid_i[s] &&
                     same_key(stage_notice_i[s], $past(alloc_notice_i[s])) &&
                     ($past(alloc_queued_i[s] & ~drop_ports_i) & ~slot_pending[Depth+s]) == '0);
    for (genvar i = 0; i < Depth; i++) begin : g_entry
      a_staged_written :
      assert property (stage_valid_i[s] && stage_target[s][i] |=> valid_i[i] &&
                       same_key(notice_i[i], $past(stage_notice_i[s])) &&
                       ($past(slot_pending[Depth+s] & ~slot_released[Depth+s]) &
                        ~slot_pending[i]) == '0);
    end
  end

  for (genvar p = 0; p < NumTorusPorts; p++) begin : g_port
    a_new_recorded :
    assert property (arrival_new[p] && !alloc_ok_i[p] |-> full_before[p]);
    a_only_new_recorded :
    assert property (alloc_ok_i[p] |-> arrival_new[p] && same_key(alloc_notice_i[p], arrival[p]));
    a_deferred_full :
    assert property (deferred_i[p] |-> arrival_new[p] && !alloc_ok_i[p] && full_before[p]);
    a_ack_owed :
    assert property (arrival_notice[p] && !(arrival_new[p] && !alloc_ok_i[p] && !deferred_i[p]) &&
                     !arrival_lookup[p] &&
                     !closed_early_i[p] && !drop_ports_i[p] &&
                     ack_count_i[p] != AckCountWidth'(AckDepth) |-> ack_push_i[p]);
    a_port_order :
    assert property (!passed[p]);
  end

  // the request register against the record
  logic alloc_held;

  always_comb begin
    alloc_held = 1'b0;
    for (int a = 0; a < Slots; a++) begin
      alloc_held |= slot_valid[a] && same_key(slot_notice[a], alloc_flit_i);
    end
  end

  a_request_epoch :
  assert property (in_alloc_i |-> alloc_epoch_i == alloc_flit_i.epoch);

  a_request_held :
  assert property (in_alloc_i |-> alloc_held != alloc_gone_i);

  a_lookup_recorded :
  assert property (alloc_ok_i[NumTorusPorts] |-> lookup_new_i);

  a_ack_one_port :
  assert property (ack_request_i |-> $countones(alloc_ports_i) <= 1);

  // The held entries are in a strict order of age when every pair is ordered and no two entries
  // have the same number of entries older than themselves.
  logic ages_ordered;

  always_comb begin
    int unsigned elder[Depth];
    ages_ordered = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      elder[i] = 0;
      for (int j = 0; j < Depth; j++) begin
        if (i != j && valid_i[i] && valid_i[j]) begin
          ages_ordered &= older_i[i][j] != older_i[j][i];
          elder[i] += 32'(older_i[j][i]);
        end
      end
    end
    for (int i = 0; i < Depth; i++) begin
      for (int j = i + 1; j < Depth; j++) begin
        ages_ordered &= !(valid_i[i] && valid_i[j] && elder[i] == elder[j]);
      end
    end
  end

  a_age_order :
  assert property (ages_ordered);

  // Every operation the map takes is kept in order until it is done, and each entry notes which
  // of its two writes, the origin's row and the far end's, the map has completed.
  localparam int unsigned TagDepth = 4;

  function automatic agr_map_op_t write_of(notice_t notice, logic far_end, agr_node_t last);
    agr_map_op_t op;
    agr_node_t row;
    logic [CoordWidth-1:0] coord;
    logic [CoordWidth-1:0] limit;
    int unsigned dim;
    dim = int'(notice.origin_port) / 2;
    row = notice.origin;
    coord = row[CoordWidth*dim+:CoordWidth];
    limit = last[CoordWidth*dim+:CoordWidth];
    if (notice.origin_port[0]) coord = coord == '0 ? limit : coord - 1'b1;
    else coord = coord == limit ? '0 : coord + 1'b1;
    if (dim < 3) row[CoordWidth*dim+:CoordWidth] = coord;
    op = '0;
    op.kind = MapWrite;
    op.epoch = notice.epoch;
    op.fault = notice.fault;
    op.last_seq = notice.last_seq;
    op.origin = !far_end;
    op.row = far_end ? row : notice.origin;
    op.port = far_end ? notice.origin_port ^ 3'd1 : notice.origin_port;
    return op;
  endfunction

  // a write is known by its field, epoch and origin bit, whatever origin part it carries
  function automatic logic same_write(agr_map_op_t a, agr_map_op_t b);
    return a.kind == b.kind && a.row == b.row && a.port == b.port && a.epoch == b.epoch &&
        a.origin == b.origin;
  endfunction

  agr_map_op_t taken_q[$];
  logic [Depth-1:0][1:0] mapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q.delete();
      mapped_q <= '0;
    end else begin
      if (map_op_done_i && taken_q.size() != 0) begin
        for (int i = 0; i < Depth; i++) begin
          for (int k = 0; k < 2; k++) begin
            if (valid_i[i] && same_write(taken_q[0], write_of(notice_i[i], k[0], dim_last_i))) begin
              mapped_q[i][k] <= 1'b1;
            end
          end
        end
        void'(taken_q.pop_front());
      end
      if (map_op_valid_i && map_op_ready_i) begin
        taken_q.push_back(map_op_i);
      end
      // an entry recorded by the owed path is already in the map
      for (int i = 0; i < Depth; i++) begin
        if (written_i[i]) begin
          mapped_q[i] <= '0;
        end
        if (written_owed_i[i]) begin
          mapped_q[i] <= 2'b11;
        end
      end
    end
  end

  a_map_done_taken :
  assert property (map_op_done_i |-> taken_q.size() != 0);

  a_map_in_flight :
  assert property (taken_q.size() <= TagDepth);

  a_map_held :
  assert property (map_op_valid_i && !map_op_ready_i |=> map_op_valid_i && $stable(map_op_i));

  for (genvar i = 0; i < Depth; i++) begin : g_mapped
    a_freed_after_map :
    assert property (retire_i[i] |-> mapped_q[i] == 2'b11);
  end

  a_flood_busy :
  assert property (busy_cause || map_waiting_i |=> flood_busy_i);

  a_flood_busy_only :
  assert property (!busy_cause && !declaring_i && !map_waiting_i |=> !flood_busy_i);

endmodule
