module agr_tb_pair;
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;
  import agr_tb_pkg::*;

  localparam int unsigned NumNodes = 2;
  localparam int unsigned NumChannels = 4;

  agr_tb_clock_if clock_if ();

  virtual agr_tb_reset_if reset_vif[NumNodes];
  virtual agr_tb_apb_if apb_vif[NumNodes];
  virtual agr_tb_axis_if inject_vif[NumNodes];
  virtual agr_tb_axis_if eject_vif[NumNodes];
  virtual agr_tb_axi_if ring_vif[NumNodes];
  virtual agr_tb_phy_if phy_vif[NumNodes][NumTorusPorts];

  for (genvar n = 0; n < NumNodes; n++) begin : g_node
    agr_tb_node node (.clk(clock_if.clk));

    // the logic is in reset until the second rising edge with rst_ni high; checks start after
    // the first rising edge, because a reset synchronizer that starts at zero gives its
    // registers no falling edge, and they take their reset value only at that clock edge
    int unsigned edges_high;
    bit started;
    always @(posedge clock_if.clk) started <= 1'b1;
    always @(posedge clock_if.clk or negedge node.reset_if.rst_n) begin
      if (!node.reset_if.rst_n) edges_high <= 0;
      else if (edges_high < 3) edges_high <= edges_high + 1;
    end

    for (genvar p = 0; p < NumTorusPorts; p++) begin : g_reset_phy
      assert property (@(posedge clock_if.clk) started && edges_high < 2 |-> !node.phy_tx[p].word.valid)
      else fail_at_cycle($sformatf("node %0d port %0d sends a PHY word in reset", n, p));
    end
    assert property (@(posedge clock_if.clk) started && edges_high < 3 |-> !node.inject_if.rsp.tready)
    else
      fail_at_cycle($sformatf(
                    "node %0d: injection tready in reset or in the first cycle after it", n));
    assert property (@(posedge clock_if.clk) started && edges_high < 3 |-> !node.eject_if.req.tvalid)
    else
      fail_at_cycle($sformatf("node %0d: ejection tvalid in reset or in the first cycle after it", n
                    ));
    assert property (@(posedge clock_if.clk) started && edges_high < 2 |-> !node.apb_if.rsp.pready && !node.irq)
    else fail_at_cycle($sformatf("node %0d: pready or irq in reset", n));
    assert property (@(posedge clock_if.clk) started && edges_high < 2 |-> node.ring_if.req == '0)
    else fail_at_cycle($sformatf("node %0d: drain ring request in reset or in the first cycle after it", n));

    initial begin
      reset_vif[n] = node.reset_if;
      apb_vif[n] = node.apb_if;
      inject_vif[n] = node.inject_if;
      eject_vif[n] = node.eject_if;
      ring_vif[n] = node.ring_if;
    end
    for (genvar p = 0; p < NumTorusPorts; p++) begin : g_port
      initial phy_vif[n][p] = node.g_port[p].phy_if;
    end
  end

  // link A joins X+ of node 0 and X- of node 1, link B is the wraparound; channel 2k carries
  // link k from node 0 to node 1 and channel 2k+1 the other way
  localparam int unsigned ChannelNode[NumChannels] = '{0, 1, 0, 1};
  localparam int unsigned ChannelPort[NumChannels] = '{
      PortXPlus,
      PortXMinus,
      PortXMinus,
      PortXPlus
  };
  localparam int unsigned ChannelFarPort[NumChannels] = '{
      PortXMinus,
      PortXPlus,
      PortXPlus,
      PortXMinus
  };

  agr_tb_clock clock;
  agr_tb_reset reset[NumNodes];
  agr_tb_host host[NumNodes];
  agr_tb_scoreboard scoreboard;
  agr_tb_watchdog watchdog;
  agr_tb_phy_channel channel[NumChannels];
  agr_tb_phy_monitor monitor[NumNodes][NumTorusPorts];
  agr_tb_cut_tracker cut_tracker;
  agr_tb_node_env env[NumNodes];
  agr_tb_random random;
  agr_node_t coord[NumNodes];
  agr_node_t dim_last;
  string test_name;
  int unsigned latency = 3;
  bit single_link;
  int unsigned packets_per_node = 400;
  logic [NumTorusPorts-1:0] link_ports[NumNodes];

  // the tracker and coordinates reach each node harness once the bench is built
  for (genvar n = 0; n < NumNodes; n++) begin : g_tracker
    initial begin
      wait (cut_tracker != null);
      g_node[n].node.node_id = coord[n];
      g_node[n].node.cut_tracker = cut_tracker;
    end
  end

  // bench

  task automatic build(int unsigned size_x = 2);
    dim_last   = '0;
    dim_last.x = CoordWidth'(size_x - 1);
    for (int n = 0; n < NumNodes; n++) begin
      coord[n]   = '0;
      coord[n].x = CoordWidth'(n);
    end
    void'(agr_model_reset(int'(size_x), 1, 1));
    link_ports[0] = single_link ? 6'b000001 : 6'b000011;
    link_ports[1] = single_link ? 6'b000010 : 6'b000011;
    if (single_link) void'(agr_model_link_set(0, PortXMinus, 0));

    clock = new(clock_if);
    watchdog = new("watchdog");
    void'($value$plusargs("cycle_limit=%d", watchdog.cycle_limit));
    void'($value$plusargs("age_limit=%d", watchdog.age_limit));
    scoreboard = new("scoreboard", watchdog);
    cut_tracker = new("cuts");
    for (int n = 0; n < NumNodes; n++) begin
      string name = $sformatf("node%0d", n);
      env[n] = new(name, name, {name, "."}, coord[n], dim_last, reset_vif[n], apb_vif[n],
                   inject_vif[n], eject_vif[n], ring_vif[n], scoreboard);
      env[n].add_listener(scoreboard);
      env[n].add_listener(cut_tracker);
      reset[n] = env[n].reset;
      host[n] = env[n].host;
      host[n].idle();
      for (int p = 0; p < NumTorusPorts; p++) begin
        env[n].attach_port(p, phy_vif[n][p]);
        monitor[n][p] = env[n].monitor[p];
        phy_vif[n][p].rx = '0;
        if (!link_ports[n][p]) agr_tb_phy_tie::loss_of_signal(phy_vif[n][p]);
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      string name = $sformatf("channel%0d", c);
      int unsigned far = 1 - ChannelNode[c];
      channel[c] = new(phy_vif[ChannelNode[c]][ChannelPort[c]], phy_vif[far][ChannelFarPort[c]],
                       name, latency);
    end

    clock.start();
    fork
      watchdog.run(clock_if);
    join_none
    for (int n = 0; n < NumNodes; n++) host[n].start();
    for (int c = 0; c < NumChannels; c++) begin
      automatic int index = c;
      if (!single_link || index < 2)
        fork
          channel[index].run();
        join_none
    end
  endtask

  // monitors start once the first reset has passed
  task automatic reset_all();
    fork
      reset[0].apply();
      reset[1].apply();
    join
    for (int n = 0; n < NumNodes; n++) env[n].run_monitors(link_ports[n]);
  endtask

  task automatic configure_all();
    fork
      host[0].configure();
      host[1].configure();
    join
    fork
      host[0].wait_links_up(link_ports[0]);
      host[1].wait_links_up(link_ports[1]);
    join
  endtask

  // a node injects and routes nothing before its first commit, so the manager commits first
  task automatic bring_up(int unsigned size_x = 2, bit first_table = 1'b1);
    build(size_x);
    reset_all();
    configure_all();
    if (first_table) begin
      load_tables(0);
      commit_tables(0);
    end
  endtask

  task automatic load_tables(int unsigned epoch);
    void'(agr_model_build(int'(epoch)));
    fork
      host[0].tables.load(epoch);
      host[1].tables.load(epoch);
    join
  endtask

  task automatic commit_tables(int unsigned epoch);
    bit accepted[NumNodes];
    fork
      host[0].tables.commit(epoch, accepted[0]);
      host[1].tables.commit(epoch, accepted[1]);
    join
  endtask

  // traffic

  function automatic agr_node_t pick_destination(int unsigned node, int unsigned self_percent);
    return random.chance(self_percent, 100) ? coord[node] : coord[1-node];
  endfunction

  function automatic void offer(int unsigned count, int unsigned length = 0,
                                int unsigned self_percent = 0, bit both = 1'b1);
    for (int i = 0; i < int'(count); i++) begin
      for (int n = 0; n < NumNodes; n++) begin
        if (n == 1 && !both) continue;
        void'(host[n].send(pick_destination(n, self_percent), length));
      end
    end
  endfunction

  task automatic drain_traffic(int unsigned limit = 200000);
    host[0].wait_quiet(limit);
    host[1].wait_quiet(limit);
  endtask

  task automatic check_node_counters();
    int unsigned injected[NumNodes];
    int unsigned ejected [NumNodes];
    repeat (4) @(posedge clock_if.clk);
    foreach (injected[n]) begin
      injected[n] = host[n].source.sent_count;
      ejected[n]  = host[n].sink.received_count;
    end
    for (int n = 0; n < NumNodes; n++) begin
      host[n].apb.read_expect(RegNodeCounters + 16'(4 * NodeCountInjected), injected[n]);
      host[n].apb.read_expect(RegNodeCounters + 16'(4 * NodeCountEjected), ejected[n]);
    end
  endtask

  task automatic finish_test();
    int errors;
    repeat (20) @(posedge clock_if.clk);
    for (int n = 0; n < NumNodes; n++) env[n].resolve_cuts(cut_tracker);
    errors = cut_tracker.final_check();
    errors += scoreboard.final_check();
    for (int n = 0; n < NumNodes; n++) begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (link_ports[n][p]) begin
          $display(
              "%s: %0d flits sent (last in cycle %0d), %0d replayed, %0d idle words, %0d bad words received",
              monitor[n][p].name, monitor[n][p].tx_new_flits, monitor[n][p].tx_last_new_cycle,
              monitor[n][p].tx_replayed_flits, monitor[n][p].tx_idle_words,
              monitor[n][p].rx_bad_words);
        end
      end
    end
    if (errors == 0 && failures == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s with %0d failures", test_name, failures + errors);
    $finish;
  endtask

  // one packet through an idle network
  task automatic zero_load_packet(int unsigned node, int unsigned length,
                                  output agr_tb_packet packet, output agr_tb_packet frame);
    host[1-node].keep_delivered = 1'b1;
    host[1-node].delivered.delete();
    packet = host[node].send(coord[1-node], length);
    while (host[1-node].delivered.size() == 0) @(posedge clock_if.clk);
    frame = host[1-node].delivered[0];
    host[1-node].keep_delivered = 1'b0;
    repeat (50) @(posedge clock_if.clk);
  endtask

  // from the last accepted injection beat to the first ejected beat
  task automatic end_to_end(int unsigned node, int unsigned length, output int unsigned cycles);
    agr_tb_packet packet;
    agr_tb_packet frame;
    zero_load_packet(node, length, packet, frame);
    cycles = int'(frame.eject_first_cycle - packet.last_accept_cycle);
  endtask

  // tests

  task automatic test_lengths();
    bring_up();
    for (int length = 1; length <= int'(MaxPacketFlits); length++) offer(4, length);
    drain_traffic();
    for (int length = 1; length <= int'(MaxPacketFlits); length++) offer(2, length, 30);
    drain_traffic();
    check_node_counters();
  endtask

  task automatic test_backpressure();
    bring_up();
    for (int n = 0; n < NumNodes; n++) begin
      host[n].sink.ready_percent = 25;
      host[n].sink.max_stall = 40;
      host[n].source.gap_percent = 50;
      host[n].source.max_gap = 6;
      host[n].memory.ready_percent = 20;
      host[n].apb.max_idle = 6;
    end
    offer(packets_per_node, 0, 10);
    // status reads meet the traffic on the register port
    for (int i = 0; i < 50; i++) begin
      logic [31:0] data;
      host[i%2].apb.read(RegLinkStatus, data);
      host[i%2].apb.read_expect(RegId, AgrIdValue);
    end
    drain_traffic();
    check_node_counters();
  endtask

  task automatic test_credit_exhaustion();
    int unsigned sent_before[NumChannels];
    bring_up();
    watchdog.age_limit = 20000;

    // node 1 stops sinking, node 0 floods it, node 1 keeps sending to node 0
    host[1].sink.ready_percent = 0;
    host[1].sink.max_stall = 1000000;
    offer(150, 0, 0, 1'b0);
    for (int i = 0; i < 60; i++) void'(host[1].send(coord[0]));
    repeat (2500) @(posedge clock_if.clk);
    for (int c = 0; c < NumChannels; c++)
      sent_before[c] = monitor[ChannelNode[c]][ChannelPort[c]].tx_new_flits;
    repeat (1000) @(posedge clock_if.clk);
    for (int c = 0; c < NumChannels; c += 2) begin
      int unsigned sent_now = monitor[ChannelNode[c]][ChannelPort[c]].tx_new_flits;
      if (sent_now != sent_before[c]) begin
        fail_at_cycle($sformatf(
                      "channel %0d sent %0d flits into a full input", c, sent_now - sent_before[c]
                      ));
      end
    end
    if (host[0].source.quiet()) fail_at_cycle("node 0 injection was never held back");
    if (host[0].sink.received_count < 60) begin
      fail_at_cycle(
          $sformatf(
          "reverse traffic blocked, %0d of 60 packets at node 0", host[0].sink.received_count));
    end

    host[1].sink.ready_percent = 100;
    host[1].sink.max_stall = 12;
    drain_traffic();
    check_node_counters();
  endtask

  task automatic test_random();
    bring_up();
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < NumNodes; n++) begin
        host[n].sink.ready_percent = random.range(30, 100);
        host[n].source.gap_percent = random.range(0, 60);
      end
      offer(packets_per_node / 4, 0, 15);
      repeat (random.range(100, 2000)) @(posedge clock_if.clk);
    end
    drain_traffic();
    check_node_counters();
  endtask

  task automatic test_tables();
    bit accepted;
    build();
    reset_all();
    check_reset_values(0);
    configure_all();

    // register behaviour around the table
    host[0].apb.write_expect_error(RegTableData, 32'h0);
    host[0].apb.read_expect_error(RegTableData);
    host[0].apb.write_expect_error(RegTableDirs, 32'h1);
    host[0].apb.write_expect_error(RegTableCtrl, 32'h2);
    host[0].apb.write_expect_error(RegTableCtrl, 32'h3);
    host[0].apb.read_expect_error(16'h0FFC);
    host[0].apb.read_expect_error(RegId + 16'h2);
    host[0].apb.write_expect_error(RegMisrouteLimit, 32'h3, 4'b0011);
    host[0].apb.write_expect_error(RegLinkStatus + 16'h18, 32'h0);
    host[0].tables.commit(0, accepted);
    if (accepted) fail_at_cycle("commit with no ready bank was accepted");

    // tables under traffic, every drain flag read back
    offer(packets_per_node / 2, 0, 10);
    load_tables(0);
    commit_tables(0);

    // epoch 1 without link B, epoch 2 with it again, so node 1 gets drain flags on X+
    void'(agr_model_link_set(0, PortXMinus, 0));
    load_tables(1);
    commit_tables(1);
    void'(agr_model_link_set(0, PortXMinus, 1));
    offer(packets_per_node / 2, 0, 10);
    load_tables(2);

    // a commit naming another epoch is refused and changes nothing
    host[1].tables.commit(3, accepted);
    if (accepted) fail_at_cycle("commit of a wrong epoch was accepted");
    commit_tables(2);

    // a second begin of the pending epoch takes a ready table back to writing
    void'(agr_model_build(3));
    host[0].tables.load(3);
    host[0].tables.start(3, accepted);
    if (!accepted) fail_at_cycle("restart of the pending epoch was refused");
    host[0].apb.read_expect(RegTableStatus, 32'h0000_3100, 32'h0000_3300);
    host[0].tables.commit(3, accepted);
    if (accepted) fail_at_cycle("commit of a bank being written was accepted");

    // stale and skipping epochs are refused and leave the writing bank alone
    host[0].tables.start(1, accepted);
    if (accepted) fail_at_cycle("begin of a stale epoch was accepted");
    host[0].tables.start(0, accepted);
    if (accepted) fail_at_cycle("begin that skips an epoch was accepted");
    host[0].apb.read_expect(RegTableStatus, 32'h0002_3100, 32'h0002_3300);
    host[0].tables.load(3);
    host[0].tables.commit(3, accepted);
    if (!accepted) fail_at_cycle("commit of the reloaded epoch was refused");
    drain_traffic();
    check_node_counters();
  endtask

  // refused table requests leave the banks alone and are logged by the table manager
  task automatic test_table_refusals();
    agr_tb_apb_manager apb;
    agr_tb_event_t events[$];
    agr_tb_event_t table_events[$];
    bit accepted;
    bring_up();
    apb = host[0].apb;
    host[0].read_events(events);
    events.delete();

    // a begin that skips epoch 1 is refused and leaves the other bank idle
    apb.write(RegTableAddr, 32'd5);
    host[0].tables.start(2, accepted);
    if (accepted) fail_at_cycle("begin that skips an epoch was accepted");
    apb.read_expect(RegTableStatus, 32'h0002_0003, 32'h0003_0333);
    apb.read_expect(RegTableAddr, 32'h0);
    apb.write_expect_error(RegTableData, 32'h0);

    // a commit that names another epoch than the ready one is refused
    void'(agr_model_build(1));
    host[0].tables.load(1);
    apb.read_expect(RegTableStatus, 32'h0000_1203, 32'h0003_3333);
    host[0].tables.commit(2, accepted);
    if (accepted) fail_at_cycle("commit of a wrong epoch was accepted");
    apb.read_expect(RegTableStatus, 32'h0001_1203, 32'h0003_3333);
    host[0].tables.commit(1, accepted);
    if (!accepted) fail_at_cycle("commit of the ready epoch was refused");
    apb.read_expect(RegTableStatus, 32'h0000_0011, 32'h0003_0333);
    host[1].tables.load(1);
    host[1].tables.commit(1, accepted);

    // begin refused, commit refused, commit, in that order from the table manager
    host[0].read_events(events);
    foreach (events[i]) if (events[i].source == EventSrcTable) table_events.push_back(events[i]);
    if (table_events.size() != 3) begin
      fail_at_cycle($sformatf("%0d table manager events, expected 3", table_events.size()));
    end else begin
      if (table_events[0].kind != EventBeginRefused || table_events[0].epoch != 2 ||
          table_events[0].info[1:0] != 0 || table_events[0].port != 0 ||
          table_events[0].header != '0)
        fail_at_cycle($sformatf(
                      "begin refused event kind %0d epoch %0d info 0x%02h port %0d",
                      table_events[0].kind,
                      table_events[0].epoch,
                      table_events[0].info,
                      table_events[0].port
                      ));
      if (table_events[1].kind != EventCommitRefused || table_events[1].epoch != 2 ||
          table_events[1].info[1:0] != BankReady || table_events[1].info[3:2] != 1 ||
          table_events[1].port != 0 || table_events[1].header != '0)
        fail_at_cycle($sformatf(
                      "commit refused event kind %0d epoch %0d info 0x%02h port %0d",
                      table_events[1].kind,
                      table_events[1].epoch,
                      table_events[1].info,
                      table_events[1].port
                      ));
      if (table_events[2].kind != EventCommit || table_events[2].epoch != 1 ||
          table_events[2].info[0] != 0)
        fail_at_cycle($sformatf(
                      "commit event kind %0d epoch %0d info 0x%02h",
                      table_events[2].kind,
                      table_events[2].epoch,
                      table_events[2].info
                      ));
    end

    offer(packets_per_node / 4, 0, 10);
    drain_traffic();
    check_node_counters();
  endtask

  // tables computed by the routers from their link maps instead of written over APB
  localparam int unsigned ComputeLimit = 4 * (16 * NumNodes + 512);
  localparam int unsigned SweepLimit = 8192;

  task automatic wait_sweep_end(int unsigned node);
    logic [31:0] status;
    longint unsigned start = current_cycle;
    forever begin
      host[node].apb.read(RegMapStatus, status);
      if (!status[0]) break;
      if (current_cycle - start > SweepLimit) begin
        fail_at_cycle($sformatf("node %0d: MAP_STATUS 0x%08h %0d cycles after reset", node, status,
                                SweepLimit));
        break;
      end
    end
  endtask

  task automatic compute_tables(int unsigned node, int unsigned epoch);
    logic [31:0] status;
    longint unsigned start;
    host[node].apb.write(RegTableSource, 32'h1);
    host[node].apb.read_expect(RegTableSource, 32'h1);
    wait_sweep_end(node);

    if (agr_model_node_begin(int'(coord[node]), int'(epoch)) != 0)
      fail_at_cycle($sformatf("node %0d: model refuses the begin of epoch %0d", node, epoch));
    host[node].apb.write(RegComputeStart, 32'(epoch));
    start = current_cycle;
    host[node].apb.read(RegComputeStatus, status);
    if (status[2] || status[15:8] != epoch[7:0])
      fail_at_cycle($sformatf("node %0d: COMPUTE_STATUS 0x%08h after the start of epoch %0d", node,
                              status, epoch));

    // ready with busy clear, and never idle without a ready bank
    while (!status[1] || status[0]) begin
      if (!status[0] && !status[1]) begin
        fail_at_cycle($sformatf("node %0d: COMPUTE_STATUS 0x%08h, stopped without a ready bank",
                                node, status));
        return;
      end
      if (current_cycle - start > ComputeLimit) begin
        fail_at_cycle($sformatf("node %0d: COMPUTE_STATUS 0x%08h %0d cycles after the start", node,
                                status, ComputeLimit));
        return;
      end
      host[node].apb.read(RegComputeStatus, status);
    end
    $display("[%0d] node %0d: epoch %0d ready %0d cycles after its start", current_cycle, node,
             epoch, current_cycle - start);
    if (status[15:8] != epoch[7:0] || status[31:16] != 0)
      fail_at_cycle($sformatf("node %0d: ready with COMPUTE_STATUS 0x%08h", node, status));
    void'(agr_model_node_finish(int'(coord[node])));
  endtask

  // every pair of the torus, the up directions and the bank state against the model
  task automatic check_computed_table(int unsigned node, int unsigned epoch);
    int base = agr_model_node_active(int'(coord[node]));
    int unsigned pairs = 0;
    int unsigned dirs = agr_model_up_dirs(int'(epoch), int'(coord[node]));
    host[node].apb.read_expect(RegTableDirs, 32'(dirs));
    host[node].apb.read_expect(RegTableStatus, (32'd2 << 8) | (32'(epoch & 3) << 12),
                               32'h0000_3300);
    for (int unsigned pair = 0; pair < agr_tb_table_programmer::NumPairs; pair++) begin
      logic [31:0] expected;
      logic [31:0] data;
      if (!host[node].tables.in_torus(2 * pair) && !host[node].tables.in_torus(2 * pair + 1))
        continue;
      expected = 32'(agr_model_entry_pair(int'(epoch), int'(coord[node]), int'(pair), base));
      host[node].apb.write(RegTableAddr, 32'(pair));
      host[node].apb.read(RegTableData, data);
      pairs++;
      if (data !== expected)
        fail_at_cycle($sformatf("node %0d: pair %0d of epoch %0d reads 0x%08h, model 0x%08h", node,
                                pair, epoch, data, expected));
    end
    $display("[%0d] node %0d: %0d pairs of epoch %0d read back", current_cycle, node, pairs, epoch);
  endtask

  task automatic test_compute_traffic();
    localparam int unsigned Epoch = 0;
    logic [31:0] signature[NumNodes];
    logic [31:0] nodes[NumNodes];
    logic [31:0] status;
    bit accepted[NumNodes];
    bring_up(2, 1'b0);

    // the model's map is clear, as the hardware's is after its reset sweep
    void'(agr_model_build_map(int'(Epoch), 0));
    fork
      compute_tables(0, Epoch);
      compute_tables(1, Epoch);
    join

    // both ends built the same epoch from the same live set
    for (int n = 0; n < NumNodes; n++) begin
      host[n].apb.read(RegComputeNodes, nodes[n]);
      host[n].apb.read(RegComputeSignature, signature[n]);
      $display("node %0d: COMPUTE_NODES %0d, COMPUTE_SIGNATURE 0x%08h", n, nodes[n], signature[n]);
      if (nodes[n] != NumNodes || nodes[n] != 32'(agr_model_map_nodes(int'(Epoch))))
        fail_at_cycle($sformatf("node %0d: COMPUTE_NODES %0d, torus of %0d, model %0d", n, nodes[n],
                                NumNodes, agr_model_map_nodes(int'(Epoch))));
      if (signature[n] != agr_model_map_signature(int'(Epoch)))
        fail_at_cycle($sformatf("node %0d: COMPUTE_SIGNATURE 0x%08h, model 0x%08h", n,
                                signature[n], agr_model_map_signature(int'(Epoch))));
      check_computed_table(n, Epoch);
    end
    if (signature[0] != signature[1])
      fail_at_cycle($sformatf("signatures differ, 0x%08h and 0x%08h", signature[0], signature[1]));

    fork
      host[0].tables.commit(Epoch, accepted[0]);
      host[1].tables.commit(Epoch, accepted[1]);
    join
    void'(agr_model_map_commit(int'(Epoch)));
    for (int n = 0; n < NumNodes; n++) begin
      if (!accepted[n]) fail_at_cycle($sformatf("node %0d: commit of computed epoch refused", n));
      host[n].apb.read(RegComputeStatus, status);
      if (status[1] || status[0])
        fail_at_cycle($sformatf("node %0d: COMPUTE_STATUS 0x%08h after the commit", n, status));
    end

    // traffic both ways, then under backpressure
    for (int length = 1; length <= int'(MaxPacketFlits); length++) offer(2, length, 15);
    drain_traffic();
    for (int n = 0; n < NumNodes; n++) begin
      host[n].sink.ready_percent = random.range(30, 100);
      host[n].source.gap_percent = random.range(0, 60);
    end
    offer(packets_per_node / 2, 0, 15);
    drain_traffic();
    check_node_counters();
  endtask

  task automatic test_bit_errors();
    int unsigned baseline[NumNodes];
    int unsigned recovered[NumNodes];
    int unsigned crc_counted;
    int unsigned injected = 0;
    bring_up();
    for (int n = 0; n < NumNodes; n++) end_to_end(n, 1, baseline[n]);

    for (int c = 0; c < NumChannels; c++) channel[c].set_error_rate(1, 10000);
    offer(packets_per_node * 2, 0, 0);
    drain_traffic();
    for (int c = 0; c < NumChannels; c++) channel[c].set_error_rate(1, 300);
    offer(packets_per_node / 2, 0, 0);
    drain_traffic();
    for (int c = 0; c < NumChannels; c++) begin
      injected += channel[c].errors_injected;
      channel[c].set_error_rate(0);
    end
    if (injected == 0) fail_at_cycle("no bit errors were injected");

    for (int n = 0; n < NumNodes; n++) begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (!link_ports[n][p]) continue;
        host[n].apb.read(RegPortCounters + 16'(32 * p + 4 * PortCountCrcError), crc_counted);
        if (crc_counted != monitor[n][p].rx_bad_words) begin
          fail_at_cycle($sformatf(
                        "node %0d port %0d counted %0d crc errors, %0d bad words arrived",
                        n,
                        p,
                        crc_counted,
                        monitor[n][p].rx_bad_words
                        ));
        end
      end
    end

    repeat (500) @(posedge clock_if.clk);
    for (int n = 0; n < NumNodes; n++) begin
      end_to_end(n, 1, recovered[n]);
      $display("MEASURED node%0d_end_to_end_latency before=%0d after=%0d", n, baseline[n],
               recovered[n]);
      if (recovered[n] != baseline[n])
        fail_at_cycle($sformatf("latency from node %0d did not come back", n));
    end
    $display("bit errors injected: %0d", injected);
    check_node_counters();
  endtask

  // configuration and table registers read their reset values after a reset
  task automatic check_reset_values(int unsigned node);
    agr_tb_apb_manager apb = host[node].apb;
    apb.read_expect(RegId, AgrIdValue);
    apb.read_expect(RegVersion, AgrVersionValue);
    apb.read_expect(RegNode, 32'h0);
    apb.read_expect(RegTorusSize, 32'h0);
    apb.read_expect(RegProtocol, 32'h1);
    apb.read_expect(RegMisrouteLimit, 32'h2);
    apb.read_expect(RegBlockedTimeout, 32'h20);
    apb.read_expect(RegHeartbeat, 32'h20);
    apb.read_expect(RegLinkDownTimeout, 32'h400);
    apb.read_expect(RegAckTimeout, 32'h80);
    apb.read_expect(RegReplayLimit, 32'h8);
    apb.read_expect(RegResendTimeout, 32'h100);
    apb.read_expect(RegRecoveryTimeout, 32'h1000);
    apb.read_expect(RegThrottle, 32'h0004_0010);
    apb.read_expect(RegLinkEnable, 32'h3F);
    apb.read_expect(RegLinkRetrain, 32'h0);
    apb.read_expect(RegFaultDeclare, 32'h0);
    apb.read_expect(RegTableStatus, 32'h0);
    apb.read_expect(RegTableDirs, 32'h0);
    apb.read_expect(RegTableAddr, 32'h0);
    apb.read_expect(RegTableEpoch, 32'h0);
    apb.read_expect(RegWindow, 32'h0);
    apb.read_expect(RegIrqEnable, 32'h0);
    apb.read_expect(RegRing, 32'h0);
    apb.read_expect(RegRing + 16'h4, 32'h0);
    apb.read_expect(RegRing + 16'h8, 32'h0);
    apb.read_expect(RegDrainHighWater, 32'h800);
    apb.read_expect(RegRing + 16'hC, 32'h0);
    apb.read_expect(RegRing + 16'h10, 32'h0);
    apb.read_expect(RegDrainStatus, 32'h0);
  endtask

  task automatic test_reset_traffic();
    agr_tb_packet local_packet;
    logic [31:0] data;
    bit error;
    bit accepted;
    int unsigned node = 1;
    void'($value$plusargs("reset_node=%d", node));
    bring_up();
    watchdog.age_limit = 20000;
    offer(packets_per_node, 0, 10);
    repeat (random.range(300, 1500)) @(posedge clock_if.clk);

    // one node is reset under traffic, every packet not yet delivered may be gone
    fork
      reset[node].apply();
      begin
        @(reset[node].asserted);
        watchdog.forget_all();
        for (int n = 0; n < NumNodes; n++) void'(host[n].source.flush());
        host[node].coord = '0;
      end
      // the logic leaves reset at the second rising edge with rst_ni high, and the cycle after
      // that edge is the first cycle after reset
      begin
        // register access phase in the first cycle after reset
        @(reset[node].edge_before_first_cycle);
        host[node].apb.transfer(1'b0, RegId, '0, data, error, '1, 1'b1);
        if (error || data !== AgrIdValue || host[node].apb.last_wait_states != 1) begin
          fail_at_cycle($sformatf(
                        "read after reset: 0x%08h err %0d after %0d wait states",
                        data,
                        error,
                        host[node].apb.last_wait_states
                        ));
        end
      end
      begin
        // a stale link word in the first cycle after reset
        @(reset[node].released);
        if (!$test$plusargs("no_stale_word")) begin
          for (int c = 0; c < NumChannels; c++) begin
            if (1 - ChannelNode[c] == node) channel[c].repeat_edge = current_cycle + 2;
          end
        end
      end
      begin
        // injection beat offered from the release on, to the node's reset identity
        @(reset[node].last_cycle);
        local_packet = agr_tb_packet::create(host[node].random, '0, '0, 3);
        host[node].source.push(local_packet);
      end
    join

    // the frame waits for the node's first commit, which may carry any epoch
    repeat (200) @(posedge clock_if.clk);
    if (host[node].source.quiet()) fail_at_cycle("frame taken before the first commit after reset");
    check_reset_values(node);
    void'(agr_model_node_reset(host[node].node));
    host[node].tables.load(0);
    host[node].tables.commit(0, accepted);
    if (!accepted) fail_at_cycle("first commit after reset refused");
    begin
      int unsigned waited = 0;
      while (!host[node].source.quiet() && waited < 2000) begin
        @(posedge clock_if.clk);
        waited++;
      end
      repeat (200) @(posedge clock_if.clk);
      if (!scoreboard.is_finished(local_packet.id))
        fail_at_cycle("packet injected after reset was not ejected");
    end
    host[node].coord = coord[node];
    foreach (monitor[n, p]) monitor[n][p].resync();

    // without a retrain the packets of the other node stay behind the fault
    if ($test$plusargs("no_retrain")) begin
      repeat (200) @(posedge clock_if.clk);
      scoreboard.excuse_outstanding(node);
      return;
    end

    // the node comes back with its identity and both ends retrain
    host[node].configure();
    for (int n = 0; n < NumNodes; n++) host[n].apb.write(RegLinkRetrain, 32'(link_ports[n]));
    fork
      host[0].wait_links_up(link_ports[0]);
      host[1].wait_links_up(link_ports[1]);
    join
    repeat (1000) @(posedge clock_if.clk);
    scoreboard.excuse_outstanding(node);
    offer(packets_per_node / 2, 0, 10);
    drain_traffic();
  endtask

  // link A is retrained from node 0, then link B from node 1, each under traffic. The far end
  // of each link sees the training words and goes down, and is retrained from its own node on
  // that link-down entry, as the fabric manager does it.
  task automatic test_retrain();
    agr_tb_event_t events[NumNodes][$];
    int unsigned link_ups[NumNodes][NumTorusPorts];
    int unsigned link_downs[NumNodes][NumTorusPorts];
    bit far_down;
    int unsigned far;
    bring_up();
    for (int round = 0; round < 2; round++) begin
      far = 1 - round;
      offer(packets_per_node / 2, 0, 0);
      repeat (random.range(100, 600)) @(posedge clock_if.clk);
      host[round].apb.write(RegLinkRetrain, 32'(1 << PortXPlus));
      $display("[%0d] node%0d: retrain of X+ written", current_cycle, round);

      // the far end's own retrain follows its link-down entry
      far_down = 1'b0;
      for (int waited = 0; waited < 200 && !far_down; waited++) begin
        agr_tb_event_t entries[$];
        host[far].read_events(entries);
        foreach (entries[i]) begin
          events[far].push_back(entries[i]);
          if (entries[i].kind == EventLinkDown && entries[i].port == PortXMinus) far_down = 1'b1;
        end
        repeat (10) @(posedge clock_if.clk);
      end
      if (!far_down) fail_at_cycle($sformatf("node%0d: X- did not go down at the retrain", far));
      host[far].apb.write(RegLinkRetrain, 32'(1 << PortXMinus));
      $display("[%0d] node%0d: retrain of X- written", current_cycle, far);

      repeat (20) @(posedge clock_if.clk);
      fork
        host[0].wait_links_up(link_ports[0], 20000, 20000);
        host[1].wait_links_up(link_ports[1], 20000, 20000);
      join
      drain_traffic();
    end
    check_node_counters();

    // every end came up once after reset and once after its own retrain, and went down once,
    // the retrained end by software and the far end because the other end left the up state
    foreach (host[n]) begin
      host[n].read_events(events[n]);
      foreach (events[n][i]) begin
        if (events[n][i].kind == EventLinkUp) link_ups[n][events[n][i].port]++;
        if (events[n][i].kind != EventLinkDown) continue;
        link_downs[n][events[n][i].port]++;
        if (events[n][i].port == PortXPlus && events[n][i].info[2:0] != 3'(FaultSoftware) ||
            events[n][i].port == PortXMinus && events[n][i].info[2:0] != 3'b100)
          fail_at_cycle($sformatf(
                        "node %0d port %0d link down with info 0x%02h",
                        n,
                        events[n][i].port,
                        events[n][i].info
                        ));
      end
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (link_ports[n][p] && link_ups[n][p] != 2) begin
          fail_at_cycle($sformatf("node %0d port %0d came up %0d times", n, p, link_ups[n][p]));
        end
        if (link_ports[n][p] && link_downs[n][p] != 1) begin
          fail_at_cycle($sformatf("node %0d port %0d went down %0d times", n, p, link_downs[n][p]));
        end
      end
    end
  endtask

  task automatic test_link_cut();
    int unsigned on_link[$];
    agr_tb_event_t events[$];
    string kind = "los";
    agr_tb_phy_channel::cut_e cut_kind = agr_tb_phy_channel::CutLossOfSignal;
    bit busy = $test$plusargs("busy");
    int unsigned cuts = 0;
    int unsigned poison_drops = 0;
    void'($value$plusargs("cut=%s", kind));
    if (kind == "silent") cut_kind = agr_tb_phy_channel::CutSilent;
    if (kind == "garbage") cut_kind = agr_tb_phy_channel::CutGarbage;
    bring_up();
    watchdog.age_limit = 40000;

    // node 1 sinks slowly so heads queue at node 0 for both X ports, or, when busy, fast so
    // that worms are on the link when it is cut
    if (!busy) begin
      host[1].sink.ready_percent = 10;
      host[1].sink.max_stall = 60;
    end
    offer(packets_per_node, 0, 0, 1'b0);
    repeat (random.range(busy ? 100 : 400, busy ? 600 : 900)) @(posedge clock_if.clk);
    $display("[%0d] link A cut", current_cycle);
    channel[0].cut(cut_kind);
    channel[1].cut(cut_kind);

    // loss of signal takes the link down at once, dead words only after the link-down time-out;
    // the model learns of the fault when node 0 has stopped sending on the link
    repeat (cut_kind == agr_tb_phy_channel::CutLossOfSignal ? 50 : 1100) @(posedge clock_if.clk);
    void'(agr_model_link_set(0, PortXPlus, 0));
    foreach (monitor[0][0].tx_heads[i])
      on_link.push_back(agr_tb_packet::id_of(monitor[0][0].tx_heads[i].data));
    begin
      int unsigned sent_at_cut = monitor[0][0].tx_new_flits;
      int unsigned waited = 0;
      host[1].sink.ready_percent = 100;
      host[1].sink.max_stall = 12;
      while ((!host[0].source.quiet() || scoreboard.outstanding() > on_link.size()) && waited < 30000) begin
        @(posedge clock_if.clk);
        waited++;
      end
      repeat (500) @(posedge clock_if.clk);
      if (monitor[0][0].tx_new_flits != sent_at_cut)
        fail_at_cycle("node 0 sent on X+ after the link went down");
    end

    // packets that were on the cut link stay in its retry store, whose recovery is not built,
    // or were cut; every other packet must arrive
    if (!$test$plusargs("recovery")) begin
      int unsigned excused = 0;
      foreach (on_link[i]) begin
        if (!scoreboard.is_finished(on_link[i])) begin
          void'(agr_model_sb_lost(int'(coord[0]), int'(coord[0]), int'(coord[1])));
          watchdog.packet_finished(on_link[i]);
          excused++;
        end
      end
      $display("%0d packets of the cut link excused", excused);
    end
    host[0].apb.read_expect(RegLinkStatus + 16'(4 * PortXPlus), 32'h0, 32'h1);
    host[1].apb.read_expect(RegLinkStatus + 16'(4 * PortXMinus), 32'h0, 32'h1);

    // every worm cut at node 1 is dropped there whole as a poisoned packet
    host[1].read_events(events);
    foreach (events[i]) begin
      $display("node 1 event %s port %0d header %016h", events[i].kind.name(), events[i].port,
               events[i].header);
      if (events[i].kind == EventCut) cuts++;
      if (events[i].kind == EventPoisonDrop) poison_drops++;
    end
    if (cuts != poison_drops) begin
      fail_at_cycle($sformatf(
                    "%0d worms cut at node 1, %0d poisoned packets dropped", cuts, poison_drops));
    end
    host[1].apb.read_expect(RegNodeCounters + 16'(4 * NodeCountPoisonDrop), poison_drops);
  endtask

  // the last flit a node sent on link A was not a tail
  function automatic bit worm_open_on_link_a(int unsigned node);
    agr_tb_phy_monitor port_monitor = monitor[node][node == 0 ? PortXPlus : PortXMinus];
    return port_monitor.tx_flits.size() != 0 && !is_tail(port_monitor.tx_flits[$].ftype);
  endfunction

  // link A loses signal at both ends under traffic in a static window. Each end loops back the
  // packets that the far end did not take whole, and the input they come back into drains them,
  // because their epoch is older than the pending one. The drains, the spill and the reinjection
  // are seen only at the registers, the ring port and the ejected frames, so the test also runs
  // on a netlist.
  task automatic test_drain_reinject();
    localparam logic [AxiAddrWidth-1:0] RingBase = 48'h0000_2000_0000;
    localparam int unsigned RingSlots = 32;
    localparam int unsigned HighWater[NumNodes] = '{0, 2048};
    localparam int unsigned CutPort[NumNodes] = '{PortXPlus, PortXMinus};
    agr_tb_event_t events[NumNodes][$];
    int unsigned injected_flits[NumNodes];
    int unsigned drained[NumNodes];
    int unsigned drained_flits[NumNodes];
    int unsigned logged[NumNodes];
    int unsigned spilled[NumNodes];
    int unsigned reinjected = 0;
    int unsigned unmatched[int unsigned];
    longint unsigned commit_cycle;
    logic [31:0] value;
    bring_up();
    watchdog.age_limit = 20000;

    // static protocol, and a ring that takes every drained packet of node 0 and none of node 1
    for (int n = 0; n < NumNodes; n++) begin
      host[n].keep_delivered = 1'b1;
      host[n].source.gap_percent = 0;
      host[n].apb.write(RegProtocol, 32'(ProtocolStatic));
      host[n].apb.write(RegRing, RingBase[31:0]);
      host[n].apb.write(RegRing + 16'h4, 32'(RingBase[AxiAddrWidth-1:32]));
      host[n].apb.write(RegRing + 16'h8, 32'(RingSlots));
      host[n].apb.write(RegDrainHighWater, 32'(HighWater[n]));
      host[n].read_events(events[n]);
    end

    monitor[0][PortXPlus].record_flits = 1'b1;
    monitor[1][PortXMinus].record_flits = 1'b1;
    for (int i = 0; i < int'(packets_per_node / 4); i++) begin
      for (int n = 0; n < NumNodes; n++) injected_flits[n] += host[n].send(coord[1-n]).length;
    end
    repeat (random.range(50, 150)) @(posedge clock_if.clk);

    // the cut falls while both ends are inside a packet on link A, so that both loop one back
    for (int waited = 0; waited < 1000 && !(worm_open_on_link_a(0) && worm_open_on_link_a(1));
         waited++)
      @(posedge clock_if.clk);
    $display("[%0d] link A cut", current_cycle);
    channel[0].cut(agr_tb_phy_channel::CutLossOfSignal);
    channel[1].cut(agr_tb_phy_channel::CutLossOfSignal);
    repeat (50) @(posedge clock_if.clk);
    void'(agr_model_link_set(0, PortXPlus, 0));
    repeat (500) @(posedge clock_if.clk);
    for (int n = 0; n < NumNodes; n++) host[n].read_events(events[n]);
    load_tables(1);

    // nothing is reinjected in the window, and every drained packet is in the buffer or the ring
    for (int n = 0; n < NumNodes; n++) begin
      logic [31:0] status;
      logic [31:0] write_ptr;
      host[n].apb.read(RegNodeCounters + 16'(4 * NodeCountDrained), value);
      host[n].apb.read(RegDrainStatus, status);
      host[n].apb.read(RegRing + 16'hC, write_ptr);
      spilled[n] = host[n].memory.write_bursts;
      $display("node %0d: %0d packets drained in the window, %0d spilled, %0d flits in %0d packets held",
               n, value, spilled[n], status[11:0], status[21:12]);
      if (n == 0 ? status[21:0] != '0 || spilled[n] != value :
                   32'(status[21:12]) != value || spilled[n] != 0)
        fail_at_cycle($sformatf("node %0d: %0d drained, %0d spilled, drain status 0x%08h", n,
                                value, spilled[n], status));
      if (write_ptr != 32'(spilled[n] % RingSlots) || host[n].memory.read_bursts != 0)
        fail_at_cycle($sformatf("node %0d: ring write pointer %0d after %0d bursts, %0d read", n,
                                write_ptr, spilled[n], host[n].memory.read_bursts));
    end
    commit_cycle = current_cycle;
    commit_tables(1);
    drain_traffic();
    repeat (100) @(posedge clock_if.clk);

    // buffer and ring empty, and nothing lost from the ring or the log
    for (int n = 0; n < NumNodes; n++) begin
      logic [31:0] read_ptr;
      host[n].read_events(events[n]);
      host[n].apb.read_expect(RegEventLost, 32'h0, 32'h0000_ffff);
      host[n].apb.read_expect(RegDrainStatus, 32'h0, 32'h003f_ffff);
      host[n].apb.read_expect(RegNodeCounters + 16'(4 * NodeCountRingLost), 32'h0);
      host[n].apb.read(RegNodeCounters + 16'(4 * NodeCountDrained), value);
      drained[n] = value;
      host[n].apb.read(RegRing + 16'h10, read_ptr);
      if (host[n].memory.read_bursts != host[n].memory.write_bursts ||
          read_ptr != 32'(host[n].memory.write_bursts % RingSlots))
        fail_at_cycle($sformatf("node %0d: %0d ring slots written, %0d read, read pointer %0d", n,
                                host[n].memory.write_bursts, host[n].memory.read_bursts,
                                read_ptr));
    end

    // every drain entry names a packet looped back into the cut port's input
    for (int n = 0; n < NumNodes; n++) begin
      foreach (events[n][i]) begin
        agr_tb_event_t entry = events[n][i];
        if (entry.kind != EventDrain || entry.source < EventSrcInput ||
            entry.source >= EventSrcInput + NumTorusPorts)
          continue;
        logged[n]++;
        drained_flits[n] += entry.header.length;
        unmatched[{entry.header.src, entry.header.dst, 4'(entry.header.length)}]++;
        if (entry.port != CutPort[n] || !entry.info[4])
          fail_at_cycle($sformatf("node %0d: drain entry on port %0d info 0x%02h, header %016h", n,
                                  entry.port, entry.info, entry.header));
        if (agr_model_sb_drain_header(int'(coord[n]), int'(entry.header.src),
                                      int'(entry.header.dst)) != 0)
          fail_at_cycle($sformatf("node %0d: drain of %016h refused by the model", n,
                                  entry.header));
      end
      if (logged[n] != drained[n])
        fail_at_cycle($sformatf("node %0d: %0d drain entries, counter %0d", n, logged[n],
                                drained[n]));
    end

    // each drained packet comes back once through the injection unit of its node after the commit
    for (int n = 0; n < NumNodes; n++) begin
      foreach (host[n].delivered[i]) begin
        agr_tb_packet frame = host[n].delivered[i];
        agr_route_word_t word = frame.beats[0][RouteWordWidth-1:0];
        if (!word.reinjected) continue;
        reinjected++;
        unmatched[{word.src, word.dst, 4'(word.length)}]--;
        if (frame.eject_first_cycle < commit_cycle || word.epoch != EpochWidth'(1))
          fail_at_cycle($sformatf("%s: reinjected with epoch %0d, ejected in cycle %0d, commit in %0d",
                                  frame.describe(), word.epoch, frame.eject_first_cycle,
                                  commit_cycle));
      end
    end
    foreach (unmatched[key])
      if (unmatched[key] != 0)
        fail_at_cycle($sformatf("drains less reinjected frames from %03h to %03h of %0d flits: %0d",
                                key[27:16], key[15:4], key[3:0], int'(unmatched[key])));

    // the injection port counts new and reinjected flits, the drain output drained ones
    for (int n = 0; n < NumNodes; n++) begin
      host[n].apb.read_expect(RegPortCounters + 16'(32 * PortNode + 4 * PortCountFlitIn),
                              injected_flits[n] + drained_flits[n]);
      host[n].apb.read_expect(RegPortCounters + 16'(32 * PortService + 4 * PortCountFlitOut),
                              drained_flits[n]);
    end

    $display("drain_reinject: drained %0d and %0d, spilled %0d and %0d, reinjected %0d, model %0d",
             drained[0], drained[1], spilled[0], spilled[1], reinjected, agr_model_sb_drained());
    for (int n = 0; n < NumNodes; n++)
      if (drained[n] == 0) fail_at_cycle($sformatf("node %0d drained no packet", n));
    if (reinjected != drained[0] + drained[1] || agr_model_sb_drained() != int'(reinjected))
      fail_at_cycle($sformatf("%0d packets drained, %0d reinjected, model %0d",
                              drained[0] + drained[1], reinjected, agr_model_sb_drained()));
    check_node_counters();
  endtask

  // zero-load transit measured on a 3x1x1 ring whose third node is the wire between node 1 X+
  // and node 0 X-: a packet from node 0 to node 2 passes node 1 in and out on X+, then node 0
  // in and out on X-, and is discarded at node 1 once its new table makes node 2 unreachable
  task automatic test_latency();
    agr_tb_packet packet;
    agr_tb_phy_monitor node1_port;
    agr_tb_phy_monitor node0_port;
    agr_node_t phantom = '0;
    bit accepted;
    phantom.x = 2;
    bring_up(3);
    foreach (monitor[n, p]) if (link_ports[n][p]) monitor[n][p].record_flits = 1'b1;
    foreach (host[n]) host[n].source.gap_percent = 0;
    node1_port = monitor[1][PortXPlus];
    node0_port = monitor[0][PortXMinus];

    // node 1 holds a ready table without node 2
    void'(agr_model_link_set(1, PortXPlus, 0));
    void'(agr_model_link_set(0, PortXMinus, 0));
    void'(agr_model_build(1));
    host[1].tables.load(1);
    repeat (100) @(posedge clock_if.clk);

    packet = host[0].send(phantom, MaxPacketFlits);
    while (node1_port.tx_heads.size() == 0) @(posedge clock_if.clk);
    host[1].tables.commit(1, accepted);
    repeat (200) @(posedge clock_if.clk);
    scoreboard.excuse(packet, 1);

    if (node1_port.rx_heads.size() == 0 || node1_port.tx_heads.size() == 0 ||
        node0_port.rx_heads.size() == 0 || node0_port.tx_heads.size() < 2) begin
      fail_at_cycle("the packet did not pass both nodes");
    end else begin
      int unsigned transit = int'(node1_port.tx_heads[0].cycle - node1_port.rx_heads[0].cycle);
      int unsigned transit_node0 = int'(node0_port.tx_heads[1].cycle - node0_port.rx_heads[0].cycle);
      $display("MEASURED zero_load_latency=%0d", transit);
      $display("MEASURED zero_load_latency_node0=%0d", transit_node0);
      $display("MEASURED injection_to_transmit=%0d",
               node0_port.tx_heads[0].cycle - packet.last_accept_cycle);
      if (transit != 5 || transit_node0 != 5) fail_at_cycle("zero-load transit is not 5 cycles");
      check_body_rate(node1_port);
    end

    // node 0 to node 1 over X+, for the ejection side
    for (int length = 1; length <= int'(MaxPacketFlits); length += MaxPacketFlits - 1) begin
      agr_tb_packet sent;
      agr_tb_packet frame;
      longint unsigned head_tx;
      longint unsigned head_rx;
      zero_load_packet(0, length, sent, frame);
      head_tx = monitor[0][PortXPlus].tx_heads[$].cycle;
      head_rx = monitor[1][PortXMinus].rx_heads[$].cycle;
      $display(
          "length %0d: beats in %0d..%0d, head on node 0 transmit %0d, on node 1 receive %0d, beats out %0d..%0d",
          length, sent.first_accept_cycle, sent.last_accept_cycle, head_tx, head_rx,
          frame.eject_first_cycle, frame.eject_last_cycle);
      $display("MEASURED receive_to_eject_length%0d=%0d", length,
               frame.eject_first_cycle - head_rx);
      $display("MEASURED end_to_end_length%0d=%0d", length,
               frame.eject_first_cycle - sent.last_accept_cycle);
    end
  endtask

  // body flits leave one per cycle behind the head
  function automatic void check_body_rate(agr_tb_phy_monitor port_monitor);
    longint unsigned head_cycle = port_monitor.tx_heads[0].cycle;
    int unsigned body = 0;
    foreach (port_monitor.tx_flits[i]) begin
      agr_tb_flit_record_t flit = port_monitor.tx_flits[i];
      if (flit.cycle <= head_cycle || is_head(flit.ftype)) continue;
      body++;
      if (flit.cycle != head_cycle + body) begin
        fail_at_cycle($sformatf(
                      "body flit %0d left in cycle %0d, head in %0d", body, flit.cycle, head_cycle
                      ));
        return;
      end
      if (is_tail(flit.ftype)) break;
    end
    $display("MEASURED body_flits_per_cycle=1 (%0d body flits)", body);
  endfunction

  // reconfiguration

  function automatic int unsigned count_control(int unsigned node, int unsigned port,
                                                agr_control_kind_e kind, int unsigned origin,
                                                int unsigned origin_port, int unsigned epoch);
    int unsigned count = 0;
    foreach (monitor[node][port].tx_heads[i]) begin
      agr_tb_flit_record_t flit = monitor[node][port].tx_heads[i];
      agr_control_flit_t control = agr_control_flit_t'(flit.data);
      if (flit.vc == VcControl && control.kind == kind && control.origin == NodeWidth'(origin) &&
          control.origin_port == PortWidth'(origin_port) && control.epoch == agr_epoch_t'(epoch))
        count++;
    end
    return count;
  endfunction

  function automatic int unsigned count_all_control(int unsigned node, int unsigned port);
    int unsigned count = 0;
    foreach (monitor[node][port].tx_heads[i])
    if (monitor[node][port].tx_heads[i].vc == VcControl) count++;
    return count;
  endfunction

  function automatic longint unsigned first_notice_cycle(int unsigned node, int unsigned port);
    foreach (monitor[node][port].tx_heads[i]) begin
      agr_tb_flit_record_t flit = monitor[node][port].tx_heads[i];
      agr_control_flit_t control = agr_control_flit_t'(flit.data);
      if (flit.vc == VcControl && control.kind == ControlNotice) return flit.cycle;
    end
    return 0;
  endfunction

  task automatic expect_control(int unsigned node, int unsigned port, agr_control_kind_e kind,
                                int unsigned origin, int unsigned origin_port, int unsigned epoch,
                                int unsigned low, int unsigned high = 1);
    int unsigned count = count_control(node, port, kind, origin, origin_port, epoch);
    if (count < low || count > high)
      fail_at_cycle($sformatf(
                    "node %0d port %0d sent %0d %s flits of (epoch %0d, origin %03h, port %0d), expected %0d to %0d",
                    node, port, count, kind.name(), epoch, origin, origin_port, low, high));
  endtask

  task automatic expect_window(int unsigned node, bit open, int unsigned pending);
    host[node].apb.read_expect(RegWindow, (32'(pending) << 8) | 32'(open), 32'h0000_ff01);
  endtask

  task automatic control_events(int unsigned node, ref agr_tb_event_t events[$]);
    agr_tb_event_t all[$];
    host[node].read_events(all);
    events.delete();
    foreach (all[i]) begin
      if (all[i].source != EventSrcControl) continue;
      $display("node %0d controller event %s port %0d epoch %0d info %0d", node,
               all[i].kind.name(), all[i].port, all[i].epoch, all[i].info);
      events.push_back(all[i]);
    end
  endtask

  function automatic int unsigned count_events(ref agr_tb_event_t events[$],
                                               input agr_event_kind_e kind, input int info = -1,
                                               input int port = -1, input int epoch = -1);
    int unsigned count = 0;
    foreach (events[i]) begin
      if (events[i].kind != kind) continue;
      if (info >= 0 && events[i].info != 7'(info)) continue;
      if (port >= 0 && events[i].port != PortWidth'(port)) continue;
      if (epoch >= 0 && events[i].epoch != EpochWidth'(epoch)) continue;
      count++;
    end
    return count;
  endfunction

  task automatic expect_events(int unsigned node, ref agr_tb_event_t events[$],
                               input agr_event_kind_e kind, input int info, input int port,
                               input int epoch, input int unsigned low, input int unsigned high = 1);
    int unsigned count = count_events(events, kind, info, port, epoch);
    if (count < low || count > high)
      fail_at_cycle($sformatf(
                    "node %0d: %0d %s events (info %0d, port %0d, epoch %0d), expected %0d to %0d",
                    node, count, kind.name(), info, port, epoch, low, high));
  endtask

  // node 0 declares X+ by software; both nodes end with one notice each of epoch 1, each
  // acknowledged once, and an open window
  task automatic declare_node0();
    bring_up();
    expect_window(0, 0, 0);
    expect_window(1, 0, 0);
    host[0].apb.write(RegFaultDeclare, 32'(1 << PortXPlus));
    repeat (400) @(posedge clock_if.clk);
  endtask

  task automatic test_fault_declare();
    agr_tb_event_t events[$];
    declare_node0();
    expect_control(0, PortXMinus, ControlNotice, coord[0], PortXPlus, 1, 1);
    expect_control(1, PortXPlus, ControlAck, coord[0], PortXPlus, 1, 1);
    expect_control(1, PortXPlus, ControlNotice, coord[1], PortXMinus, 1, 1);
    expect_control(0, PortXMinus, ControlAck, coord[1], PortXMinus, 1, 1);
    if (count_all_control(0, PortXPlus) != 0 || count_all_control(1, PortXMinus) != 0)
      fail_at_cycle("control flit sent on the declared link");
    if (count_all_control(0, PortXMinus) != 2 || count_all_control(1, PortXPlus) != 2)
      fail_at_cycle("control flits beyond one notice and one acknowledgment per node");
    expect_window(0, 1, 1);
    expect_window(1, 1, 1);
    host[1].apb.read_expect(RegWindow, 32'(ProtocolUdSel) << 4, 32'h0000_0030);

    control_events(0, events);
    expect_events(0, events, EventNotice, 0, PortXPlus, 1, 1);
    expect_events(0, events, EventNotice, 1, PortXMinus, 1, 1);
    expect_events(0, events, EventWindowOpen, -1, -1, 1, 1);
    expect_events(0, events, EventNotice, 2, -1, -1, 0, 0);
    control_events(1, events);
    expect_events(1, events, EventNotice, 1, PortXPlus, 1, 1);
    expect_events(1, events, EventNotice, 0, PortXMinus, 1, 1);
    expect_events(1, events, EventWindowOpen, -1, -1, 1, 1);
    expect_events(1, events, EventMerge, -1, -1, -1, 0, 0);
  endtask

  // the window closes when the pending epoch is committed, and the next fault opens epoch 2
  task automatic test_window_close();
    agr_tb_event_t events[$];
    declare_node0();
    load_tables(1);
    commit_tables(1);
    expect_window(0, 0, 1);
    expect_window(1, 0, 1);
    control_events(0, events);
    expect_events(0, events, EventWindowClose, -1, -1, 1, 1);
    control_events(1, events);
    expect_events(1, events, EventWindowClose, -1, -1, 1, 1);

    // link B then fails at both ends, which both announce with epoch 2
    host[1].apb.write(RegFaultDeclare, 32'(1 << PortXPlus));
    repeat (100) @(posedge clock_if.clk);
    expect_window(1, 1, 2);
    expect_window(0, 1, 2);
    control_events(1, events);
    expect_events(1, events, EventNotice, 0, PortXPlus, 2, 1);
    expect_events(1, events, EventWindowOpen, -1, -1, 2, 1);
  endtask

  // a cut seen at both ends of link A costs one epoch; the origin's notice leaves 4 cycles
  // after its link went down
  task automatic test_cut_epoch();
    agr_tb_event_t events[$];
    agr_tb_phy_channel::cut_e cut_kind = agr_tb_phy_channel::CutLossOfSignal;
    longint unsigned down_cycle[NumNodes];
    if ($test$plusargs("silent")) cut_kind = agr_tb_phy_channel::CutSilent;
    bring_up();
`ifdef AGR_GATE_LEVEL
    // a netlist has no link-down signals to probe
    fail_at_cycle("cut_epoch needs the RTL hierarchy");
`else
    fork
      forever begin
        @(posedge clock_if.clk);
        if (g_node[0].node.dut.link_down[PortXPlus] === 1'b1) down_cycle[0] = current_cycle - 1;
        if (g_node[1].node.dut.link_down[PortXMinus] === 1'b1) down_cycle[1] = current_cycle - 1;
      end
    join_none
`endif
    channel[0].cut(cut_kind);
    if (!$test$plusargs("one_way")) channel[1].cut(cut_kind);
    repeat (cut_kind == agr_tb_phy_channel::CutLossOfSignal ? 200 : 1500) @(posedge clock_if.clk);

    expect_control(0, PortXMinus, ControlNotice, coord[0], PortXPlus, 1, 1);
    expect_control(1, PortXPlus, ControlNotice, coord[1], PortXMinus, 1, 1);
    expect_control(0, PortXMinus, ControlAck, coord[1], PortXMinus, 1, 1);
    expect_control(1, PortXPlus, ControlAck, coord[0], PortXPlus, 1, 1);
    expect_window(0, 1, 1);
    expect_window(1, 1, 1);
    control_events(0, events);
    expect_events(0, events, EventNotice, 0, PortXPlus, 1, 1);
    expect_events(0, events, EventNotice, 1, PortXMinus, 1, 1);
    control_events(1, events);
    expect_events(1, events, EventNotice, 0, PortXMinus, 1, 1);
    expect_events(1, events, EventNotice, 1, PortXPlus, 1, 1);

    for (int n = 0; n < NumNodes; n++) begin
      longint unsigned sent = first_notice_cycle(n, n == 0 ? PortXMinus : PortXPlus);
      if (down_cycle[n] == 0 || sent <= down_cycle[n]) continue;
      $display("MEASURED node%0d_down_to_notice_transmit=%0d", n, sent - down_cycle[n]);
      if (cut_kind == agr_tb_phy_channel::CutLossOfSignal && n == 0 && sent - down_cycle[n] != 4)
        fail_at_cycle("origin notice not on the transmit interface 4 cycles after the link went down");
    end
  endtask

  // node 1's acknowledgments are lost on the wire, so node 0 sends its notice again every
  // resend time-out until its X- link goes down
  task automatic test_resend();
    agr_tb_event_t events[$];
    int unsigned resends;
    int unsigned copies;
    bring_up();
    host[0].apb.write(RegResendTimeout, 32'd100);
    channel[3].cut(agr_tb_phy_channel::CutSilent);
    host[0].apb.write(RegFaultDeclare, 32'(1 << PortXPlus));
    repeat (1500) @(posedge clock_if.clk);

    copies = count_control(0, PortXMinus, ControlNotice, coord[0], PortXPlus, 1);
    $display("node 0 sent its notice %0d times", copies);
    if (copies < 3) fail_at_cycle($sformatf("notice sent %0d times without acknowledgment", copies));
    expect_control(1, PortXPlus, ControlAck, coord[0], PortXPlus, 1, copies, copies);
    control_events(0, events);
    resends = count_events(events, EventNotice, 2, PortXMinus);
    if (resends + 1 != copies)
      fail_at_cycle($sformatf("%0d resend events for %0d copies", resends, copies));
    control_events(1, events);
    expect_events(1, events, EventNotice, 1, PortXPlus, 1, 1);

    // the link went down and the resends stopped
    host[0].apb.read_expect(RegLinkStatus + 16'(4 * PortXMinus), 32'h0, 32'h1);
    repeat (500) @(posedge clock_if.clk);
    if (count_control(0, PortXMinus, ControlNotice, coord[0], PortXPlus, 1) != copies)
      fail_at_cycle("notice sent again after its port went down");
  endtask

  // the cycle in which a transmitter sent the head of its open packet on each channel, 0 where
  // no packet is open
  function automatic void open_heads(agr_tb_phy_monitor port_monitor,
                                     output longint unsigned head_cycle[NumVcs]);
    foreach (head_cycle[v]) head_cycle[v] = 0;
    foreach (port_monitor.tx_flits[i]) begin
      if (is_head(port_monitor.tx_flits[i].ftype))
        head_cycle[port_monitor.tx_flits[i].vc] = port_monitor.tx_flits[i].cycle;
      if (is_tail(port_monitor.tx_flits[i].ftype)) head_cycle[port_monitor.tx_flits[i].vc] = 0;
    end
  endfunction

  // both nodes keep a few packets queued while the case is built
  task automatic loop_cut_cycle();
    @(posedge clock_if.clk);
    for (int n = 0; n < NumNodes; n++)
      if (host[n].source.pending.num() < 4) void'(host[n].send(coord[1-n], MaxPacketFlits));
  endtask

  // node 0 holds its ejection until node 1's X+ transmitter stalls inside a packet on channel v,
  // so the worm that the cut leaves open in node 0's X- input keeps its poisoned tail pending.
  // node 0's X- transmitter must then have a packet open on v whose head left early enough for
  // every earlier packet to reach node 1, which makes it the first one looped back.
  task automatic build_loop_cut(output int unsigned vc, output bit built);
    localparam int unsigned StallCycles = 40;
    localparam int unsigned MatchCycles = 400;
    localparam int unsigned HeadMargin = 8;
    localparam int unsigned Attempts = 20;
    longint unsigned far_open[NumVcs];
    longint unsigned near_open[NumVcs];
    built = 1'b0;
    for (int attempt = 1; attempt <= int'(Attempts) && !built; attempt++) begin
      int unsigned waited = 0;
      longint unsigned last_far;
      host[0].sink.ready_percent = 0;
      host[0].sink.max_stall = 100000;

      // node 1 silent on X+
      while (current_cycle < monitor[1][PortXPlus].tx_last_new_cycle + StallCycles ||
             monitor[1][PortXPlus].tx_new_flits == 0) begin
        loop_cut_cycle();
      end
      last_far = monitor[1][PortXPlus].tx_last_new_cycle;
      open_heads(monitor[1][PortXPlus], far_open);

      // node 0 open on the same channel
      while (!built && waited < MatchCycles && far_open.sum() != 0 &&
             monitor[1][PortXPlus].tx_last_new_cycle == last_far) begin
        open_heads(monitor[0][PortXMinus], near_open);
        for (int v = 0; v < int'(NumVcs); v++) begin
          if (!built && far_open[v] != 0 && near_open[v] != 0 &&
              near_open[v] + HeadMargin <= current_cycle) begin
            vc = v;
            built = 1'b1;
          end
        end
        if (!built) begin
          loop_cut_cycle();
          waited++;
        end
      end
      if (!built) begin
        $display("[%0d] no packet of node 0 matched the stall, sink released", current_cycle);
        host[0].sink.ready_percent = 100;
        repeat (10 * attempt) loop_cut_cycle();
      end
    end
  endtask

  // node 0 stops sinking, then only the wire of link B from node 0 to node 1 is cut, so the worms
  // cut in its X- input still owe their poisoned tails when the packets it had sent on the wire
  // are looped back into that input
  task automatic test_loop_cut();
    int unsigned hits = 0;
    int unsigned waited = 0;
    int unsigned vc;
    bit built;
    bring_up();
    watchdog.age_limit = 40000;
`ifdef AGR_GATE_LEVEL
    fail_at_cycle("loop_cut needs the RTL hierarchy");
`else
    // looped-back head in the scan state (3) at a channel owing a poisoned tail
    fork
      forever begin
        @(posedge clock_if.clk);
        if (g_node[0].node.dut.g_port[PortXMinus].u_link.u_recovery.state_q == 2'd3 &&
            g_node[0].node.dut.g_port[PortXMinus].u_link.u_recovery.scan_valid_i === 1'b1 &&
            g_node[0].node.dut.g_port[PortXMinus].u_link.u_recovery.scan_stored_i === 1'b1 &&
            g_node[0].node.dut.g_port[PortXMinus].u_link.u_recovery.scan_loop === 1'b1 &&
            is_head(g_node[0].node.dut.g_port[PortXMinus].u_link.u_recovery.scan_ftype_i) &&
            g_node[0].node.dut.g_port[PortXMinus].u_input.channel_q[
                g_node[0].node.dut.g_port[PortXMinus].u_link.u_recovery.scan_vc_i].poison === 1'b1)
          hits++;
      end
    join_none
`endif

    monitor[0][PortXMinus].record_flits = 1'b1;
    monitor[1][PortXPlus].record_flits = 1'b1;
    offer(150, MaxPacketFlits, 0, 1'b1);
    build_loop_cut(vc, built);
    if (!built) fail_at_cycle("node 0 never had a packet open on the channel of a stalled worm");
    $display("[%0d] link B cut from node 0 to node 1 on channel %0d", current_cycle, vc);
    channel[2].cut(agr_tb_phy_channel::CutLossOfSignal);
    repeat (50) @(posedge clock_if.clk);
    void'(agr_model_link_set(0, PortXMinus, 0));

    repeat (300) @(posedge clock_if.clk);
    host[0].sink.ready_percent = 100;
    host[0].sink.max_stall = 12;
    while ((!host[0].source.quiet() || !host[1].source.quiet() || scoreboard.outstanding() != 0) &&
           waited < 40000) begin
      @(posedge clock_if.clk);
      waited++;
    end
    repeat (200) @(posedge clock_if.clk);
    $display("looped-back heads seen at a channel owing a poisoned tail in %0d cycles", hits);
    if (hits == 0) fail_at_cycle("no looped-back head met a cut worm's pending poisoned tail");
    if (scoreboard.outstanding() != 0)
      fail_at_cycle($sformatf("%0d packets not delivered", scoreboard.outstanding()));
    host[0].apb.read_expect(RegLinkStatus + 16'(4 * PortXMinus), 32'h0, 32'h1);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "lengths";
    if ($value$plusargs("seed=%d", seed)) agr_tb_random::base_seed = seed;
    else agr_tb_random::base_seed = $urandom;
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("packets=%d", packets_per_node));
    single_link = $test$plusargs("single_link");
    random = new("bench");
    $display("agr_tb_pair: test %s seed %0d latency %0d", test_name, agr_tb_random::base_seed,
             latency);
    #1ps;

    case (test_name)
      "lengths": test_lengths();
      "backpressure": test_backpressure();
      "credit_exhaustion": test_credit_exhaustion();
      "random": test_random();
      "tables": test_tables();
      "table_refusals": test_table_refusals();
      "compute_traffic": test_compute_traffic();
      "bit_errors": test_bit_errors();
      "reset_traffic": test_reset_traffic();
      "retrain": test_retrain();
      "link_cut": test_link_cut();
      "drain_reinject": test_drain_reinject();
      "latency": test_latency();
      "fault_declare": test_fault_declare();
      "window_close": test_window_close();
      "cut_epoch": test_cut_epoch();
      "resend": test_resend();
      "loop_cut": test_loop_cut();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
