module agr_tb_net #(
    parameter int unsigned MaxNodes = 32,
    parameter string DefaultTorus = "4x4x2"
);
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;
  import agr_tb_pkg::*;
  import agr_tb_net_pkg::*;

  // node identifiers of the benches' tori stay below 512, so the tables are cut to that
  function automatic agr_cfg_t net_cfg();
    agr_cfg_t cfg = AgrDefaultCfg;
    cfg.TableDepth = 512;
    return cfg;
  endfunction
  localparam agr_cfg_t NetCfg = net_cfg();
  localparam int unsigned WindowCycles = 500;

  agr_tb_clock_if clock_if ();

  agr_tb_net_ports #(MaxNodes) ports = new();
  longint unsigned eject_beats[MaxNodes];

  for (genvar n = 0; n < MaxNodes; n++) begin : g_node
    agr_tb_node #(
        .Cfg(NetCfg)
    ) node (
        .clk(clock_if.clk)
    );

    always @(posedge clock_if.clk) begin
      if (node.eject_if.req.tvalid === 1'b1 && node.eject_if.rsp.tready === 1'b1) begin
        eject_beats[n]++;
        if (agr_tb_net_monitor::load != null) agr_tb_net_monitor::load.add(n, current_cycle - 1);
      end
    end

    initial begin
      ports.reset_vif[n] = node.reset_if;
      ports.apb_vif[n] = node.apb_if;
      ports.inject_vif[n] = node.inject_if;
      ports.eject_vif[n] = node.eject_if;
      ports.ring_vif[n] = node.ring_if;
    end
    for (genvar p = 0; p < NumTorusPorts; p++) begin : g_port
      initial ports.phy_vif[n][p] = node.g_port[p].phy_if;
    end
  end

  agr_tb_clock clock;
  agr_tb_torus torus;
  agr_tb_node_env env[];
  agr_tb_reset reset[];
  agr_tb_host host[];
  agr_tb_traffic traffic[];
  agr_tb_manager manager;
  agr_tb_flood flood;
  agr_tb_scoreboard scoreboard;
  agr_tb_watchdog watchdog;
  agr_tb_phy_channel channel[MaxNodes][NumTorusPorts];
  agr_tb_net_monitor monitor[MaxNodes][NumTorusPorts];
  agr_tb_random random;
  bit failed[];
  agr_tb_packet packets[int unsigned];
  bit watch_drains;
  bit drain_checks;
  string test_name;
  string torus_name = DefaultTorus;
  int unsigned latency = 3;
  int unsigned rate_permille = 200;
  agr_protocol_e protocol = ProtocolFaSel;
  int unsigned blocked_timeout = 64;
  int unsigned misroute_limit = 2;
  int unsigned manager_delay = 2000;
  bit hardware_source;
  bit automatic_setting;
  int first_epoch = 0;

  // automatic protocol selection
  localparam int unsigned SelectLog2 = 9;
  localparam int unsigned SelectPolicy = 32'h3EFB5;
  localparam int unsigned SelectorSource = 18;

  typedef struct {
    int unsigned log2_length;
    int unsigned load_medium;
    int unsigned load_high;
    int unsigned moderate;
    int unsigned severe;
    int unsigned policy;
  } select_settings_t;

  // what a node had counted when it made a choice
  typedef struct {
    int notices;
    bit local_down;
    int pending;
  } select_facts_t;

  select_settings_t selection = '{
      log2_length: SelectLog2,
      load_medium: 250,
      load_high: 450,
      moderate: 3,
      severe: 5,
      policy: SelectPolicy
  };

  // bench

  // split by hand, because Verilator's $sscanf stops at the letter between the numbers
  function automatic void parse_torus(string text, output int unsigned size[3]);
    int unsigned field = 0;
    int unsigned start = 0;
    bit ok = text.len() != 0;
    size = '{0, 0, 0};
    for (int i = 0; i <= text.len() && ok; i++) begin
      if (i == text.len() || text[i] == "x") begin
        ok = field < 3 && i > start;
        if (ok) size[field] = text.substr(start, i - 1).atoi();
        field++;
        start = i + 1;
      end else begin
        ok = text[i] >= "0" && text[i] <= "9";
      end
    end
    if (!ok || field != 3 || size[0] * size[1] * size[2] > MaxNodes ||
        size[0] * size[1] * size[2] < 2)
      $fatal(1, "torus %s is not XxYxZ with 2 to %0d nodes", text, MaxNodes);
  endfunction

  function automatic bit link_used(int unsigned node, int unsigned port);
    return node < torus.count && torus.port_used(port);
  endfunction

  task automatic build();
    int unsigned size[3];
    parse_torus(torus_name, size);
    torus = new(size[0], size[1], size[2]);
    void'(agr_model_reset(int'(size[0]), int'(size[1]), int'(size[2])));

    clock = new(clock_if);
    watchdog = new("watchdog", 400000);
    void'($value$plusargs("cycle_limit=%d", watchdog.cycle_limit));
    // drained packets wait for the commit, which comes after the manager's delay and table writes
    watchdog.age_limit = manager_delay + 3000;
    void'($value$plusargs("age_limit=%d", watchdog.age_limit));
    scoreboard = new("scoreboard", watchdog);
    flood = new(torus.count);
    failed = new[torus.count];
    env = new[torus.count];
    reset = new[torus.count];
    host = new[torus.count];
    traffic = new[torus.count];

    for (int unsigned n = 0; n < MaxNodes; n++) begin
      if (n >= torus.count) begin
        // unused routers stay in reset with their links dark
        ports.reset_vif[n].rst_n = 1'b0;
        ports.apb_vif[n].req = '0;
        ports.inject_vif[n].req = '0;
        ports.eject_vif[n].rsp = '0;
        ports.ring_vif[n].rsp = '0;
        for (int p = 0; p < NumTorusPorts; p++) agr_tb_phy_tie::loss_of_signal(ports.phy_vif[n][p]);
        continue;
      end
      begin
        string name = $sformatf("node%s", torus.label(n));
        env[n] = new(name, name, "", torus.coord(n), torus.dim_last, ports.reset_vif[n],
                     ports.apb_vif[n], ports.inject_vif[n], ports.eject_vif[n], ports.ring_vif[n],
                     scoreboard);
        reset[n] = env[n].reset;
        host[n] = env[n].host;
        host[n].idle();
        host[n].source.gap_percent = 0;
        host[n].sink.ready_percent = 95;
        host[n].sink.max_stall = 4;
        host[n].tables.extra_read_back = 0;
        traffic[n] = new(host[n], n);
        traffic[n].rate_permille = rate_permille;
      end
      for (int unsigned p = 0; p < NumTorusPorts; p++) begin
        if (!link_used(n, p)) begin
          env[n].tie_port(ports.phy_vif[n][p]);
          continue;
        end
        begin
          int unsigned far = torus.neighbor(n, p);
          string name = $sformatf("%s.%0d", torus.label(n), p);
          env[n].link_port(p, ports.phy_vif[n][p], ports.phy_vif[far][p^1], {"link", name},
                           latency);
          channel[n][p] = env[n].outbound[p];
          monitor[n][p] = new(ports.phy_vif[n][p], {"monitor", name}, n, torus.coord(n), p, far,
                              latency, flood, scoreboard);
        end
      end
    end
    foreach (traffic[n]) traffic[n].set_destinations(torus, failed);
    manager = new(torus, host);
    manager.failed = failed;
    manager.table_pairs = NetCfg.TableDepth / 2;
    manager.delay = manager_delay;
    void'($value$plusargs("delay=%d", manager.delay));

    clock.start();
    fork
      watchdog.run(clock_if);
    join_none
    foreach (host[n]) host[n].start();
    foreach (env[n]) env[n].run_channels();
  endtask

  task automatic reset_all();
    fork
      begin
        foreach (reset[n]) begin
          automatic int unsigned node = n;
          fork
            reset[node].apply();
          join_none
        end
        wait fork;
      end
    join
    watch_drains = 1'b1;
    for (int unsigned n = 0; n < torus.count; n++) begin
      for (int unsigned p = 0; p < NumTorusPorts; p++) begin
        automatic int unsigned node = n;
        automatic int unsigned port = p;
        if (link_used(node, port))
          fork
            monitor[node][port].run();
          join_none
      end
    end
  endtask

  task automatic configure_node(int unsigned n);
    logic [NumTorusPorts-1:0] ports = '0;
    for (int p = 0; p < NumTorusPorts; p++) ports[p] = link_used(n, p);
    host[n].configure(misroute_limit);
    host[n].apb.write(RegProtocol, 32'(protocol));
    host[n].apb.write(RegBlockedTimeout, 32'(blocked_timeout));
    host[n].wait_links_up(ports);
  endtask

  task automatic configure_all();
    fork
      begin
        foreach (host[n]) begin
          automatic int unsigned node = n;
          fork
            configure_node(node);
          join_none
        end
        wait fork;
      end
    join
  endtask

  task automatic bring_up();
    build();
    reset_all();
    configure_all();
    manager.enable_interrupts();
    if (hardware_source) manager.select_hardware_source();
    manager.initial_tables(first_epoch);
    fork
      manager.run();
    join_none
    $display("[%0d] bench: %s torus of %0d nodes up, protocol %s, tables from the %s",
             current_cycle, torus_name, torus.count, protocol.name(),
             hardware_source ? "table compute unit" : "manager");
  endtask

  // traffic

  task automatic start_traffic();
    foreach (traffic[n]) begin
      automatic int unsigned node = n;
      traffic[node].enabled = !failed[node];
      fork
        traffic[node].run();
      join_none
    end
  endtask

  function automatic void stop_traffic();
    foreach (traffic[n]) traffic[n].enabled = 1'b0;
  endfunction

  function automatic longint unsigned offered_total();
    longint unsigned total = 0;
    foreach (traffic[n]) total += traffic[n].offered_flits;
    return total;
  endfunction

  function automatic longint unsigned accepted_total();
    longint unsigned total = 0;
    foreach (host[n]) total += eject_beats[n];
    return total;
  endfunction

  task automatic wait_delivered(int unsigned limit = 60000);
    foreach (host[n]) begin
      if (!failed[n]) host[n].wait_quiet(limit);
    end
  endtask

  // accepted over offered flits in every window, windows counted from the first call
  longint unsigned window_offered[$];
  longint unsigned window_accepted[$];
  longint unsigned window_start[$];
  bit windows_running;

  task automatic measure_windows();
    longint unsigned offered_before = offered_total();
    longint unsigned accepted_before = accepted_total();
    windows_running = 1'b1;
    while (windows_running) begin
      longint unsigned start = current_cycle;
      repeat (WindowCycles) @(posedge clock_if.clk);
      window_start.push_back(start);
      window_offered.push_back(offered_total() - offered_before);
      window_accepted.push_back(accepted_total() - accepted_before);
      offered_before = offered_total();
      accepted_before = accepted_total();
    end
  endtask

  function automatic real worst_window(longint unsigned from, longint unsigned to);
    real worst = 1.0e9;
    foreach (window_start[i]) begin
      real ratio;
      if (window_start[i] + WindowCycles < from || window_start[i] > to) continue;
      ratio = (window_offered[i] == 0) ? 1.0 : real'(window_accepted[i]) / real'(window_offered[i]);
      $display("bench: window from %0d: offered %0d accepted %0d flits, ratio %0.3f",
               window_start[i], window_offered[i], window_accepted[i], ratio);
      if (ratio < worst) worst = ratio;
    end
    return worst;
  endfunction

  // zero-load latency at every router a packet passes, receive to next transmit interface
  task automatic zero_load(string label, output int unsigned worst);
    int unsigned source = 0;
    int unsigned target = 0;
    agr_tb_packet packet;
    worst = 0;
    foreach (host[n]) if (!failed[n] && torus.hops(0, n) > torus.hops(0, target)) target = n;
    foreach (monitor[n, p]) if (monitor[n][p] != null) monitor[n][p].trace_heads = 1'b1;
    packet = host[source].send(torus.coord(target), 1);
    while (!scoreboard.is_finished(packet.id)) @(posedge clock_if.clk);
    foreach (monitor[n, p]) if (monitor[n][p] != null) monitor[n][p].trace_heads = 1'b0;
    begin
      agr_tb_head_step_t steps[$] = agr_tb_net_monitor::head_trace[packet.id];
      if (steps.size() < 2) fail_at_cycle($sformatf("zero-load packet took %0d hops", steps.size()));
      for (int i = 1; i < steps.size(); i++) begin
        int unsigned cycles = int'(steps[i].cycle - steps[i-1].cycle - latency);
        $display("bench: zero-load hop at node %s: %0d cycles", torus.label(steps[i].node), cycles);
        if (cycles > worst) worst = cycles;
      end
    end
    $display("MEASURED zero_load_latency_%s=%0d", label, worst);
    if (worst != 5) fail_at_cycle($sformatf("zero-load latency %0d cycles, expected 5", worst));
  endtask

  task automatic check_counters();
    int unsigned drained_hw = 0;
    fork
      begin
        foreach (host[n]) begin
          automatic int unsigned node = n;
          if (failed[node]) continue;
          fork
            begin
              logic [31:0] value;
              host[node].apb.read(RegNodeCounters + 16'(4 * NodeCountDrained), value);
              drained_hw += value;
              host[node].apb.read(RegNodeCounters + 16'(4 * NodeCountPoisonDrop), value);
              if (value != 0) $display("bench: node %s dropped %0d poisoned packets",
                                       torus.label(node), value);
            end
          join_none
        end
        wait fork;
      end
    join
    $display("bench: %0d packets drained by the counters, %0d drain events, model %0d",
             drained_hw, manager.kind_count[EventDrain], agr_model_sb_drained());
    if (manager.lost_events != 0) begin
      $display("bench: %0d events lost, drain entries may be missing", manager.lost_events);
      if (drained_hw < manager.kind_count[EventDrain])
        fail_at_cycle("more drain entries logged than packets drained");
    end else if (drained_hw != manager.kind_count[EventDrain] ||
                 drained_hw != agr_model_sb_drained()) begin
      fail_at_cycle($sformatf("drain counters %0d, logged %0d, model %0d", drained_hw,
                              manager.kind_count[EventDrain], agr_model_sb_drained()));
    end
  endtask

  task automatic finish_test();
    int errors;
    stop_traffic();
    windows_running = 1'b0;
    wait_delivered();
    manager.wait_idle();
    manager.poll_once();
    resolve_events();
    check_counters();
    if (drain_checks) check_node_drains();
    repeat (20) @(posedge clock_if.clk);
    begin
      int unsigned trace_id;
      if ($value$plusargs("trace_id=%d", trace_id)) show_packet(trace_id);
    end
    if (hardware_source) begin
      $display("MEASURED compute_cycles_worst=%0d (budget %0d) over %0d commits, %0d restarts",
               manager.compute_worst, 16 * torus.count + 512, manager.commits,
               manager.compute_restarts);
      $display("bench: %0d table pairs read back from ready banks", manager.pairs_checked);
    end
    errors = scoreboard.final_check();
    $display("bench: %0d packets expected, %0d delivered, %0d commits", scoreboard.expected_count,
             scoreboard.delivered_count, manager.commits);
    if (errors == 0 && failures == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s with %0d failures", test_name, failures + errors);
    $finish;
  endtask

  // cut and drain entries of the log, tied to packets by identity
  function automatic void resolve_events();
    agr_tb_net_event_t entry;
    while (manager.cuts.try_get(entry)) begin
      int unsigned far = torus.neighbor(entry.node_index, entry.port);
      longint id;
      // a link's own entry logs a stored packet at recovery, looped back whole or discarded
      if (entry.source < EventSrcInput) begin
        if ((entry.info & 8) != 0) continue;
        id = monitor[entry.node_index][entry.port].cut_packet(entry.info & 7, entry.header);
        if (id < 0) begin
          fail_at_cycle($sformatf(
                        "recovery discard at node %s port %0d channel %0d, header %016h, matches no packet sent on the link",
                        torus.label(entry.node_index), entry.port, entry.info & 7, entry.header));
        end else begin
          void'(agr_model_sb_cut_packet(id, int'(torus.coord(entry.node_index)), int'(entry.port)));
        end
        continue;
      end
      id = monitor[far][entry.port^1].cut_packet(entry.info & 7, entry.header);
      if (id < 0) begin
        fail_at_cycle($sformatf(
                      "cut at node %s port %0d channel %0d, header %016h, matches no packet sent on the link",
                      torus.label(entry.node_index), entry.port, entry.info & 7, entry.header));
      end else begin
        void'(agr_model_sb_cut_packet(id, int'(torus.coord(entry.node_index)), int'(entry.port)));
      end
    end
    while (manager.drains.try_get(entry)) begin
      void'(agr_model_sb_drain_header(int'(torus.coord(entry.node_index)), int'(entry.header.src),
                                      int'(entry.header.dst)));
    end
  endfunction

  // faults

  // loss of signal reaches the receive interface in the cycle after the call, which counts as the
  // declaration
  task automatic cut_link(int unsigned node, int unsigned port, bit both = 1'b1,
                          output longint unsigned declared);
    int unsigned far = torus.neighbor(node, port);
    @(posedge clock_if.clk);
    channel[node][port].cut_cycle = current_cycle;
    if (both) channel[far][port^1].cut_cycle = current_cycle;
    declared = current_cycle + 1;
    $display("[%0d] bench: link %s port %0d cut%s", current_cycle, torus.label(node), port,
             both ? " both ways" : " one way");
  endtask

  // tests

  task automatic test_uniform();
    int unsigned worst;
    bring_up();
    zero_load("before", worst);
    start_traffic();
    repeat (2500) @(posedge clock_if.clk);
    stop_traffic();
    wait_delivered();
    zero_load("after", worst);
  endtask

  task automatic wait_commits(int unsigned count, int unsigned limit = 30000);
    longint unsigned start = current_cycle;
    while (manager.commits < count) begin
      @(posedge clock_if.clk);
      if (current_cycle - start > limit) begin
        fail_at_cycle($sformatf("only %0d of %0d commits after %0d cycles", manager.commits, count,
                                limit));
        return;
      end
    end
  endtask

  // a link whose two ends keep at least four live links each
  int unsigned cut_count[];

  function automatic void pick_link(output int unsigned node, output int unsigned port);
    if (cut_count.size() == 0) cut_count = new[torus.count];
    forever begin
      int unsigned far;
      node = random.range(0, torus.count - 1);
      port = random.range(0, NumTorusPorts - 1);
      if (!torus.port_used(port) || failed[node] || channel[node][port].cut_state != 0) continue;
      far = torus.neighbor(node, port);
      if (failed[far] || cut_count[node] >= 2 || cut_count[far] >= 2) continue;
      cut_count[node]++;
      cut_count[far]++;
      return;
    end
  endfunction

  task automatic fault_and_flood(int unsigned node, int unsigned port, int unsigned limit = 200);
    longint unsigned declared;
    int unsigned far = torus.neighbor(node, port);
    int ids[$] = '{int'(torus.coord(node)), int'(torus.coord(far))};
    int unsigned ends[$] = '{node, far};
    cut_link(node, port, 1'b1, declared);
    flood.start(declared, ends, ids);
    for (int i = 0; i < int'(limit) && !flood.complete(); i++) @(posedge clock_if.clk);
    void'(flood.finish($sformatf("fault at %s port %0d", torus.label(node), port)));
  endtask

  // each node's first window, all its windows, and the first beat of every frame its injection
  // input took
  bit watch_windows;
  longint window_opened[MaxNodes];
  longint window_closed[MaxNodes];
  agr_epoch_t window_pending[MaxNodes];
  longint window_starts[MaxNodes][$];
  longint window_ends[MaxNodes][$];
  bit frame_open[MaxNodes];
  longint unsigned frame_started[MaxNodes][int unsigned];

  // the controller's window, as read in WINDOW, and the frames started at injection
  for (genvar n = 0; n < MaxNodes; n++) begin : g_window_watch
    always @(posedge clock_if.clk) begin
      if (watch_windows) begin
        watch_window(n, g_node[n].node.dut.window, g_node[n].node.inject_if.req,
                     g_node[n].node.inject_if.rsp.tready === 1'b1);
      end
    end
  end

  // heads on each node's drain channel (channel 0 of output 7) and on its reinjection channel
  agr_tb_departure_t drained_heads[$];
  agr_tb_departure_t reinjected_heads[$];

  function automatic void note_drain(int unsigned n, logic [FlitWidth-1:0] data);
    longint id = longint'(agr_tb_packet::id_of(data));
    drained_heads.push_back('{n, current_cycle - 1, id, data[RouteWordWidth-1:0]});
  endfunction

  function automatic void note_reinjection(int unsigned n, logic [FlitWidth-1:0] data);
    longint id = longint'(agr_tb_packet::id_of(data));
    reinjected_heads.push_back('{n, current_cycle - 1, id, data[RouteWordWidth-1:0]});
    agr_tb_net_monitor::packet_reinjected(id);
  endfunction

  for (genvar n = 0; n < MaxNodes; n++) begin : g_drain_watch
    always @(posedge clock_if.clk) begin
      if (watch_drains && n < torus.count && g_node[n].node.reset_if.rst_n === 1'b1) begin
        if (g_node[n].node.dut.drain_valid === 1'b1 &&
            g_node[n].node.dut.drain_flit.vc == VcControl &&
            is_head(g_node[n].node.dut.drain_flit.ftype))
          note_drain(n, g_node[n].node.dut.drain_flit.data);
        if (g_node[n].node.dut.reinject_valid === 1'b1 &&
            g_node[n].node.dut.reinject_ready === 1'b1 &&
            is_head(g_node[n].node.dut.reinject_flit.ftype))
          note_reinjection(n, g_node[n].node.dut.reinject_flit.data);
      end
    end
  end

  // a head granted in cycle c is on the transmit interface in cycle c + 3 unless its link replays
  localparam int unsigned GrantToTransmit = 3;

  function automatic void start_window_watch();
    foreach (window_opened[n]) begin
      window_opened[n] = -1;
      window_closed[n] = -1;
      window_starts[n].delete();
      window_ends[n].delete();
      frame_open[n] = 1'b0;
      frame_started[n].delete();
    end
    watch_windows = 1'b1;
  endfunction

  // samples taken at a rising edge belong to the cycle before it
  function automatic void watch_window(int unsigned n, agr_window_t window, agr_axis_req_t request,
                                       bit ready);
    longint unsigned cycle = current_cycle - 1;
    if (window.open === 1'b1 && window_closed[n] < 0) begin
      if (window_opened[n] < 0) window_opened[n] = longint'(cycle);
      window_pending[n] = window.pending;
    end
    if (window.open !== 1'b1 && window_opened[n] >= 0 && window_closed[n] < 0) begin
      window_closed[n] = longint'(cycle);
    end
    if (window.open === 1'b1 && window_starts[n].size() == window_ends[n].size())
      window_starts[n].push_back(longint'(cycle));
    if (window.open !== 1'b1 && window_starts[n].size() > window_ends[n].size())
      window_ends[n].push_back(longint'(cycle));
    if (request.tvalid === 1'b1 && ready) begin
      if (!frame_open[n]) frame_started[n][agr_tb_packet::id_of(request.tdata)] = cycle;
      frame_open[n] = !request.tlast;
    end
  endfunction

  // Static window at one node, open from cycle o and closed again in cycle c. The injection input
  // starts no frame in cycles o + 1 to c, because it sees the window one cycle late. A torus
  // input head granted in cycles o + 1 to c is drained, so no head from a torus input leaves in
  // the matching transmit cycles unless it carries the pending epoch. Packets that the injection
  // input took before the stop leave as usual and are checked again at the next node.
  function automatic void check_static_window(int unsigned n);
    longint opened = window_opened[n];
    longint closed = window_closed[n];
    agr_route_word_t last_word[longint];
    longint unsigned started[int unsigned] = frame_started[n];
    int unsigned injected_heads = 0;
    if (opened < 0 || closed < 0) begin
      fail_at_cycle($sformatf("static window at node %s: opened in cycle %0d, closed in %0d",
                              torus.label(n), opened, closed));
      return;
    end
    foreach (started[id]) begin
      if (started[id] > opened && started[id] <= closed) begin
        fail_at_cycle($sformatf(
                      "static window at node %s: packet %0d started in cycle %0d, window open from %0d to %0d",
                      torus.label(n), id, started[id], opened, closed));
      end
    end

    // a packet's first head on a torus port leaves its source's injection input, and a head
    // that newly carries the reinjected bit leaves the injection input of the draining node
    foreach (agr_tb_net_monitor::departures[i]) begin
      agr_tb_departure_t d = agr_tb_net_monitor::departures[i];
      bit from_injection = !last_word.exists(d.id) ||
          (d.word.reinjected && !last_word[d.id].reinjected);
      bit in_window = d.cycle > longint'(opened + GrantToTransmit) &&
          d.cycle <= longint'(closed + GrantToTransmit);
      last_word[d.id] = d.word;
      if (d.node_index != n || !in_window) continue;
      if (from_injection) begin
        injected_heads++;
      end else if (d.word.epoch != window_pending[n][EpochWidth-1:0]) begin
        fail_at_cycle($sformatf(
                      "static window at node %s: packet %0d (%03h to %03h, epoch %0d) left in cycle %0d, window open from %0d to %0d",
                      torus.label(n), d.id, d.word.src, d.word.dst, d.word.epoch, d.cycle, opened,
                      closed));
      end
    end
    $display("bench: static window at node %s open from %0d to %0d, %0d heads left from injection",
             torus.label(n), opened, closed, injected_heads);
  endfunction

  function automatic longint window_open(int unsigned node);
    return flood.origin[node] ? longint'(flood.declared_cycle) : flood.arrival[node];
  endfunction

  // injection during the window of every node, by the protocol's rule
  function automatic void check_window_injection(longint unsigned commit_cycle);
    int unsigned rate = 100;
    int unsigned burst = 2;
    foreach (host[n]) begin
      longint open = window_open(n);
      int unsigned new_packets = 0;
      bit seen[longint];
      if (failed[n]) continue;
      if (protocol == ProtocolStatic) check_static_window(n);
      if (open < 0) continue;
      foreach (agr_tb_net_monitor::departures[i]) begin
        agr_tb_departure_t d = agr_tb_net_monitor::departures[i];
        if (d.node_index != n || d.cycle < longint'(open) + 12 || d.cycle >= commit_cycle) continue;
        if (d.word.src == torus.coord(n) && !d.word.reinjected && !seen.exists(d.id)) begin
          seen[d.id] = 1'b1;
          new_packets++;
        end
      end
      if (protocol == ProtocolThrottle &&
          new_packets > burst + 2 + int'((commit_cycle - open) / rate)) begin
        fail_at_cycle($sformatf("throttled window at node %s: %0d new packets in %0d cycles",
                                torus.label(n), new_packets, commit_cycle - open));
      end
    end
  endfunction

  // drains of each node by reason

  localparam int DrainReasonWindow = 2;
  localparam int DrainOk = 0;
  localparam int DrainHeadKept = 2;
  localparam int DrainTooFew = 3;

  // a replaying link holds a granted head back from its transmit interface, by up to this much
  int unsigned replay_allowance = 0;

  function automatic string drain_parts(int unsigned n, longint from[$], longint to[$],
                                        int kinds[$]);
    string text = "";
    foreach (from[i]) begin
      agr_protocol_e kind = agr_protocol_e'(kinds[i]);
      text = {text, $sformatf(" %s %0d-%0d", kind.name(), from[i], to[i])};
    end
    return (text == "") ? " none" : text;
  endfunction

  // Every node's DRAIN entries from its torus inputs against the model, under the protocol in
  // force in each part of its windows: the latched one, or in the automatic setting the choice
  // at the opening and at each rise. An adaptive head seen arriving at a node must reach its
  // drain channel when static was in force there while the head waited. The log counts from the
  // first cycle after reset. In the automatic setting the opening's choice ties the log to the
  // bench's cycles, and the difference from the reset count is shown.
  function automatic void check_node_drains();
    int unsigned totals[3] = '{0, 0, 0};
    int unsigned owed = 0;
    int unsigned kept = 0;
    int unsigned refused = 0;
    int unsigned shifted = 0;
    longint shift = 0;
    int unsigned mixed = 0;
    bit static_node[MaxNodes];
    longint offset[MaxNodes];
    longint part_from[MaxNodes][$];
    longint part_to[MaxNodes][$];
    int part_kind[MaxNodes][$];
    agr_tb_departure_t drains_of[longint][$];

    // protocol in force over every part of every window
    for (int unsigned n = 0; n < torus.count; n++) begin
      agr_tb_net_event_t picks[$];
      int openings[$];
      bit kinds_seen[4];
      offset[n] = longint'(reset[n].release_cycle) + 2;
      void'(agr_model_drain_clear(int'(n)));
      if (failed[n]) continue;
      foreach (manager.events[i])
        if (manager.events[i].node_index == n && manager.events[i].source == SelectorSource) begin
          if (manager.events[i].port == 0) openings.push_back(picks.size());
          picks.push_back(manager.events[i]);
        end
      if (automatic_setting && openings.size() < window_starts[n].size()) begin
        $display("bench: node %s logged %0d openings for %0d windows, its drains are checked as outside every window",
                 torus.label(n), openings.size(), window_starts[n].size());
        continue;
      end
      for (int w = 0; w < window_starts[n].size(); w++) begin
        longint from = window_starts[n][w];
        longint to = (w < window_ends[n].size()) ? window_ends[n][w] : longint'(current_cycle);
        int kind = int'(protocol);
        if (automatic_setting) begin
          int first = openings[w];
          if (w == 0) begin
            longint tied = from - longint'(picks[first].stamp);
            if (tied != offset[n]) begin
              shifted++;
              shift = tied - offset[n];
            end
            offset[n] = tied;
          end
          kind = int'(picks[first].info & 3);
          for (int i = first + 1; i < picks.size() && picks[i].port == 1; i++) begin
            longint rise = longint'(picks[i].stamp) + offset[n];
            if (rise > from && rise <= to) begin
              part_from[n].push_back(from);
              part_to[n].push_back(rise - 1);
              part_kind[n].push_back(kind);
              from = rise;
            end
            kind = int'(picks[i].info & 3);
          end
        end
        part_from[n].push_back(from);
        part_to[n].push_back(to);
        part_kind[n].push_back(kind);
      end
      foreach (part_kind[n][i]) begin
        void'(agr_model_drain_protocol(int'(n), part_from[n][i], part_to[n][i], part_kind[n][i]));
        static_node[n] |= part_kind[n][i] == ProtocolStatic;
        kinds_seen[part_kind[n][i]] = 1'b1;
      end
      mixed += (int'(kinds_seen[0]) + int'(kinds_seen[1]) + int'(kinds_seen[2]) +
                int'(kinds_seen[3])) > 1;
    end
    if (automatic_setting && shifted != 0)
      $display("bench: log times of %0d nodes differ from the count since reset, by %0d cycles at the last",
               shifted, shift);

    // adaptive heads at nodes that ran static, and where each left the node
    foreach (drained_heads[i]) drains_of[drained_heads[i].id].push_back(drained_heads[i]);
    foreach (agr_tb_net_monitor::head_trace[id]) begin
      agr_tb_head_step_t steps[$] = agr_tb_net_monitor::head_trace[id];
      for (int k = 0; k < steps.size(); k++) begin
        int unsigned here;
        longint arrived;
        longint next = (k + 1 < steps.size()) ? longint'(steps[k+1].cycle) : -1;
        longint left = -1;
        bit drained = 1'b0;
        if (steps[k].escape) continue;
        here = torus.neighbor(steps[k].node, steps[k].port);
        if (!static_node[here] || failed[here]) continue;
        arrived = longint'(steps[k].cycle) + longint'(latency);
        if (drains_of.exists(longint'(id))) begin
          foreach (drains_of[longint'(id)][j]) begin
            agr_tb_departure_t d = drains_of[longint'(id)][j];
            if (!drained && d.node_index == here && longint'(d.cycle) >= arrived &&
                (next < 0 || longint'(d.cycle) < next)) begin
              drained = 1'b1;
              left = longint'(d.cycle);
            end
          end
        end

        // a head looped back by its link's recovery never reached this node
        if (!drained) begin
          if (next < 0 || steps[k+1].node != here) continue;
          left = next - longint'(GrantToTransmit + replay_allowance);
        end
        if (agr_model_drain_head(int'(here), arrived + 2, left, int'(drained)) == DrainHeadKept) begin
          kept++;
          fail_at_cycle($sformatf("node %s: packet %0d arrived at %0d and left at %0d undrained, static in force over%s",
                                  torus.label(here), id, arrived, next,
                                  drain_parts(here, part_from[here], part_to[here], part_kind[here])));
        end
      end
    end

    // entries by reason, each against the protocol in force when it was logged
    foreach (manager.events[i]) begin
      agr_tb_net_event_t e = manager.events[i];
      longint logged;
      if (e.kind != EventDrain || e.source < EventSrcInput || e.source >= EventSrcInject ||
          failed[e.node_index])
        continue;
      logged = longint'(e.stamp) + offset[e.node_index];
      if (agr_model_drain_entry(int'(e.node_index), int'(e.info), logged) != DrainOk) begin
        refused++;
        fail_at_cycle($sformatf("node %s: DRAIN entry with INFO 0x%02h at %0d (packet %03h to %03h), protocol in force%s",
                                torus.label(e.node_index), e.info, logged, e.header.src,
                                e.header.dst, drain_parts(e.node_index, part_from[e.node_index],
                                                          part_to[e.node_index],
                                                          part_kind[e.node_index])));
      end
    end

    for (int unsigned n = 0; n < torus.count; n++) begin
      int counts[3];
      int least;
      if (failed[n]) continue;
      foreach (counts[r]) begin
        counts[r] = agr_model_drain_count(int'(n), r);
        totals[r] += counts[r];
      end
      least = agr_model_drain_expected(int'(n), DrainReasonWindow, 0);
      owed += least;
      if (counts[0] + counts[1] + counts[2] != 0 || least != 0)
        $display("bench: node %s drained %0d for a dead port, %0d by epoch, %0d by the window (at least %0d, %s), parts%s",
                 torus.label(n), counts[0], counts[1], counts[2], least,
                 (agr_model_drain_expected(int'(n), DrainReasonWindow, 1) == 0) ? "none allowed" :
                 "no bound", drain_parts(n, part_from[n], part_to[n], part_kind[n]));
      if (agr_model_drain_check(int'(n)) == DrainTooFew) begin
        if (manager.node_lost[n] != 0)
          $display("bench: node %s lost events, its %0d window drains are not held to %0d",
                   torus.label(n), counts[2], least);
        else
          fail_at_cycle($sformatf("node %s: %0d window drains logged, %0d heads drained by static",
                                  torus.label(n), counts[2], least));
      end
    end
    $display("MEASURED node_drains_port=%0d epoch=%0d window=%0d owed=%0d kept=%0d refused=%0d mixed_nodes=%0d",
             totals[0], totals[1], totals[2], owed, kept, refused, mixed);
  endfunction


  // link fault under load, and the injection rule of the window
  task automatic test_link_fault(bit window_checks);
    int unsigned node;
    int unsigned port;
    longint unsigned declared;
    real worst;
    // the fa-sel and automatic runs are throughput measurements, the others keep a shorter window
    if (protocol != ProtocolFaSel && !automatic_setting) manager_delay = 1000;
    bring_up();
    if (protocol == ProtocolThrottle) begin
      foreach (host[n]) host[n].apb.write(RegThrottle, (32'd2 << 16) | 32'd100);
    end
    if (window_checks) begin
      agr_tb_net_monitor::record_departures = 1'b1;
      start_window_watch();
    end
    if (!window_checks) start_window_watch();
    record_hops();
    drain_checks = 1'b1;
    if (automatic_setting) start_automatic();
    start_traffic();
    fork
      measure_windows();
    join_none
    if (automatic_setting) split_load_classes();
    repeat (1000) @(posedge clock_if.clk);
    pick_link(node, port);
    fault_and_flood(node, port);
    declared = flood.declared_cycle;
    wait_commits(2);
    if (manager.commits < 2) return;
    repeat (WindowCycles + 100) @(posedge clock_if.clk);
    windows_running = 1'b0;
    worst = worst_window(declared - WindowCycles, manager.commit_cycles[1] + WindowCycles);
    $display("MEASURED throughput_worst_window_%s=%0.3f (offered %0d permille)",
             automatic_setting ? "automatic" : protocol.name(), worst, rate_permille);
    if (automatic_setting) begin
      manager.wait_idle();
      check_all_choices();
      show_choices();
    end else if (protocol == ProtocolFaSel && worst < 0.9) begin
      fail_at_cycle($sformatf("accepted throughput fell to %0.3f of offered in a window", worst));
    end
    if (window_checks) check_window_injection(manager.commit_start[1]);
    if (window_checks && protocol == ProtocolStatic && manager.kind_count[EventDrain] == 0) begin
      fail_at_cycle("static window drained no packet");
    end
  endtask

  // the reference paper's example, channel 00-10 fails, then 10-20

  localparam int unsigned Node00 = 0;
  localparam int unsigned Node10 = 1;
  localparam int unsigned Node20 = 2;
  localparam int unsigned Node11 = 4;
  localparam int unsigned Node21 = 5;
  localparam int unsigned Node02 = 6;
  localparam int unsigned Node22 = 8;
  localparam int EscapeForward = 0;
  localparam int EscapeDrain = 1;
  localparam int ReasonDrainFlag = 1;
  localparam int ReasonPortDown = 4;

  typedef struct {
    longint unsigned cycle;
    int unsigned id;
    int unsigned vc;
    agr_route_word_t word;
  } agr_tb_link_head_t;

  // links of the example watched at the phy, each one side of one direction
  typedef enum int unsigned {
    Watch11To10,
    Watch11To21,
    Watch10From11,
    Watch10XPlus,
    Watch10XMinus,
    Watch10YPlus,
    Watch10YMinus,
    Watch22To02,
    Watch22To20,
    Watch02To00,
    WatchCount
  } agr_tb_watch_e;

  agr_tb_link_head_t watched_heads[WatchCount][$];
  int unsigned watched_sent[WatchCount][NumVcs];
  int unsigned watched_freed[WatchCount][NumVcs];
  agr_tb_packet sent_22_to_00[$];
  bit sending_22_to_00;

  // new head flits of user packets, replayed words skipped, and on a transmit side the flits
  // sent and the slots the far end has freed, both counted from the start
  task automatic watch_heads(agr_tb_watch_e slot, int unsigned node, int unsigned port,
                             bit receive);
    bit synced = 1'b0;
    bit counting = 1'b0;
    logic [SeqWidth-1:0] next_seq = '0;
    logic [FreedWidth-1:0] freed_last[NumVcs];
    forever begin
      agr_phy_word_t word;
      agr_phy_word_t back;
      @(posedge clock_if.clk);
      word = receive ? ports.phy_vif[node][port].rx.word : ports.phy_vif[node][port].tx.word;
      back = ports.phy_vif[node][port].rx.word;
      if (!receive && back.valid === 1'b1 && back.ctrl.train == TrainUp) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (counting)
            watched_freed[slot][v] += int'(FreedWidth'(back.ctrl.freed[v] - freed_last[v]));
          freed_last[v] = back.ctrl.freed[v];
        end
        counting = 1'b1;
      end
      if (word.valid !== 1'b1) continue;
      if (word.ctrl.train != TrainUp) begin
        synced = 1'b0;
        continue;
      end
      if (!word.ctrl.is_data || (synced && word.ctrl.seq != next_seq)) continue;
      synced = 1'b1;
      next_seq = word.ctrl.seq + 1'b1;
      if (!receive) watched_sent[slot][word.ctrl.vc]++;
      if (word.ctrl.vc == VcControl || !is_head(word.ctrl.ftype)) continue;
      watched_heads[slot].push_back('{current_cycle - 1, agr_tb_packet::id_of(word.data),
                                      int'(word.ctrl.vc), word.data[RouteWordWidth-1:0]});
    end
  endtask

  function automatic int watched_index(agr_tb_watch_e slot, int unsigned id);
    for (int i = 0; i < watched_heads[slot].size(); i++)
      if (watched_heads[slot][i].id == id) return i;
    return -1;
  endfunction

  function automatic int unsigned watched_escapes(agr_tb_watch_e slot);
    int unsigned count = 0;
    for (int i = 0; i < watched_heads[slot].size(); i++)
      count += (watched_heads[slot][i].vc == VcEscape);
    return count;
  endfunction

  // the send rule on the far input buffer, by the flits sent and slots freed since the start
  function automatic bit send_room(agr_tb_watch_e slot, int unsigned vc);
    int unsigned shared = 0;
    int unsigned limit;
    for (int v = 0; v < NumVcs; v++) begin
      int held = int'(watched_sent[slot][v]) - int'(watched_freed[slot][v]);
      if (held > int'(NetCfg.BufReserved)) shared += held - NetCfg.BufReserved;
    end
    limit = NetCfg.BufDepth - NumVcs * NetCfg.BufReserved;
    if (vc >= VcAdaptive0) limit -= NetCfg.BufEscapeShare;
    return shared < limit ||
        int'(watched_sent[slot][vc]) - int'(watched_freed[slot][vc]) < int'(NetCfg.BufReserved);
  endfunction

  function automatic bit adaptive_room(agr_tb_watch_e slot);
    for (int v = VcEscape + 1; v < NumVcs; v++) if (send_room(slot, v)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit from_11_to_20(agr_tb_link_head_t head);
    return head.vc == VcEscape && head.word.src == torus.coord(Node11) &&
           head.word.dst == torus.coord(Node20);
  endfunction

  function automatic void hold_ejection(int unsigned node, bit hold);
    host[node].sink.ready_percent = hold ? 0 : 95;
    host[node].sink.max_stall = hold ? 32'hffff_ffff : 4;
  endfunction

  task automatic send_22_to_00();
    sending_22_to_00 = 1'b1;
    while (sending_22_to_00) begin
      sent_22_to_00.push_back(host[Node22].send(torus.coord(Node00)));
      repeat (25) @(posedge clock_if.clk);
    end
  endtask

  // holds and the side traffic end also when the scenario stops at a failure
  task automatic test_ternary_example();
    ternary_example();
    sending_22_to_00 = 1'b0;
    hold_ejection(Node20, 1'b0);
    hold_ejection(Node10, 1'b0);
    hold_ejection(Node21, 1'b0);
  endtask

  task automatic ternary_example();
    int id10, id11, id20;
    int unsigned epoch_first;
    longint unsigned declared;
    longint unsigned cut_cycle;
    longint unsigned commit_cycle;
    longint unsigned start;
    longint unsigned settled;
    agr_tb_packet filler_10;
    agr_tb_packet filler_21;
    agr_tb_packet waiting;
    agr_tb_link_head_t head;
    agr_tb_link_head_t escaped[$];
    int unsigned drained_escape = 0;
    int unsigned drained_port_down = 0;
    int unsigned drained_22_00 = 0;
    int unsigned crossed_02 = 0;
    int unsigned via_20 = 0;
    int route;
    int entry;
    int index;
    int watch_node[WatchCount];
    int watch_port[WatchCount];
    bit watch_receive[WatchCount];
    if (torus_name != "3x3x1") $fatal(1, "the example needs the 3x3x1 torus");
    manager_delay = 800;
    bring_up();
    id10 = int'(torus.coord(Node10));
    id11 = int'(torus.coord(Node11));
    id20 = int'(torus.coord(Node20));

    // first fault under light uniform traffic
    rate_permille = 50;
    foreach (traffic[n]) traffic[n].rate_permille = rate_permille;
    start_traffic();
    repeat (500) @(posedge clock_if.clk);
    cut_link(Node00, PortXPlus, 1'b1, declared);
    wait_commits(2);
    if (manager.commits < 2) return;
    stop_traffic();
    wait_delivered();
    epoch_first = manager.active_epoch;

    // the model's first table sends 11 to 20 up through 10, and 10 up on to 20
    route = agr_model_escape_route(id11, id20, int'(epoch_first & 3), 0, -1);
    if (route[7:6] != EscapeForward || route[2:0] != PortYMinus || route[3])
      fail_at_cycle($sformatf("model routes escape 11 to 20 at 11 as 0x%03h, not up on Y-", route));
    route = agr_model_escape_route(id10, id20, int'(epoch_first & 3), 0, -1);
    if (route[7:6] != EscapeForward || route[2:0] != PortXPlus || route[3])
      fail_at_cycle($sformatf("model routes escape 11 to 20 at 10 as 0x%03h, not up on X+", route));

    watch_node = '{Node11, Node11, Node10, Node10, Node10, Node10, Node10, Node22, Node22, Node02};
    watch_port = '{PortYMinus, PortXPlus, PortYPlus, PortXPlus, PortXMinus, PortYPlus, PortYMinus,
                   PortXPlus, PortYPlus, PortYPlus};
    watch_receive = '{1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};
    for (int w = 0; w < int'(WatchCount); w++) begin
      automatic agr_tb_watch_e slot = agr_tb_watch_e'(w);
      automatic int unsigned node = watch_node[w];
      automatic int unsigned port = watch_port[w];
      automatic bit receive = watch_receive[w];
      fork
        watch_heads(slot, node, port, receive);
      join_none
    end
    host[Node20].keep_delivered = 1'b1;
    hold_ejection(Node20, 1'b1);
    hold_ejection(Node10, 1'b1);
    hold_ejection(Node21, 1'b1);
    host[Node10].apb.write(RegMisrouteLimit, 0);
    host[Node11].apb.write(RegMisrouteLimit, 0);

    // single-flit packets from 10 fill 20 and then time out into escape at 10, until the escape
    // channel of 10-20 holds two of them and the link stops. No channel of 10-20 gets credit
    // again while 20 takes nothing.
    start = current_cycle;
    forever begin
      @(posedge clock_if.clk);
      if (watched_escapes(Watch10XPlus) >= 2 &&
          current_cycle > watched_heads[Watch10XPlus][$].cycle + 100)
        break;
      if (current_cycle - start > 5000) begin
        fail_at_cycle($sformatf("link 10-20 not blocked: %0d heads, %0d escape",
                                watched_heads[Watch10XPlus].size(), watched_escapes(Watch10XPlus)));
        return;
      end
      if (host[Node10].source.pending.num() < 2) void'(host[Node10].send(torus.coord(Node20), 1));
    end
    $display("[%0d] bench: link 10-20 blocked after %0d heads, %0d of them escape", current_cycle,
             watched_heads[Watch10XPlus].size(), watched_escapes(Watch10XPlus));

    // traffic from 22 to 00 runs from here to after the second commit
    fork
      send_22_to_00();
    join_none

    // 11 fills 10 and 21, which take nothing, one packet at a time per link and only while the
    // send rule leaves an adaptive channel, so that no packet waits at 11
    start = current_cycle;
    settled = current_cycle;
    while (current_cycle - settled < 100) begin
      @(posedge clock_if.clk);
      if (current_cycle - start > 3000) begin
        fail_at_cycle($sformatf("11 still filling 10 and 21 after %0d and %0d packets",
                                watched_heads[Watch11To10].size(),
                                watched_heads[Watch11To21].size()));
        return;
      end
      if (adaptive_room(Watch11To10) && (filler_10 == null ||
                                          watched_index(Watch11To10, filler_10.id) >= 0)) begin
        filler_10 = host[Node11].send(torus.coord(Node10), 1);
        settled = current_cycle;
      end
      if (adaptive_room(Watch11To21) && (filler_21 == null ||
                                          watched_index(Watch11To21, filler_21.id) >= 0)) begin
        filler_21 = host[Node11].send(torus.coord(Node21), 1);
        settled = current_cycle;
      end
    end
    $display("[%0d] bench: 11 filled 10 with %0d packets and 21 with %0d", current_cycle,
             watched_heads[Watch11To10].size(), watched_heads[Watch11To21].size());
    if (watched_index(Watch11To10, filler_10.id) < 0 ||
        watched_index(Watch11To21, filler_21.id) < 0 ||
        watched_escapes(Watch11To10) != 0 || watched_escapes(Watch11To21) != 0) begin
      fail_at_cycle("a packet filling 10 or 21 waited at 11 or entered escape");
      return;
    end
    if (send_room(Watch10XPlus, VcEscape) || adaptive_room(Watch10XPlus) ||
        !send_room(Watch11To10, VcEscape)) begin
      fail_at_cycle("link 10-20 has credit, or link 11-10 has no escape credit");
      return;
    end

    // the packet from 11 to 20 finds no adaptive channel and times out into escape towards 10
    waiting = host[Node11].send(torus.coord(Node20), 1);
    start = current_cycle;
    while (watched_escapes(Watch11To10) == 0 && current_cycle - start < 1000)
      @(posedge clock_if.clk);
    index = watched_index(Watch11To10, waiting.id);
    if (index < 0) begin
      fail_at_cycle($sformatf("packet %0d from 11 to 20 did not leave towards 10, %s",
                              waiting.id,
                              watched_index(Watch11To21, waiting.id) < 0 ? "nor 21" : "but 21"));
      return;
    end
    head = watched_heads[Watch11To10][index];
    $display("[%0d] bench: packet %0d from 11 to 20 on channel %0d of link 11-10 at %0d",
             current_cycle, waiting.id, head.vc, head.cycle);
    if (head.vc != VcEscape || !head.word.escape || head.word.phase_down ||
        head.word.epoch != EpochWidth'(epoch_first)) begin
      fail_at_cycle($sformatf("packet %0d left 11 with routing word %016h on channel %0d",
                              waiting.id, head.word, head.vc));
      return;
    end

    // it reaches 10 and waits there for the escape channel of 10-20
    repeat (100) @(posedge clock_if.clk);
    index = watched_index(Watch10From11, waiting.id);
    if (index < 0 || watched_heads[Watch10From11][index].cycle != head.cycle + latency ||
        watched_heads[Watch10From11][index].vc != VcEscape) begin
      fail_at_cycle($sformatf("packet %0d did not reach 10 on the escape channel at %0d",
                              waiting.id, head.cycle + latency));
      return;
    end
    for (int w = Watch10XPlus; w <= Watch10YMinus; w++) begin
      if (watched_index(agr_tb_watch_e'(w), waiting.id) >= 0) begin
        fail_at_cycle($sformatf("packet %0d left 10 before channel 10-20 failed", waiting.id));
        return;
      end
    end
    route = agr_model_escape_route(id10, id20, int'(epoch_first & 3), 0,
                                   agr_model_live_ports(id10) & ~(1 << PortXPlus));
    if (route[7:6] != EscapeDrain || route[11:8] != ReasonPortDown)
      fail_at_cycle($sformatf("model does not drain 11 to 20 at 10 with X+ down (0x%03h)", route));

    // channel 10-20 fails with the packet waiting for it
    cut_link(Node10, PortXPlus, 1'b1, declared);
    cut_cycle = current_cycle;
    repeat (200) @(posedge clock_if.clk);
    hold_ejection(Node20, 1'b0);
    hold_ejection(Node10, 1'b0);
    hold_ejection(Node21, 1'b0);
    wait_commits(3);
    if (manager.commits < 3) return;
    commit_cycle = manager.commit_cycles[2];
    host[Node10].apb.write(RegMisrouteLimit, misroute_limit);
    host[Node11].apb.write(RegMisrouteLimit, misroute_limit);

    // the second table drains 11 to 20 at 10 by its flag, and the hardware's flags were read
    // back against the model's when the table was written
    entry = agr_model_entry(manager.active_epoch, id10, id20, int'(epoch_first));
    if (!entry[8] || entry[2:0] != PortYPlus ||
        ((agr_model_up_dirs(int'(epoch_first), id10) >> PortYPlus) & 1) != 0 ||
        ((agr_model_up_dirs(manager.active_epoch, id10) >> PortYPlus) & 1) != 1)
      fail_at_cycle($sformatf("model entry of 10 for 20 in the second epoch is 0x%03h", entry));
    route = agr_model_escape_route(id10, id20, int'(epoch_first & 3), 0, -1);
    if (route[7:6] != EscapeDrain || route[11:8] != ReasonDrainFlag)
      fail_at_cycle($sformatf("model does not drain 11 to 20 at 10 by its flag (0x%03h)", route));

    repeat (300) @(posedge clock_if.clk);
    sending_22_to_00 = 1'b0;
    wait_delivered();
    manager.wait_idle();
    manager.poll_once();

    // the one escape packet from 11 to 20 at 10 was drained there for its port, and delivered
    // after reinjection
    for (int i = 0; i < watched_heads[Watch11To10].size(); i++) begin
      head = watched_heads[Watch11To10][i];
      if (from_11_to_20(head) && !head.word.reinjected) escaped.push_back(head);
    end
    if (escaped.size() != 1)
      fail_at_cycle($sformatf("%0d escape packets from 11 to 20 reached 10", escaped.size()));
    for (int w = Watch10XPlus; w <= Watch10YMinus; w++) begin
      index = watched_index(agr_tb_watch_e'(w), waiting.id);
      if (index >= 0 && !watched_heads[w][index].word.reinjected)
        fail_at_cycle($sformatf("packet %0d left 10 at %0d undrained", waiting.id,
                                watched_heads[w][index].cycle));
    end
    begin
      bit reinjected = 1'b0;
      for (int k = 0; k < host[Node20].delivered.size(); k++) begin
        agr_tb_packet frame = host[Node20].delivered[k];
        agr_route_word_t word = frame.beats[0][RouteWordWidth-1:0];
        if (frame.id == waiting.id) reinjected = word.reinjected;
      end
      if (!reinjected)
        fail_at_cycle($sformatf("packet %0d was not delivered to 20 reinjected", waiting.id));
    end
    foreach (manager.events[i]) begin
      agr_tb_net_event_t e = manager.events[i];
      if (e.kind != EventDrain) continue;
      if (e.node_index == Node10 && e.port == PortYPlus && (e.info & 7) == VcEscape &&
          e.epoch == (epoch_first & 3) && e.header.src == torus.coord(Node11) &&
          e.header.dst == torus.coord(Node20) && e.header.escape) begin
        drained_escape++;
        if ((e.info & 8) == 0) drained_port_down++;
      end
      if (e.header.src == torus.coord(Node22) && e.header.dst == torus.coord(Node00))
        drained_22_00++;
    end
    $display("bench: packet %0d from 11 to 20 drained at 10 %0d times, %0d for its port",
             waiting.id, drained_escape, drained_port_down);
    if (drained_escape != 1 || drained_port_down != 1)
      fail_at_cycle($sformatf("%0d drain entries at 10 for packet %0d, %0d for its port",
                              drained_escape, waiting.id, drained_port_down));

    // traffic from 22 to 00 went on through 02 during the second window, none of it drained
    for (int i = 0; i < watched_heads[Watch02To00].size(); i++) begin
      head = watched_heads[Watch02To00][i];
      if (head.word.src == torus.coord(Node22) && head.word.dst == torus.coord(Node00) &&
          head.cycle > cut_cycle && head.cycle < commit_cycle)
        crossed_02++;
    end
    for (int i = 0; i < watched_heads[Watch22To02].size(); i++) begin
      head = watched_heads[Watch22To02][i];
      if (head.word.dst == torus.coord(Node00) && watched_index(Watch02To00, head.id) < 0)
        fail_at_cycle($sformatf("packet %0d from 22 to 00 reached 02 and did not leave for 00",
                                head.id));
    end
    for (int i = 0; i < watched_heads[Watch22To20].size(); i++)
      via_20 += (watched_heads[Watch22To20][i].word.dst == torus.coord(Node00));
    foreach (sent_22_to_00[i]) begin
      if (!scoreboard.is_finished(sent_22_to_00[i].id))
        fail_at_cycle($sformatf("packet %0d from 22 to 00 not delivered", sent_22_to_00[i].id));
    end
    $display("bench: %0d packets from 22 to 00, %0d through 02 in the second window, %0d %s",
             sent_22_to_00.size(), crossed_02, via_20, "through 20");
    if (drained_22_00 != 0)
      fail_at_cycle($sformatf("%0d packets from 22 to 00 drained", drained_22_00));
    if (crossed_02 < 10)
      fail_at_cycle($sformatf("%0d packets from 22 to 00 passed 02 in the window", crossed_02));
  endtask

  // second fault while the first window is open
  task automatic test_second_fault();
    int unsigned node;
    int unsigned port;
    manager_delay = 1000;
    bring_up();
    if (automatic_setting) begin
      start_window_watch();
      start_selection();
      write_selection();
    end
    start_traffic();
    repeat (1000) @(posedge clock_if.clk);
    pick_link(node, port);
    fault_and_flood(node, port);
    repeat (300) @(posedge clock_if.clk);
    if (manager.commits != 1) fail_at_cycle("the first window closed before the second fault");
    pick_link(node, port);
    fault_and_flood(node, port);
    wait_commits(3);
    manager.wait_idle();
    repeat (1000) @(posedge clock_if.clk);
    if (manager.noticed_epoch != manager.active_epoch) begin
      fail_at_cycle($sformatf("newest notice epoch %0d, committed %0d", manager.noticed_epoch,
                              manager.active_epoch));
    end
    foreach (host[n]) begin
      automatic int unsigned node_index = n;
      logic [31:0] value;
      host[node_index].apb.read(RegTableEpoch, value);
      if (int'(value[7:0]) != manager.active_epoch) begin
        fail_at_cycle($sformatf("node %s active epoch %0d, manager committed %0d",
                                torus.label(node_index), value[7:0], manager.active_epoch));
      end
    end
    if (automatic_setting) check_all_choices();
  endtask

  function automatic bit touches(agr_tb_packet packet, int unsigned victim);
    if (packet.dst == torus.coord(victim) || packet.src == torus.coord(victim)) return 1'b1;
    if (agr_tb_net_monitor::head_trace.exists(packet.id)) begin
      agr_tb_head_step_t steps[$] = agr_tb_net_monitor::head_trace[packet.id];
      foreach (steps[i]) if (torus.neighbor(steps[i].node, steps[i].port) == victim) return 1'b1;
    end
    return 1'b0;
  endfunction

  // the watchdog stops following packets that the failed node may hold or never receive
  task automatic unwatch_touched(int unsigned victim);
    forever begin
      foreach (agr_tb_traffic::sent[id]) begin
        if (!scoreboard.is_finished(id) && touches(agr_tb_traffic::sent[id], victim))
          watchdog.packet_finished(id);
      end
      repeat (200) @(posedge clock_if.clk);
    end
  endtask

  // RECOVERY_TIMEOUT after reset
  localparam int unsigned RecoveryTimeoutCycles = 32'h1000;

  // every link of one node goes down under load
  task automatic test_node_fault();
    int unsigned victim;
    int unsigned excused = 0;
    int unsigned waited = 0;
    manager_delay = 1000;
    bring_up();

    // A packet whose head never left the store of a link to the failed node is looped back only at
    // the recovery time-out, because a dead node sends no notice, so the age bound covers it.
    if (watchdog.age_limit < RecoveryTimeoutCycles + 1000)
      watchdog.age_limit = RecoveryTimeoutCycles + 1000;
    victim = torus.count / 2 + 1;
    void'($value$plusargs("victim=%d", victim));
    if (victim >= torus.count) $fatal(1, "no node %0d in the torus", victim);
    if (automatic_setting) start_automatic();
    foreach (monitor[n, p]) if (monitor[n][p] != null) monitor[n][p].trace_heads = 1'b1;
    start_traffic();
    if (automatic_setting) repeat (2 << selection.log2_length) @(posedge clock_if.clk);
    repeat (1000) @(posedge clock_if.clk);

    // fail the node while one of its worms is half way into a neighbour
    while (waited < 3000) begin
      int unsigned open = 0;
      for (int p = 0; p < NumTorusPorts; p++)
        if (monitor[victim][p] != null) open += monitor[victim][p].open_worms();
      if (open != 0) break;
      @(posedge clock_if.clk);
      waited++;
    end
    fail_node(victim);
    $display("[%0d] bench: node %s fails", current_cycle, torus.label(victim));
    fork
      unwatch_touched(victim);
    join_none
    wait_commits(2);
    repeat (1500) @(posedge clock_if.clk);
    stop_traffic();
    repeat (2000) @(posedge clock_if.clk);

    // only packets for, from or through the failed node may be gone
    foreach (agr_tb_traffic::sent[id]) begin
      if (!scoreboard.is_expected(id) || scoreboard.is_finished(id) ||
          !touches(agr_tb_traffic::sent[id], victim))
        continue;
      scoreboard.excuse(agr_tb_traffic::sent[id], int'(torus.coord(victim)));
      excused++;
    end
    $display("bench: %0d packets excused for the failed node", excused);
    if (manager.kind_count[EventCut] == 0) fail_at_cycle("no worm was cut by the node fault");
    if (automatic_setting) begin
      manager.wait_idle();
      check_all_choices();
      show_choices();
    end
  endtask

  // bit errors on every link
  task automatic test_bit_errors();
    int unsigned worst;
    int unsigned injected = 0;
    bring_up();
    foreach (channel[n, p]) if (channel[n][p] != null) channel[n][p].set_error_rate(1, 10000);
    start_traffic();
    repeat (2500) @(posedge clock_if.clk);
    foreach (channel[n, p]) begin
      if (channel[n][p] == null) continue;
      channel[n][p].set_error_rate(0);
      injected += channel[n][p].errors_injected;
    end
    $display("bench: %0d words corrupted", injected);
    if (injected == 0) fail_at_cycle("no bit error was injected");
    stop_traffic();
    wait_delivered();
    repeat (200) @(posedge clock_if.clk);
    zero_load("after_errors", worst);
  endtask

  // flood time over ten faults at different places
  task automatic test_flood();
    int unsigned node;
    int unsigned port;
    longint unsigned one_window_limit;
    longint unsigned chain_start = 0;
    manager_delay = 500;
    bring_up();
    one_window_limit = watchdog.age_limit;
    start_traffic();
    repeat (800) @(posedge clock_if.clk);
    for (int fault = 0; fault < 10; fault++) begin
      bit chained = fault != 0 && manager.work_pending();
      pick_link(node, port);
      fault_and_flood(node, port);

      // a fault declared before the manager has committed the previous one keeps every window
      // open, and drained packets are reinjected only once it closes. After the last fault at
      // most two epochs are left to write, since the pending epoch is at most two ahead, which the
      // one-window bound covers, so the bound grows by the time since the chain's first fault
      if (!chained) chain_start = flood.declared_cycle;
      if (one_window_limit + flood.declared_cycle - chain_start > watchdog.age_limit) begin
        watchdog.age_limit = one_window_limit + flood.declared_cycle - chain_start;
      end
      repeat (250) @(posedge clock_if.clk);
    end
    $display("[%0d] bench: watchdog bound %0d cycles for the chained windows", current_cycle,
             watchdog.age_limit);
    $display("MEASURED flood_time_worst=%0d cycles over %0d faults (target %0d)", flood.worst,
             flood.faults_measured, 8 * torus.diameter());
    if (flood.worst < 0 || flood.worst > int'(8 * torus.diameter()))
      fail_at_cycle($sformatf("flood time %0d cycles", flood.worst));
    manager.wait_idle();
    wait_commits(2);
    manager.wait_idle();
    repeat (1000) @(posedge clock_if.clk);
  endtask

  // epoch swap corner cases, with the manager model driven by the test

  // the manager stops reacting to the logs, so that the test decides when to write and commit
  task automatic take_manager();
    // the manager's loop sets its flag when it starts, which may be later than bring_up
    @(posedge clock_if.clk);
    manager.watching = 1'b0;
    while (manager.busy) @(posedge clock_if.clk);
    repeat (manager.poll_interval + 200) @(posedge clock_if.clk);
    fork
      keep_polling();
    join_none
  endtask

  // one reader of the logs at a time, or two could pop the same entries
  semaphore log_lock = new(1);
  bit polling_logs;

  task automatic poll_logs();
    log_lock.get();
    manager.poll_once();
    log_lock.put();
  endtask

  task automatic keep_polling();
    polling_logs = 1'b1;
    while (polling_logs) begin
      repeat (manager.poll_interval) @(posedge clock_if.clk);
      if (polling_logs) poll_logs();
    end
  endtask

  // the last poll before the bench's own final one, with nothing left for the manager to do
  task automatic release_manager();
    polling_logs = 1'b0;
    poll_logs();
    if (manager.work_pending()) fail_at_cycle("faults left without a table at the end");
    manager.fault_waiting = 1'b0;
  endtask

  task automatic wait_manager_work(int unsigned limit = 3000);
    longint unsigned start = current_cycle;
    forever begin
      repeat (manager.poll_interval) @(posedge clock_if.clk);
      poll_logs();
      if (manager.fault_waiting && manager.work_pending() &&
          current_cycle - manager.fault_cycle >= manager.delay)
        return;
      if (current_cycle - start > limit) begin
        fail_at_cycle($sformatf("manager saw no fault within %0d cycles", limit));
        return;
      end
    end
  endtask

  task automatic write_next_epoch(output int epoch);
    epoch = manager.active_epoch + 1;
    manager.apply_faults();
    manager.write_epoch(epoch);
    $display("[%0d] bench: epoch %0d ready at every node", current_cycle, epoch);
  endtask

  // per node, the cycles at which its last commit call began and returned
  longint unsigned swap_start[];
  longint unsigned swap_done[];

  task automatic commit_in_order(int epoch, int unsigned order[$], int unsigned gap);
    foreach (order[i]) begin
      if (failed[order[i]]) continue;
      swap_start[order[i]] = current_cycle;
      manager.commit_node(order[i], epoch, swap_done[order[i]]);
      repeat (gap) @(posedge clock_if.clk);
    end
  endtask

  task automatic commit_all(int epoch);
    longint unsigned started = current_cycle;
    manager.commit_epoch(epoch);
    foreach (host[n]) begin
      swap_start[n] = started;
      swap_done[n]  = current_cycle;
    end
  endtask

  // every node reports the expected active epoch
  task automatic check_table_epochs(int epoch);
    foreach (host[n]) begin
      logic [31:0] value;
      if (failed[n]) continue;
      host[n].apb.read(RegTableEpoch, value);
      if (int'(value[7:0]) != (epoch & 255)) begin
        fail_at_cycle($sformatf("node %s reads active epoch %0d, expected %0d", torus.label(n),
                                value[7:0], epoch));
      end
    end
    $display("[%0d] bench: every node reads active epoch %0d", current_cycle, epoch);
  endtask

  // a link that the manager takes out of the tables while it stays up, as before maintenance,
  // so that the next epoch changes directions without opening a window
  int excluded_node = -1;
  int unsigned excluded_port;

  function automatic void exclude_link(int unsigned node, int unsigned port);
    void'(agr_model_link_set(int'(torus.coord(node)), int'(port), 0));
    excluded_node = int'(node);
    excluded_port = port;
    $display("[%0d] bench: link %s port %0d left out of the next tables", current_cycle,
             torus.label(node), port);
  endfunction

  function automatic int live_ports(int unsigned node);
    int live = agr_model_live_ports(int'(torus.coord(node)));
    if (excluded_node < 0) return live;
    if (node == excluded_node) live |= 1 << excluded_port;
    if (node == torus.neighbor(excluded_node, excluded_port)) live |= 1 << (excluded_port ^ 1);
    return live;
  endfunction

  // sinks that take one beat in five keep escape traffic going while no window stops escape entry
  function automatic void slow_sinks();
    foreach (host[n]) begin
      host[n].sink.ready_percent = 0;
      host[n].sink.max_stall = 4;
    end
    $display("[%0d] bench: every sink takes one beat in five", current_cycle);
  endfunction

  function automatic void full_sinks();
    foreach (host[n]) begin
      host[n].sink.ready_percent = 95;
      host[n].sink.max_stall = 4;
    end
    $display("[%0d] bench: every sink back at full rate", current_cycle);
  endfunction

  function automatic void hold_sink(int unsigned target, bit hold);
    host[target].sink.ready_percent = hold ? 0 : 95;
    host[target].sink.max_stall = hold ? 1000000 : 4;
    $display("[%0d] bench: node %s %s", current_cycle, torus.label(target),
             hold ? "stops sinking" : "sinks again");
  endfunction

  // every live node, nearest to the target first
  function automatic void nodes_by_distance(int unsigned target, output int unsigned order[$]);
    order.delete();
    for (int unsigned distance = 0; distance <= torus.diameter(); distance++) begin
      foreach (host[n]) if (!failed[n] && torus.hops(target, n) == distance) order.push_back(n);
    end
  endfunction

  typedef enum int {
    HopForward,
    HopDrain,
    HopDiscard
  } escape_action_e;

  typedef enum int {
    HopReasonNone,
    HopDrainFlag,
    HopNoDownPort,
    HopForeignEpoch,
    HopPortDown,
    HopUnreachable
  } escape_reason_e;

  typedef struct {
    escape_action_e action;
    int port;
    bit phase_down;
    int epoch;
    escape_reason_e reason;
  } escape_outcome_t;

  // an escape head's outcome by the epoch rules at a node with the given active and ready epochs,
  // from the model's tables and live ports
  function automatic escape_outcome_t expect_escape(int unsigned node, agr_route_word_t word,
                                                   int active, int ready);
    escape_outcome_t outcome = '{HopDrain, 0, word.phase_down, int'(word.epoch), HopReasonNone};
    int id = int'(torus.coord(node));
    int live = live_ports(node);
    int table_epoch;
    int entry;
    if (word.dst == torus.coord(node)) begin
      outcome.action = HopForward;
      outcome.port = PortNode;
      return outcome;
    end
    if (int'(word.epoch) == (active & 3)) begin
      table_epoch = active;
      entry = agr_model_entry(active, id, int'(word.dst), -1);
    end else if (ready >= 0 && int'(word.epoch) == (ready & 3)) begin
      table_epoch = ready;
      entry = agr_model_entry(ready, id, int'(word.dst), -1);
    end else if (int'(word.epoch) == ((active + 3) & 3)) begin
      table_epoch = active;
      entry = agr_model_entry(active, id, int'(word.dst), active - 1);
      outcome.epoch = active & 3;
      if (((entry >> 8) & 1) != 0) begin
        outcome.reason = HopDrainFlag;
        return outcome;
      end
      if (word.phase_down && ((entry >> 6) & 1) == 0) begin
        outcome.reason = HopNoDownPort;
        return outcome;
      end
    end else begin
      outcome.reason = HopForeignEpoch;
      return outcome;
    end
    if (((entry >> 7) & 1) == 0) begin
      outcome.action = HopDiscard;
      outcome.reason = HopUnreachable;
      return outcome;
    end
    if (word.phase_down) begin
      if (((entry >> 6) & 1) == 0) begin
        outcome.reason = HopNoDownPort;
        return outcome;
      end
      outcome.port = (entry >> 3) & 7;
    end else begin
      outcome.port = entry & 7;
      outcome.phase_down = ((agr_model_up_dirs(table_epoch, id) >> outcome.port) & 1) == 0;
    end
    if (outcome.port >= NumTorusPorts || ((live >> outcome.port) & 1) == 0) begin
      outcome.reason = HopPortDown;
      return outcome;
    end
    outcome.action = HopForward;
    return outcome;
  endfunction

  function automatic bit drain_logged(int unsigned node, agr_route_word_t word);
    foreach (manager.events[i]) begin
      agr_tb_net_event_t entry = manager.events[i];
      if (entry.kind == EventDrain && entry.node_index == node && entry.source >= EventSrcInput &&
          entry.source < EventSrcInject && entry.header.src == word.src &&
          entry.header.dst == word.dst && entry.header.epoch == word.epoch)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // hops across the swap from epoch "epoch" - 1 to "epoch", judged at the node each head reached
  int unsigned old_arrivals_escape;
  int unsigned old_arrivals_adaptive;
  int unsigned waiting_escape;
  int unsigned waiting_drained;
  int unsigned outcome_checks;
  bit waiting_nodes[int unsigned];
  int unsigned waiting_ids[$];

  function automatic void check_swap_hops(int epoch, longint unsigned from_cycle);
    agr_tb_departure_t by_id[int unsigned][$];
    int older = (epoch + 3) & 3;
    foreach (agr_tb_net_monitor::departures[i]) begin
      agr_tb_departure_t d = agr_tb_net_monitor::departures[i];
      by_id[int'(d.id)].push_back(d);
    end

    // departures and head steps are recorded together, so the k-th of each is the same hop
    foreach (by_id[id]) begin
      agr_tb_head_step_t steps[$];
      if (!agr_tb_net_monitor::head_trace.exists(id)) continue;
      steps = agr_tb_net_monitor::head_trace[id];
      if (steps.size() != by_id[id].size()) continue;
      for (int i = 0; i < by_id[id].size(); i++) begin
        agr_tb_departure_t d = by_id[id][i];
        agr_tb_departure_t next;
        int unsigned node = torus.neighbor(d.node_index, steps[i].port);
        longint unsigned arrival = d.cycle + latency;
        int unsigned next_port = 0;
        bit after;
        bit waited;
        bit early;
        bit forwarded = 1'b0;
        escape_outcome_t expected;
        if (i + 1 < by_id[id].size()) begin
          next = by_id[id][i + 1];
          next_port = steps[i + 1].port;
          // a packet looped back at the sender leaves from there again
          if (next.node_index != node) continue;
          forwarded = next.word.escape && next.word.reinjected == d.word.reinjected;
        end else if (d.word.dst == torus.coord(node)) begin
          continue;
        end
        after = arrival >= swap_done[node] + 2;

        // a head routed after the swap leaves with the new epoch, whatever its channel
        if (after && i + 1 < by_id[id].size() && int'(next.word.epoch) != (epoch & 3)) begin
          fail_at_cycle($sformatf("packet %0d reached node %s at %0d after its swap and left with epoch %0d",
                                  id, torus.label(node), arrival, next.word.epoch));
        end
        waited = arrival + 10 < swap_start[node] && (!forwarded || next.cycle >= swap_done[node] + 8);
        if (int'(d.word.epoch) == older && after) begin
          if (d.word.escape) old_arrivals_escape++;
          else old_arrivals_adaptive++;
        end
        early = forwarded && arrival > from_cycle && next.cycle + 2 < swap_start[node];
        if (!d.word.escape || !(after || waited || early)) continue;
        if (waited) begin
          waiting_escape++;
          waiting_nodes[node] = 1'b1;
          waiting_ids.push_back(id);
        end
        expected = early ? expect_escape(node, d.word, epoch - 1, epoch) :
            expect_escape(node, d.word, epoch, -1);
        outcome_checks++;
        if (forwarded) begin
          if (expected.action != HopForward || int'(next_port) != expected.port ||
              int'(next.word.epoch) != expected.epoch ||
              next.word.phase_down != expected.phase_down) begin
            fail_at_cycle($sformatf(
                          "escape packet %0d (epoch %0d, phase %0d) at node %s from %0d: left on port %0d epoch %0d phase %0d, expected %s (%s) port %0d epoch %0d phase %0d",
                          id, d.word.epoch, d.word.phase_down, torus.label(node), arrival,
                          next_port, next.word.epoch, next.word.phase_down, expected.action.name(),
                          expected.reason.name(), expected.port, expected.epoch,
                          expected.phase_down));
          end
        end else if (i + 1 < by_id[id].size()) begin
          // drained at the node and reinjected there, before the swap only for a dead port
          escape_outcome_t old_table = expect_escape(node, d.word, epoch - 1, epoch);
          if (waited) waiting_drained++;
          if (expected.action != HopDrain && !(waited && old_table.action == HopDrain)) begin
            fail_at_cycle($sformatf(
                          "escape packet %0d (epoch %0d, phase %0d) drained at node %s after %0d, expected %s port %0d",
                          id, d.word.epoch, d.word.phase_down, torus.label(node), arrival,
                          expected.action.name(), expected.port));
          end else if (!drain_logged(node, d.word)) begin
            fail_at_cycle($sformatf("escape packet %0d drained at node %s without a DRAIN entry",
                                    id, torus.label(node)));
          end
        end
      end
    end
    $display("bench: %0d escape and %0d adaptive heads arrived with epoch %0d after their node took epoch %0d",
             old_arrivals_escape, old_arrivals_adaptive, epoch - 1, epoch);
    $display("bench: %0d escape heads waited across the swap at %0d nodes, %0d of them drained, %0d outcomes checked",
             waiting_escape, waiting_nodes.num(), waiting_drained, outcome_checks);
  endfunction

  function automatic int unsigned escape_heads_seen();
    int unsigned count = 0;
    foreach (monitor[n, p]) if (monitor[n][p] != null) count += monitor[n][p].escape_heads;
    return count;
  endfunction

  // where the undelivered packets were last seen, for a test whose traffic does not drain
  task automatic report_undelivered(int unsigned after);
    int unsigned shown = 0;
    repeat (after) @(posedge clock_if.clk);
    if (scoreboard.outstanding() == 0) return;
    $display("[%0d] bench: %0d packets outstanding, %0d escape hops", current_cycle,
             scoreboard.outstanding(), escape_heads_seen());
    foreach (agr_tb_net_monitor::head_trace[id]) begin
      agr_tb_head_step_t last;
      if (scoreboard.is_finished(id) || shown >= 12) continue;
      last = agr_tb_net_monitor::head_trace[id][$];
      $display("bench: packet %0d last left node %s on port %0d at %0d%s after %0d hops", id,
               torus.label(last.node), last.port, last.cycle, last.escape ? " on escape" : "",
               agr_tb_net_monitor::head_trace[id].size());
      if (shown == 0) begin
        int unsigned node = torus.neighbor(last.node, last.port);
        logic [31:0] value;
        for (int p = 0; p < NumTorusPorts; p++) begin
          if (monitor[node][p] == null) continue;
          host[node].apb.read(RegLinkStatus + 16'(4 * p), value);
          $display("bench: node %s port %0d link status 0x%08h, %0d flits sent, %0d escape heads",
                   torus.label(node), p, value, monitor[node][p].new_flits,
                   monitor[node][p].escape_heads);
        end
      end
      shown++;
    end
  endtask

  task automatic record_hops();
    foreach (monitor[n, p]) if (monitor[n][p] != null) monitor[n][p].trace_heads = 1'b1;
    agr_tb_net_monitor::record_departures = 1'b1;
  endtask

  // an old-epoch packet reaches a node that has already committed the next epoch
  task automatic test_old_epoch();
    int unsigned order[$];
    longint unsigned started;
    longint unsigned sweep_start;
    int epoch;
    protocol = ProtocolUdSel;
    blocked_timeout = 8;
    misroute_limit = 0;
    rate_permille = 250;
    manager_delay = 64;
    bring_up();
    swap_start = new[torus.count];
    swap_done = new[torus.count];
    take_manager();
    exclude_link(0, PortXPlus);
    record_hops();

    slow_sinks();
    start_traffic();
    started = current_cycle;
    repeat (300) @(posedge clock_if.clk);
    write_next_epoch(epoch);

    // a slow sweep, so that escape packets of the old epoch reach nodes that have the new one
    nodes_by_distance(0, order);
    sweep_start = current_cycle;
    commit_in_order(epoch, order, 16);
    manager.close_sweep(epoch, sweep_start);
    full_sinks();
    check_table_epochs(epoch);
    repeat (300) @(posedge clock_if.clk);
    $display("bench: sweep of epoch %0d from %0d to %0d, %0d escape hops in all", epoch,
             sweep_start, manager.commit_cycles[manager.commit_cycles.size()-1],
             escape_heads_seen());
    poll_logs();
    check_swap_hops(epoch, started);
    if (old_arrivals_escape == 0 || old_arrivals_adaptive == 0)
      fail_at_cycle("no escape or no adaptive head arrived with the old epoch after the commit");
    release_manager();
  endtask

  // single-flit packets for a node that stops sinking fill its neighbours, so that heads at the
  // front time out and enter escape
  task automatic back_up(int unsigned target, int unsigned burst);
    hold_sink(target, 1'b1);
    foreach (host[n]) begin
      if (n == target || failed[n]) continue;
      for (int i = 0; i < int'(burst); i++) void'(host[n].send(torus.coord(target), 1));
    end
  endtask

  // undelivered packets for the target whose last hop reached the node on escape a while ago
  function automatic int unsigned escape_waiters_at(int unsigned node, int unsigned target,
                                                    int unsigned waited);
    agr_tb_departure_t last[longint];
    int unsigned count = 0;
    foreach (agr_tb_net_monitor::departures[i]) begin
      agr_tb_departure_t d = agr_tb_net_monitor::departures[i];
      if (d.word.dst == torus.coord(target)) last[d.id] = d;
    end
    foreach (last[id]) begin
      agr_tb_head_step_t step = agr_tb_net_monitor::head_trace[int'(id)][$];
      if (!scoreboard.is_finished(int'(id)) && last[id].word.escape &&
          torus.neighbor(last[id].node_index, step.port) == node &&
          current_cycle >= last[id].cycle + latency + waited)
        count++;
    end
    return count;
  endfunction

  // the oldest packets delivered to a node, injection to the last beat taken
  function automatic void report_ages(int unsigned target);
    agr_tb_packet oldest;
    longint unsigned oldest_age = 0;
    longint unsigned ages[$];
    foreach (host[target].delivered[k]) begin
      agr_tb_packet frame = host[target].delivered[k];
      longint unsigned age = frame.eject_last_cycle - frame.last_accept_cycle;
      ages.push_back(age);
      if (age > oldest_age) begin
        oldest_age = age;
        oldest = frame;
      end
    end
    ages.rsort();
    $display("MEASURED oldest_delivered_age_%s=%0d cycles over %0d packets, tenth oldest %0d",
             torus.label(target), oldest_age, ages.size(), ages.size() > 9 ? ages[9] : 0);
    if (oldest != null) begin
      $display("bench: oldest packet %0d for %s injected at %0d, delivered at %0d", oldest.id,
               torus.label(target), oldest.last_accept_cycle, oldest.eject_last_cycle);
      show_packet(oldest.id);
    end
  endfunction

  // escape heads wait at several nodes when the commit lands
  task automatic test_escape_commit();
    // the new table flags the entry of node 002 at its neighbour 001, which loses its parent
    int unsigned targets[$] = '{2, 21};
    int unsigned burst = 24;
    longint unsigned held;
    longint unsigned held_cycles;
    longint unsigned started;
    longint unsigned committed;
    int epoch;
    void'($value$plusargs("burst=%d", burst));
    protocol = ProtocolUdSel;
    blocked_timeout = 8;
    misroute_limit = 0;
    manager_delay = 64;
    bring_up();
    swap_start = new[torus.count];
    swap_done = new[torus.count];
    take_manager();
    exclude_link(0, PortXPlus);
    record_hops();
    foreach (targets[i]) host[targets[i]].keep_delivered = 1'b1;
    start_traffic();
    started = current_cycle;
    repeat (200) @(posedge clock_if.clk);

    // escape packets back up while the tables are written
    held = current_cycle;
    foreach (targets[i]) back_up(targets[i], burst);
    write_next_epoch(epoch);
    $display("[%0d] bench: %0d escape hops before the commit", current_cycle, escape_heads_seen());
    commit_all(epoch);
    committed = current_cycle;
    check_table_epochs(epoch);

    // the sinks stay held for a while, so that the heads rerouted at the commit still wait
    while (current_cycle < committed + 300) @(posedge clock_if.clk);
    foreach (targets[i]) hold_sink(targets[i], 1'b0);
    held_cycles = current_cycle - held;
    fork
      report_undelivered(1500);
    join_none
    repeat (300) @(posedge clock_if.clk);
    stop_traffic();

    // A packet for a held sink waits out the hold and then every flit sent to that sink. The sink
    // takes at least one beat in max_stall + 1 cycles, and the specification bounds no network
    // rate under this back-up, so the bound is the hold plus that many cycles per flit sent to
    // the busier sink. The window bound stays when it is the larger
    foreach (targets[i]) begin
      longint unsigned flits = burst * (torus.count - 1);
      longint unsigned bound;
      foreach (agr_tb_traffic::sent[id])
        if (agr_tb_traffic::sent[id].dst == torus.coord(targets[i]))
          flits += agr_tb_traffic::sent[id].length;
      bound = held_cycles + (host[targets[i]].sink.max_stall + 1) * flits;
      $display("bench: %0d flits sent to node %s, bound %0d cycles", flits,
               torus.label(targets[i]), bound);
      if (bound > watchdog.age_limit) watchdog.age_limit = bound;
    end

    // the escape channels must empty within the watchdog's age limit of the commit
    wait_delivered(int'(watchdog.age_limit));
    $display("[%0d] bench: commit at %0d, everything delivered %0d cycles after it, %0d escape hops",
             current_cycle, committed, current_cycle - committed, escape_heads_seen());
    $display("MEASURED escape_commit_delivered_after=%0d cycles", current_cycle - committed);
    foreach (targets[i]) report_ages(targets[i]);
    poll_logs();
    check_swap_hops(epoch, started);
    if (waiting_nodes.num() < 2)
      fail_at_cycle($sformatf("escape heads waited across the commit at %0d nodes",
                              waiting_nodes.num()));
    release_manager();
  endtask

  // the same back-up without any table change, released after 750 cycles
  task automatic test_sink_hold();
    int unsigned target = 2;
    blocked_timeout = 8;
    misroute_limit = 0;
    manager_delay = 64;
    bring_up();
    record_hops();
    start_traffic();
    repeat (500) @(posedge clock_if.clk);
    back_up(target, 20);
    repeat (750) @(posedge clock_if.clk);
    hold_sink(target, 1'b0);
    fork
      report_undelivered(1500);
    join_none
    repeat (300) @(posedge clock_if.clk);
    stop_traffic();
    wait_delivered(int'(watchdog.age_limit));
    $display("[%0d] bench: everything delivered, %0d escape hops", current_cycle,
             escape_heads_seen());
  endtask

  // active epochs read back at every node, which may only step by one
  bit sampling_epochs;
  int sampled_epoch[];

  task automatic sample_table_epochs();
    sampled_epoch = new[torus.count];
    foreach (sampled_epoch[n]) sampled_epoch[n] = -1;
    while (sampling_epochs) begin
      fork
        begin
          foreach (host[n]) begin
            automatic int unsigned node = n;
            if (failed[node]) continue;
            fork
              begin
                logic [31:0] value;
                int now;
                host[node].apb.read(RegTableEpoch, value);
                now = int'(value[7:0]);
                if (sampled_epoch[node] >= 0 && now != sampled_epoch[node]) begin
                  if (now != ((sampled_epoch[node] + 1) & 255)) begin
                    fail_at_cycle($sformatf("node %s went from epoch %0d to %0d",
                                            torus.label(node), sampled_epoch[node], now));
                  end
                end
                sampled_epoch[node] = now;
              end
            join_none
          end
          wait fork;
        end
      join
      repeat (50) @(posedge clock_if.clk);
    end
  endtask

  function automatic int unsigned count_events(int unsigned node, agr_event_kind_e kind, int epoch);
    int unsigned count = 0;
    foreach (manager.events[i]) begin
      if (manager.events[i].node_index == node && manager.events[i].kind == kind &&
          int'(manager.events[i].epoch) == (epoch & 255))
        count++;
    end
    return count;
  endfunction

  task automatic try_begin_everywhere(int epoch);
    fork
      begin
        foreach (host[n]) begin
          automatic int unsigned node = n;
          if (failed[node]) continue;
          fork
            manager.try_begin(node, epoch);
          join_none
        end
        wait fork;
      end
    join
  endtask

  // second and third faults in open windows, and begins of a skipped epoch
  task automatic test_no_skip();
    int unsigned probe = 17;
    int first;
    int epoch;
    manager_delay = 64;
    bring_up();
    take_manager();
    sampling_epochs = 1'b1;
    fork
      sample_table_epochs();
    join_none
    start_traffic();
    repeat (200) @(posedge clock_if.clk);
    first = manager.active_epoch;
    fault_and_flood(0, PortXPlus);
    repeat (100) @(posedge clock_if.clk);
    fault_and_flood(10, PortYPlus);
    repeat (100) @(posedge clock_if.clk);
    fault_and_flood(23, PortXMinus);
    wait_manager_work();
    if (manager.noticed_epoch != first + 2) begin
      fail_at_cycle($sformatf("three faults gave notices up to epoch %0d, expected %0d",
                              manager.noticed_epoch, first + 2));
    end

    // the pending epoch two ahead may not be begun, neither before nor beside the ready one
    try_begin_everywhere(first + 2);
    write_next_epoch(epoch);
    manager.try_begin(probe, first + 2);
    commit_all(epoch);
    check_table_epochs(epoch);
    try_begin_everywhere(first + 3);
    write_next_epoch(epoch);
    commit_all(epoch);
    check_table_epochs(epoch);
    sampling_epochs = 1'b0;
    repeat (200) @(posedge clock_if.clk);
    poll_logs();

    foreach (host[n]) begin
      int unsigned expected = (n == probe) ? 2 : 1;
      if (count_events(n, EventBeginRefused, first + 2) != expected ||
          count_events(n, EventBeginRefused, first + 3) != 1) begin
        fail_at_cycle($sformatf("node %s logged %0d and %0d refused begins of epochs %0d and %0d",
                                torus.label(n), count_events(n, EventBeginRefused, first + 2),
                                count_events(n, EventBeginRefused, first + 3), first + 2,
                                first + 3));
      end
    end
    $display("bench: epochs %0d to %0d committed in order, %0d merges logged", first, epoch,
             manager.kind_count[EventMerge]);
    if (manager.kind_count[EventMerge] == 0) fail_at_cycle("the third fault merged nowhere");
    release_manager();
  endtask

  // during the sweep of e+1, a node at e+1 announces a fault on its link to a node still at e
  task automatic test_commit_sweep();
    int unsigned near = 9;
    int unsigned far = 10;
    int unsigned near_port = PortXPlus;
    int unsigned far_port = PortXMinus;
    int unsigned order[$];
    int unsigned looped = 0;
    int unsigned discarded = 0;
    longint unsigned sweep_start;
    longint unsigned cut;
    longint unsigned declared_far = 0;
    longint unsigned chain_start;
    logic [31:0] status;
    int first;
    int epoch;
    manager_delay = 64;
    bring_up();
    swap_start = new[torus.count];
    swap_done = new[torus.count];
    if (torus.neighbor(near, near_port) != far) $fatal(1, "the sweep test needs its two neighbours");
    take_manager();
    start_traffic();
    repeat (200) @(posedge clock_if.clk);
    first = manager.active_epoch;
    fault_and_flood(0, PortXPlus);
    chain_start = flood.declared_cycle;
    repeat (100) @(posedge clock_if.clk);
    fault_and_flood(23, PortYPlus);
    wait_manager_work();
    write_next_epoch(epoch);

    // every node but the far end takes e+1
    foreach (host[n]) if (n != far) order.push_back(n);
    sweep_start = current_cycle;
    commit_in_order(epoch, order, 0);

    // packets on the link in both directions when it is cut, then the far end neither sees loss
    // of signal nor any word from the near end
    for (int i = 0; i < 4; i++) begin
      void'(host[near].send(torus.coord(far)));
      void'(host[far].send(torus.coord(near)));
    end
    repeat (14) @(posedge clock_if.clk);
    channel[far][far_port].cut_kind = agr_tb_phy_channel::CutLossOfSignal;
    channel[far][far_port].cut_cycle = current_cycle;
    channel[near][near_port].cut_kind = agr_tb_phy_channel::CutSilent;
    channel[near][near_port].cut_cycle = current_cycle;
    cut = current_cycle + 1;
    $display("[%0d] bench: link %s port %0d cut, silent towards %s", current_cycle,
             torus.label(near), near_port, torus.label(far));

    // the third fault joins the windows of the first two, and drained packets wait for the last
    // commit of the chain, so the bound grows by the time since the chain's first fault as in
    // the flood test
    watchdog.age_limit += cut - chain_start;
    $display("[%0d] bench: watchdog bound %0d cycles for the chained windows", current_cycle,
             watchdog.age_limit);
    flood.start(cut, '{near, far}, '{int'(torus.coord(near)), int'(torus.coord(far))});
    while (current_cycle < cut + 400) begin
      host[far].apb.read(RegLinkStatus + 16'(4 * far_port), status);
      if (!status[0] && declared_far == 0) declared_far = current_cycle;
      if (declared_far != 0 && flood.complete()) break;
    end
    void'(flood.finish("third fault"));
    $display("[%0d] bench: far end %s down %0d cycles after the cut, cause %0d", current_cycle,
             torus.label(far), declared_far - cut, status[3:2]);
    if (declared_far == 0 || status[3:2] != 2'd3) begin
      fail_at_cycle($sformatf("far end %s did not declare its link by the far-end rule (status 0x%08h)",
                              torus.label(far), status));
    end
    host[far].apb.read_expect(RegTableEpoch, 32'(first), 32'hFF);

    commit_in_order(epoch, '{far}, 0);
    manager.close_sweep(epoch, sweep_start);
    check_table_epochs(epoch);
    while (manager.work_pending()) begin
      write_next_epoch(epoch);
      commit_all(epoch);
      check_table_epochs(epoch);
      poll_logs();
    end
    if (epoch != first + 3) fail_at_cycle($sformatf("epochs ended at %0d, expected %0d", epoch, first + 3));
    repeat (300) @(posedge clock_if.clk);
    poll_logs();

    // the far end took the near end's notice as new and declared with its epoch
    begin
      bit received = 1'b0;
      bit declared = 1'b0;
      foreach (manager.events[i]) begin
        agr_tb_net_event_t entry = manager.events[i];
        agr_control_flit_t notice = FlitWidth'(entry.header);
        if (entry.node_index != far || entry.kind != EventNotice) continue;
        if (entry.info == 1 && notice.origin == torus.coord(near) &&
            notice.origin_port == near_port && int'(entry.epoch) == first + 3)
          received = 1'b1;
        if (entry.info == 0 && entry.port == far_port && int'(entry.epoch) == first + 3 &&
            notice.fault == FaultSoftware)
          declared = 1'b1;
      end
      if (!received || !declared) begin
        fail_at_cycle($sformatf("far end %s: notice of epoch %0d %s, own declaration %s",
                                torus.label(far), first + 3, received ? "taken" : "not taken",
                                declared ? "logged" : "not logged with that epoch"));
      end
    end
    foreach (manager.events[i]) begin
      agr_tb_net_event_t entry = manager.events[i];
      if (entry.kind != EventCut || entry.source >= EventSrcInput) continue;
      if (!((entry.node_index == far && entry.port == far_port) ||
            (entry.node_index == near && entry.port == near_port)))
        continue;
      if ((entry.info & 8) != 0) looped++;
      else discarded++;
    end
    $display("bench: %0d packets looped back and %0d discarded at the two ends", looped, discarded);
    if (discarded != 0 || looped == 0)
      fail_at_cycle("the two ends did not recover every stored packet by the notices");
    release_manager();
  endtask

  // the chain of one packet drained at a node: its escape arrival, the drain, the reinjection,
  // the next departure and the delivery, each from the monitors and the drain unit's channels
  typedef struct {
    bit arrived;
    longint unsigned arrival;
    agr_route_word_t word;
    longint unsigned drained;
    longint unsigned reinjected;
    bit departed;
    agr_route_word_t departure;
  } drain_chain_t;

  function automatic bit drain_chain(longint id, int unsigned node, longint unsigned after,
                                     output drain_chain_t chain);
    agr_tb_departure_t hops[$];
    agr_tb_head_step_t steps[$];
    chain = '{1'b0, 0, '0, 0, 0, 1'b0, '0};
    foreach (drained_heads[i]) begin
      if (drained_heads[i].id == id && drained_heads[i].node_index == node &&
          drained_heads[i].cycle >= after) begin
        chain.drained = drained_heads[i].cycle;
        break;
      end
    end
    if (chain.drained == 0 || !agr_tb_net_monitor::head_trace.exists(int'(id))) return 1'b0;
    foreach (reinjected_heads[k]) begin
      if (reinjected_heads[k].id == id && reinjected_heads[k].node_index == node &&
          reinjected_heads[k].cycle > chain.drained) begin
        chain.reinjected = reinjected_heads[k].cycle;
        break;
      end
    end

    // departures and head steps are recorded together, so the k-th of each is the same hop
    foreach (agr_tb_net_monitor::departures[i])
      if (agr_tb_net_monitor::departures[i].id == id) hops.push_back(agr_tb_net_monitor::departures[i]);
    steps = agr_tb_net_monitor::head_trace[int'(id)];
    if (steps.size() != hops.size()) return 1'b0;
    foreach (hops[k]) begin
      if (hops[k].cycle + latency <= chain.drained) begin
        chain.arrived = torus.neighbor(hops[k].node_index, steps[k].port) == node;
        chain.arrival = hops[k].cycle + latency;
        chain.word = hops[k].word;
      end else begin
        chain.departed = hops[k].node_index == node && chain.reinjected != 0 &&
            hops[k].cycle > chain.reinjected;
        chain.departure = hops[k].word;
        break;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit delivered_reinjected(int unsigned target, longint id);
    for (int k = 0; k < host[target].delivered.size(); k++) begin
      agr_route_word_t word = host[target].delivered[k].beats[0][RouteWordWidth-1:0];
      if (host[target].delivered[k].id == id) return word.reinjected;
    end
    return 1'b0;
  endfunction

  // An escape head of the old epoch waits at node 001 for node 002 when the new table, without
  // link 000-001, is committed. Node 001 then hangs below 002, so its entry for 002 carries the
  // drain flag, and the head is drained there, reinjected and delivered.
  task automatic test_commit_drain();
    int unsigned drain_node = 1;
    int unsigned target = 2;
    int unsigned burst = 24;
    longint unsigned started;
    longint unsigned committed;
    int epoch;
    int entry;
    int route;
    int unsigned chains = 0;
    void'($value$plusargs("burst=%d", burst));
    protocol = ProtocolUdSel;
    blocked_timeout = 8;
    misroute_limit = 0;
    manager_delay = 64;
    bring_up();
    swap_start = new[torus.count];
    swap_done = new[torus.count];
    take_manager();
    route = agr_model_escape_route(int'(torus.coord(drain_node)), int'(torus.coord(target)),
                                   manager.active_epoch & 3, 0, -1);
    if (route[7:6] != EscapeForward || route[2:0] != PortXPlus) begin
      fail_at_cycle($sformatf("model routes escape from 001 to 002 as 0x%03h, not on X+", route));
      return;
    end
    exclude_link(0, PortXPlus);
    record_hops();
    host[target].keep_delivered = 1'b1;
    write_next_epoch(epoch);
    entry = agr_model_entry(epoch, int'(torus.coord(drain_node)), int'(torus.coord(target)),
                            epoch - 1);
    if (!entry[8]) fail_at_cycle($sformatf("model entry of 001 for 002 is 0x%03h, no drain flag", entry));
    started = current_cycle;

    // node 002 stops sinking, 001 fills its link towards it, and then every node sends to it
    hold_sink(target, 1'b1);
    for (int i = 0; i < int'(burst); i++) void'(host[drain_node].send(torus.coord(target), 1));
    repeat (150) @(posedge clock_if.clk);
    back_up(target, burst);

    // the commit comes once escape packets have waited at 001 for a while
    while (escape_waiters_at(drain_node, target, 50) < 2 && current_cycle < started + 3000)
      repeat (20) @(posedge clock_if.clk);
    $display("[%0d] bench: %0d escape packets wait at 001, %0d escape hops before the commit",
             current_cycle, escape_waiters_at(drain_node, target, 50), escape_heads_seen());
    commit_all(epoch);
    committed = current_cycle;
    check_table_epochs(epoch);
    while (current_cycle < committed + 300) @(posedge clock_if.clk);
    hold_sink(target, 1'b0);
    wait_delivered(int'(watchdog.age_limit));
    poll_logs();
    check_swap_hops(epoch, started);

    // every escape head drained at 001 after the commit, step by step
    foreach (drained_heads[i]) begin
      drain_chain_t chain;
      escape_outcome_t expected;
      longint id = drained_heads[i].id;
      if (drained_heads[i].node_index != drain_node || drained_heads[i].cycle < swap_start[drain_node])
        continue;
      void'(drain_chain(id, drain_node, swap_start[drain_node], chain));
      if (!chain.arrived || !chain.word.escape || chain.arrival >= swap_start[drain_node]) continue;
      expected = expect_escape(drain_node, chain.word, epoch, -1);
      $display("bench: packet %0d (epoch %0d, phase %0d) reached 001 at %0d, drained at %0d, reinjected at %0d, left with epoch %0d%s",
               id, chain.word.epoch, chain.word.phase_down, chain.arrival, chain.drained,
               chain.reinjected, chain.departure.epoch, chain.departed ? "" : " (never left)");
      if (chain.word.epoch != EpochWidth'(epoch - 1) || expected.action != HopDrain ||
          expected.reason != HopDrainFlag) begin
        fail_at_cycle($sformatf("packet %0d drained at 001, model gives %s (%s)", id,
                                expected.action.name(), expected.reason.name()));
      end
      if (!drain_logged(drain_node, chain.word))
        fail_at_cycle($sformatf("packet %0d drained at 001 without a DRAIN entry", id));
      if (chain.reinjected == 0 || !chain.departed || !chain.departure.reinjected ||
          chain.departure.epoch != EpochWidth'(epoch)) begin
        fail_at_cycle($sformatf("packet %0d drained at 001 was not reinjected there with epoch %0d",
                                id, epoch));
      end
      if (!delivered_reinjected(target, id))
        fail_at_cycle($sformatf("packet %0d was not delivered to 002 reinjected", id));
      chains++;
    end
    $display("MEASURED commit_drain_chains=%0d", chains);
    if (chains == 0) fail_at_cycle("no escape head waiting at 001 was drained by the commit");
    release_manager();
  endtask

  // an escape packet for the target that has waited at a node other than the target for the
  // given cycles since it arrived there, -1 when there is none
  function automatic longint escape_waiter(int unsigned target, longint only, longint unsigned after,
                                           int unsigned waited, bit down, output int unsigned node,
                                           output agr_route_word_t word);
    agr_tb_departure_t last[longint];
    foreach (agr_tb_net_monitor::departures[i]) begin
      agr_tb_departure_t d = agr_tb_net_monitor::departures[i];
      if (only >= 0 && d.id != only) continue;
      last[d.id] = d;
    end
    foreach (last[id]) begin
      agr_tb_head_step_t step = agr_tb_net_monitor::head_trace[int'(id)][$];
      int unsigned at = torus.neighbor(last[id].node_index, step.port);
      if (scoreboard.is_finished(int'(id)) || !last[id].word.escape || at == target ||
          last[id].cycle < after || current_cycle < last[id].cycle + latency + waited ||
          (down && !last[id].word.phase_down))
        continue;
      node = at;
      word = last[id].word;
      return id;
    end
    return -1;
  endfunction

  // cuts the link on which the waiting packet's escape route leaves its node, and requires the
  // packet to be drained there
  task automatic drain_by_cut(longint id, int unsigned node, int unsigned target,
                              agr_route_word_t word, output bit done);
    int route = agr_model_escape_route(int'(torus.coord(node)), int'(torus.coord(target)),
                                       int'(word.epoch), int'(word.phase_down), -1);
    int unsigned port = route[2:0];
    int unsigned far;
    int outcome;
    longint unsigned declared;
    longint unsigned start;
    done = 1'b0;
    if (route[7:6] != EscapeForward || port >= NumTorusPorts) begin
      fail_at_cycle($sformatf("model gives packet %0d at node %s no escape port (0x%03h)", id,
                              torus.label(node), route));
      return;
    end
    far = torus.neighbor(node, port);
    if (cut_count.size() == 0) cut_count = new[torus.count];
    if (cut_count[node] >= 2 || cut_count[far] >= 2 || channel[node][port].cut_cycle != 0) begin
      fail_at_cycle($sformatf("link %s port %0d may not be cut", torus.label(node), port));
      return;
    end
    outcome = agr_model_escape_route(int'(torus.coord(node)), int'(torus.coord(target)),
                                     int'(word.epoch), int'(word.phase_down),
                                     agr_model_live_ports(int'(torus.coord(node))) & ~(1 << port));
    if (outcome[7:6] != EscapeDrain || outcome[11:8] != ReasonPortDown)
      fail_at_cycle($sformatf("model does not drain packet %0d at node %s with port %0d down (0x%03h)",
                              id, torus.label(node), port, outcome));
    cut_count[node]++;
    cut_count[far]++;
    $display("[%0d] bench: packet %0d (epoch %0d, phase %0d) waits at node %s for port %0d",
             current_cycle, id, word.epoch, word.phase_down, torus.label(node), port);
    cut_link(node, port, 1'b1, declared);
    start = current_cycle;
    while (current_cycle < start + 500) begin
      @(posedge clock_if.clk);
      foreach (drained_heads[i]) begin
        if (drained_heads[i].id == id && drained_heads[i].node_index == node &&
            drained_heads[i].cycle >= start)
          done = 1'b1;
      end
      if (done) break;
    end
    if (!done) fail_at_cycle($sformatf("packet %0d not drained at node %s", id, torus.label(node)));
  endtask

  // One escape packet for a held sink is drained twice, by a fault on the port it waits for, then
  // after its reinjection by a fault on the next port it waits for, preferably once it has taken
  // a down channel so that its third path may go up again. The target is the node farthest from
  // the root, which escape packets reach on down channels
  task automatic test_drain_twice();
    int unsigned target = 26;
    int unsigned burst = 24;
    int unsigned first_node;
    int unsigned second_node;
    int epoch;
    longint id;
    longint unsigned start;
    longint unsigned one_window;
    agr_route_word_t word;
    bit done;
    protocol = ProtocolUdSel;
    blocked_timeout = 8;
    misroute_limit = 0;
    manager_delay = 100;
    void'($value$plusargs("burst=%d", burst));
    void'($value$plusargs("target=%d", target));
    bring_up();
    take_manager();
    record_hops();
    host[target].keep_delivered = 1'b1;

    // Packets for the target wait while its sink is held. Each phase below has its own limit: two
    // searches of 2,000 cycles, two drains of 500, a drain-out of 5,000, a back-up of 300 and two
    // manager reactions of 3,000 with a table write of about 900. A packet may be that much older
    // than one window allows
    one_window = watchdog.age_limit;
    watchdog.age_limit = one_window + 2 * (2000 + 500 + 3000 + 900) + 5000 + 300;
    back_up(target, burst);
    start = current_cycle;
    do begin
      repeat (10) @(posedge clock_if.clk);
      id = escape_waiter(target, -1, 0, 60, 1'b0, first_node, word);
    end while (id < 0 && current_cycle < start + 2000);
    if (id < 0) begin
      fail_at_cycle("no escape packet waited for the held sink");
      release_manager();
      return;
    end
    drain_by_cut(id, first_node, target, word, done);
    if (!done) begin
      release_manager();
      return;
    end

    // everything else is delivered, then the target's neighbours fill its inputs again before the
    // commit, so that the reinjected packet finds the sink held behind a free escape path
    hold_sink(target, 1'b0);
    start = current_cycle;
    begin
      longint unsigned settled = current_cycle;
      int unsigned left = scoreboard.outstanding();
      while (current_cycle < settled + 300 && current_cycle < start + 5000) begin
        @(posedge clock_if.clk);
        if (scoreboard.outstanding() != left) begin
          left = scoreboard.outstanding();
          settled = current_cycle;
        end
      end
      $display("[%0d] bench: %0d packets wait for the commit", current_cycle, left);
    end
    hold_sink(target, 1'b1);
    for (int p = 0; p < NumTorusPorts; p++) begin
      int unsigned near = torus.neighbor(target, p);
      if (channel[target][p].cut_cycle != 0) continue;
      for (int i = 0; i < int'(burst); i++) void'(host[near].send(torus.coord(target), 1));
    end
    repeat (300) @(posedge clock_if.clk);
    wait_manager_work();
    write_next_epoch(epoch);
    commit_all(epoch);

    // a wait after a down hop is taken when one comes within 600 cycles, any wait after that
    start = current_cycle;
    do begin
      repeat (10) @(posedge clock_if.clk);
    end while (escape_waiter(target, id, start, 60, current_cycle < start + 600, second_node,
                             word) != id && current_cycle < start + 2000);
    if (escape_waiter(target, id, start, 60, 1'b0, second_node, word) != id) begin
      fail_at_cycle($sformatf("packet %0d did not wait on the escape channel after its reinjection",
                              id));
      show_packet(int'(id));
      hold_sink(target, 1'b0);
      release_manager();
      return;
    end
    drain_by_cut(id, second_node, target, word, done);
    wait_manager_work();
    hold_sink(target, 1'b0);
    write_next_epoch(epoch);
    commit_all(epoch);
    wait_delivered();
    show_packet(int'(id));

    // escape hops by path, a down hop carrying phase_down
    begin
      longint unsigned second = 0;
      bit down_before = 1'b0;
      bit up_after = 1'b0;
      foreach (reinjected_heads[i]) if (reinjected_heads[i].id == id) second = reinjected_heads[i].cycle;
      foreach (agr_tb_net_monitor::departures[i]) begin
        agr_tb_departure_t d = agr_tb_net_monitor::departures[i];
        if (d.id != id || !d.word.escape) continue;
        if (d.cycle < second && d.word.reinjected && d.word.phase_down) down_before = 1'b1;
        if (d.cycle > second && !d.word.phase_down) up_after = 1'b1;
      end
      $display("bench: packet %0d %s down hop on its second path and %s up hop on its third",
               id, down_before ? "took a" : "took no", up_after ? "took an" : "took no");
    end
    $display("MEASURED drain_twice_reinjections=%0d", agr_model_sb_restarts(id));
    if (agr_model_sb_restarts(id) != 2)
      fail_at_cycle($sformatf("packet %0d reinjected %0d times", id, agr_model_sb_restarts(id)));
    if (!delivered_reinjected(target, id))
      fail_at_cycle($sformatf("packet %0d was not delivered reinjected", id));
    release_manager();
  endtask

  // random faults, protocol, time-out, sink backpressure and bit errors on fixed seeds

  typedef enum int {
    FaultLink,
    FaultOneWay,
    FaultNode
  } random_fault_e;

  // a link with both directions still up whose two ends keep at least three live links
  function automatic void pick_fresh_link(output int unsigned node, output int unsigned port);
    if (cut_count.size() == 0) cut_count = new[torus.count];
    forever begin
      int unsigned far;
      node = random.range(0, torus.count - 1);
      port = random.range(0, NumTorusPorts - 1);
      if (!torus.port_used(port) || failed[node]) continue;
      far = torus.neighbor(node, port);
      if (failed[far] || channel[node][port].cut_cycle != 0 || channel[far][port^1].cut_cycle != 0)
        continue;
      if (cut_count[node] >= 2 || cut_count[far] >= 2) continue;
      cut_count[node]++;
      cut_count[far]++;
      return;
    end
  endfunction

  task automatic random_link_fault(bit one_way, output longint unsigned declared);
    int unsigned node;
    int unsigned port;
    pick_fresh_link(node, port);
    cut_link(node, port, !one_way, declared);
  endtask

  // the node stops sending, traffic avoids it, and every one of its links is cut in one cycle
  task automatic fail_node(int unsigned victim);
    failed[victim] = 1'b1;
    manager.failed[victim] = 1'b1;
    traffic[victim].enabled = 1'b0;
    void'(host[victim].source.flush());
    foreach (traffic[n]) traffic[n].set_destinations(torus, failed);
    @(posedge clock_if.clk);
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (!torus.port_used(p)) continue;
      channel[victim][p].cut_cycle = current_cycle;
      channel[torus.neighbor(victim, p)][p^1].cut_cycle = current_cycle;
    end
  endtask

  // every link of the node goes down, and packets for, from or through it are excused at the end
  int random_victim = -1;

  task automatic random_node_fault(output longint unsigned declared);
    int unsigned victim;
    if (cut_count.size() == 0) cut_count = new[torus.count];
    victim = random.range(0, torus.count - 1);
    fail_node(victim);
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (torus.port_used(p)) cut_count[torus.neighbor(victim, p)]++;
    end
    declared = current_cycle + 1;
    random_victim = int'(victim);
    $display("[%0d] bench: node %s fails", current_cycle, torus.label(victim));
    fork
      unwatch_touched(victim);
    join_none
  endtask

  task automatic random_fault(random_fault_e kind, output longint unsigned declared);
    case (kind)
      FaultLink: random_link_fault(1'b0, declared);
      FaultOneWay: random_link_fault(1'b1, declared);
      default: random_node_fault(declared);
    endcase
  endtask

  task automatic test_random();
    random_fault_e first_kind;
    random_fault_e second_kind;
    longint unsigned first_declared;
    longint unsigned second_declared;
    longint unsigned committed;
    int unsigned reinjected_before;
    int unsigned commits_before;
    int unsigned excused = 0;
    int unsigned errors_injected = 0;
    string sinks = "";
    agr_tb_random setting_draw = new("protocol setting");
    if (!$test$plusargs("protocol=")) begin
      protocol = agr_protocol_e'(random.range(0, 3));
      automatic_setting = setting_draw.chance(1, 5);
    end
    if (!$test$plusargs("timeout=")) blocked_timeout = random.chance(1, 2) ? 32 : 64;
    if (!$test$plusargs("rate=")) rate_permille = random.range(100, 250);
    if (automatic_setting) draw_selection(setting_draw);
    manager_delay = 300;
    if (!$test$plusargs("source=")) begin
      agr_tb_random source_draw = new("table source");
      hardware_source = source_draw.chance(1, 2);
    end
    first_kind = random_fault_e'(random.range(0, 2));
    second_kind = random_fault_e'(random.range(0, 1));
    bring_up();
    $display("bench: random run, protocol %s, time-out %0d, %0d permille, faults %s then %s, %s tables",
             automatic_setting ? "automatic" : protocol.name(), blocked_timeout, rate_permille,
             first_kind.name(), second_kind.name(), hardware_source ? "hardware" : "software");
    drain_checks = 1'b1;
    replay_allowance = 64;
    if (automatic_setting) begin
      start_automatic();
    end else begin
      start_window_watch();
      if (protocol == ProtocolThrottle)
        foreach (host[n]) host[n].apb.write(RegThrottle, (32'd2 << 16) | 32'd100);
    end
    foreach (host[n]) begin
      host[n].sink.ready_percent = random.range(50, 100);
      host[n].sink.max_stall = random.range(1, 12);
      sinks = {sinks, $sformatf(" %0d/%0d", host[n].sink.ready_percent, host[n].sink.max_stall)};
    end
    $display("bench: sink ready percent and longest stall per node:%s", sinks);
    foreach (channel[n, p]) if (channel[n][p] != null) channel[n][p].set_error_rate(1, 10000);
    record_hops();
    start_traffic();

    // two intervals, so that the class of the first window is taken from one full of traffic
    if (automatic_setting) repeat (2 << selection.log2_length) @(posedge clock_if.clk);
    repeat (random.range(200, 600)) @(posedge clock_if.clk);
    random_fault(first_kind, first_declared);
    wait_commits(2);
    if (manager.commits < 2) return;

    // the ends of a node fault may announce two epochs, and reinjection starts after the last
    while (manager.active_epoch < manager.noticed_epoch) @(posedge clock_if.clk);
    committed = manager.commit_cycles[manager.commit_cycles.size()-1];

    // the second fault lands once packets drained in the first window are being reinjected
    reinjected_before = 0;
    foreach (reinjected_heads[i]) reinjected_before += reinjected_heads[i].cycle < committed;
    while (current_cycle < committed + 400 && reinjected_heads.size() == reinjected_before)
      @(posedge clock_if.clk);
    repeat (random.range(0, 40)) @(posedge clock_if.clk);
    $display("[%0d] bench: %0d reinjections since the commit at %0d", current_cycle,
             reinjected_heads.size() - reinjected_before, committed);
    random_fault(second_kind, second_declared);

    // A packet drained in the first window is reinjected after its commit and may be drained in
    // the second, so it waits for the second commit. It was born no earlier than one window bound
    // before the first declaration allows, so the bound grows by the time between the two.
    watchdog.age_limit += second_declared - first_declared;
    $display("[%0d] bench: watchdog bound %0d cycles", current_cycle, watchdog.age_limit);
    commits_before = manager.commits;
    repeat (300) @(posedge clock_if.clk);
    manager.wait_idle();
    if (manager.commits == commits_before) fail_at_cycle("no commit after the second fault");
    repeat (300) @(posedge clock_if.clk);
    stop_traffic();
    if (random_victim >= 0) repeat (2000) @(posedge clock_if.clk);
    foreach (channel[n, p]) begin
      if (channel[n][p] == null) continue;
      errors_injected += channel[n][p].errors_injected;
    end
    $display("bench: %0d words corrupted, %0d drained heads, %0d reinjections", errors_injected,
             drained_heads.size(), reinjected_heads.size());
    if (errors_injected == 0) fail_at_cycle("no bit error was injected");
    // a packet still queued at the failed node's source never reached the scoreboard
    if (random_victim >= 0) begin
      foreach (agr_tb_traffic::sent[id]) begin
        if (!scoreboard.is_expected(id) || scoreboard.is_finished(id) ||
            !touches(agr_tb_traffic::sent[id], random_victim))
          continue;
        scoreboard.excuse(agr_tb_traffic::sent[id], int'(torus.coord(random_victim)));
        excused++;
      end
      $display("bench: %0d packets excused for the failed node", excused);
    end
    if (automatic_setting) check_all_choices();
  endtask

  // every head of one packet seen on a link, drained or reinjected, for a diagnosis
  function automatic void show_packet(int unsigned id);
    if (agr_tb_net_monitor::head_trace.exists(id)) begin
      agr_tb_head_step_t steps[$] = agr_tb_net_monitor::head_trace[id];
      foreach (steps[i]) begin
        agr_tb_head_step_t step = steps[i];
        $display("bench: packet %0d left node %s on port %0d at %0d%s", id, torus.label(step.node),
                 step.port, step.cycle, step.escape ? " on escape" : "");
      end
    end
    foreach (drained_heads[i]) if (drained_heads[i].id == id)
      $display("bench: packet %0d drained at node %s at %0d", id,
               torus.label(drained_heads[i].node_index), drained_heads[i].cycle);
    foreach (reinjected_heads[i]) if (reinjected_heads[i].id == id)
      $display("bench: packet %0d reinjected at node %s at %0d", id,
               torus.label(reinjected_heads[i].node_index), reinjected_heads[i].cycle);
  endfunction


  // automatic setting

  // every node in the automatic setting, with the throttle of the manual protocol
  task automatic start_automatic();
    $display("bench: automatic setting, intervals of 2^%0d cycles, load thresholds %0d and %0d flits, severity thresholds %0d and %0d notices, policy 0x%05h",
             selection.log2_length, selection.load_medium, selection.load_high, selection.moderate,
             selection.severe, selection.policy);
    start_window_watch();
    start_selection();
    write_selection();
    foreach (host[n]) host[n].apb.write(RegThrottle, (32'd2 << 16) | 32'd100);
  endtask

  // Under uniform traffic every node counts about the same load, so the thresholds are set at a
  // third and two thirds of the counts of one interval to put nodes in every class. The next
  // interval is the first that is classed with them.
  task automatic split_load_classes();
    agr_tb_load_counter load = agr_tb_net_monitor::load;
    int counts[$];
    int sorted[$];
    repeat (2 << selection.log2_length) @(posedge clock_if.clk);
    for (int unsigned n = 0; n < torus.count; n++) counts.push_back(load.last_count(n, current_cycle));
    sorted = counts;
    sorted.sort();
    selection.load_medium = sorted[torus.count / 3];
    selection.load_high = sorted[2 * torus.count / 3];
    if (selection.load_high <= selection.load_medium) selection.load_high = selection.load_medium + 1;
    $display("[%0d] bench: load thresholds %0d and %0d flits, counts %p", current_cycle,
             selection.load_medium, selection.load_high, counts);
    foreach (host[n]) begin
      host[n].apb.write(RegLoadMedium, 32'(selection.load_medium));
      host[n].apb.write(RegLoadHigh, 32'(selection.load_high));
    end
    repeat ((1 << selection.log2_length) + (1 << selection.log2_length) / 4)
      @(posedge clock_if.clk);
  endtask

  // each live node's logged choices, window by window, and the last protocol of each node
  function automatic void show_choices();
    string names[4] = '{"static", "ud-sel", "throttle", "fa-sel"};
    int unsigned chosen[4] = '{0, 0, 0, 0};
    for (int unsigned n = 0; n < torus.count; n++) begin
      int choices[$];
      int ports[$];
      string text = "";
      if (failed[n]) continue;
      selector_choices(n, choices, ports);
      foreach (choices[i]) begin
        text = {text, (ports[i] == 0 && i > 0) ? ";" : "", (ports[i] != 0) ? " then" : "",
                $sformatf(" %s (class %0d, severity %0d)", names[choices[i][1:0]], choices[i][3:2],
                          choices[i][5:4])};
      end
      if (choices.size() != 0) chosen[choices[$][1:0]]++;
      $display("bench: node %s chose%s", torus.label(n), text);
    end
    $display("MEASURED select_last_protocol static=%0d udsel=%0d throttle=%0d fasel=%0d", chosen[0],
             chosen[1], chosen[2], chosen[3]);
  endfunction

  // K acts from the cycle after the write's access phase, which ends at the edge the write
  // returns on, and the next interval starts a cycle later
  task automatic start_selection();
    agr_tb_load_counter load = new();
    agr_tb_net_monitor::load = load;
    for (int unsigned n = 0; n < torus.count; n++) load.reset_node(n, reset[n].release_cycle + 2, 10);
    foreach (host[n]) begin
      host[n].apb.write(RegProtocol, 32'h10);
      host[n].apb.write(RegLoadInterval, 32'(selection.log2_length));
      // a write of the K in force leaves the intervals from reset running
      if (load.log2_length(n) != selection.log2_length)
        load.change(n, current_cycle, selection.log2_length);
    end
  endtask

  task automatic write_selection();
    foreach (host[n]) begin
      host[n].apb.write(RegLoadMedium, 32'(selection.load_medium));
      host[n].apb.write(RegLoadHigh, 32'(selection.load_high));
      host[n].apb.write(RegSeverityThreshold, 32'((selection.severe << 8) | selection.moderate));
      host[n].apb.write(RegProtocolPolicy, 32'(selection.policy));
    end
  endtask

  // Load thresholds around the flits that leave a node in one interval at the drawn rate, taking
  // about 2.5 hops and the ejection for each flit offered.
  function automatic void draw_selection(agr_tb_random draw);
    int unsigned estimate;
    selection.log2_length = draw.range(8, 10);
    selection.moderate = draw.range(1, 4);
    selection.severe = draw.range(selection.moderate, 7);
    selection.policy = draw.word() & 32'h3FFFF;
    estimate = rate_permille * (1 << selection.log2_length) * 7 / 2000;
    selection.load_medium = draw.range(estimate / 2, estimate * 3 / 2);
    selection.load_high = draw.range(selection.load_medium + 1, selection.load_medium + estimate);
  endfunction

  function automatic void selector_choices(int unsigned n, output int choices[$], output int ports[$]);
    foreach (manager.events[i])
      if (manager.events[i].node_index == n && manager.events[i].source == SelectorSource) begin
        choices.push_back(int'(manager.events[i].info));
        ports.push_back(int'(manager.events[i].port));
      end
  endfunction

  // One window's choices at one node against the model, for every pair of facts at the opening
  // and at the last choice that the bench cannot tell apart. The class is that of the interval
  // that had ended three cycles before the opening. Returns 0 when the window opened within a
  // few cycles of an interval's end, where the bench's cycle of the opening is not exact enough
  // to name the interval, and then only the severity and the policy lookups are checked.
  function automatic bit check_window_choices(int unsigned n, longint opened, int choices[$],
                                              int ports[$], select_facts_t openings[$],
                                              select_facts_t lasts[$], output int expected);
    agr_tb_load_counter load = agr_tb_net_monitor::load;
    longint unsigned from;
    longint unsigned to;
    longint past_end;
    longint length = longint'(1) << selection.log2_length;
    int count = load.last_count(n, longint'(opened) - 2);
    int firsts[$];
    int finals[$];
    bit matched = 1'b0;
    bit severity_matched = 1'b0;
    if (load.last_interval(n, longint'(opened) - 2, from, to)) past_end = longint'(opened) - longint'(to);
    else past_end = longint'(opened) - longint'(load.interval_start(n, opened));

    foreach (openings[i]) begin
      foreach (lasts[j]) begin
        int first;
        int last;
        void'(agr_model_window_latch(int'(n), int'(selection.load_medium), int'(selection.load_high),
                                     int'(selection.moderate), int'(selection.severe),
                                     int'(selection.policy)));
        first = agr_model_window_open(int'(n), count, openings[i].notices,
                                      int'(openings[i].local_down), openings[i].pending);
        last = agr_model_window_event(int'(n), lasts[j].notices, int'(lasts[j].local_down),
                                      lasts[j].pending);
        if (last < 0) last = first;
        firsts.push_back(first);
        finals.push_back(last);
      end
    end
    expected = finals[0];

    // the policy's cell for each choice, one class, and severity rising at each later choice
    foreach (choices[i]) begin
      if (choices[i][1:0] != agr_model_policy(int'(selection.policy), int'(choices[i][3:2]),
                                              int'(choices[i][5:4])) ||
          (i > 0 && (choices[i][3:2] != choices[0][3:2] || choices[i][5:4] <= choices[i-1][5:4] ||
                     ports[i] != 1)))
        fail_at_cycle($sformatf("node %s: choices %p at ports %p break the policy 0x%05h or the order of rises",
                                torus.label(n), choices, ports, selection.policy));
    end

    if (past_end < 6 || past_end > length - 6) begin
      $display("[%0d] bench: node %s opened %0d cycles after an interval ended, class not checked",
               current_cycle, torus.label(n), past_end);
      foreach (finals[i]) severity_matched |= choices[$][5:4] == finals[i][5:4];
      if (!severity_matched)
        fail_at_cycle($sformatf("node %s: last choice 0x%02h, expected severity %0d",
                                torus.label(n), choices[$], finals[0][5:4]));
      return 1'b0;
    end
    foreach (firsts[i]) matched |= choices[0] == firsts[i] && choices[$] == finals[i];
    if (!matched || ports[0] != 0 || choices.size() > 3)
      fail_at_cycle($sformatf("node %s: choices %p at ports %p, expected first 0x%02h and last 0x%02h of %0d pairs (load %0d, notices %0d and %0d, local %0d and %0d, pending %0d and %0d)",
                              torus.label(n), choices, ports, firsts[0], finals[0], firsts.size(),
                              count, openings[0].notices, lasts[0].notices,
                              openings[0].local_down, lasts[0].local_down, openings[0].pending,
                              lasts[0].pending));
    return 1'b1;
  endfunction

  // A declaration's notice leaves on the first live port within this many cycles of its record.
  localparam longint OwnNoticeDelay = 64;

  // Every window of every live node against the model. A notice from another node counts in the
  // window whose epochs it is ahead of, at the opening when it reached the node more than two
  // cycles before, and otherwise at a rise. A node's own declaration is seen only by its notice
  // on the links, after the controller recorded it, so a declaration whose notice left between
  // the opening and OwnNoticeDelay cycles after it may lie on either side of the opening. A
  // notice that reaches the node within six cycles of the close may come too late for a choice.
  function automatic void check_all_choices();
    int unsigned exact = 0;
    int unsigned alternatives = 0;
    int unsigned edges = 0;
    int unsigned late_windows = 0;
    int unsigned classes[3] = '{0, 0, 0};
    for (int unsigned n = 0; n < torus.count; n++) begin
      int choices[$];
      int ports[$];
      int starts[$];
      longint unsigned arrivals[int unsigned];
      int unsigned active = manager.register_epoch(first_epoch);
      int id = int'(torus.coord(n));
      if (failed[n]) begin
        $display("bench: node %s failed, its choices are not checked", torus.label(n));
        continue;
      end
      selector_choices(n, choices, ports);
      foreach (ports[i]) if (ports[i] == 0) starts.push_back(i);
      if (starts.size() != window_starts[n].size() || window_ends[n].size() != starts.size() ||
          (choices.size() != 0 && ports[0] != 0)) begin
        fail_at_cycle($sformatf("node %s: %0d windows opened and %0d closed, %0d openings logged, %0d events lost",
                                torus.label(n), window_starts[n].size(), window_ends[n].size(),
                                starts.size(), manager.node_lost[n]));
        continue;
      end

      arrivals.delete();
      if (agr_tb_net_monitor::delivered.exists(n)) arrivals = agr_tb_net_monitor::delivered[n];
      for (int w = 0; w < window_starts[n].size(); w++) begin
        longint opened = window_starts[n][w];
        longint closed = window_ends[n][w];
        int group[$];
        int group_ports[$];
        int stop = (w + 1 < starts.size()) ? starts[w+1] : choices.size();
        int notices = 0;
        int rises = 0;
        int late = 0;
        int open_ahead = 1;
        int sure_ahead = 1;
        int late_ahead = 1;
        int own_ahead = 0;
        longint unsigned own_sent = '1;
        bit own_before;
        bit own_after;
        select_facts_t openings[$];
        select_facts_t lasts[$];
        int expected;
        for (int i = starts[w]; i < stop; i++) begin
          group.push_back(choices[i]);
          group_ports.push_back(ports[i]);
        end

        foreach (arrivals[key]) begin
          longint arrival = longint'(arrivals[key]);
          int ahead = int'(((key >> 16) - active) & 255);
          if (int'((key >> 3) & 12'hfff) == id || ahead < 1 || ahead > 127 || arrival > closed + 2)
            continue;
          if (arrival + 2 < opened) begin
            notices++;
            if (ahead > open_ahead) open_ahead = ahead;
          end else if (arrival + 6 <= closed) begin
            rises++;
          end else begin
            late++;
            if (ahead > late_ahead) late_ahead = ahead;
            continue;
          end
          if (ahead > sure_ahead) sure_ahead = ahead;
        end
        foreach (agr_tb_net_monitor::notice_first[key]) begin
          int ahead = int'(((key >> 16) - active) & 255);
          if (int'((key >> 3) & 12'hfff) != id || ahead < 1 || ahead > 127 ||
              longint'(agr_tb_net_monitor::notice_first[key]) > closed)
            continue;
          if (ahead > own_ahead) own_ahead = ahead;
          if (agr_tb_net_monitor::notice_first[key] < own_sent)
            own_sent = agr_tb_net_monitor::notice_first[key];
        end
        if (own_ahead > sure_ahead) sure_ahead = own_ahead;
        own_before = own_ahead > 0 && longint'(own_sent) + 1 < opened;
        own_after = own_ahead > 0 && longint'(own_sent) > opened + OwnNoticeDelay;

        if (own_ahead == 0 || own_after || (notices > 0 && !own_before))
          openings.push_back('{notices, 1'b0, open_ahead});
        if (own_ahead > 0 && !own_after)
          openings.push_back('{notices, 1'b1, (own_ahead > open_ahead) ? own_ahead : open_ahead});
        lasts.push_back('{notices + rises, own_ahead > 0, sure_ahead});
        if (late > 0) begin
          lasts.push_back('{notices + rises + late, own_ahead > 0,
                            (late_ahead > sure_ahead) ? late_ahead : sure_ahead});
          late_windows++;
        end
        if (group.size() == 0) begin
          fail_at_cycle($sformatf("node %s: window opened at %0d logged no choice", torus.label(n),
                                  opened));
        end else if (!check_window_choices(n, opened, group, group_ports, openings, lasts,
                                           expected)) begin
          edges++;
        end else begin
          if (openings.size() * lasts.size() == 1) begin
            exact++;
          end else begin
            alternatives++;
            $display("bench: node %s window from %0d to %0d checked against %0d openings and %0d last choices%s%s",
                     torus.label(n), opened, closed, openings.size(), lasts.size(),
                     openings.size() > 1 ? ", own declaration on either side of the opening" : "",
                     lasts.size() > 1 ? ", notices near the close" : "");
          end
          classes[expected[3:2]]++;
        end
        active = (active + ((late_ahead > sure_ahead) ? late_ahead : sure_ahead)) & 255;
      end
    end
    $display("MEASURED select_windows_exact=%0d alternatives=%0d interval_edge=%0d late_notices=%0d",
             exact, alternatives, edges, late_windows);
    $display("MEASURED select_classes=%0d/%0d/%0d drains=%0d", classes[0], classes[1], classes[2],
             check_selected_drains());
  endfunction

  // drains by the window's protocol only at nodes that chose static or fa-sel
  function automatic int unsigned check_selected_drains();
    int unsigned total = 0;
    for (int unsigned n = 0; n < torus.count; n++) begin
      bit draining = 1'b0;
      int unsigned drains = 0;
      foreach (manager.events[i]) begin
        if (manager.events[i].node_index != n) continue;
        if (manager.events[i].source == SelectorSource &&
            (manager.events[i].info[1:0] == ProtocolStatic ||
             manager.events[i].info[1:0] == ProtocolFaSel))
          draining = 1'b1;
        if (manager.events[i].kind == EventDrain && manager.events[i].source < EventSrcInject &&
            manager.events[i].info[4])
          drains++;
      end
      total += drains;
      if (drains != 0 && !draining)
        fail_at_cycle($sformatf("node %s drained %0d packets by the window's protocol in ud-sel or throttle",
                                torus.label(n), drains));
    end
    return total;
  endfunction

  // Use case 1 in the automatic setting. The nodes around a hot spot send at twice the
  // rate of the others, and the load thresholds are set from the bench's own counts so that about
  // a third of the nodes fall in each class. Each node's choices must be those of the model from
  // its count at its interfaces in the last interval before its window opened and from the
  // notices delivered to it, and neighbouring nodes must run different protocols.
  task automatic test_select_hot_spot();
    agr_tb_load_counter load;
    int unsigned hot;
    int unsigned node;
    int unsigned port;
    int unsigned far;
    int counts[$];
    int sorted[$];
    int unsigned medium_flits;
    int unsigned high_flits;
    int expected[MaxNodes];
    int seen[MaxNodes];
    int unsigned checked = 0;
    int unsigned skipped = 0;
    int unsigned differing = 0;
    int unsigned classes[3] = '{0, 0, 0};
    int unsigned window_drains = 0;
    int unsigned fault_epoch;
    manager_delay = 1000;
    bring_up();
    start_selection();
    load = agr_tb_net_monitor::load;

    // hot spot
    hot = random.range(0, torus.count - 1);
    foreach (traffic[n]) traffic[n].rate_permille = rate_permille;
    traffic[hot].rate_permille = 2 * rate_permille;
    for (int p = 0; p < NumTorusPorts; p++)
      if (torus.port_used(p)) traffic[torus.neighbor(hot, p)].rate_permille = 2 * rate_permille;
    start_window_watch();
    record_hops();
    drain_checks = 1'b1;
    start_traffic();
    repeat (2 << SelectLog2) @(posedge clock_if.clk);

    // thresholds at the thirds of the counts of the last interval
    for (int unsigned n = 0; n < torus.count; n++) counts.push_back(load.last_count(n, current_cycle));
    sorted = counts;
    sorted.sort();
    medium_flits = sorted[torus.count / 3];
    high_flits = sorted[2 * torus.count / 3];
    if (high_flits <= medium_flits) high_flits = medium_flits + 1;
    $display("[%0d] bench: hot spot %s, load thresholds %0d and %0d, counts %p", current_cycle,
             torus.label(hot), medium_flits, high_flits, counts);
    foreach (host[n]) begin
      host[n].apb.write(RegLoadMedium, 32'(medium_flits));
      host[n].apb.write(RegLoadHigh, 32'(high_flits));
    end
    selection.load_medium = medium_flits;
    selection.load_high = high_flits;
    repeat ((1 << SelectLog2) + (1 << SelectLog2) / 4) @(posedge clock_if.clk);

    pick_link(node, port);
    far = torus.neighbor(node, port);
    fault_epoch = manager.active_epoch + 1;
    fault_and_flood(node, port);
    wait_commits(2);
    repeat (200) @(posedge clock_if.clk);
    stop_traffic();
    wait_delivered();

    // each node's choices against the model
    for (int unsigned n = 0; n < torus.count; n++) begin
      longint opened = window_opened[n];
      int unsigned notices = 0;
      int unsigned notices_later = 0;
      int choices[$];
      int ports[$];
      select_facts_t openings[$];
      select_facts_t lasts[$];
      longint unsigned arrivals[int unsigned];
      bit local_port = n == node || n == far;
      expected[n] = -1;
      seen[n] = -1;
      selector_choices(n, choices, ports);
      if (opened < 0) begin
        fail_at_cycle($sformatf("node %s opened no window", torus.label(n)));
        continue;
      end
      if (choices.size() == 0) begin
        fail_at_cycle($sformatf("node %s logged no choice", torus.label(n)));
        continue;
      end
      seen[n] = choices[$];

      // notices of the fault delivered before the opening and after it
      arrivals.delete();
      if (agr_tb_net_monitor::delivered.exists(n)) arrivals = agr_tb_net_monitor::delivered[n];
      foreach (arrivals[key]) begin
        if ((key >> 16) != (fault_epoch & 255) || ((key >> 3) & 12'hfff) == int'(torus.coord(n)))
          continue;
        if (arrivals[key] + 2 < opened) notices++;
        else notices_later++;
      end

      openings.push_back('{int'(notices), local_port, 1});
      lasts.push_back('{int'(notices + notices_later), local_port, 1});
      if (check_window_choices(n, opened, choices, ports, openings, lasts, expected[n])) checked++;
      else skipped++;
    end
    window_drains = check_selected_drains();

    // neighbours running different protocols in the one window
    for (int unsigned n = 0; n < torus.count; n++)
      for (int p = 0; p < NumTorusPorts; p += 2)
        if (torus.port_used(p) && seen[n] >= 0 && seen[torus.neighbor(n, p)] >= 0 &&
            seen[n][1:0] != seen[torus.neighbor(n, p)][1:0])
          differing++;
    for (int unsigned n = 0; n < torus.count; n++)
      if (expected[n] >= 0) classes[expected[n][3:2]]++;
    $display("MEASURED select_hot_spot_nodes_checked=%0d skipped=%0d differing_links=%0d", checked,
             skipped, differing);
    $display("MEASURED select_hot_spot_classes=%0d/%0d/%0d window_drains=%0d", classes[0],
             classes[1], classes[2], window_drains);
    if (differing == 0) fail_at_cycle("no two neighbours ran different protocols");
  endtask

  `include "agr_tb_net_map.svh"
  `include "agr_tb_net_rejoin.svh"

  initial begin
    int unsigned seed;
    string protocol_name;
    string source_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "uniform";
    if ($value$plusargs("seed=%d", seed)) agr_tb_random::base_seed = seed;
    else agr_tb_random::base_seed = $urandom;
    void'($value$plusargs("torus=%s", torus_name));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("rate=%d", rate_permille));
    void'($value$plusargs("timeout=%d", blocked_timeout));
    void'($value$plusargs("first_epoch=%d", first_epoch));
    if ($value$plusargs("protocol=%s", protocol_name)) begin
      case (protocol_name)
        "static": protocol = ProtocolStatic;
        "udsel": protocol = ProtocolUdSel;
        "throttle": protocol = ProtocolThrottle;
        "fasel": protocol = ProtocolFaSel;
        "automatic": automatic_setting = 1'b1;
        default: $fatal(1, "unknown protocol %s", protocol_name);
      endcase
    end
    if ($value$plusargs("source=%s", source_name)) begin
      case (source_name)
        "software": hardware_source = 1'b0;
        "hardware": hardware_source = 1'b1;
        default: $fatal(1, "unknown table source %s", source_name);
      endcase
    end
    random = new("bench");
    $display("agr_tb_net: test %s seed %0d torus %s", test_name, agr_tb_random::base_seed,
             torus_name);
    #1ps;

    case (test_name)
      "uniform": test_uniform();
      "link_fault": test_link_fault(1'b0);
      "select_hot_spot": test_select_hot_spot();
      "ternary_example": test_ternary_example();
      "second_fault": test_second_fault();
      "node_fault": test_node_fault();
      "bit_errors": test_bit_errors();
      "protocol_window": test_link_fault(1'b1);
      "flood": test_flood();
      "old_epoch": test_old_epoch();
      "escape_commit": test_escape_commit();
      "no_skip": test_no_skip();
      "commit_sweep": test_commit_sweep();
      "sink_hold": test_sink_hold();
      "random": test_random();
      "commit_drain": test_commit_drain();
      "drain_twice": test_drain_twice();
      "many_notices": test_many_notices();
      "begin_no_window": test_begin_no_window();
      "map_window": test_map_window();
      "storm": test_storm();
      "rejoin": test_rejoin();
      "compute_restart": test_compute_restart();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
