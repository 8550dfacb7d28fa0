module agr_defer_formal
  import agr_pkg::*;
#(
    localparam int unsigned NumCand = 2,
    localparam int unsigned FreeWidth = 2
) (
    input logic                                clk_i,
    input agr_epoch_t                          active_i,
    input logic            [NumCand-1:0]       cand_valid_i,
    input agr_notice_t     [NumCand-1:0]       cand_notice_i,
    input logic            [FreeWidth-1:0]     record_free_i,
    input agr_notice_t     [1:0]               lookup_i,
    input logic                                map_ready_i,
    input logic                                map_done_i,
    input logic                                owed_hit_i,
    input logic                                owed_recorded_i,
    input logic            [NumCand-1:0]       watch_i
);

  // two new notices a cycle, a record of two entries, a deferral queue of four and a map of four
  // rows
  function automatic agr_cfg_t small_cfg();
    agr_cfg_t cfg;
    cfg = AgrDefaultCfg;
    cfg.RecordDepth = 2;
    cfg.TableDepth = 4;
    return cfg;
  endfunction

  localparam agr_cfg_t Cfg = small_cfg();
  localparam int unsigned Rows = Cfg.TableDepth;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned InFlight = 2;

  typedef logic [NumTorusPorts-1:0] ports_t;

  logic rst_ni = 1'b0;
  (* keep *) logic rst_q = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
    rst_q  <= rst_ni;
  end

  function automatic logic same_key(agr_notice_t a, agr_notice_t b);
    return a.epoch == b.epoch && a.origin == b.origin && a.origin_port == b.origin_port;
  endfunction

  // record grants, a prefix of the new notices as many as the free entries
  logic [NumCand-1:0] cand_recorded;

  always_comb begin
    int unsigned rank;
    rank = 0;
    for (int k = 0; k < NumCand; k++) begin
      cand_recorded[k] = cand_valid_i[k] && rank < 32'(record_free_i);
      rank += 32'(cand_valid_i[k]);
    end
  end

  // map model, the origin part's origin bit, owed bit and epoch of every field
  logic [Rows-1:0][NumTorusPorts-1:0] origin_q;
  logic [Rows-1:0][NumTorusPorts-1:0] owed_q;
  agr_epoch_t [Rows-1:0][NumTorusPorts-1:0] epoch_q;

  typedef struct packed {
    logic        write;
    agr_map_op_t op;
  } op_t;

  op_t [InFlight-1:0] flight_q;
  logic [1:0] flight_count_q;

  logic write_valid;
  agr_map_op_t write_op;
  logic write_issue;
  logic write_done;
  logic owed_op_valid;
  agr_map_op_t owed_op;
  logic owed_op_issue;
  logic owed_op_done;
  agr_map_field_t [NumTorusPorts-1:0] owed_row;
  logic owed_valid;
  agr_notice_t owed_notice;
  logic deferring;
  logic busy;
  logic [NumCand-1:0] push;
  logic [1:0] lookup_hit;
  logic [Cfg.CounterWidth-1:0] count;

  logic issue;
  logic done;
  op_t head;
  op_t issued;

  assign issue = map_ready_i && flight_count_q < 2'(InFlight) && (write_valid || owed_op_valid);
  assign write_issue = issue && write_valid;
  assign owed_op_issue = issue && !write_valid;
  assign done = map_done_i && flight_count_q != '0;
  assign head = flight_q[0];
  assign write_done = done && head.write;
  assign owed_op_done = done && !head.write;

  assign issued = '{write: write_valid, op: write_valid ? write_op : owed_op};

  // a row read returns the row, an owed clear the row as written
  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      owed_row[p] = '0;
      owed_row[p].origin = 1'b1;
      owed_row[p].notice_epoch = epoch_q[head.op.row[1:0]][p];
      owed_row[p].owed = owed_q[head.op.row[1:0]][p] &&
          !(head.op.kind == MapOwedClear && head.op.clear[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      origin_q <= '0;
      owed_q <= '0;
      epoch_q <= '0;
      flight_count_q <= '0;
    end else begin
      if (done) begin
        if (head.write && head.op.origin) begin
          origin_q[head.op.row[1:0]][head.op.port] <= 1'b1;
          owed_q[head.op.row[1:0]][head.op.port] <= head.op.owed;
          epoch_q[head.op.row[1:0]][head.op.port] <= head.op.epoch;
        end
        if (!head.write && head.op.kind == MapOwedClear) begin
          owed_q[head.op.row[1:0]] <= owed_q[head.op.row[1:0]] & ~head.op.clear;
        end
        flight_q[0] <= flight_q[1];
      end
      if (issue) begin
        flight_q[flight_count_q-2'(done)] <= issued;
      end
      flight_count_q <= flight_count_q + 2'(issue) - 2'(done);
    end
  end

  agr_reconfig_defer #(
      .Cfg        (Cfg),
      .NumCand    (NumCand),
      .NumLookup  (2),
      .QueueDepth (QueueDepth)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_i),
      .dim_last_i     ('1),
      .cand_valid_i   (cand_valid_i),
      .cand_recorded_i(cand_recorded),
      .cand_notice_i  (cand_notice_i),
      .record_free_i  (record_free_i),
      .push_o         (push),
      .lookup_i       (lookup_i),
      .lookup_hit_o   (lookup_hit),
      .new_valid_i    (1'b0),
      .write_valid_o  (write_valid),
      .write_op_o     (write_op),
      .write_issue_i  (write_issue),
      .write_done_i   (write_done),
      .owed_op_valid_o(owed_op_valid),
      .owed_op_o      (owed_op),
      .owed_op_issue_i(owed_op_issue),
      .owed_op_done_i (owed_op_done),
      .owed_row_i     (owed_row),
      .owed_valid_o   (owed_valid),
      .owed_notice_o  (owed_notice),
      .owed_hit_i     (owed_hit_i),
      .owed_recorded_i(owed_recorded_i),
      .deferring_o    (deferring),
      .busy_o         (busy),
      .count_o        (count)
  );

  // where a notice can be while it is owed: the queue, an owed field of the map, or the owed path
  function automatic logic in_queue(agr_notice_t notice);
    logic result;
    result = 1'b0;
    for (int e = 0; e < QueueDepth; e++) begin
      result |= u_dut.queue_valid_q[e] && same_key(u_dut.queue_notice_q[e], notice);
    end
    return result;
  endfunction

  // a notice whose origin part the map holds is found seen by its lookup, and is never new
  function automatic logic field_used(agr_notice_t notice);
    logic [1:0] row;
    row = notice.origin[1:0];
    return owed_q[row][notice.origin_port] || in_queue_origin(notice) ||
        origin_q[row][notice.origin_port] && epoch_q[row][notice.origin_port] == notice.epoch;
  endfunction

  function automatic logic in_queue_origin(agr_notice_t notice);
    logic result;
    result = 1'b0;
    for (int e = 0; e < QueueDepth; e++) begin
      result |= u_dut.queue_valid_q[e] && u_dut.queue_notice_q[e].origin == notice.origin &&
          u_dut.queue_notice_q[e].origin_port == notice.origin_port;
    end
    return result;
  endfunction

  // Environment: new notices name rows of the map, miss the queue, the map and the notices the
  // owed path took, differ from each other, and name an origin field that holds no other owed
  // notice. The record grants only a notice it is offered.
  (* keep *) logic env_ok;

  always_comb begin
    env_ok = !owed_recorded_i || owed_valid && !owed_hit_i;
    for (int k = 0; k < NumCand; k++) begin
      if (cand_valid_i[k]) begin
        env_ok &= NodeWidth'(cand_notice_i[k].origin) < NodeWidth'(Rows);
        env_ok &= cand_notice_i[k].origin_port < PortWidth'(NumTorusPorts);
        env_ok &= !in_queue(cand_notice_i[k]) && !field_used(cand_notice_i[k]);
        // a notice the owed path has taken is held in the record
        if (u_dut.state_q >= 3'd2 && cand_notice_i[k].origin[1:0] == u_dut.owed_row_q) begin
          env_ok &= !u_dut.cleared_q[cand_notice_i[k].origin_port] ||
              u_dut.fields_q[cand_notice_i[k].origin_port].notice_epoch !=
              cand_notice_i[k].epoch;
        end
        for (int j = 0; j < k; j++) begin
          env_ok &= !cand_valid_i[j] ||
              !(cand_notice_i[j].origin == cand_notice_i[k].origin &&
                cand_notice_i[j].origin_port == cand_notice_i[k].origin_port);
        end
      end
    end
    env_ok &= 32'(record_free_i) <= Cfg.RecordDepth;
    // The active epoch stays 0 and notices take epochs 1 to 3, which keeps the proof small, so
    // the drop of a notice behind the active epoch is left to the simulation. The rest of a
    // notice only travels with it.
    env_ok &= active_i == '0;
    for (int k = 0; k < NumCand; k++) begin
      env_ok &= cand_notice_i[k].epoch[EpochNumWidth-1:2] == '0 && cand_notice_i[k].epoch != '0;
      env_ok &= cand_notice_i[k].fault == FaultLossOfSignal && cand_notice_i[k].last_seq == '0;
    end
  end

  // one deferred notice is watched from its push until the owed path records it, finds it in
  // the record, or drops it because its epoch is behind, which the specification allows
  logic watching_q;
  agr_notice_t watched_q;
  logic watch_start;
  agr_notice_t watch_notice;
  logic watch_end;

  always_comb begin
    watch_start = 1'b0;
    watch_notice = '0;
    for (int k = NumCand - 1; k >= 0; k--) begin
      if (push[k] && watch_i[k]) begin
        watch_start  = 1'b1;
        watch_notice = cand_notice_i[k];
      end
    end
    watch_end = u_dut.current_done && same_key(u_dut.current_q, watched_q) &&
        (!u_dut.current_ahead || owed_hit_i || owed_recorded_i);
    watch_end |= write_issue && write_op.origin && !write_op.owed &&
        write_op.epoch == watched_q.epoch && write_op.row == watched_q.origin &&
        write_op.port == watched_q.origin_port;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
    end else if (!watching_q && watch_start) begin
      watching_q <= 1'b1;
      watched_q  <= watch_notice;
    end else if (watching_q && watch_end) begin
      watching_q <= 1'b0;
    end
  end

  // no deferred notice is lost: until it is recorded it is held somewhere, and flood busy is set
  (* keep *) logic ok_kept;

  always_comb begin
    logic located;
    logic [1:0] row;
    row = watched_q.origin[1:0];
    located = in_queue(watched_q);
    located |= owed_q[row][watched_q.origin_port] &&
        epoch_q[row][watched_q.origin_port] == watched_q.epoch;
    located |= u_dut.current_valid_q && same_key(u_dut.current_q, watched_q);
    ok_kept = !watching_q || located && busy;
  end

  // the owed-row vector and the owed bits agree
  (* keep *) logic ok_vector;

  always_comb begin
    ok_vector = 1'b1;
    for (int r = 0; r < Rows; r++) begin
      if (owed_q[r] != '0) begin
        ok_vector &= u_dut.vector_q[r];
      end
      if (u_dut.vector_q[r] && owed_q[r] == '0) begin
        ok_vector &= u_dut.state_q != 3'd0 && u_dut.owed_row_q == 2'(r);
      end
    end
    ok_vector &= !deferring || busy;
  end

  // the queue takes no notice it has no place for and never overwrites a held one
  (* keep *) logic ok_queue;

  always_comb begin
    ok_queue = 32'(u_dut.used_q) <= QueueDepth;
    ok_queue &= 32'(u_dut.used_q) == $countones(u_dut.queue_valid_q);
    for (int k = 0; k < NumCand; k++) begin
      if (push[k]) begin
        ok_queue &= !u_dut.queue_valid_q[u_dut.push_slot[k]] && !cand_recorded[k];
        for (int j = 0; j < k; j++) begin
          ok_queue &= !push[j] || u_dut.push_slot[j] != u_dut.push_slot[k];
        end
      end
      // a new notice is refused only when the record and the queue are both full
      if (cand_valid_i[k] && !cand_recorded[k] && !push[k]) begin
        ok_queue &= 32'(u_dut.used_q) + $countones(push) == QueueDepth;
      end
    end
  end

  // the first cycle after reset starts from the reset state
  (* keep *) logic ok_reset;

  assign ok_reset = (rst_ni || !rst_q) && (!rst_ni || rst_q ||
      u_dut.used_q == '0 && u_dut.queue_valid_q == '0 && u_dut.head_q == '0 &&
      u_dut.tail_q == '0 && u_dut.issue_q == '0 && !u_dut.issue_far_q && !u_dut.head_far_q &&
      u_dut.unissued_q == '0 && u_dut.vector_q == '0 && u_dut.group_any_q == '0 &&
      u_dut.state_q == 3'd0 && !u_dut.current_valid_q && flight_count_q == '0 && owed_q == '0 &&
      !watching_q);

  // What the induction needs: the queue is a ring from its head, the writes in flight are the
  // queue's next halves in order, the owed path's operation in flight matches its state, and
  // the watched notice is never among the fields already cleared.
  localparam int unsigned PtrWidth = $clog2(QueueDepth);
  localparam int unsigned PosWidth = PtrWidth + 1;

  (* keep *) logic ok_structure;

  always_comb begin
    logic [PosWidth-1:0] head_pos;
    logic [PosWidth-1:0] issue_pos;
    logic [PosWidth-1:0] pos;
    int unsigned writes;
    int unsigned owed_ops;
    int unsigned issued;
    head_pos = {u_dut.head_q, u_dut.head_far_q};
    issue_pos = {u_dut.issue_q, u_dut.issue_far_q};
    ok_structure = 32'(u_dut.used_q) <= QueueDepth && 32'(flight_count_q) <= InFlight;
    for (int i = 0; i < QueueDepth; i++) begin
      ok_structure &= u_dut.queue_valid_q[PtrWidth'(u_dut.head_q + PtrWidth'(i))] ==
          (i < 32'(u_dut.used_q));
    end
    ok_structure &= u_dut.tail_q == PtrWidth'(u_dut.head_q + PtrWidth'(u_dut.used_q));
    writes = 0;
    owed_ops = 0;
    for (int t = 0; t < InFlight; t++) begin
      if (t < 32'(flight_count_q)) begin
        if (flight_q[t].write) begin
          int unsigned entry;
          logic half;
          pos = head_pos + PosWidth'(writes);
          entry = 32'(pos[PosWidth-1:1]);
          half = pos[0];
          ok_structure &= u_dut.queue_valid_q[entry];
          ok_structure &= flight_q[t].op.kind == MapWrite && flight_q[t].op.origin == !half &&
              flight_q[t].op.epoch == u_dut.queue_notice_q[entry].epoch;
          if (!half) begin
            ok_structure &= flight_q[t].op.row == u_dut.queue_notice_q[entry].origin &&
                flight_q[t].op.port == u_dut.queue_notice_q[entry].origin_port &&
                flight_q[t].op.owed == u_dut.queue_owed_q[entry];
          end
          writes++;
        end else begin
          ok_structure &= flight_q[t].op.row[1:0] == u_dut.owed_row_q &&
              flight_q[t].op.row[NodeWidth-1:2] == '0;
          ok_structure &= u_dut.state_q == 3'd4 ? flight_q[t].op.kind == MapOwedClear &&
              flight_q[t].op.clear == u_dut.cleared_q : flight_q[t].op.kind == MapRowRead;
          owed_ops++;
        end
      end
    end
    ok_structure &= issue_pos - head_pos == PosWidth'(writes);
    issued = (writes + 32'(u_dut.head_far_q)) / 2;
    ok_structure &= issued <= 32'(u_dut.used_q) &&
        32'(u_dut.unissued_q) == 32'(u_dut.used_q) - issued;
    ok_structure &= !u_dut.issue_far_q || u_dut.unissued_q != '0;
    // the owed path
    ok_structure &= u_dut.state_q <= 3'd4;
    ok_structure &= owed_ops == 32'(u_dut.state_q == 3'd1 && u_dut.owed_op_sent_q ||
                                    u_dut.state_q == 3'd4);
    ok_structure &= u_dut.state_q != 3'd3 || !u_dut.owed_op_sent_q;
    ok_structure &= !u_dut.current_valid_q || u_dut.state_q == 3'd2;
    ok_structure &= u_dut.state_q == 3'd0 || u_dut.vector_q[u_dut.owed_row_q];
    for (int g = 0; g < 2; g++) begin
      ok_structure &= u_dut.group_any_q[g] == |u_dut.vector_q[2*g+:2];
    end
    // the owed path works only on fields the map holds, and the current notice is one of them
    if (u_dut.current_valid_q) begin
      ok_structure &= u_dut.current_q.origin == agr_node_t'(NodeWidth'(u_dut.owed_row_q)) &&
          u_dut.current_q.origin_port == u_dut.current_port_q &&
          u_dut.current_port_q < PortWidth'(NumTorusPorts) &&
          !u_dut.left_q[u_dut.current_port_q] && !u_dut.cleared_q[u_dut.current_port_q] &&
          u_dut.current_q.epoch == u_dut.fields_q[u_dut.current_port_q].notice_epoch;
      ok_structure &= owed_q[u_dut.owed_row_q][u_dut.current_port_q] &&
          epoch_q[u_dut.owed_row_q][u_dut.current_port_q] == u_dut.current_q.epoch;
    end
    // until its clear is done every field the owed path took is still owed and unchanged, because
    // no notice is deferred into an owed field
    if (u_dut.state_q >= 3'd2) begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (u_dut.left_q[p] || u_dut.cleared_q[p]) begin
          ok_structure &= owed_q[u_dut.owed_row_q][p] &&
              epoch_q[u_dut.owed_row_q][p] == u_dut.fields_q[p].notice_epoch;
        end
      end
      ok_structure &= (u_dut.left_q & u_dut.cleared_q) == '0;
      ok_structure &= u_dut.state_q == 3'd2 || u_dut.left_q == '0;
    end
    // an owed field or one the owed path took holds its origin part
    ok_structure &= (owed_q & ~origin_q) == '0;
    if (u_dut.state_q >= 3'd2) begin
      ok_structure &= ((u_dut.cleared_q | u_dut.left_q) & ~origin_q[u_dut.owed_row_q]) == '0;
    end
    // a queued notice whose origin write is done holds its owed field, and none is queued twice
    if (u_dut.head_far_q && u_dut.queue_owed_q[u_dut.head_q]) begin
      ok_structure &= owed_q[u_dut.queue_notice_q[u_dut.head_q].origin[1:0]]
          [u_dut.queue_notice_q[u_dut.head_q].origin_port] &&
          epoch_q[u_dut.queue_notice_q[u_dut.head_q].origin[1:0]]
          [u_dut.queue_notice_q[u_dut.head_q].origin_port] ==
          u_dut.queue_notice_q[u_dut.head_q].epoch;
    end
    for (int e = 0; e < QueueDepth; e++) begin
      if (u_dut.queue_valid_q[e]) begin
        ok_structure &= NodeWidth'(u_dut.queue_notice_q[e].origin) < NodeWidth'(Rows) &&
            u_dut.queue_notice_q[e].origin_port < PortWidth'(NumTorusPorts);
        // with the active epoch at 0 every notice is ahead, so its origin write sets the owed bit
        ok_structure &= u_dut.queue_notice_q[e].epoch != '0 &&
            u_dut.queue_notice_q[e].epoch[EpochNumWidth-1:2] == '0;
        if (2 * 32'(PtrWidth'(PtrWidth'(e) - u_dut.head_q)) < writes + 32'(u_dut.head_far_q)) begin
          ok_structure &= u_dut.queue_owed_q[e];
        end
        // a notice whose origin write is not done yet has a field without an owed bit
        if (!(PtrWidth'(e) == u_dut.head_q && u_dut.head_far_q)) begin
          ok_structure &= !owed_q[u_dut.queue_notice_q[e].origin[1:0]]
              [u_dut.queue_notice_q[e].origin_port];
        end
        // the owed path never clears a field for a notice the queue still holds
        if (u_dut.state_q >= 3'd2 && u_dut.queue_notice_q[e].origin[1:0] == u_dut.owed_row_q) begin
          ok_structure &= !u_dut.cleared_q[u_dut.queue_notice_q[e].origin_port] ||
              u_dut.fields_q[u_dut.queue_notice_q[e].origin_port].notice_epoch !=
              u_dut.queue_notice_q[e].epoch;
        end
        for (int f = e + 1; f < QueueDepth; f++) begin
          ok_structure &= !u_dut.queue_valid_q[f] ||
              !(u_dut.queue_notice_q[e].origin == u_dut.queue_notice_q[f].origin &&
                u_dut.queue_notice_q[e].origin_port == u_dut.queue_notice_q[f].origin_port);
        end
      end
    end
    // the watched notice
    if (watching_q) begin
      ok_structure &= NodeWidth'(watched_q.origin) < NodeWidth'(Rows) &&
          watched_q.origin_port < PortWidth'(NumTorusPorts);
      if (u_dut.state_q >= 3'd2 && u_dut.owed_row_q == watched_q.origin[1:0]) begin
        ok_structure &= !u_dut.cleared_q[watched_q.origin_port] ||
            epoch_q[u_dut.owed_row_q][watched_q.origin_port] != watched_q.epoch;
      end
    end
  end

endmodule
