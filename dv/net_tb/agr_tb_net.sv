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

  virtual agr_tb_reset_if reset_vif[MaxNodes];
  virtual agr_tb_apb_if apb_vif[MaxNodes];
  virtual agr_tb_axis_if inject_vif[MaxNodes];
  virtual agr_tb_axis_if eject_vif[MaxNodes];
  virtual agr_tb_axi_if ring_vif[MaxNodes];
  virtual agr_tb_phy_if phy_vif[MaxNodes][NumTorusPorts];
  logic [MaxNodes-1:0] irq;
  longint unsigned eject_beats[MaxNodes];

  for (genvar n = 0; n < MaxNodes; n++) begin : g_node
    agr_tb_reset_if reset_if (.clk(clock_if.clk));
    agr_tb_apb_if apb_if (
        .clk  (clock_if.clk),
        .rst_n(reset_if.rst_n)
    );
    agr_tb_axis_if inject_if (
        .clk  (clock_if.clk),
        .rst_n(reset_if.rst_n)
    );
    agr_tb_axis_if eject_if (
        .clk  (clock_if.clk),
        .rst_n(reset_if.rst_n)
    );
    agr_tb_axi_if ring_if (
        .clk  (clock_if.clk),
        .rst_n(reset_if.rst_n)
    );
    agr_phy_req_t [NumTorusPorts-1:0] phy_tx;
    agr_phy_rsp_t [NumTorusPorts-1:0] phy_rx;

    for (genvar p = 0; p < NumTorusPorts; p++) begin : g_port
      agr_tb_phy_if phy_if (.clk(clock_if.clk));
      assign phy_if.tx = phy_tx[p];
      assign phy_rx[p] = phy_if.rx;
      initial phy_vif[n][p] = phy_if;
    end

    agr_router #(
        .Cfg(NetCfg)
    ) router (
        .clk_i       (clock_if.clk),
        .rst_ni      (reset_if.rst_n),
        .phy_tx_o    (phy_tx),
        .phy_rx_i    (phy_rx),
        .inject_req_i(inject_if.req),
        .inject_rsp_o(inject_if.rsp),
        .eject_req_o (eject_if.req),
        .eject_rsp_i (eject_if.rsp),
        .ring_req_o  (ring_if.req),
        .ring_rsp_i  (ring_if.rsp),
        .apb_req_i   (apb_if.req),
        .apb_rsp_o   (apb_if.rsp),
        .irq_o       (irq[n])
    );

    always @(posedge clock_if.clk) begin
      if (eject_if.req.tvalid === 1'b1 && eject_if.rsp.tready === 1'b1) eject_beats[n]++;
    end

    initial begin
      reset_vif[n] = reset_if;
      apb_vif[n] = apb_if;
      inject_vif[n] = inject_if;
      eject_vif[n] = eject_if;
      ring_vif[n] = ring_if;
    end
  end

  agr_tb_clock clock;
  agr_tb_torus torus;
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
  string test_name;
  string torus_name = DefaultTorus;
  int unsigned latency = 3;
  int unsigned rate_permille = 200;
  agr_protocol_e protocol = ProtocolFaSel;
  int unsigned blocked_timeout = 64;
  int unsigned misroute_limit = 2;

  // bench

  function automatic void parse_torus(string text, output int unsigned size[3]);
    int unsigned x, y, z;
    if ($sscanf(text, "%dx%dx%d", x, y, z) != 3 || x * y * z > MaxNodes || x * y * z < 2)
      $fatal(1, "torus %s is not XxYxZ with 2 to %0d nodes", text, MaxNodes);
    size = '{x, y, z};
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
    void'($value$plusargs("age_limit=%d", watchdog.age_limit));
    scoreboard = new("scoreboard", watchdog);
    flood = new(torus.count);
    failed = new[torus.count];
    reset = new[torus.count];
    host = new[torus.count];
    traffic = new[torus.count];

    for (int unsigned n = 0; n < MaxNodes; n++) begin
      if (n >= torus.count) begin
        // unused routers stay in reset with their links dark
        reset_vif[n].rst_n = 1'b0;
        apb_vif[n].req = '0;
        inject_vif[n].req = '0;
        eject_vif[n].rsp = '0;
        ring_vif[n].rsp = '0;
        for (int p = 0; p < NumTorusPorts; p++) agr_tb_phy_tie::loss_of_signal(phy_vif[n][p]);
        continue;
      end
      begin
        string name = $sformatf("node%s", torus.label(n));
        reset[n] = new(reset_vif[n], name);
        host[n] = new(name, torus.coord(n), torus.dim_last, apb_vif[n], inject_vif[n],
                      eject_vif[n], ring_vif[n], scoreboard);
        host[n].idle();
        host[n].source.gap_percent = 0;
        host[n].sink.ready_percent = 95;
        host[n].sink.max_stall = 4;
        host[n].tables.extra_read_back = 0;
        traffic[n] = new(host[n], n);
        traffic[n].rate_permille = rate_permille;
      end
      for (int unsigned p = 0; p < NumTorusPorts; p++) begin
        phy_vif[n][p].rx = '0;
        if (!link_used(n, p)) begin
          agr_tb_phy_tie::loss_of_signal(phy_vif[n][p]);
          continue;
        end
        begin
          int unsigned far = torus.neighbor(n, p);
          string name = $sformatf("%s.%0d", torus.label(n), p);
          channel[n][p] = new(phy_vif[n][p], phy_vif[far][p^1], {"link", name}, latency);
          monitor[n][p] = new(phy_vif[n][p], {"monitor", name}, n, torus.coord(n), p, far,
                              latency, flood, scoreboard);
        end
      end
    end
    foreach (traffic[n]) traffic[n].set_destinations(torus, failed);
    manager = new(torus, host);
    manager.failed = failed;
    manager.table_pairs = NetCfg.TableDepth / 2;
    void'($value$plusargs("delay=%d", manager.delay));

    clock.start();
    fork
      watchdog.run(clock_if);
    join_none
    foreach (host[n]) host[n].start();
    for (int unsigned n = 0; n < torus.count; n++) begin
      for (int unsigned p = 0; p < NumTorusPorts; p++) begin
        automatic int unsigned node = n;
        automatic int unsigned port = p;
        if (link_used(node, port))
          fork
            channel[node][port].run();
          join_none
      end
    end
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
    manager.initial_tables();
    fork
      manager.run();
    join_none
    $display("[%0d] bench: %s torus of %0d nodes up, protocol %s", current_cycle, torus_name,
             torus.count, protocol.name());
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
    host[0].wait_quiet(limit);
    foreach (host[n]) begin
      if (!host[n].source.quiet()) host[n].wait_quiet(limit);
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
    if (drained_hw != manager.kind_count[EventDrain] || drained_hw != agr_model_sb_drained()) begin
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
    repeat (20) @(posedge clock_if.clk);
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
      longint id = monitor[far][entry.port^1].cut_packet(entry.info & 7, entry.header);
      if (id < 0) begin
        fail_at_cycle($sformatf("cut at node %s port %0d matches no packet sent on the link",
                                torus.label(entry.node_index), entry.port));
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

  // both directions of a link are cut by loss of signal, the cycle after next is the declaration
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
    repeat (6000) @(posedge clock_if.clk);
    stop_traffic();
    wait_delivered();
    zero_load("after", worst);
  endtask

  initial begin
    int unsigned seed;
    string protocol_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "uniform";
    if ($value$plusargs("seed=%d", seed)) agr_tb_random::base_seed = seed;
    else agr_tb_random::base_seed = $urandom;
    void'($value$plusargs("torus=%s", torus_name));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("rate=%d", rate_permille));
    void'($value$plusargs("timeout=%d", blocked_timeout));
    if ($value$plusargs("protocol=%s", protocol_name)) begin
      case (protocol_name)
        "static": protocol = ProtocolStatic;
        "udsel": protocol = ProtocolUdSel;
        "throttle": protocol = ProtocolThrottle;
        "fasel": protocol = ProtocolFaSel;
        default: $fatal(1, "unknown protocol %s", protocol_name);
      endcase
    end
    random = new("bench");
    $display("agr_tb_net: test %s seed %0d torus %s", test_name, agr_tb_random::base_seed,
             torus_name);
    #1ps;

    case (test_name)
      "uniform": test_uniform();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
