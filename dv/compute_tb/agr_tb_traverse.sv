module agr_tb_traverse #(
    parameter int unsigned TailDepth = 32
);
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;
  import agr_tb_pkg::*;

  localparam agr_cfg_t Cfg = AgrDefaultCfg;
  localparam int unsigned ResultLatency = 2;
  localparam int unsigned Epoch = 1;
  localparam int unsigned Pairs = Cfg.TableDepth / 2;
  localparam int unsigned DoneTimeout = 200_000;

  logic clk;
  logic rst_n;

  // dut ports
  agr_node_t node;
  agr_node_t dim_last;
  logic live_valid;
  agr_node_t live_row;
  logic [NumTorusPorts-1:0] live_mask;
  logic start;
  agr_node_t root;
  logic abort;
  logic busy;
  logic done;
  logic [NodeWidth:0] nodes;
  logic [NumTorusPorts-1:0] dirs;
  logic result_valid;
  logic result_ready;
  logic [NodeWidth-2:0] result_pair;
  logic result_done;
  agr_table_entry_t [1:0] result;

  agr_table_traverse #(
      .Cfg           (Cfg),
      .QueueTailDepth(TailDepth)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .node_i        (node),
      .dim_last_i    (dim_last),
      .live_valid_i  (live_valid),
      .live_row_i    (live_row),
      .live_mask_i   (live_mask),
      .start_i       (start),
      .root_i        (root),
      .abort_i       (abort),
      .busy_o        (busy),
      .done_o        (done),
      .nodes_o       (nodes),
      .dirs_o        (dirs),
      .result_valid_i(result_valid),
      .result_ready_o(result_ready),
      .result_pair_i (result_pair),
      .result_done_o (result_done),
      .result_o      (result)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  always @(posedge clk) current_cycle++;

  agr_tb_random random;
  string test_name;
  int size[3];
  int unsigned cases_run;

  // results in flight, each with the cycle of its acceptance
  typedef struct {
    int unsigned pair;
    longint unsigned cycle;
  } request_t;

  request_t requests[$];
  int unsigned results_checked;
  longint unsigned monitor_cycle;

  always @(posedge clk) begin
    monitor_cycle++;
    if (rst_n && result_done) begin
      if (requests.size() == 0) begin
        fail_at_cycle("result without a request");
      end else begin
        request_t request;
        request = requests.pop_front();
        if (monitor_cycle != request.cycle + ResultLatency) begin
          fail_at_cycle($sformatf(
                        "pair %0d took %0d cycles", request.pair, monitor_cycle - request.cycle));
        end
        check_pair(request.pair);
      end
    end
    if (rst_n && result_valid && result_ready) begin
      requests.push_back('{pair: result_pair, cycle: monitor_cycle});
    end
  end

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic int node_id(int x, int y, int z);
    return (z << 8) | (y << 4) | x;
  endfunction

  function automatic int node_count();
    return size[0] * size[1] * size[2];
  endfunction

  function automatic int node_of_index(int index);
    return node_id(index % size[0], (index / size[0]) % size[1], index / (size[0] * size[1]));
  endfunction

  function automatic bit in_torus(int id);
    return (id & 15) < size[0] && ((id >> 4) & 15) < size[1] && (id >> 8) < size[2];
  endfunction

  function automatic void check_pair(int unsigned pair);
    for (int half = 0; half < 2; half++) begin
      int destination;
      int expected;
      destination = 2 * pair + half;
      expected = agr_model_entry(Epoch, node, destination, -1) & 'hFF;
      results_checked++;
      if (expected != int'(result[half][7:0])) begin
        fail_at_cycle($sformatf(
                      "source %03x destination %03x entry %02x, model %02x",
                      node,
                      destination,
                      result[half][7:0],
                      expected
                      ));
      end
      if (result[half][9:8] != 2'b00) begin
        fail_at_cycle($sformatf("destination %03x has drain or parity set", destination));
      end
    end
  endfunction

  // torus and faults of one case, in the model
  function automatic void new_torus(int x, int y, int z);
    size = '{x, y, z};
    if (agr_model_reset(x, y, z) != 0) fail($sformatf("model refused torus %0dx%0dx%0d", x, y, z));
    dim_last = '{x: CoordWidth'(x - 1), y: CoordWidth'(y - 1), z: CoordWidth'(z - 1)};
  endfunction

  function automatic void cut_link(int id, int port);
    if (size[port/2] > 1) void'(agr_model_link_tables(id, port, 0));
  endfunction

  function automatic void fail_node(int id);
    for (int port = 0; port < NumTorusPorts; port++) cut_link(id, port);
  endfunction

  function automatic void random_links(int unsigned percent);
    for (int index = 0; index < node_count(); index++) begin
      for (int port = 0; port < NumTorusPorts; port += 2) begin
        if (random.chance(percent, 100)) cut_link(node_of_index(index), port);
      end
    end
  endfunction

  // both rings of z between two planes, which splits the torus when z has three or more planes
  function automatic void cut_planes(int first, int second);
    for (int y = 0; y < size[1]; y++) begin
      for (int x = 0; x < size[0]; x++) begin
        cut_link(node_id(x, y, first), PortZPlus);
        cut_link(node_id(x, y, second), PortZPlus);
      end
    end
  endfunction

  function automatic int model_root();
    for (int index = 0; index < node_count(); index++) begin
      if (agr_model_live_ports(node_of_index(index)) != 0) return node_of_index(index);
    end
    return 0;
  endfunction

  function automatic int model_nodes();
    int count = 0;
    for (int index = 0; index < node_count(); index++) begin
      if (agr_model_level(Epoch, node_of_index(index)) >= 0) count++;
    end
    return count;
  endfunction

  // live masks in scan order or shuffled, with gaps
  task automatic copy_map(bit shuffle);
    int order[$];
    for (int index = 0; index < node_count(); index++) order.push_back(node_of_index(index));
    if (shuffle) begin
      for (int i = order.size() - 1; i > 0; i--) begin
        int j = random.range(0, i);
        int swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
    end
    foreach (order[i]) begin
      live_valid <= 1'b1;
      live_row   <= order[i];
      live_mask  <= NumTorusPorts'(agr_model_live_ports(order[i]));
      @(posedge clk);
      if (random.chance(1, 8)) begin
        live_valid <= 1'b0;
        wait_cycles(random.range(1, 3));
      end
    end
    live_valid <= 1'b0;
    live_row   <= '0;
    live_mask  <= '0;
  endtask

  task automatic pulse_start(int root_id);
    start <= 1'b1;
    root  <= root_id;
    @(posedge clk);
    start <= 1'b0;
  endtask

  // returns the cycles from the start pulse to done
  task automatic wait_done(output longint unsigned cycles);
    longint unsigned started = current_cycle;
    bit seen_busy = 1'b0;
    cycles = 0;
    while (!done) begin
      @(posedge clk);
      seen_busy |= busy;
      if (current_cycle - started > DoneTimeout) begin
        fail_at_cycle("no done");
        return;
      end
    end
    if (!seen_busy && node_count() > 1) fail_at_cycle("done without busy");
    cycles = current_cycle - started;
  endtask

  task automatic read_results(int unsigned gap_percent);
    int pairs[$];
    for (int z = 0; z < size[2]; z++) begin
      for (int y = 0; y < size[1]; y++) begin
        for (int k = 0; k <= (size[0] - 1) / 2; k++) pairs.push_back(node_id(2 * k, y, z) / 2);
      end
    end
    for (int i = 0; i < 8; i++) pairs.push_back(random.range(0, Pairs - 1));
    foreach (pairs[i]) begin
      while (random.chance(
          gap_percent, 100
      )) begin
        result_valid <= 1'b0;
        @(posedge clk);
      end
      result_valid <= 1'b1;
      result_pair  <= pairs[i];
      @(posedge clk);
      if (!result_ready) fail_at_cycle("result port not ready after done");
    end
    result_valid <= 1'b0;
    wait_cycles(ResultLatency + 2);
    if (requests.size() != 0) fail_at_cycle("results missing");
  endtask

  // one computation at the given source, compared with the model
  task automatic run_case(string name, int source, output longint unsigned cycles);
    int expected_root;
    int expected_nodes;
    int expected_dirs;
    node = source;
    if (agr_model_build(Epoch) != 0) fail("model build failed");
    expected_root  = model_root();
    expected_nodes = model_nodes();
    expected_dirs  = agr_model_up_dirs(Epoch, source);
    copy_map(random.chance(1, 3));
    if (random.chance(1, 4)) wait_cycles(random.range(1, 5));
    pulse_start(expected_root);
    wait_done(cycles);
    if (int'(nodes) != expected_nodes) begin
      fail_at_cycle($sformatf("%s: nodes %0d, model %0d", name, nodes, expected_nodes));
    end
    if (int'(dirs) != expected_dirs) begin
      fail_at_cycle($sformatf("%s: dirs %02x, model %02x", name, dirs, expected_dirs));
    end
    read_results(random.chance(1, 2) ? 0 : 30);
    cases_run++;
    $display("case %s: torus %0dx%0dx%0d source %03x root %03x nodes %0d cycles %0d", name,
             size[0], size[1], size[2], source, expected_root, expected_nodes, cycles);
  endtask

  function automatic int random_node();
    return node_of_index(random.range(0, node_count() - 1));
  endfunction

  // random tori up to 5x5x5 with sizes 1 and 2, and fault sets from none to heavy
  task automatic test_random(int unsigned runs);
    longint unsigned cycles;
    for (int run = 0; run < runs; run++) begin
      int kind;
      int source;
      new_torus(random.range(1, 5), random.range(1, 5), random.range(1, 4));
      kind = random.range(0, 5);
      case (kind)
        0: ;
        1: random_links(5);
        2: random_links(30);
        3: random_links(60);
        4: begin
          repeat (random.range(1, 3)) fail_node(random_node());
          random_links(10);
        end
        default: fail_node(0);
      endcase
      source = random.chance(1, 5) ? 0 : random_node();
      run_case($sformatf("random %0d kind %0d", run, kind), source, cycles);
    end
  endtask

  task automatic test_corners();
    longint unsigned cycles;

    // smallest tori
    new_torus(1, 1, 1);
    run_case("single node", 0, cycles);
    new_torus(2, 1, 1);
    run_case("ring of two", 1, cycles);
    new_torus(2, 2, 2);
    cut_link(node_id(0, 0, 0), PortXPlus);
    run_case("ring of two, one link down", node_id(1, 1, 1), cycles);
    new_torus(1, 3, 1);
    run_case("ring of three in y", node_id(0, 2, 0), cycles);

    // node 0 live but isolated, at node 0 and elsewhere
    new_torus(4, 4, 2);
    fail_node(0);
    run_case("isolated node 0 at node 0", 0, cycles);
    run_case("isolated node 0 elsewhere", node_id(3, 1, 1), cycles);

    // root moves past a failed plane of nodes
    new_torus(3, 3, 3);
    for (int y = 0; y < 3; y++) begin
      for (int x = 0; x < 3; x++) fail_node(node_id(x, y, 0));
    end
    run_case("first plane failed", node_id(1, 1, 1), cycles);

    // partition, the source in the root's part and outside it
    new_torus(3, 2, 4);
    cut_planes(0, 2);
    run_case("partition, source apart from the root", node_id(2, 1, 1), cycles);
    run_case("partition, source beside the root", node_id(1, 0, 3), cycles);

    // every link down
    new_torus(3, 3, 1);
    random_links(100);
    run_case("every link down", node_id(2, 2, 0), cycles);
  endtask

  // compute time against the budget, whose copy and pair writes are outside the engine
  task automatic measure(string name, int x, int y, int z, int unsigned percent);
    longint unsigned cycles;
    int unsigned budget;
    int unsigned engine_share;
    new_torus(x, y, z);
    random_links(percent);
    run_case(name, random_node(), cycles);
    budget = 16 * node_count() + 512;
    engine_share = budget - node_count() - node_count() / 2;
    $display("MEASURED traverse_cycles_%0dx%0dx%0d_%0dpct=%0d (engine share of the budget %0d)", x,
             y, z, percent, cycles, engine_share);
    if (cycles > engine_share)
      fail($sformatf("%s: %0d cycles over %0d", name, cycles, engine_share));
  endtask

  // abort and reset in mid-computation, then a full computation
  task automatic test_abort(int unsigned runs);
    longint unsigned cycles;
    for (int run = 0; run < runs; run++) begin
      int source;
      int delay;
      new_torus(random.range(2, 6), random.range(2, 6), random.range(1, 4));
      random_links(random.range(0, 40));
      source = random_node();
      node   = source;
      void'(agr_model_build(Epoch));
      copy_map(1'b0);
      pulse_start(model_root());
      delay = random.range(0, 3 * node_count());
      for (int i = 0; i < delay && !done; i++) @(posedge clk);
      if (random.chance(1, 2)) begin
        abort <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
        @(posedge clk);
        if (busy || result_ready) fail_at_cycle("not idle after abort");
      end else begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        @(posedge clk);
        if (busy || done || result_ready) fail_at_cycle("not idle after reset");
      end
      random_links(random.range(0, 20));
      run_case($sformatf("after abort %0d", run), source, cycles);
    end
  endtask

  initial begin
    int unsigned seed;
    longint unsigned cycles;
    rst_n = 1'b0;
    node = '0;
    dim_last = '0;
    live_valid = 1'b0;
    live_row = '0;
    live_mask = '0;
    start = 1'b0;
    root = '0;
    abort = 1'b0;
    result_valid = 1'b0;
    result_pair = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    agr_tb_random::base_seed = seed;
    random = new("traverse");
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    fork
      begin
        case (test_name)
          "random":  test_random(60);
          "corners": test_corners();
          "abort":   test_abort(12);
          "budget": begin
            measure("4x4x2 no faults", 4, 4, 2, 0);
            measure("4x4x2 faults", 4, 4, 2, 15);
            measure("8x8x8 faults", 8, 8, 8, 10);
          end
          "full": begin
            measure("16x16x16 no faults", 16, 16, 16, 0);
            measure("16x16x16 faults", 16, 16, 16, 10);
          end
          default:   fail($sformatf("unknown test %s", test_name));
        endcase
      end
      begin
        wait_cycles(5_000_000);
        fail("test did not finish");
      end
    join_any
    $display("%0d cases, %0d entries checked", cases_run, results_checked);
    if (cases_run == 0 || results_checked == 0) fail("nothing checked");
    if (failures == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s with %0d failures", test_name, failures);
    $finish;
  end

endmodule
