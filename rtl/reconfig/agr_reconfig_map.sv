module agr_reconfig_map
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type notice_t = agr_notice_t,
    parameter type map_op_t = agr_map_op_t,
    parameter type map_field_t = agr_map_field_t,
    parameter int unsigned TagDepth = 4,
    localparam int unsigned Depth = Cfg.RecordDepth,
    localparam int unsigned IndexWidth = $clog2(Depth)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  agr_epoch_t                     active_i,
    input  logic                           active_valid_i,
    input  agr_node_t                      dim_last_i,
    // record entries, each written to the map twice
    input  logic       [        Depth-1:0] entry_written_i,
    input  notice_t    [        Depth-1:0] entry_notice_i,
    output logic       [        Depth-1:0] entry_busy_o,
    // resends that missed the record, one lookup slot per torus port
    input  logic       [NumTorusPorts-1:0] slot_take_i,
    input  notice_t    [NumTorusPorts-1:0] slot_notice_i,
    input  logic       [NumTorusPorts-1:0] slot_drop_i,
    output logic       [NumTorusPorts-1:0] slot_busy_o,
    // lookup decided in the cycle its field returns
    output notice_t                        decide_key_o,
    input  logic                           decide_hit_i,
    input  notice_t    [NumTorusPorts-1:0] arrival_i,
    input  logic       [NumTorusPorts-1:0] arrival_new_i,
    output logic                           decide_valid_o,
    output logic       [    PortWidth-1:0] decide_port_o,
    output logic                           decide_new_o,
    output logic                           decide_seen_o,
    // writes of deferred notices, ahead of lookups
    input  logic                           defer_valid_i,
    input  map_op_t                        defer_op_i,
    output logic                           defer_issue_o,
    output logic                           defer_done_o,
    // row read and owed clear of the owed path, behind record writes
    input  logic                           owed_valid_i,
    input  map_op_t                        owed_op_i,
    output logic                           owed_issue_o,
    output logic                           owed_done_o,
    // link map
    output logic                           map_op_valid_o,
    input  logic                           map_op_ready_i,
    output map_op_t                        map_op_o,
    input  logic                           map_op_done_i,
    // a lookup reads only the origin part's origin bit and epoch
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_field_t                     map_op_field_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           busy_o
);

  localparam int unsigned TagPtrWidth = $clog2(TagDepth);
  localparam int unsigned TagCountWidth = $clog2(TagDepth + 1);
  localparam int unsigned TagIndexWidth = IndexWidth > PortWidth ? IndexWidth : PortWidth;

  typedef logic [TagIndexWidth-1:0] tag_index_t;
  typedef logic [Depth-1:0] mask_t;

  typedef enum logic [1:0] {
    TagEntry,
    TagLookup,
    TagDefer,
    TagOwed
  } tag_kind_e;

  typedef struct packed {
    tag_kind_e  kind;
    logic       far_end;
    logic       live;
    tag_index_t index;
  } tag_t;

  // helpers, each reads only some bits of its argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_key(notice_t a, notice_t b);
    return a.epoch == b.epoch && a.origin == b.origin && a.origin_port == b.origin_port;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // bit of a port mask named by a tag index, by compare so that no index reads past the mask
  function automatic logic port_bit(logic [NumTorusPorts-1:0] mask, tag_index_t index);
    logic result;
    result = 1'b0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      result |= mask[p] && index == tag_index_t'(p);
    end
    return result;
  endfunction

  // neighbour across a port, with the torus wraparound
  // writes of each entry, not yet issued and not yet done
  logic [Depth-1:0][1:0] unissued_q, unissued_d;
  logic [Depth-1:0][1:0] undone_q, undone_d;

  // lookup slots
  logic [NumTorusPorts-1:0] slot_valid_q, slot_valid_d;
  logic [NumTorusPorts-1:0] slot_issued_q, slot_issued_d;
  notice_t [NumTorusPorts-1:0] slot_notice_q;

  // operation register
  logic op_valid_q;
  map_op_t op_q;
  tag_t op_tag_q;
  logic op_accept;
  logic op_load;

  // operations in flight, completed in order
  tag_t [TagDepth-1:0] tag_q;
  logic [TagPtrWidth-1:0] tag_head_q;
  logic [TagPtrWidth-1:0] tag_tail_q;
  logic [TagCountWidth-1:0] tag_count_q;
  tag_t head;

  assign op_accept = op_valid_q && map_op_ready_i;
  assign head = tag_q[tag_head_q];

  // The next operation is loaded only while a tag is free for it, so the map unit is never
  // asked for more than the tags can follow.
  logic room;

  assign room = tag_count_q + TagCountWidth'(op_accept) < TagCountWidth'(TagDepth);
  assign op_load = (!op_valid_q || op_accept) && room;

  // pick, deferral writes first, then lookups, record writes and the owed path
  logic [NumTorusPorts-1:0] slot_waiting;
  logic [NumTorusPorts-1:0] slot_pick;
  logic [Depth-1:0] entry_waiting;
  logic [Depth-1:0] entry_pick;
  logic pick_defer;
  logic pick_lookup;
  logic pick_write;
  logic pick_owed;

  always_comb begin
    slot_waiting = slot_valid_q & ~slot_issued_q & ~slot_drop_i;
    slot_pick = slot_waiting & (~slot_waiting + NumTorusPorts'(1));
    for (int i = 0; i < Depth; i++) begin
      entry_waiting[i] = |unissued_q[i];
    end
    entry_pick  = entry_waiting & (~entry_waiting + mask_t'(1));
    pick_defer  = defer_valid_i;
    pick_lookup = !pick_defer && |slot_waiting;
    pick_write  = !pick_defer && !pick_lookup && |entry_waiting;
    pick_owed   = !pick_defer && !pick_lookup && !pick_write && owed_valid_i;
  end

  map_op_t op_d;
  tag_t op_tag_d;

  // operation of the picked source
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    notice_t notice;
    /* verilator lint_on UNUSEDSIGNAL */
    logic far_end;
    notice   = '0;
    far_end  = 1'b0;
    op_tag_d = '0;
    if (pick_lookup) begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (slot_pick[p]) begin
          notice = slot_notice_q[p];
          op_tag_d.index = tag_index_t'(p);
        end
      end
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (entry_pick[i]) begin
          notice = entry_notice_i[i];
          far_end = !unissued_q[i][0];
          op_tag_d.index = tag_index_t'(i);
        end
      end
    end
    op_tag_d.kind = pick_defer ? TagDefer : pick_lookup ? TagLookup :
        pick_owed ? TagOwed : TagEntry;
    op_tag_d.far_end = far_end;
    op_tag_d.live = 1'b1;
    op_d.kind = pick_lookup ? MapLookup : MapWrite;
    op_d.epoch = notice.epoch;
    op_d.fault = notice.fault;
    op_d.last_seq = notice.last_seq;
    op_d.owed = 1'b0;
    op_d.clear = '0;
    if (far_end) begin
      op_d.row = torus_neighbour(notice.origin, notice.origin_port, dim_last_i);
      op_d.port = port_opposite(notice.origin_port);
      op_d.origin = 1'b0;
    end else begin
      op_d.row = notice.origin;
      op_d.port = notice.origin_port;
      op_d.origin = 1'b1;
    end
    if (pick_defer) begin
      op_d = defer_op_i;
    end else if (pick_owed) begin
      op_d = owed_op_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_tag_q   <= '0;
    end else begin
      if (op_load) begin
        op_valid_q <= pick_defer || pick_lookup || pick_write || pick_owed;
        op_tag_q   <= op_tag_d;
      end else if (op_accept) begin
        op_valid_q <= 1'b0;
      end
      // a lookup of a dropped slot still goes out, and its field is ignored
      if (op_valid_q && op_tag_q.kind == TagLookup && port_bit(
              slot_drop_i, op_tag_q.index
          ) && !op_load) begin
        op_tag_q.live <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_load) begin
      op_q <= op_d;
    end
  end

  assign map_op_valid_o = op_valid_q;
  assign map_op_o = op_q;

  // tags
  logic tag_pop;

  assign tag_pop = map_op_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_head_q  <= '0;
      tag_tail_q  <= '0;
      tag_count_q <= '0;
      tag_q       <= '0;
    end else begin
      for (int t = 0; t < TagDepth; t++) begin
        if (tag_q[t].kind == TagLookup && port_bit(slot_drop_i, tag_q[t].index)) begin
          tag_q[t].live <= 1'b0;
        end
      end
      if (op_accept) begin
        tag_q[tag_tail_q] <= op_tag_q;
        if (op_tag_q.kind == TagLookup && port_bit(slot_drop_i, op_tag_q.index)) begin
          tag_q[tag_tail_q].live <= 1'b0;
        end
        tag_tail_q <= tag_tail_q + TagPtrWidth'(1);
      end
      if (tag_pop) begin
        tag_head_q <= tag_head_q + TagPtrWidth'(1);
      end
      tag_count_q <= tag_count_q + TagCountWidth'(op_accept) - TagCountWidth'(tag_pop);
    end
  end

  // The field is compared when it returns, and the notice is decided against the record one
  // cycle later from registers, which keeps the tag and slot multiplexers off the path through
  // the record lookup into the allocation. The record still holds every entry whose map write
  // the lookup did not see, because such an entry is freed only after its own write is done.
  logic [PortWidth-1:0] head_slot;
  notice_t head_key;
  logic head_dropped;
  logic pend_valid_q;
  logic [PortWidth-1:0] pend_slot_q;
  notice_t pend_key_q;
  logic pend_seen_q;
  logic pend_dropped;
  logic arrival_twin;
  logic ahead;

  assign head_slot = head.index[PortWidth-1:0];

  always_comb begin
    head_key = '0;
    head_dropped = 1'b0;
    pend_dropped = 1'b0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (head_slot == PortWidth'(p)) begin
        head_key = slot_notice_q[p];
        head_dropped = slot_drop_i[p];
      end
      if (pend_slot_q == PortWidth'(p)) begin
        pend_dropped = slot_drop_i[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= tag_pop && head.kind == TagLookup && head.live && !head_dropped;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_pop) begin
      pend_slot_q <= head_slot;
      pend_key_q  <= head_key;
      pend_seen_q <= map_op_field_i.origin && map_op_field_i.notice_epoch == head_key.epoch;
    end
  end

  always_comb begin
    decide_key_o = pend_key_q;
    arrival_twin = 1'b0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      arrival_twin |= arrival_new_i[p] && same_key(arrival_i[p], pend_key_q);
    end
    ahead = !active_valid_i || epoch_ahead(pend_key_q.epoch, active_i);
    decide_valid_o = pend_valid_q && !pend_dropped;
    decide_port_o = pend_slot_q;
    decide_new_o = decide_valid_o && ahead && !decide_hit_i && !arrival_twin && !pend_seen_q;
    decide_seen_o = decide_valid_o && !decide_new_o;
  end

  // slots
  always_comb begin
    slot_valid_d  = slot_valid_q;
    slot_issued_d = slot_issued_q;
    if (op_load && pick_lookup) begin
      slot_issued_d |= slot_pick;
    end
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (decide_valid_o && pend_slot_q == PortWidth'(p)) begin
        slot_valid_d[p]  = 1'b0;
        slot_issued_d[p] = 1'b0;
      end
      if (slot_take_i[p]) begin
        slot_valid_d[p]  = 1'b1;
        slot_issued_d[p] = 1'b0;
      end
    end
    slot_valid_d &= ~slot_drop_i;
    slot_issued_d &= ~slot_drop_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_issued_q <= '0;
    end else begin
      slot_valid_q  <= slot_valid_d;
      slot_issued_q <= slot_issued_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (slot_take_i[p]) begin
        slot_notice_q[p] <= slot_notice_i[p];
      end
    end
  end

  assign slot_busy_o = slot_valid_q;

  // entry writes
  always_comb begin
    unissued_d = unissued_q;
    undone_d   = undone_q;
    if (op_load && pick_write) begin
      for (int i = 0; i < Depth; i++) begin
        if (entry_pick[i]) begin
          unissued_d[i][op_tag_d.far_end] = 1'b0;
        end
      end
    end
    if (tag_pop && head.kind == TagEntry) begin
      undone_d[head.index[IndexWidth-1:0]][head.far_end] = 1'b0;
    end
    for (int i = 0; i < Depth; i++) begin
      if (entry_written_i[i]) begin
        unissued_d[i] = 2'b11;
        undone_d[i]   = 2'b11;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unissued_q <= '0;
      undone_q   <= '0;
    end else begin
      unissued_q <= unissued_d;
      undone_q   <= undone_d;
    end
  end

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      entry_busy_o[i] = |undone_q[i];
    end
  end

  assign busy_o = |entry_busy_o || |slot_valid_q;

  // issue and completion of the deferral and owed-path operations
  assign defer_issue_o = op_load && pick_defer;
  assign owed_issue_o = op_load && pick_owed;
  assign defer_done_o = tag_pop && head.kind == TagDefer;
  assign owed_done_o = tag_pop && head.kind == TagOwed;

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (map_op_valid_o && !map_op_ready_i |=> map_op_valid_o && $stable(map_op_o))
  else $error("agr_reconfig_map: map operation changed before it was accepted");

  assert property (tag_count_q <= TagCountWidth'(TagDepth))
  else $error("agr_reconfig_map: more operations in flight than tags");

  assert property (tag_tail_q - tag_head_q == tag_count_q[TagPtrWidth-1:0])
  else $error("agr_reconfig_map: tag pointers differ from the tag count");

  assert property (map_op_done_i |-> tag_count_q != '0)
  else $error("agr_reconfig_map: map operation done with none in flight");

  assert property (op_accept |-> tag_count_q != TagCountWidth'(TagDepth) || tag_pop)
  else $error("agr_reconfig_map: operation accepted without a free tag");

  assert property ((entry_written_i & entry_busy_o) == '0)
  else $error("agr_reconfig_map: entry written again before its map writes were done");

  assert property ((slot_take_i & slot_valid_q & ~slot_drop_i) == '0)
  else $error("agr_reconfig_map: lookup slot taken while occupied");

  for (genvar i = 0; i < Depth; i++) begin : g_entry_checks
    assert property ((unissued_q[i] & ~undone_q[i]) == '0)
    else $error("agr_reconfig_map: write done before it was issued");
  end
`endif

endmodule
