module agr_table_traverse
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter int unsigned QueueTailDepth = 32
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  agr_node_t                            node_i,
    input  agr_node_t                            dim_last_i,
    // live masks of the copy
    input  logic                                 live_valid_i,
    input  agr_node_t                            live_row_i,
    input  logic             [NumTorusPorts-1:0] live_mask_i,
    // run
    input  logic                                 start_i,
    input  agr_node_t                            root_i,
    input  logic                                 abort_i,
    output logic                                 busy_o,
    output logic                                 done_o,
    output logic             [      NodeWidth:0] nodes_o,
    output logic             [NumTorusPorts-1:0] dirs_o,
    // results
    input  logic                                 result_valid_i,
    output logic                                 result_ready_o,
    input  logic             [    NodeWidth-2:0] result_pair_i,
    output logic                                 result_done_o,
    output agr_table_entry_t [              1:0] result_o
);

  localparam int unsigned Depth = Cfg.TableDepth;
  localparam int unsigned DepthLog = $clog2(Depth);
  localparam int unsigned Columns = 1 << CoordWidth;
  localparam int unsigned Rows = Depth / Columns;
  localparam int unsigned RowWidth = (DepthLog > CoordWidth) ? DepthLog - CoordWidth : 1;
  localparam int unsigned PairWidth = DepthLog - 1;
  localparam int unsigned FreeWidth = $clog2(QueueTailDepth) + 1;
  localparam int unsigned NumMarks = NumTorusPorts + 1;
  localparam int unsigned InjectMark = NumTorusPorts;
  localparam int unsigned NodeCountWidth = NodeWidth + 1;
  localparam bit DepthLegal = Depth >= 2 * Columns && DepthLog <= NodeWidth &&
      (1 << DepthLog) == Depth;
  localparam agr_table_entry_t OwnEntry = '{
      parity: 1'b0,
      drain: 1'b0,
      reachable: 1'b1,
      down_valid: 1'b1,
      down_port: PortNode,
      up_port: PortNode
  };

  typedef enum logic [2:0] {
    PassIdle,
    PassLevels,
    PassUp,
    PassDown,
    PassResults
  } pass_e;

  // one queued state, the label field carries the level modulo 3 in the first pass
  typedef struct packed {
    agr_node_t            node;
    logic                 phase;
    logic [PortWidth-1:0] label;
    logic                 first;
  } state_t;

  // visit bits of one node, seen holds the level modulo 3 in the first pass, then one bit per
  // phase of the second pass, then the second pass's reach bit and the third pass's bit
  typedef struct packed {
    logic       reached;
    logic [1:0] seen;
  } visit_t;

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [CoordWidth-1:0] column_t;

  function automatic row_t row_of(agr_node_t node);
    logic [NodeWidth-1:0] id;
    id = node;
    return row_t'(id >> CoordWidth);
  endfunction

  function automatic logic [1:0] level_next(logic [1:0] level);
    return (level == 2'd2) ? 2'd0 : level + 2'd1;
  endfunction

  function automatic logic [1:0] level_prior(logic [1:0] level);
    return (level == 2'd0) ? 2'd2 : level - 2'd1;
  endfunction

  pass_e pass_q;
  logic running;
  logic inject_q;
  logic clear;
  logic flash_levels;
  logic flash_up;
  logic pass_end;
  agr_node_t root_q;
  logic [NumTorusPorts-1:0] enabled;

  assign running = pass_q == PassLevels || pass_q == PassUp || pass_q == PassDown;
  assign enabled = {{2{dim_last_i.z != '0}}, {2{dim_last_i.y != '0}}, {2{dim_last_i.x != '0}}};

  // visit bits in flops, one row per y and z
  logic [Rows-1:0][Columns-1:0] reached_q;
  logic [Rows-1:0][Columns-1:0][1:0] seen_q;

  // queue
  logic queue_flush;
  logic [FreeWidth-1:0] tail_free;
  logic front_valid;
  state_t front;
  logic queue_empty;
  logic tail_room;

  // pipeline
  logic issue;
  logic head_pop;
  state_t issue_state;
  logic s1_valid_q;
  logic s1_origin_q;
  state_t s1_state_q;
  agr_node_t [NumTorusPorts-1:0] s1_neighbour_q;
  logic s2_valid_q;
  logic s2_origin_q;
  state_t s2_state_q;
  agr_node_t [NumTorusPorts-1:0] s2_neighbour_q;
  visit_t [NumTorusPorts-1:0] s2_visit_q;
  logic [NumTorusPorts-1:0] s2_live_q;
  logic [NumTorusPorts-1:0] s2_up_q;
  visit_t [NumTorusPorts-1:0] s1_visit;

  // decision
  logic [NumTorusPorts-1:0] live;
  logic [NumTorusPorts-1:0] forward_any;
  logic [NumTorusPorts-1:0][1:0] forward_seen;
  logic [NumTorusPorts-1:0] enqueue;
  logic [NumTorusPorts-1:0] up_dirs;
  logic [NumTorusPorts-1:0] target_bit;
  state_t [NumTorusPorts-1:0] child;
  logic down_phase;
  logic [1:0] own_level;
  logic label_write;
  logic dirs_write;

  // marks
  logic [NumMarks-1:0] mark_valid;
  agr_node_t [NumMarks-1:0] mark_node;
  logic [NumMarks-1:0] mark_bit;
  logic [1:0] mark_level;
  logic [NumTorusPorts-1:0] previous_valid_q;
  agr_node_t [NumTorusPorts-1:0] previous_node_q;
  logic [NumTorusPorts-1:0] previous_bit_q;
  logic [1:0] previous_level_q;

  // results
  logic source_reached_q;
  logic [NumTorusPorts-1:0] dirs_q;
  logic [NodeCountWidth-1:0] nodes_q;
  logic done_q;
  logic result_accept;
  logic result_read_q;
  logic [NodeWidth-2:0] result_pair_q;
  logic result_done_q;
  agr_table_entry_t [1:0] result_q;
  agr_table_entry_t [1:0] result_d;

  // pass sequence
  assign clear = start_i && !abort_i;
  assign pass_end = running && !inject_q && !s1_valid_q && !s2_valid_q && queue_empty;
  assign flash_levels = pass_end && pass_q == PassLevels;
  assign flash_up = pass_end && pass_q == PassUp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q   <= PassIdle;
      inject_q <= 1'b0;
      done_q   <= 1'b0;
      root_q   <= '0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        pass_q   <= PassIdle;
        inject_q <= 1'b0;
      end else if (start_i) begin
        pass_q   <= PassLevels;
        inject_q <= 1'b1;
        root_q   <= root_i;
      end else begin
        if (issue) begin
          inject_q <= 1'b0;
        end
        if (pass_end) begin
          case (pass_q)
            PassLevels: begin
              // a source outside the root's part of the torus reaches nothing
              pass_q   <= source_reached_q ? PassUp : PassResults;
              inject_q <= source_reached_q;
              done_q   <= !source_reached_q;
            end
            PassUp: begin
              pass_q   <= PassDown;
              inject_q <= 1'b1;
            end
            default: begin
              pass_q <= PassResults;
              done_q <= 1'b1;
            end
          endcase
        end
      end
    end
  end

  // issue, the start state of a pass or the head of the queue
  // A state is taken only while the tail has room for six pushes from it and from each state
  // ahead of it in the pipeline, so the decision never waits.
  assign tail_room = 32'(tail_free) >= NumTorusPorts * (32'(s1_valid_q) + 32'(s2_valid_q) + 1);
  assign head_pop = running && !inject_q && front_valid && tail_room && !abort_i;
  assign issue = running && !abort_i && (inject_q || head_pop);

  always_comb begin
    issue_state = front;
    if (inject_q) begin
      issue_state = '0;
      issue_state.node = (pass_q == PassLevels) ? root_q : node_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_origin_q <= inject_q;
    s1_state_q  <= issue_state;
    for (int p = 0; p < NumTorusPorts; p++) begin
      s1_neighbour_q[p] <= torus_neighbour(issue_state.node, PortWidth'(p), dim_last_i);
    end
    s2_origin_q    <= s1_origin_q;
    s2_state_q     <= s1_state_q;
    s2_neighbour_q <= s1_neighbour_q;
    s2_visit_q     <= s1_visit;
  end

  // visit reads, one column for the y and z neighbours and one row for the x neighbours
  visit_t [Rows-1:0] column_visit;
  visit_t [Columns-1:0] row_visit;
  row_t row_select;
  column_t own_column;

  assign own_column = s1_state_q.node.x;
  assign row_select = (pass_q == PassResults) ? row_of(
      {result_pair_q, 1'b0}
  ) : row_of(
      s1_state_q.node
  );

  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      column_visit[r] = '{reached: reached_q[r][own_column], seen: seen_q[r][own_column]};
    end
    for (int c = 0; c < Columns; c++) begin
      row_visit[c] = '{reached: reached_q[row_select][c], seen: seen_q[row_select][c]};
    end
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p < 2) begin
        s1_visit[p] = row_visit[s1_neighbour_q[p].x];
      end else begin
        s1_visit[p] = column_visit[row_of(s1_neighbour_q[p])];
      end
    end
  end

  // per-node data, live masks in the first pass and live masks with up dirs after it
  logic [NumTorusPorts-1:0] live_rdata;
  logic [2*NumTorusPorts-1:0] dirs_rdata;
  logic live_request;
  logic [DepthLog-1:0] live_address;
  logic dirs_request;
  logic [DepthLog-1:0] dirs_address;

  assign live_request = live_valid_i || (issue && pass_q == PassLevels);
  assign live_address = live_valid_i ? DepthLog'(live_row_i) : DepthLog'(issue_state.node);

  agr_ram_1p #(
      .Depth(Depth),
      .Width(NumTorusPorts)
  ) u_live (
      .clk_i  (clk_i),
      .req_i  (live_request),
      .we_i   (live_valid_i),
      .addr_i (live_address),
      .wdata_i(live_mask_i),
      .rdata_o(live_rdata)
  );

  assign dirs_request = dirs_write || (issue && (pass_q == PassUp || pass_q == PassDown));
  assign dirs_address = dirs_write ? DepthLog'(s2_state_q.node) : DepthLog'(issue_state.node);

  agr_ram_1p #(
      .Depth(Depth),
      .Width(2 * NumTorusPorts)
  ) u_dirs (
      .clk_i  (clk_i),
      .req_i  (dirs_request),
      .we_i   (dirs_write),
      .addr_i (dirs_address),
      .wdata_i({live, up_dirs}),
      .rdata_o(dirs_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (pass_q == PassLevels) begin
      s2_live_q <= live_rdata;
      s2_up_q   <= '0;
    end else begin
      s2_live_q <= dirs_rdata[NumTorusPorts+:NumTorusPorts];
      s2_up_q   <= dirs_rdata[NumTorusPorts-1:0];
    end
  end

  // decision
  assign down_phase = pass_q == PassDown || s2_state_q.phase;
  assign own_level  = s2_state_q.label[1:0];

  always_comb begin
    enqueue = '0;
    up_dirs = '0;
    target_bit = '0;
    forward_any = '0;
    forward_seen = '0;
    child = '0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      logic reached;
      logic [1:0] level;
      logic [1:0] seen;
      logic duplicate;
      live[p] = s2_live_q[p] && enabled[p];

      // marks of the state just ahead, which the visit read missed
      for (int q = 0; q < NumTorusPorts; q++) begin
        if (previous_valid_q[q] && previous_node_q[q] == s2_neighbour_q[p]) begin
          forward_any[p] = 1'b1;
          forward_seen[p][previous_bit_q[q]] = 1'b1;
        end
      end
      reached = s2_visit_q[p].reached || forward_any[p];
      level = forward_any[p] ? previous_level_q : s2_visit_q[p].seen;
      seen = s2_visit_q[p].seen | forward_seen[p];

      if (pass_q == PassLevels) begin
        // in a ring of two both ports of a dimension lead to one neighbour
        duplicate = p % 2 == 1 && enqueue[p-1] && s2_neighbour_q[p-1] == s2_neighbour_q[p];
        enqueue[p] = live[p] && !reached && !duplicate;
        up_dirs[p] = live[p] && reached &&
            (level == level_prior(own_level) ||
             (level == own_level && s2_neighbour_q[p] < s2_state_q.node));
        child[p].node = s2_neighbour_q[p];
        child[p].label = PortWidth'(level_next(own_level));
      end else begin
        target_bit[p] = pass_q == PassUp && (down_phase || !s2_up_q[p]);
        duplicate = p % 2 == 1 && enqueue[p-1] && s2_neighbour_q[p-1] == s2_neighbour_q[p] &&
            target_bit[p-1] == target_bit[p];
        enqueue[p] = live[p] && !(down_phase && s2_up_q[p]) && !seen[target_bit[p]] && !duplicate;
        child[p].node = s2_neighbour_q[p];
        child[p].phase = target_bit[p];
        child[p].label = s2_origin_q ? PortWidth'(p) : s2_state_q.label;
        child[p].first = pass_q == PassDown || !seen[!target_bit[p]];
      end
    end
    if (!s2_valid_q) begin
      enqueue = '0;
    end
  end

  assign dirs_write = s2_valid_q && pass_q == PassLevels;
  assign label_write = s2_valid_q && !s2_origin_q &&
      (pass_q == PassDown || (pass_q == PassUp && s2_state_q.first));

  // marks of this cycle, written at its end
  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      mark_valid[p] = enqueue[p];
      mark_node[p]  = s2_neighbour_q[p];
      mark_bit[p]   = target_bit[p];
    end
    mark_valid[InjectMark] = issue && inject_q;
    mark_node[InjectMark] = issue_state.node;
    mark_bit[InjectMark] = 1'b0;
    mark_level = inject_q ? 2'd0 : level_next(own_level);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= '0;
    end else begin
      previous_valid_q <= enqueue;
    end
  end

  always_ff @(posedge clk_i) begin
    previous_node_q  <= s2_neighbour_q;
    previous_bit_q   <= target_bit;
    previous_level_q <= level_next(own_level);
  end

  // The visit bits are cleared at every start rather than by the reset, so they carry no reset.
  logic [NumMarks-1:0][Rows-1:0] mark_row;
  logic [NumMarks-1:0][Columns-1:0] mark_column;

  always_comb begin
    for (int m = 0; m < NumMarks; m++) begin
      for (int r = 0; r < Rows; r++) begin
        mark_row[m][r] = mark_valid[m] && row_of(mark_node[m]) == row_t'(r);
      end
      for (int c = 0; c < Columns; c++) begin
        mark_column[m][c] = mark_node[m].x == column_t'(c);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < Rows; r++) begin
      for (int c = 0; c < Columns; c++) begin
        logic hit;
        logic [1:0] hit_seen;
        hit = 1'b0;
        hit_seen = '0;
        for (int m = 0; m < NumMarks; m++) begin
          if (mark_row[m][r] && mark_column[m][c]) begin
            hit = 1'b1;
            hit_seen[mark_bit[m]] = 1'b1;
          end
        end
        if (clear) begin
          reached_q[r][c] <= 1'b0;
          seen_q[r][c]    <= '0;
        end else if (pass_q == PassLevels && hit) begin
          reached_q[r][c] <= 1'b1;
          seen_q[r][c]    <= mark_level;
        end else if (flash_levels) begin
          seen_q[r][c] <= '0;
        end else if (flash_up) begin
          // the second pass's reach moves to the upper bit and the third pass takes the lower
          seen_q[r][c] <= {seen_q[r][c][1] || seen_q[r][c][0], 1'b0};
        end else if (pass_q == PassUp || pass_q == PassDown) begin
          seen_q[r][c] <= seen_q[r][c] | hit_seen;
        end
      end
    end
  end

  // node count and this node's directions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nodes_q <= '0;
      dirs_q <= '0;
      source_reached_q <= 1'b0;
    end else if (clear) begin
      nodes_q <= '0;
      dirs_q <= '0;
      source_reached_q <= 1'b0;
    end else if (pass_q == PassLevels) begin
      // the marks are counted a cycle late to keep the count off the decision path, and the
      // last ones still count in the cycle the pass ends
      nodes_q <= nodes_q + NodeCountWidth'($countones(
          previous_valid_q
      )) + NodeCountWidth'(mark_valid[InjectMark]);
      if (dirs_write && s2_state_q.node == node_i) begin
        dirs_q <= up_dirs;
        source_reached_q <= 1'b1;
      end
    end
  end

  // queue of states, flushed between passes
  assign queue_flush = abort_i || clear || pass_end;

  agr_table_queue #(
      .Cfg      (Cfg),
      .state_t  (state_t),
      .NumPush  (NumTorusPorts),
      .TailDepth(QueueTailDepth)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (queue_flush),
      .push_i       (enqueue),
      .push_state_i (child),
      .tail_free_o  (tail_free),
      .pop_i        (head_pop),
      .front_valid_o(front_valid),
      .front_o      (front),
      .empty_o      (queue_empty)
  );

  // labels, by phase and by the low bit of the node
  logic [1:0][1:0][PortWidth-1:0] label_rdata;
  logic [NodeWidth-2:0] label_pair;

  assign label_pair = s2_state_q.node[NodeWidth-1:1];

  for (genvar phase = 0; phase < 2; phase++) begin : g_label_phase
    for (genvar half = 0; half < 2; half++) begin : g_label_half
      logic write;
      assign write = label_write && (pass_q == PassDown) == (phase == 1) &&
          s2_state_q.node.x[0] == 1'(half);

      agr_ram_1p #(
          .Depth(Depth / 2),
          .Width(PortWidth)
      ) u_label (
          .clk_i  (clk_i),
          .req_i  (write || result_accept),
          .we_i   (write),
          .addr_i (write ? label_pair[PairWidth-1:0] : result_pair_i[PairWidth-1:0]),
          .wdata_i(s2_state_q.label),
          .rdata_o(label_rdata[phase][half])
      );
    end
  end

  // result pairs, two cycles from acceptance
  assign result_accept = result_valid_i && result_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_read_q <= 1'b0;
      result_done_q <= 1'b0;
    end else begin
      result_read_q <= result_accept;
      result_done_q <= result_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_accept) begin
      result_pair_q <= result_pair_i;
    end
    result_q <= result_d;
  end

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      agr_node_t destination;
      logic in_torus;
      visit_t visit;
      destination = {result_pair_q, 1'(half)};
      in_torus = 32'(destination) < Depth && destination.x <= dim_last_i.x &&
          destination.y <= dim_last_i.y && destination.z <= dim_last_i.z;
      visit = row_visit[destination.x];
      result_d[half] = '0;
      if (!in_torus) begin
        result_d[half] = '0;
      end else if (destination == node_i) begin
        result_d[half] = OwnEntry;
      end else if (visit.reached && visit.seen[1]) begin
        result_d[half].reachable = 1'b1;
        result_d[half].up_port   = label_rdata[0][half];
        if (visit.seen[0]) begin
          result_d[half].down_valid = 1'b1;
          result_d[half].down_port  = label_rdata[1][half];
        end
      end
    end
  end

  assign busy_o = running;
  assign done_o = done_q;
  assign nodes_o = nodes_q;
  assign dirs_o = dirs_q;
  assign result_ready_o = pass_q == PassResults;
  assign result_done_o = result_done_q;
  assign result_o = result_q;

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert (DepthLegal)
    else $fatal(1, "agr_table_traverse needs a power-of-two depth of 32 to 4096");
    assert (QueueTailDepth >= NumTorusPorts && (1 << $clog2(QueueTailDepth)) == QueueTailDepth)
    else $fatal(1, "agr_table_traverse needs a power-of-two tail of six states or more");
  end

  logic [NumTorusPorts-1:0] enqueued_before;
  logic [NumTorusPorts-1:0] enqueued_twice;
  logic [NodeWidth-1:0] last_id;

  assign last_id = {dim_last_i.z, dim_last_i.y, dim_last_i.x};

  always_comb begin
    enqueued_before = '0;
    enqueued_twice  = '0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      row_t row;
      column_t column;
      row = row_of(s2_neighbour_q[p]);
      column = s2_neighbour_q[p].x;
      if (enqueue[p]) begin
        enqueued_before[p] = (pass_q == PassLevels) ? reached_q[row][column] :
            seen_q[row][column][target_bit[p]];
        for (int q = 0; q < p; q++) begin
          enqueued_twice[p] |= enqueue[q] && s2_neighbour_q[q] == s2_neighbour_q[p] &&
              target_bit[q] == target_bit[p];
        end
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // handshakes and inputs
  a_result_ready :
  assert property (result_valid_i |-> result_ready_o);
  a_result_latency :
  assert property (result_accept |-> ##2 result_done_o);
  a_result_in_order :
  assert property (result_done_o |-> $past(result_accept, 2));
  a_live_idle :
  assert property (live_valid_i |-> !busy_o);
  a_start_idle :
  assert property (start_i |-> !busy_o || abort_i);
  a_torus_fits :
  assert property (start_i |-> 32'(last_id) < Depth);
  a_done_after_busy :
  assert property (done_o |-> $past(busy_o));
  a_done_pulse :
  assert property (done_o |=> !done_o);

  // queue
  a_pop_front :
  assert property (head_pop |-> front_valid);
  a_pass_drained :
  assert property (done_o |-> queue_empty);

  // every state is enqueued at most once in a pass
  a_enqueue_once :
  assert property (enqueued_before == '0);
  a_enqueue_one_port :
  assert property (enqueued_twice == '0);
  a_state_known :
  assert property (!$isunknown({pass_q, inject_q, s1_valid_q, s2_valid_q, enqueue}));

  cover_unreached_source :
  cover property (flash_levels && !source_reached_q);
`endif

endmodule
