module agr_table_traverse_formal
  import agr_pkg::*;
(
    input logic      clk_i,
    input agr_node_t node_i,
    input logic      start_i,
    input agr_node_t root_i,
    input logic      abort_i
);

  // a 3x2x1 torus in a table of 32 entries
  function automatic agr_cfg_t small_cfg();
    agr_cfg_t cfg;
    cfg = AgrDefaultCfg;
    cfg.TableDepth = 32;
    return cfg;
  endfunction

  localparam agr_cfg_t Cfg = small_cfg();
  localparam int unsigned Depth = 32;
  localparam int unsigned SizeX = 3;
  localparam int unsigned SizeY = 2;
  localparam int unsigned Nodes = SizeX * SizeY;
  localparam int unsigned MaxStates = 2 * Nodes;
  localparam int unsigned StateIndexWidth = $clog2(MaxStates + 1);
  localparam agr_node_t DimLast = '{z: 4'd0, y: 4'(SizeY - 1), x: 4'(SizeX - 1)};

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // The live RAM starts from any value, so a start in the first cycle after reset already sees
  // any live masks, and no copy is needed.
  logic start;

  assign start = rst_ni && start_i;

  logic busy;
  logic done;
  logic [NodeWidth:0] nodes;
  logic [NumTorusPorts-1:0] dirs;
  logic result_ready;
  logic result_done;
  agr_table_entry_t [1:0] result;

  agr_table_traverse #(
      .Cfg(Cfg)
  ) u_traverse (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .node_i        (node_i),
      .dim_last_i    (DimLast),
      .live_valid_i  (1'b0),
      .live_row_i    ('0),
      .live_mask_i   ('0),
      .start_i       (start),
      .root_i        (root_i),
      .abort_i       (abort_i),
      .busy_o        (busy),
      .done_o        (done),
      .nodes_o       (nodes),
      .dirs_o        (dirs),
      .result_valid_i(1'b0),
      .result_ready_o(result_ready),
      .result_pair_i ('0),
      .result_done_o (result_done),
      .result_o      (result)
  );

  function automatic logic in_torus(agr_node_t node);
    return node.z == '0 && node.y < 4'(SizeY) && node.x < 4'(SizeX);
  endfunction

  function automatic logic [$clog2(Depth)-1:0] index_of(agr_node_t node);
    logic [NodeWidth-1:0] id;
    id = node;
    return id[$clog2(Depth)-1:0];
  endfunction

  agr_node_t node_q;
  (* keep *) logic env_ok;

  always_ff @(posedge clk_i) begin
    node_q <= node_i;
  end

  always_comb begin
    env_ok = in_torus(node_i) && (!rst_ni || node_i == node_q);
    env_ok &= !start_i || (in_torus(root_i) && !busy);
  end

  // states taken in this pass, by node and phase, the start state of the pass included
  logic [1:0][Depth-1:0] taken_q;
  logic [1:0][Depth-1:0] taken_d;
  logic [StateIndexWidth:0] pushed_q;
  logic [StateIndexWidth:0] pushed_d;
  logic twice;
  logic restart;
  logic busy_q;

  assign restart = abort_i || u_traverse.clear || u_traverse.pass_end;

  always_comb begin
    taken_d = taken_q;
    twice = 1'b0;
    pushed_d = pushed_q;
    if (u_traverse.issue && u_traverse.inject_q) begin
      taken_d[0][index_of(u_traverse.issue_state.node)] = 1'b1;
    end
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (u_traverse.enqueue[p]) begin
        twice |= taken_d[u_traverse.target_bit[p]][index_of(u_traverse.s2_neighbour_q[p])];
        taken_d[u_traverse.target_bit[p]][index_of(u_traverse.s2_neighbour_q[p])] = 1'b1;
        pushed_d = pushed_d + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    busy_q <= rst_ni && busy;
    if (!rst_ni || restart) begin
      taken_q  <= '0;
      pushed_q <= '0;
    end else begin
      taken_q  <= taken_d;
      pushed_q <= pushed_d;
    end
  end

  (* keep *) logic ok_once;
  (* keep *) logic ok_queue;
  (* keep *) logic ok_done;

  always_comb begin
    // every state is pushed at most once in a pass
    ok_once  = !twice;

    // the pushes keep to the rules under which the queue is proven on its own
    ok_queue = 32'($countones(u_traverse.enqueue)) <= 32'(u_traverse.tail_free);
    ok_queue &= !u_traverse.head_pop || u_traverse.front_valid;
    ok_queue &= 32'(pushed_d) <= MaxStates;

    // done follows busy and leaves the queue empty
    ok_done = !done || (busy_q && u_traverse.queue_empty);
  end

endmodule
