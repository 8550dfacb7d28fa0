  // link map and record tests, included in the network bench's module

  // links cut by these tests, both ends
  bit link_taken[MaxNodes][NumTorusPorts];

  localparam int unsigned MapDataWidth = 30;
  localparam logic [ApbAddrWidth-1:0] RegDeferredCount = 16'h012C;

  // MAP_DATA of a link written down by software, link part only
  function automatic logic [31:0] map_link_field(int epoch, bit pending);
    return (32'h1 << 10) | (32'(pending) << 9) | 32'(epoch & 255);
  endfunction

  // notice keys each test expects, with their epoch
  int unsigned expected_keys[int unsigned];

  function automatic void expect_notice(int epoch, int unsigned node, int unsigned port);
    int unsigned key = agr_tb_net_monitor::notice_key(epoch, int'(torus.coord(node)), int'(port));
    expected_keys[key] = epoch & 255;
    void'(agr_model_map_notice(epoch & 255, int'(torus.coord(node)), int'(port)));
  endfunction

  // the link leaves the model's tables, so that the manager's next table excludes it whatever
  // its log shows
  function automatic void take_link(int unsigned node, int unsigned port);
    int unsigned far = torus.neighbor(node, port);
    link_taken[node][port] = 1'b1;
    link_taken[far][port^1] = 1'b1;
    void'(agr_model_link_tables(int'(torus.coord(node)), int'(port), 0));
  endfunction

  // breadth-first over the live nodes and the links not taken
  function automatic bit survivors_connected();
    bit seen[] = new[torus.count];
    int unsigned queue[$];
    int unsigned reached = 0;
    int unsigned live = 0;
    foreach (failed[n]) live += !failed[n];
    foreach (failed[n]) begin
      if (failed[n]) continue;
      queue.push_back(n);
      seen[n] = 1'b1;
      break;
    end
    while (queue.size() != 0) begin
      int unsigned node = queue.pop_front();
      reached++;
      for (int p = 0; p < NumTorusPorts; p++) begin
        int unsigned far;
        if (!torus.port_used(p) || link_taken[node][p]) continue;
        far = torus.neighbor(node, p);
        if (failed[far] || seen[far]) continue;
        seen[far] = 1'b1;
        queue.push_back(far);
      end
    end
    return reached == live;
  endfunction

  // a link between live nodes, not taken, whose ends keep 6 - max_cuts live links and whose loss
  // keeps the live nodes connected
  function automatic bit pick_survivor_link(output int unsigned node, output int unsigned port,
                                            input int unsigned max_cuts = 2);
    if (cut_count.size() == 0) cut_count = new[torus.count];
    for (int attempt = 0; attempt < 2000; attempt++) begin
      int unsigned far;
      node = random.range(0, torus.count - 1);
      port = random.range(0, NumTorusPorts - 1);
      if (!torus.port_used(port) || failed[node] || link_taken[node][port]) continue;
      far = torus.neighbor(node, port);
      if (failed[far] || cut_count[node] >= max_cuts || cut_count[far] >= max_cuts) continue;
      link_taken[node][port] = 1'b1;
      link_taken[far][port^1] = 1'b1;
      if (!survivors_connected()) begin
        link_taken[node][port] = 1'b0;
        link_taken[far][port^1] = 1'b0;
        continue;
      end
      cut_count[node]++;
      cut_count[far]++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // a link cut both ways and the notices its two ends declare
  task automatic cut_expected(int unsigned node, int unsigned port, int epoch);
    longint unsigned declared;
    take_link(node, port);
    expect_notice(epoch, node, port);
    expect_notice(epoch, torus.neighbor(node, port), port ^ 1);
    cut_link(node, port, 1'b1, declared);
  endtask

  // WINDOW read at every live node in one round
  task automatic check_windows(bit open, int pending, string when, int skip = -1);
    int unsigned wrong = 0;
    fork
      begin
        foreach (host[n]) begin
          automatic int unsigned node = n;
          if (failed[node] || node == skip) continue;
          fork
            begin
              logic [31:0] window;
              host[node].apb.read(RegWindow, window);
              if (window[0] !== open || int'(window[15:8]) != (pending & 255)) begin
                wrong++;
                if (wrong <= 4) begin
                  fail_at_cycle($sformatf(
                                "node %s %s: WINDOW 0x%08h, expected open %0d pending epoch %0d",
                                torus.label(node), when, window, open, pending & 255));
                end
              end
            end
          join_none
        end
        wait fork;
      end
    join
    $display("[%0d] bench: WINDOW %s: %0d nodes read other than open %0d pending %0d",
             current_cycle, when, wrong, open, pending & 255);
    if (wrong > 4) fail_at_cycle($sformatf("%0d nodes in all read a wrong WINDOW", wrong));
  endtask

  // every field of every row of the torus at every live node against the model's map, or only
  // the fields where the model holds a fault
  task automatic check_maps(string when, bit marked_only = 1'b0);
    int unsigned wrong = 0;
    int unsigned read_count = 0;
    int unsigned marked = 0;
    int unsigned signatures[int unsigned];
    longint unsigned started = current_cycle;
    manager.take_notices();
    for (int unsigned r = 0; r < torus.count; r++)
      for (int p = 0; p < NumTorusPorts; p++)
        marked += agr_model_map_field(int'(torus.coord(r)), p) != 0;
    fork
      begin
        foreach (host[n]) begin
          automatic int unsigned node = n;
          if (failed[node]) continue;
          fork
            begin
              agr_tb_apb_manager apb = host[node].apb;
              int unsigned apb_idle = apb.max_idle;
              int unsigned signature = 0;
              int unsigned own_wrong = 0;
              logic [31:0] status;
              longint unsigned waited = current_cycle;
              do apb.read(RegMapStatus, status); while (status[0] && current_cycle - waited < 5000);
              if (status[0])
                fail_at_cycle($sformatf("node %s: map sweep still running", torus.label(node)));
              apb.max_idle = 0;
              for (int unsigned r = 0; r < torus.count; r++) begin
                agr_node_t row = torus.coord(r);
                for (int unsigned p = 0; p < NumTorusPorts; p++) begin
                  logic [31:0] data;
                  bit error;
                  int expected = agr_model_map_field(int'(row), int'(p));
                  if (!torus.port_used(p) || (marked_only && expected == 0)) continue;
                  apb.write(RegMapAddr, 32'(row) | (32'(p) << 16));
                  apb.transfer(1'b0, RegMapData, '0, data, error);
                  read_count++;
                  signature = signature * 33 + data + (error << 30);
                  if (error || data !== 32'(expected)) begin
                    own_wrong++;
                    if (own_wrong <= 3) begin
                      fail_at_cycle($sformatf(
                                    "node %s %s: map row %03h port %0d reads 0x%08h%s, model 0x%08h",
                                    torus.label(node), when, row, p, data,
                                    error ? " with pslverr" : "", expected));
                    end
                  end
                end
              end
              apb.max_idle = apb_idle;
              wrong += own_wrong;
              signatures[signature]++;
            end
          join_none
        end
        wait fork;
      end
    join
    $display("[%0d] bench: maps %s: %0d fields read in %0d cycles, %0d fields of the model hold a fault, %0d differ, %0d distinct maps",
             current_cycle, when, read_count, current_cycle - started, marked, wrong,
             signatures.num());
    if (wrong != 0) fail_at_cycle($sformatf("%0d map fields differ from the model %s", wrong, when));
  endtask

  // distinct notice keys seen on links between live nodes against the expected ones
  function automatic int unsigned check_notice_keys(string when);
    int unsigned seen = 0;
    int unsigned missing = 0;
    int unsigned extra = 0;
    foreach (agr_tb_net_monitor::notice_first[key]) begin
      int unsigned origin = (key >> 3) & 12'hfff;
      if (failed[torus.index(agr_node_t'(origin))]) continue;
      if (!expected_keys.exists(key)) begin
        extra++;
        fail_at_cycle($sformatf("%s: notice of epoch %0d from %03h port %0d not expected", when,
                                key >> 16, origin, key & 7));
      end else begin
        seen++;
      end
    end
    foreach (expected_keys[key]) begin
      if (agr_tb_net_monitor::notice_first.exists(key)) continue;
      missing++;
      fail_at_cycle($sformatf("%s: notice of epoch %0d from %03h port %0d never sent", when,
                              key >> 16, (key >> 3) & 12'hfff, key & 7));
    end
    $display("[%0d] bench: %s: %0d distinct notices seen, %0d expected, %0d missing, %0d unexpected, %0d resent copies",
             current_cycle, when, seen, expected_keys.num(), missing, extra,
             agr_tb_net_monitor::resend_copies);
    return seen;
  endfunction

  // A node records one declaration per cycle, lowest port first, each taking the pending epoch
  // plus one as it stood a cycle before. The second therefore takes the same epoch as the first,
  // and the third and later ones the epoch after.
  function automatic int declared_epoch(int active, int unsigned order);
    return active + ((order < 2) ? 1 : 2);
  endfunction

  function automatic int unsigned keys_of_epoch(int epoch);
    int unsigned count = 0;
    foreach (expected_keys[key]) count += expected_keys[key] == (epoch & 255);
    return count;
  endfunction

  // the watchdog stops following packets that any failed node may hold or never receive
  task automatic unwatch_failed();
    forever begin
      foreach (agr_tb_traffic::sent[id]) begin
        if (scoreboard.is_finished(id)) continue;
        foreach (failed[n]) begin
          if (failed[n] && touches(agr_tb_traffic::sent[id], n)) begin
            watchdog.packet_finished(id);
            break;
          end
        end
      end
      repeat (200) @(posedge clock_if.clk);
    end
  endtask

  function automatic int unsigned excuse_failed();
    int unsigned excused = 0;
    foreach (agr_tb_traffic::sent[id]) begin
      if (!scoreboard.is_expected(id) || scoreboard.is_finished(id)) continue;
      foreach (failed[n]) begin
        if (failed[n] && touches(agr_tb_traffic::sent[id], n)) begin
          scoreboard.excuse(agr_tb_traffic::sent[id], int'(torus.coord(n)));
          excused++;
          break;
        end
      end
    end
    return excused;
  endfunction

  // A 2x2x2 block of nodes loses power while links elsewhere are cut at both ends, with the pending
  // epoch two ahead of the active one, so that every declaration joins it. More than 32 distinct
  // notices are then ahead of the active epoch at every node at once.
  task automatic test_many_notices();
    int unsigned extra_cuts = 9;
    int unsigned block[$];
    int unsigned node;
    int unsigned port;
    int unsigned cut_nodes[$];
    int unsigned cut_ports[$];
    int first;
    int merged;
    int unsigned seen;
    int unsigned excused;
    int epoch;
    longint unsigned struck;
    void'($value$plusargs("cuts=%d", extra_cuts));
    manager_delay = 64;
    bring_up();
    if (!$test$plusargs("cycle_limit=")) watchdog.cycle_limit = 60000;
    if (torus_name != "4x4x2") $fatal(1, "the block test needs the 4x4x2 torus");
    take_manager();
    manager.flood_limit = 6000;
    record_hops();
    start_traffic();
    fork
      unwatch_failed();
    join_none
    repeat (300) @(posedge clock_if.clk);
    first = manager.active_epoch;
    merged = first + 2;
    for (int z = 0; z < 2; z++)
      for (int y = 1; y <= 2; y++) for (int x = 1; x <= 2; x++) block.push_back(x + 4 * y + 16 * z);

    // two faults outside the block raise the pending epoch two ahead at every node. The block
    // counts as failed while links are chosen, so that the live nodes stay connected without it
    for (int fault = 1; fault <= 2; fault++) begin
      foreach (block[i]) failed[block[i]] = 1'b1;
      if (!pick_survivor_link(node, port)) $fatal(1, "no link left to cut");
      foreach (block[i]) failed[block[i]] = 1'b0;
      cut_expected(node, port, first + fault);
      repeat (150) @(posedge clock_if.clk);
    end

    // links elsewhere
    foreach (block[i]) failed[block[i]] = 1'b1;
    for (int i = 0; i < int'(extra_cuts); i++) begin
      if (!pick_survivor_link(node, port)) $fatal(1, "no link left to cut");
      cut_nodes.push_back(node);
      cut_ports.push_back(port);
    end
    foreach (block[i]) begin
      failed[block[i]] = 1'b0;
      for (int p = 0; p < NumTorusPorts; p++) begin
        int unsigned far = torus.neighbor(block[i], p);
        if (!(far inside {block})) begin
          cut_count[far]++;
          expect_notice(merged, far, p ^ 1);
        end
      end
    end
    foreach (cut_nodes[i]) begin
      expect_notice(merged, cut_nodes[i], cut_ports[i]);
      expect_notice(merged, torus.neighbor(cut_nodes[i], cut_ports[i]), cut_ports[i] ^ 1);
    end

    // the block and the links go in one cycle, so that no declaration sees another's notice
    foreach (block[i]) begin
      failed[block[i]] = 1'b1;
      manager.failed[block[i]] = 1'b1;
      traffic[block[i]].enabled = 1'b0;
      void'(host[block[i]].source.flush());
    end
    foreach (traffic[n]) traffic[n].set_destinations(torus, failed);
    @(posedge clock_if.clk);
    foreach (block[i]) begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        int unsigned far = torus.neighbor(block[i], p);
        take_link(block[i], p);
        channel[block[i]][p].cut_cycle = current_cycle;
        channel[far][p^1].cut_cycle = current_cycle;
      end
    end
    foreach (cut_nodes[i]) begin
      int unsigned far = torus.neighbor(cut_nodes[i], cut_ports[i]);
      take_link(cut_nodes[i], cut_ports[i]);
      channel[cut_nodes[i]][cut_ports[i]].cut_cycle = current_cycle;
      channel[far][cut_ports[i]^1].cut_cycle = current_cycle;
    end
    struck = current_cycle + 1;
    $display("[%0d] bench: block of 8 nodes fails with %0d links cut elsewhere, %0d notices expected in epoch %0d, %0d ahead of the active epoch %0d",
             current_cycle, extra_cuts, keys_of_epoch(merged), merged, expected_keys.num(), first);

    // drained packets wait for the last commit, which comes after the floods, two map reads and
    // two table writes
    watchdog.age_limit += 12000;

    // flood over everywhere, then every node in the window of the merged epoch
    repeat (100) @(posedge clock_if.clk);
    poll_logs();
    manager.wait_flood_over();
    if (failures == 0) begin
      $display("[%0d] bench: floods over %0d cycles after the block failed", current_cycle,
               current_cycle - struck);
      $display("MEASURED many_notices_flood_over=%0d cycles", current_cycle - struck);
    end
    seen = check_notice_keys("block failure");
    poll_logs();
    begin
      int unsigned by_info[8];
      foreach (manager.events[i])
        if (manager.events[i].kind == EventNotice) by_info[manager.events[i].info & 7]++;
      $display("bench: NOTICE entries by INFO 0 to 4: %0d %0d %0d %0d %0d, %0d MERGE, %0d events lost",
               by_info[0], by_info[1], by_info[2], by_info[3], by_info[4],
               manager.kind_count[EventMerge], manager.lost_events);
    end
    $display("MEASURED many_notices_distinct=%0d in epoch %0d, %0d ahead of the active epoch",
             keys_of_epoch(merged), merged & 255, seen);

    // without the flood over no epoch may be committed, and the traffic never drains
    if (failures != 0) begin
      $error("TEST FAILED %s with %0d failures, the floods are not over", test_name, failures);
      $finish;
    end
    check_windows(1'b1, merged, "after the floods");
    check_maps("before the commits", 1'b1);

    // the two epochs, each swept from the maps
    write_next_epoch(epoch);
    commit_all(epoch);
    check_table_epochs(epoch);
    write_next_epoch(epoch);
    commit_all(epoch);
    check_table_epochs(merged);
    check_windows(1'b0, merged, "after the commits");
    check_maps("after the commits");

    repeat (300) @(posedge clock_if.clk);
    stop_traffic();
    repeat (1000) @(posedge clock_if.clk);
    release_manager();
    excused = excuse_failed();
    $display("bench: %0d packets excused for the failed block", excused);
  endtask

  // The manager begins the next epoch at every node with no window open, after map writes for a
  // link known to be bad, and commits it node by node from z = 0. A link between two nodes of
  // z = 1 fails half way through, where one half of the nodes holds the begun epoch as active and
  // the other half only as pending.
  task automatic test_begin_no_window();
    int unsigned near = 21;
    int unsigned near_port = PortXPlus;
    int unsigned known_node = 0;
    int unsigned known_port = PortYPlus;
    int unsigned lower[$];
    int unsigned upper[$];
    int unsigned wrong_epoch = 0;
    int unsigned right_epoch = 0;
    longint unsigned sweep_start;
    agr_node_t near_origin;
    agr_node_t far_origin;
    int first;
    int epoch;
    manager_delay = 64;
    bring_up();
    if (!$test$plusargs("cycle_limit=")) watchdog.cycle_limit = 40000;
    swap_start = new[torus.count];
    swap_done = new[torus.count];
    take_manager();
    record_hops();
    start_traffic();
    repeat (300) @(posedge clock_if.clk);
    first = manager.active_epoch;

    // the link known to be bad leaves the tables and is written down in every map
    take_link(known_node, known_port);
    if (cut_count.size() == 0) cut_count = new[torus.count];
    manager.update_map(torus.coord(known_node), known_port, map_link_field(first, 1'b0));
    manager.update_map(torus.coord(torus.neighbor(known_node, known_port)), known_port ^ 1,
                       map_link_field(first, 1'b0));

    write_next_epoch(epoch);
    check_windows(1'b0, epoch, "after the begins");

    // commit sweep, lower half first, and the fault in the upper half
    foreach (host[n]) begin
      if (torus.coord(n).z == 0) lower.push_back(n);
      else upper.push_back(n);
    end
    sweep_start = current_cycle;
    commit_in_order(epoch, lower, 8);
    cut_expected(near, near_port, epoch + 1);
    commit_in_order(epoch, upper, 8);
    manager.close_sweep(epoch, sweep_start);
    check_table_epochs(epoch);
    repeat (200) @(posedge clock_if.clk);
    manager.wait_flood_over();
    check_windows(1'b1, epoch + 1, "after the fault");
    void'(check_notice_keys("fault in the sweep"));

    // every node took the fault's notices with the next epoch
    poll_logs();
    near_origin = torus.coord(near);
    far_origin = torus.coord(torus.neighbor(near, near_port));
    foreach (manager.events[i]) begin
      agr_tb_net_event_t entry = manager.events[i];
      agr_control_flit_t notice = FlitWidth'(entry.header);
      if (entry.kind != EventNotice || entry.info > 1) continue;
      if (notice.origin != near_origin && notice.origin != far_origin) continue;
      if (int'(entry.epoch) == ((epoch + 1) & 255)) right_epoch++;
      else begin
        wrong_epoch++;
        if (wrong_epoch <= 4)
          fail_at_cycle($sformatf("node %s logged the notice of %03h port %0d with epoch %0d, expected %0d",
                                  torus.label(entry.node_index), notice.origin,
                                  notice.origin_port, entry.epoch, (epoch + 1) & 255));
      end
    end
    $display("bench: %0d NOTICE entries of the fault with epoch %0d, %0d with another, %0d events lost",
             right_epoch, (epoch + 1) & 255, wrong_epoch, manager.lost_events);
    if (right_epoch < 2 * torus.count && manager.lost_events == 0)
      fail_at_cycle($sformatf("only %0d NOTICE entries of the fault", right_epoch));

    // the next tables, from the same fault set at every node
    wait_manager_work();
    write_next_epoch(epoch);
    commit_all(epoch);
    check_table_epochs(epoch);
    check_windows(1'b0, epoch, "after the commit");
    check_maps("after the commit");
    release_manager();
  endtask

  // A retrained link is cleared and a link known to be bad is written down in every map while
  // another fault's window is open. The next epoch is then committed.
  task automatic test_map_window();
    int unsigned retrained_node;
    int unsigned retrained_port;
    int unsigned known_node;
    int unsigned known_port;
    int unsigned node;
    int unsigned port;
    int unsigned far;
    longint unsigned start;
    int first;
    int epoch;
    manager_delay = 64;
    bring_up();
    if (!$test$plusargs("cycle_limit=")) watchdog.cycle_limit = 40000;
    take_manager();
    record_hops();
    start_traffic();
    repeat (300) @(posedge clock_if.clk);
    first = manager.active_epoch;

    // a fault repaired by its own epoch
    if (!pick_survivor_link(retrained_node, retrained_port)) $fatal(1, "no link to cut");
    cut_expected(retrained_node, retrained_port, first + 1);
    wait_manager_work();
    write_next_epoch(epoch);
    commit_all(epoch);
    check_table_epochs(epoch);

    // the link is retrained at both ends
    far = torus.neighbor(retrained_node, retrained_port);
    channel[retrained_node][retrained_port].cut_cycle = 0;
    channel[far][retrained_port^1].cut_cycle = 0;
    channel[retrained_node][retrained_port].restore();
    channel[far][retrained_port^1].restore();
    repeat (20) @(posedge clock_if.clk);
    host[retrained_node].apb.write(RegLinkRetrain, 32'(1 << retrained_port));
    host[far].apb.write(RegLinkRetrain, 32'(1 << (retrained_port ^ 1)));
    fork
      host[retrained_node].wait_links_up(NumTorusPorts'(1 << retrained_port), 3000, 1000);
      host[far].wait_links_up(NumTorusPorts'(1 << (retrained_port ^ 1)), 3000, 1000);
    join
    $display("[%0d] bench: link %s port %0d retrained", current_cycle,
             torus.label(retrained_node), retrained_port);

    // another fault opens a window
    if (!pick_survivor_link(node, port)) $fatal(1, "no link to cut");
    cut_expected(node, port, epoch + 1);
    repeat (200) @(posedge clock_if.clk);
    check_windows(1'b1, epoch + 1, "after the second fault");

    // the map updates, inside that window
    void'(agr_model_link_tables(int'(torus.coord(retrained_node)), int'(retrained_port), 1));
    link_taken[retrained_node][retrained_port] = 1'b0;
    link_taken[far][retrained_port^1] = 1'b0;
    start = current_cycle;
    manager.update_map(torus.coord(retrained_node), retrained_port, '0);
    manager.update_map(torus.coord(far), retrained_port ^ 1, '0);
    if (!pick_survivor_link(known_node, known_port)) $fatal(1, "no link to leave out");
    take_link(known_node, known_port);
    manager.update_map(torus.coord(known_node), known_port, map_link_field(epoch, 1'b0));
    manager.update_map(torus.coord(torus.neighbor(known_node, known_port)), known_port ^ 1,
                       map_link_field(epoch, 1'b0));
    $display("[%0d] bench: map updates at every node took %0d cycles", current_cycle,
             current_cycle - start);
    check_windows(1'b1, epoch + 1, "after the map updates");
    check_maps("in the window", 1'b1);

    // the next epoch, built from the updated maps' fault set
    manager.wait_flood_over();
    write_next_epoch(epoch);
    commit_all(epoch);
    check_table_epochs(epoch);
    check_windows(1'b0, epoch, "after the commit");
    check_maps("after the commit");
    void'(check_notice_keys("two faults"));
    release_manager();
  endtask

  // At least 40 links fail in one cycle, each node keeping three live links and the pod staying
  // connected. Their 80 notices take two epochs and fill the records of many nodes, which defer
  // what they cannot record. The floods must end, the maps and the next tables must equal the
  // model's, and every packet must be delivered once.
  task automatic test_storm();
    int unsigned links = 40;
    int unsigned cut_nodes[$];
    int unsigned cut_ports[$];
    int unsigned node;
    int unsigned port;
    longint unsigned struck;
    logic [NumTorusPorts-1:0] cut_ports_of[];
    int unsigned draws = 0;
    int first;
    int newest;
    int epoch;
    string source_label = hardware_source ? "hardware" : "software";
    void'($value$plusargs("links=%d", links));
    manager_delay = 64;
    bring_up();
    if (!$test$plusargs("cycle_limit=")) watchdog.cycle_limit = 60000;
    if (torus_name != "4x4x2") $fatal(1, "the storm test needs the 4x4x2 torus");
    take_manager();
    manager.flood_limit = 10000;
    record_hops();
    start_traffic();
    repeat (300) @(posedge clock_if.clk);
    first = manager.active_epoch;
    cut_ports_of = new[torus.count];
    foreach (cut_ports_of[n]) cut_ports_of[n] = '0;

    // a draw that gets stuck before the count is taken back and drawn again
    while (cut_nodes.size() < links) begin
      if (draws++ == 50) $fatal(1, "no set of %0d links found", links);
      foreach (cut_nodes[i]) begin
        link_taken[cut_nodes[i]][cut_ports[i]] = 1'b0;
        link_taken[torus.neighbor(cut_nodes[i], cut_ports[i])][cut_ports[i]^1] = 1'b0;
      end
      cut_nodes.delete();
      cut_ports.delete();
      cut_count = new[torus.count];
      while (cut_nodes.size() < links && pick_survivor_link(node, port, 3)) begin
        cut_nodes.push_back(node);
        cut_ports.push_back(port);
      end
    end
    foreach (cut_nodes[i]) begin
      int unsigned far = torus.neighbor(cut_nodes[i], cut_ports[i]);
      cut_ports_of[cut_nodes[i]][cut_ports[i]] = 1'b1;
      cut_ports_of[far][cut_ports[i]^1] = 1'b1;
    end
    newest = first;
    foreach (cut_ports_of[n]) begin
      int unsigned order = 0;
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (!cut_ports_of[n][p]) continue;
        expect_notice(declared_epoch(first, order), n, p);
        if (declared_epoch(first, order) > newest) newest = declared_epoch(first, order);
        order++;
      end
    end

    @(posedge clock_if.clk);
    foreach (cut_nodes[i]) begin
      int unsigned far = torus.neighbor(cut_nodes[i], cut_ports[i]);
      take_link(cut_nodes[i], cut_ports[i]);
      channel[cut_nodes[i]][cut_ports[i]].cut_cycle = current_cycle;
      channel[far][cut_ports[i]^1].cut_cycle = current_cycle;
    end
    struck = current_cycle + 1;
    $display("[%0d] bench: %0d links fail at once in draw %0d, %0d notices expected, %0d in epoch %0d",
             current_cycle, links, draws, expected_keys.num(), keys_of_epoch(first + 1), first + 1);

    // Packets drained in the window wait for the second commit, which comes after the floods,
    // two map reads and two table writes, and then for the reinjection of every packet drained
    // before them, so the bound grows by far more than one window.
    watchdog.age_limit += 30000;

    repeat (100) @(posedge clock_if.clk);
    poll_logs();
    manager.wait_flood_over();
    if (failures == 0) begin
      $display("MEASURED storm_flood_over_%s=%0d cycles after %0d links failed", source_label,
               current_cycle - struck, links);
    end
    void'(check_notice_keys("storm"));
    poll_logs();
    report_deferrals();
    if (failures != 0) begin
      $error("TEST FAILED %s with %0d failures, the floods are not over", test_name, failures);
      $finish;
    end
    check_windows(1'b1, newest, "after the floods");
    check_maps("before the commits", 1'b1);

    while (manager.active_epoch < newest) begin
      write_next_epoch(epoch);
      commit_all(epoch);
      check_table_epochs(epoch);
    end
    check_windows(1'b0, newest, "after the commits");
    check_maps("after the commits");

    repeat (300) @(posedge clock_if.clk);
    stop_traffic();
    repeat (1000) @(posedge clock_if.clk);
    release_manager();
  endtask

  // DEFERRED at every live node, and the nodes whose record filled
  task automatic report_deferrals();
    int unsigned nodes = 0;
    longint unsigned total = 0;
    fork
      begin
        foreach (host[n]) begin
          automatic int unsigned node = n;
          if (failed[node]) continue;
          fork
            begin
              logic [31:0] value;
              host[node].apb.read(RegDeferredCount, value);
              total += value;
              if (value != 0) nodes++;
            end
          join_none
        end
        wait fork;
      end
    join
    $display("MEASURED %s_deferrals=%0d at %0d nodes", test_name, total, nodes);
    if (nodes < 2) fail_at_cycle($sformatf("only %0d nodes deferred a notice", nodes));
  endtask
