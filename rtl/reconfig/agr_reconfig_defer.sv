module agr_reconfig_defer
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type notice_t = agr_notice_t,
    parameter type map_op_t = agr_map_op_t,
    parameter type map_field_t = agr_map_field_t,
    parameter int unsigned NumCand = NumTorusPorts + 1,
    parameter int unsigned NumLookup = NumTorusPorts + 3,
    parameter int unsigned QueueDepth = 4,
    localparam int unsigned FreeWidth = $clog2(Cfg.RecordDepth + 1),
    localparam int unsigned CounterWidth = Cfg.CounterWidth
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  agr_epoch_t                     active_i,
    input  agr_node_t                      dim_last_i,
    // new notices of the cycle in order, and those the record took
    input  logic       [      NumCand-1:0] cand_valid_i,
    input  logic       [      NumCand-1:0] cand_recorded_i,
    input  notice_t    [      NumCand-1:0] cand_notice_i,
    input  logic       [    FreeWidth-1:0] record_free_i,
    output logic       [      NumCand-1:0] push_o,
    output logic       [      NumCand-1:0] taken_o,
    // keys held in the deferral queue, and the new notices of the other slots
    input  notice_t    [    NumLookup-1:0] lookup_i,
    output logic       [    NumLookup-1:0] lookup_hit_o,
    input  logic       [    NumLookup-2:0] new_valid_i,
    // map writes of deferred notices, origin field first
    output logic                           write_valid_o,
    output map_op_t                        write_op_o,
    input  logic                           write_issue_i,
    input  logic                           write_done_i,
    // row read and owed clear of the owed path
    output logic                           owed_op_valid_o,
    output map_op_t                        owed_op_o,
    input  logic                           owed_op_issue_i,
    input  logic                           owed_op_done_i,
    input  map_field_t [NumTorusPorts-1:0] owed_row_i,
    // owed notice offered to the record
    output logic                           owed_valid_o,
    output notice_t                        owed_notice_o,
    input  logic                           owed_hit_i,
    input  logic                           owed_recorded_i,
    output logic                           deferring_o,
    output logic                           busy_o,
    output logic       [ CounterWidth-1:0] count_o
);

  localparam int unsigned Rows = Cfg.TableDepth;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned GroupBits = RowWidth / 2;
  localparam int unsigned WordBits = RowWidth - GroupBits;
  localparam int unsigned NumGroups = 1 << GroupBits;
  localparam int unsigned WordWidth = 1 << WordBits;
  localparam int unsigned PtrWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned RankWidth = $clog2(NumCand + 1);
  localparam int unsigned CountMax = FreeWidth > QueueCountWidth ? FreeWidth : QueueCountWidth;
  localparam int unsigned RoomWidth = (CountMax > RankWidth ? CountMax : RankWidth) + 1;

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [Rows-1:0] vector_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [GroupBits-1:0] group_t;
  typedef logic [WordBits-1:0] bit_t;

  typedef enum logic [2:0] {
    OwedIdle,
    OwedRead,
    OwedRecord,
    OwedClear,
    OwedWait
  } owed_state_e;

  // helpers, each reads only some bits of its argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_key(notice_t a, notice_t b);
    return a.epoch == b.epoch && a.origin == b.origin && a.origin_port == b.origin_port;
  endfunction

  function automatic row_t row_of(agr_node_t node);
    return node[RowWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // deferral queue, in order of arrival, with its writes issued and done in order
  notice_t [QueueDepth-1:0] queue_notice_q;
  logic [QueueDepth-1:0] queue_valid_q;
  logic [QueueDepth-1:0] queue_owed_q;
  ptr_t tail_q;
  ptr_t issue_q;
  logic issue_far_q;
  ptr_t head_q;
  logic head_far_q;
  logic [QueueCountWidth-1:0] used_q;
  logic [QueueCountWidth-1:0] unissued_q;

  // the rank of a new notice among those of the cycle, and the room left behind the record
  logic [NumCand-1:0][RankWidth-1:0] rank;
  logic [RoomWidth-1:0] room;
  logic [NumCand-1:0][PtrWidth-1:0] push_slot;
  logic [QueueCountWidth-1:0] pushed;

  assign room = RoomWidth'(record_free_i) + RoomWidth'(QueueDepth) - RoomWidth'(used_q);

  always_comb begin
    pushed = '0;
    for (int k = 0; k < NumCand; k++) begin
      rank[k] = '0;
      for (int j = 0; j < k; j++) begin
        rank[k] += RankWidth'(cand_valid_i[j]);
      end
      // recorded or deferred by one compare against the registered room, as fast as the grant
      taken_o[k] = cand_valid_i[k] && RoomWidth'(rank[k]) < room;
      push_o[k] = taken_o[k] && !cand_recorded_i[k];
      push_slot[k] = tail_q + PtrWidth'(RoomWidth'(rank[k]) - RoomWidth'(record_free_i));
      pushed += QueueCountWidth'(push_o[k]);
    end
  end

  // lookups over the held notices
  always_comb begin
    for (int k = 0; k < NumLookup; k++) begin
      lookup_hit_o[k] = 1'b0;
      for (int e = 0; e < QueueDepth; e++) begin
        lookup_hit_o[k] |= queue_valid_q[e] && same_key(queue_notice_q[e], lookup_i[k]);
      end
    end
  end

  // writes, the origin's field with the owed bit while the epoch is ahead, then the far end's
  logic head_done;
  logic origin_done;
  logic mark_set;
  row_t mark_row;
  notice_t write_notice;
  logic write_owed;

  assign write_valid_o = unissued_q != '0;
  assign write_notice = queue_notice_q[issue_q];
  assign write_owed = epoch_ahead(write_notice.epoch, active_i);

  always_comb begin
    write_op_o = '0;
    write_op_o.kind = MapWrite;
    write_op_o.epoch = write_notice.epoch;
    write_op_o.fault = write_notice.fault;
    write_op_o.last_seq = write_notice.last_seq;
    if (issue_far_q) begin
      write_op_o.row  = torus_neighbour(write_notice.origin, write_notice.origin_port, dim_last_i);
      write_op_o.port = port_opposite(write_notice.origin_port);
    end else begin
      write_op_o.row = write_notice.origin;
      write_op_o.port = write_notice.origin_port;
      write_op_o.origin = 1'b1;
      write_op_o.owed = write_owed;
    end
  end

  assign head_done = write_done_i && head_far_q;
  assign origin_done = write_done_i && !head_far_q;
  assign mark_set = origin_done && queue_owed_q[head_q];
  assign mark_row = row_of(queue_notice_q[head_q].origin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      queue_owed_q <= '0;
      tail_q <= '0;
      issue_q <= '0;
      issue_far_q <= 1'b0;
      head_q <= '0;
      head_far_q <= 1'b0;
      used_q <= '0;
      unissued_q <= '0;
    end else begin
      for (int k = 0; k < NumCand; k++) begin
        if (push_o[k]) begin
          queue_valid_q[push_slot[k]] <= 1'b1;
        end
      end
      if (write_issue_i) begin
        issue_far_q <= !issue_far_q;
        if (!issue_far_q) begin
          queue_owed_q[issue_q] <= write_owed;
        end else begin
          issue_q <= issue_q + PtrWidth'(1);
        end
      end
      if (write_done_i) begin
        head_far_q <= !head_far_q;
      end
      if (head_done) begin
        queue_valid_q[head_q] <= 1'b0;
        head_q <= head_q + PtrWidth'(1);
      end
      tail_q <= tail_q + PtrWidth'(pushed);
      used_q <= used_q + pushed - QueueCountWidth'(head_done);
      unissued_q <= unissued_q + pushed - QueueCountWidth'(write_issue_i && issue_far_q);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumCand; k++) begin
      if (push_o[k]) begin
        queue_notice_q[push_slot[k]] <= cand_notice_i[k];
      end
    end
  end

  // owed-row vector
  vector_t vector_q, vector_d;
  logic [NumGroups-1:0] group_any_q;
  logic mark_clear;
  row_t owed_row_q;

  always_comb begin
    vector_d = vector_q;
    if (mark_clear) begin
      vector_d[owed_row_q] = 1'b0;
    end
    if (mark_set) begin
      vector_d[mark_row] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_q <= '0;
      group_any_q <= '0;
    end else begin
      vector_q <= vector_d;
      for (int g = 0; g < NumGroups; g++) begin
        group_any_q[g] <= |vector_d[g*WordWidth+:WordWidth];
      end
    end
  end

  // Lowest marked row in three registered steps: the lowest group with a mark, that group's
  // word, then the lowest bit of the word. The result can be up to three cycles old, so the
  // owed path checks the row's mark again before it starts on it.
  group_t group_q;
  logic   group_valid_q;
  word_t  word_q;
  group_t word_group_q;
  logic   word_valid_q;
  row_t   found_row_q;
  logic   found_valid_q;
  group_t group_low;
  bit_t   bit_low;

  always_comb begin
    group_low = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (group_any_q[g]) begin
        group_low = group_t'(g);
      end
    end
    bit_low = '0;
    for (int b = WordWidth - 1; b >= 0; b--) begin
      if (word_q[b]) begin
        bit_low = bit_t'(b);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      word_valid_q  <= 1'b0;
      found_valid_q <= 1'b0;
    end else begin
      group_valid_q <= |group_any_q;
      word_valid_q  <= group_valid_q;
      found_valid_q <= word_valid_q && |word_q;
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group_low;
    word_q <= vector_q[group_q*WordWidth+:WordWidth];
    word_group_q <= group_q;
    found_row_q <= {word_group_q, bit_low};
  end

  // owed path, one row at a time
  owed_state_e state_q;
  map_field_t [NumTorusPorts-1:0] fields_q;
  logic [NumTorusPorts-1:0] left_q;
  logic [NumTorusPorts-1:0] cleared_q;
  logic current_valid_q;
  logic [PortWidth-1:0] current_port_q;
  notice_t current_q;
  logic current_ahead;
  logic current_queued;
  logic current_twin;
  logic current_done;
  logic [NumTorusPorts-1:0] left_pick;
  logic row_owed;
  logic [NumTorusPorts-1:0] replaced;
  logic start;
  logic owed_op_sent_q;

  assign start = state_q == OwedIdle && found_valid_q && vector_q[found_row_q];
  assign left_pick = left_q & (~left_q + NumTorusPorts'(1));

  // A notice taken as new in another slot of the cycle is passed over. One still in the queue
  // is waited for, because passing it over would clear the only owed bit that forwards it.
  always_comb begin
    current_queued = 1'b0;
    for (int e = 0; e < QueueDepth; e++) begin
      current_queued |= queue_valid_q[e] && same_key(queue_notice_q[e], current_q);
    end
    current_twin = 1'b0;
    for (int k = 0; k < NumLookup - 1; k++) begin
      current_twin |= new_valid_i[k] && same_key(lookup_i[k], current_q);
    end
    current_ahead = epoch_ahead(current_q.epoch, active_i);
    owed_valid_o = state_q == OwedRecord && current_valid_q && !current_queued && current_ahead &&
        !current_twin;
    owed_notice_o = current_q;
    current_done = state_q == OwedRecord && current_valid_q && !current_queued &&
        (!owed_valid_o || owed_hit_i || owed_recorded_i);
    // A notice of the same origin port written between the row read and the clear loses its
    // owed bit to the clear, so a cleared field whose epoch changed is taken again.
    row_owed = 1'b0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      row_owed |= owed_row_i[p].owed;
      replaced[p] = cleared_q[p] && owed_row_i[p].notice_epoch != fields_q[p].notice_epoch;
    end
    mark_clear = state_q == OwedWait && owed_op_done_i && !row_owed && replaced == '0;
  end

  assign owed_op_valid_o = (state_q == OwedRead || state_q == OwedClear) && !owed_op_sent_q;

  always_comb begin
    owed_op_o = '0;
    owed_op_o.kind = state_q == OwedClear ? MapOwedClear : MapRowRead;
    owed_op_o.row = agr_node_t'(NodeWidth'(owed_row_q));
    owed_op_o.clear = state_q == OwedClear ? cleared_q : '0;
  end

  notice_t next_notice;
  logic [PortWidth-1:0] next_port;

  always_comb begin
    next_notice = '0;
    next_port   = '0;
    for (int p = NumTorusPorts - 1; p >= 0; p--) begin
      if (left_pick[p]) begin
        next_port = PortWidth'(p);
        next_notice.epoch = fields_q[p].notice_epoch;
        next_notice.origin = agr_node_t'(NodeWidth'(owed_row_q));
        next_notice.origin_port = PortWidth'(p);
        next_notice.fault = fields_q[p].fault;
        next_notice.last_seq = fields_q[p].last_seq;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OwedIdle;
      owed_op_sent_q <= 1'b0;
      left_q <= '0;
      cleared_q <= '0;
      current_valid_q <= 1'b0;
    end else begin
      if (owed_op_issue_i) begin
        owed_op_sent_q <= 1'b1;
      end
      case (state_q)
        OwedIdle: begin
          if (start) begin
            state_q <= OwedRead;
            owed_op_sent_q <= 1'b0;
          end
        end
        OwedRead: begin
          if (owed_op_done_i) begin
            state_q <= OwedRecord;
            for (int p = 0; p < NumTorusPorts; p++) begin
              left_q[p] <= owed_row_i[p].owed;
            end
            cleared_q <= '0;
          end
        end
        OwedRecord: begin
          if (current_done) begin
            cleared_q[current_port_q] <= 1'b1;
            current_valid_q <= 1'b0;
          end
          if (!current_valid_q) begin
            current_valid_q <= left_q != '0;
            left_q <= left_q & ~left_pick;
            if (left_q == '0) begin
              state_q <= OwedClear;
              owed_op_sent_q <= 1'b0;
            end
          end
        end
        OwedClear: begin
          if (owed_op_issue_i) begin
            state_q <= OwedWait;
          end
        end
        OwedWait: begin
          if (owed_op_done_i) begin
            state_q   <= replaced != '0 ? OwedRecord : OwedIdle;
            left_q    <= replaced;
            cleared_q <= '0;
          end
        end
        default: state_q <= OwedIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      owed_row_q <= found_row_q;
    end
    if ((state_q == OwedRead || state_q == OwedWait) && owed_op_done_i) begin
      fields_q <= owed_row_i;
    end
    // the next field is loaded a cycle after the last is done, which keeps the grant off its enable
    if (state_q == OwedRecord && !current_valid_q) begin
      current_q <= next_notice;
      current_port_q <= next_port;
    end
  end

  // deferral count
  logic [CounterWidth-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CounterWidth'(pushed);
    end
  end

  assign count_o = count_q;
  assign deferring_o = |queue_valid_q || |group_any_q;
  assign busy_o = deferring_o || state_q != OwedIdle;

  // assertions
  initial begin
    assert (QueueDepth >= 2 && (1 << PtrWidth) == QueueDepth && Rows >= 4 &&
            (1 << RowWidth) == Rows)
    else $fatal(1, "agr_reconfig_defer: queue depth and map rows must be powers of two");
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  function automatic row_t lowest_row(vector_t vector);
    row_t result;
    result = '0;
    for (int r = Rows - 1; r >= 0; r--) begin
      if (vector[r]) begin
        result = row_t'(r);
      end
    end
    return result;
  endfunction

  assert property (used_q <= QueueCountWidth'(QueueDepth))
  else $error("agr_reconfig_defer: deferral queue over capacity");

  assert property (used_q == QueueCountWidth'($countones(queue_valid_q)))
  else $error("agr_reconfig_defer: queue count differs from the held notices");

  assert property (unissued_q <= used_q)
  else $error("agr_reconfig_defer: more notices to write than held");

  assert property (pushed <= QueueCountWidth'(QueueDepth) - used_q)
  else $error("agr_reconfig_defer: notice pushed into a full queue");

  for (genvar k = 0; k < NumCand; k++) begin : g_push_checks
    assert property (push_o[k] |-> !queue_valid_q[push_slot[k]])
    else $error("agr_reconfig_defer: notice pushed over a held one");
    assert property (push_o[k] |-> !cand_recorded_i[k])
    else $error("agr_reconfig_defer: notice both recorded and deferred");
  end

  assert property (write_valid_o && !write_issue_i |=> write_valid_o && $stable(write_op_o))
  else $error("agr_reconfig_defer: deferral write changed before it was issued");

  assert property (write_issue_i |-> write_valid_o)
  else $error("agr_reconfig_defer: write issued with none waiting");

  assert property (write_done_i |-> queue_valid_q[head_q])
  else $error("agr_reconfig_defer: write done with none issued");

  assert property (owed_op_valid_o && !owed_op_issue_i |=> owed_op_valid_o && $stable(owed_op_o))
  else $error("agr_reconfig_defer: owed operation changed before it was issued");

  assert property (owed_op_done_i |-> state_q == OwedRead || state_q == OwedWait)
  else $error("agr_reconfig_defer: owed operation done with none issued");

  // a marked row holds an owed bit in the map, or its owed clear is being worked on
  assert property (|vector_q == |group_any_q)
  else $error("agr_reconfig_defer: group marks differ from the vector");

  assert property (state_q != OwedIdle |-> vector_q[owed_row_q])
  else $error("agr_reconfig_defer: owed path on an unmarked row");

  // the vector as it stood one to three cycles before, for the encoder checks
  vector_t [3:1] history_q;
  logic [1:0] history_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_age_q <= '0;
    end else if (history_age_q != 2'd3) begin
      history_age_q <= history_age_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    history_q <= {history_q[2:1], vector_q};
  end

  assert property (history_age_q == 2'd3 && found_valid_q && history_q[2] == history_q[3] |->
                   found_row_q == lowest_row(
      history_q[2]
  ))
  else $error("agr_reconfig_defer: encoder missed the lowest marked row");

  assert property (history_age_q == 2'd3 && found_valid_q |-> history_q[2][found_row_q])
  else $error("agr_reconfig_defer: encoder found an unmarked row");

  assert property (history_age_q == 2'd3 && history_q[3] != '0 && history_q[2] == history_q[3] |->
                   found_valid_q)
  else $error("agr_reconfig_defer: encoder missed a marked vector");

  assert property (mark_set |-> !(mark_clear && mark_row == owed_row_q) || vector_d[mark_row])
  else $error("agr_reconfig_defer: mark set in the cycle of its clear was lost");

  cover_queue_full :
  cover property (used_q == QueueCountWidth'(QueueDepth));
  cover_push_refused :
  cover property (|(cand_valid_i & ~cand_recorded_i & ~push_o));
  cover_mark_kept :
  cover property (state_q == OwedWait && owed_op_done_i && row_owed);
  cover_mark_set_on_clear :
  cover property (mark_set && mark_clear && mark_row == owed_row_q);
`endif

endmodule
