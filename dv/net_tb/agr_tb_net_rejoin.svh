  // node reset and rejoin, and restarted computations, included in the network bench's module

  // packets lost with a reset node, taken before it rejoins
  int unsigned lost_with_reset[$];
  bit watch_reset_node;

  task automatic unwatch_reset_node(int unsigned victim);
    while (watch_reset_node) begin
      foreach (agr_tb_traffic::sent[id]) begin
        if (!scoreboard.is_finished(id) && touches(agr_tb_traffic::sent[id], victim))
          watchdog.packet_finished(id);
      end
      repeat (200) @(posedge clock_if.clk);
    end
  endtask

  // registers of a node back from its own reset, as at bring-up
  task automatic reconfigure_node(int unsigned node);
    host[node].configure(misroute_limit);
    host[node].apb.write(RegProtocol, 32'(protocol));
    host[node].apb.write(RegBlockedTimeout, 32'(blocked_timeout));
    host[node].apb.write(RegRecoveryTimeout, 32'd1024);
    host[node].apb.write(RegIrqEnable, agr_tb_manager::IrqMask);
    if (hardware_source) host[node].apb.write(RegTableSource, 32'h1);
  endtask

  // Node R is reset in mid-run once the pod's epoch is past 128, so that a first epoch of its own
  // counted from reset would look ahead of the pod's. Its neighbours see its links leave the up
  // state and announce them, and the pod commits the epochs without R. The manager then rejoins R,
  // and one of its retrained links fails towards a neighbour before R's first commit, so R
  // announces it only by the far-end rule with the neighbour's epoch. R's first table comes with
  // the pod's next epoch, and every packet not lost in R's reset is delivered once.
  task automatic test_rejoin();
    int unsigned victim = 21;
    int unsigned cut_port = PortYPlus;
    int unsigned far;
    logic [NumTorusPorts-1:0] ports = '0;
    logic [31:0] value;
    longint unsigned declared;
    int pod;
    int newest;
    int epoch;
    void'($value$plusargs("victim=%d", victim));
    void'($value$plusargs("cut_port=%d", cut_port));
    if (!$test$plusargs("first_epoch=")) first_epoch = 129;
    manager_delay = 64;
    bring_up();
    if (!$test$plusargs("cycle_limit=")) watchdog.cycle_limit = 60000;
    if (victim >= torus.count || !torus.port_used(cut_port)) $fatal(1, "no node %0d or port %0d", victim, cut_port);
    take_manager();
    record_hops();

    // the neighbours' stored packets to the reset node are discarded at the recovery time-out,
    // which retraining waits for, so it is shortened from 4,096 cycles
    foreach (host[n]) host[n].apb.write(RegRecoveryTimeout, 32'd1024);
    start_traffic();
    repeat (400) @(posedge clock_if.clk);
    pod = manager.active_epoch;
    $display("[%0d] bench: pod at epoch %0d, node %s is reset", current_cycle, pod,
             torus.label(victim));

    // the reset, with traffic avoiding the node from then on
    for (int p = 0; p < NumTorusPorts; p++) ports[p] = torus.port_used(p);
    failed[victim] = 1'b1;
    manager.failed[victim] = 1'b1;
    traffic[victim].enabled = 1'b0;
    void'(host[victim].source.flush());
    foreach (traffic[n]) traffic[n].set_destinations(torus, failed);
    watch_reset_node = 1'b1;
    fork
      unwatch_reset_node(victim);
    join_none
    // a neighbour across a ring of two declares both of its ports towards the node
    newest = pod + 1;
    for (int p = 0; p < NumTorusPorts; p++) begin
      int unsigned far;
      int unsigned order = 0;
      int epoch_of_port;
      if (!ports[p]) continue;
      far = torus.neighbor(victim, p);
      for (int q = 0; q < NumTorusPorts; q++)
        if (ports[q] && q != p && torus.neighbor(victim, q) == far && (q ^ 1) < (p ^ 1))
          order++;
      epoch_of_port = declared_epoch(pod, order);
      take_link(victim, p);
      expect_notice(epoch_of_port, far, p ^ 1);
      if (epoch_of_port > newest) newest = epoch_of_port;
    end
    reset[victim].apply();

    // packets that reach the node before its first commit wait there for it, after the
    // neighbours' recovery time-out, a commit, the rejoin and another commit
    watchdog.age_limit += 12000;

    // the pod's epoch without the node
    repeat (200) @(posedge clock_if.clk);
    poll_logs();
    manager.wait_flood_over();
    void'(check_notice_keys("node reset"));
    check_windows(1'b1, newest, "after the reset");
    while (manager.active_epoch < newest) begin
      write_next_epoch(epoch);
      commit_all(epoch);
    end
    check_table_epochs(epoch);

    // no window and no table at the reset node, whatever it heard
    host[victim].apb.read(RegWindow, value);
    if (value[0] !== 1'b0) fail_at_cycle($sformatf("reset node reads WINDOW 0x%08h", value));
    host[victim].apb.read(RegTableStatus, value);
    if (value[0] !== 1'b0) fail_at_cycle($sformatf("reset node reads TABLE_STATUS 0x%08h", value));

    // rejoin, the packets still lost with the reset taken first
    foreach (agr_tb_traffic::sent[id]) begin
      if (scoreboard.is_expected(id) && !scoreboard.is_finished(id) &&
          touches(agr_tb_traffic::sent[id], victim))
        lost_with_reset.push_back(id);
    end
    watch_reset_node = 1'b0;
    reconfigure_node(victim);
    manager.rejoin(victim, ports);
    failed[victim] = 1'b0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (!ports[p]) continue;
      link_taken[victim][p] = 1'b0;
      link_taken[torus.neighbor(victim, p)][p^1] = 1'b0;
      void'(agr_model_link_set(int'(torus.coord(victim)), p, 1));
    end
    check_windows(1'b0, epoch, "after the rejoin", victim);

    // a retrained link fails towards the neighbour, which announces it first
    far = torus.neighbor(victim, cut_port);
    take_link(victim, cut_port);
    expect_notice(epoch + 1, far, cut_port ^ 1);
    expect_notice(epoch + 1, victim, cut_port);
    cut_link(victim, cut_port, 1'b0, declared);
    repeat (200) @(posedge clock_if.clk);
    poll_logs();
    manager.wait_flood_over();
    void'(check_notice_keys("fault before the first commit"));
    check_windows(1'b1, epoch + 1, "after the fault", victim);
    host[victim].apb.read(RegWindow, value);
    if (value[0] !== 1'b0)
      fail_at_cycle($sformatf("node %s reads WINDOW 0x%08h before its first commit",
                              torus.label(victim), value));

    // the pod's next epoch is the first of the node
    write_next_epoch(epoch);
    commit_all(epoch);
    check_table_epochs(epoch);
    check_windows(1'b0, epoch, "after the first commit");
    check_maps("after the first commit");
    $display("[%0d] bench: node %s rejoined with epoch %0d", current_cycle, torus.label(victim),
             epoch);

    // traffic to and from the node
    traffic[victim].enabled = 1'b1;
    foreach (traffic[n]) traffic[n].set_destinations(torus, failed);
    repeat (800) @(posedge clock_if.clk);
    stop_traffic();
    repeat (300) @(posedge clock_if.clk);
    release_manager();
    foreach (lost_with_reset[i]) begin
      if (!scoreboard.is_finished(lost_with_reset[i]))
        scoreboard.excuse(agr_tb_traffic::sent[lost_with_reset[i]], int'(torus.coord(victim)));
    end
    $display("bench: %0d packets were in or towards node %s at its reset", lost_with_reset.size(),
             torus.label(victim));
  endtask

  // The manager brings a link known to be bad into the next epoch e with no window open, starting
  // the nodes one at a time. The last node loses signal from its X+ neighbour before its start, so
  // its notice takes e and restarts the nodes already started, while the neighbour, which has
  // begun e, sees the link leave the up state and announces e + 1. A unit that the manager sees
  // restarted while it waits is started again and must refuse while it computes.
  task automatic test_compute_restart();
    int unsigned known_node = 0;
    int unsigned known_port = PortYPlus;
    int unsigned last;
    int unsigned last_port = PortXPlus;
    int unsigned far;
    int unsigned gap = 8;
    longint unsigned declared;
    int first;
    int epoch;
    hardware_source = 1'b1;
    void'($value$plusargs("gap=%d", gap));
    manager_delay = 64;
    bring_up();
    if (!$test$plusargs("cycle_limit=")) watchdog.cycle_limit = 40000;
    take_manager();
    record_hops();
    start_traffic();
    repeat (300) @(posedge clock_if.clk);
    first = manager.active_epoch;

    // the link known to be bad, in every map
    take_link(known_node, known_port);
    manager.update_map(torus.coord(known_node), known_port, map_link_field(first, 1'b0));
    manager.update_map(torus.coord(torus.neighbor(known_node, known_port)), known_port ^ 1,
                       map_link_field(first, 1'b0));

    // starts in node order, and the last node's link cut one way towards it before its start
    last = torus.count - 1;
    far = torus.neighbor(last, last_port);
    manager.start_order.delete();
    for (int unsigned n = 0; n < torus.count; n++) manager.start_order.push_back(n);
    manager.start_gap = gap;
    take_link(last, last_port);
    expect_notice(first + 1, last, last_port);
    expect_notice(first + 2, far, last_port ^ 1);
    manager.start_again_on_restart = 1'b1;
    fork
      write_next_epoch(epoch);
      begin
        wait (manager.started_count == torus.count - 1);
        cut_link(far, last_port ^ 1, 1'b0, declared);
        manager.start_gap = 0;
      end
    join
    manager.start_again_on_restart = 1'b0;
    commit_all(epoch);
    check_table_epochs(epoch);
    check_windows(1'b1, epoch + 1, "after the first commit");

    // the far end had begun e, so it saw the link leave the up state and announced e + 1
    write_next_epoch(epoch);
    commit_all(epoch);
    check_table_epochs(epoch);
    check_windows(1'b0, epoch, "after the commits");
    check_maps("after the commits");
    void'(check_notice_keys("fault between the starts"));
    poll_logs();
    $display("MEASURED compute_restart_passes=%0d, %0d restart entries, %0d starts refused (%0d logged)",
             manager.compute_passes, manager.restart_events, manager.compute_refusals,
             manager.refusal_events);
    if (manager.restart_events == 0 && manager.compute_restarts == 0)
      fail_at_cycle("no computation was restarted by the late notice");
    if (manager.compute_refusals == 0) fail_at_cycle("no start was refused by a busy unit");
    if (manager.refusal_events != manager.compute_refusals && manager.lost_events == 0)
      fail_at_cycle($sformatf("%0d refused starts, %0d logged", manager.compute_refusals,
                              manager.refusal_events));
    release_manager();
  endtask
