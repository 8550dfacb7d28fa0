typedef struct {
  int unsigned node_index;
  agr_event_kind_e kind;
  int unsigned port;
  int unsigned epoch;
  int unsigned info;
  int unsigned source;
  agr_route_word_t header;
  longint unsigned cycle;
  longint unsigned stamp;
} agr_tb_net_event_t;

typedef struct {
  int unsigned node_index;
  int unsigned port;
} agr_tb_link_end_t;

// the fabric manager: watches every node's log, then writes and commits new tables everywhere
class agr_tb_manager;

  localparam logic [31:0] IrqMask = (32'h1 << EventLinkDown) | (32'h1 << EventNotice) |
      (32'h1 << EventWindowOpen) | (32'h1 << EventMerge) | 32'h1;

  agr_tb_torus torus;
  agr_tb_host hosts[];
  bit failed[];
  int unsigned delay = 2000;
  int unsigned table_pairs = 2048;
  int unsigned poll_interval = 64;
  int unsigned flood_limit = 20000;
  bit watching;

  // tables built by every node's table compute unit instead of written over APB
  bit hardware_source;
  int unsigned compute_limit = 20000;
  int unsigned compute_worst;
  int unsigned compute_restarts;
  int unsigned compute_rounds;
  int unsigned pairs_checked;
  int unsigned signatures[int unsigned];
  bit notice_applied[int unsigned];

  // starts one node at a time in this order when the gap is set, and what the units reported
  int unsigned start_order[$];
  int unsigned start_gap;
  int unsigned started_count;
  int unsigned compute_passes;
  int unsigned compute_refusals;
  int unsigned restart_events;
  int unsigned refusal_events;

  // a unit seen restarted while the manager waits for it is started again at once, which it
  // must refuse while it still computes
  bit start_again_on_restart;

  // a BEGIN since the last round of WINDOW reads, and map updates not yet done at every node
  bit round_owed;
  int unsigned map_updates;

  // epochs as plain counts, the registers take the low eight bits
  int active_epoch = -1;
  int noticed_epoch = -1;
  int unsigned commits;
  longint unsigned commit_start[$];
  longint unsigned commit_cycles[$];

  // faults seen and not yet in a table
  agr_tb_link_end_t down_links[$];
  bit fault_waiting;
  longint unsigned fault_cycle;
  bit busy;

  // every entry read, for the tests
  agr_tb_net_event_t events[$];
  mailbox #(agr_tb_net_event_t) cuts;
  mailbox #(agr_tb_net_event_t) drains;
  int unsigned lost_events;
  int unsigned kind_count[16];
  int unsigned node_drains[];
  int unsigned node_lost[];

  function new(agr_tb_torus torus, agr_tb_host hosts[]);
    this.torus = torus;
    this.hosts = hosts;
    failed = new[torus.count];
    node_drains = new[torus.count];
    node_lost = new[torus.count];
    cuts = new();
    drains = new();
  endfunction

  function int unsigned register_epoch(int epoch);
    return epoch & ((1 << EpochNumWidth) - 1);
  endfunction

  task enable_interrupts();
    fork
      begin
        for (int unsigned n = 0; n < torus.count; n++) begin
          automatic int unsigned node = n;
          fork
            hosts[node].apb.write(RegIrqEnable, IrqMask);
          join_none
        end
        wait fork;
      end
    join
  endtask

  // one entry per iteration, popped after it is read
  task read_log(int unsigned node);
    logic [31:0] count;
    logic [31:0] lost;
    hosts[node].apb.read(RegEventCount, count);
    for (int i = 0; i < int'(count[6:0]); i++) begin
      agr_tb_net_event_t entry;
      logic [31:0] words[4];
      for (int w = 0; w < 4; w++) hosts[node].apb.read(RegEventData + 16'(4 * w), words[w]);
      hosts[node].apb.write(RegEventPop, 32'h0);
      entry.node_index = node;
      entry.kind = agr_event_kind_e'(words[0][3:0]);
      entry.port = words[0][6:4];
      entry.epoch = words[0][15:8];
      entry.info = words[0][22:16];
      entry.source = words[0][28:24];
      entry.header = {words[2], words[1]};
      entry.cycle = current_cycle;
      entry.stamp = words[3];
      take_event(entry);
    end
    // the log may lose an entry when one source reports faster than the log drains
    hosts[node].apb.read(RegEventLost, lost);
    if (int'(lost[15:0]) != node_lost[node]) begin
      lost_events += int'(lost[15:0]) - node_lost[node];
      node_lost[node] = lost[15:0];
      $display("[%0d] manager: node %s has lost %0d events", current_cycle, torus.label(node),
               lost[15:0]);
    end
  endtask

  function void take_event(agr_tb_net_event_t entry);
    events.push_back(entry);
    kind_count[entry.kind]++;
    case (entry.kind)
      EventLinkDown: begin
        // the far end's entry of a link already taken out of the tables is no new fault
        int live = agr_model_live_ports(int'(torus.coord(entry.node_index)));
        if (live >= 0 && live[entry.port]) begin
          down_links.push_back('{entry.node_index, entry.port});
          note_fault();
        end
      end
      EventNotice, EventWindowOpen: begin
        // notice epochs are within a few of the active one, so the count is rebuilt from it
        int base = (active_epoch < 0) ? 0 : active_epoch;
        int epoch = base - (base % 256) + int'(entry.epoch);
        if (epoch < base - 128) epoch += 256;
        if (entry.source == EventSrcCompute) begin
          restart_events++;
        end else begin
          if (epoch > noticed_epoch) noticed_epoch = epoch;
          if (epoch > active_epoch) note_fault();
        end
      end
      EventBeginRefused: if (entry.source == EventSrcCompute) refusal_events++;
      EventCut: void'(cuts.try_put(entry));
      EventDrain: begin
        node_drains[entry.node_index]++;
        void'(drains.try_put(entry));
      end
      default: ;
    endcase
  endfunction

  function void note_fault();
    if (!fault_waiting) fault_cycle = current_cycle;
    fault_waiting = 1'b1;
  endfunction

  task poll_once();
    fork
      begin
        for (int unsigned n = 0; n < torus.count; n++) begin
          automatic int unsigned node = n;
          if (failed[node]) continue;
          fork
            begin
              logic [31:0] status;
              hosts[node].apb.read(RegIrqStatus, status);
              if (status != 0) hosts[node].apb.write(RegIrqStatus, status);
              read_log(node);
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  task run();
    watching = 1'b1;
    forever begin
      repeat (poll_interval) @(posedge hosts[0].apb.vif.clk);
      if (!watching) continue;
      poll_once();
      if (fault_waiting && work_pending() && current_cycle - fault_cycle >= delay) reconfigure();
      else if (!work_pending()) fault_waiting = 1'b0;
    end
  endtask

  function void apply_faults();
    while (down_links.size() != 0) begin
      agr_tb_link_end_t link = down_links.pop_front();
      void'(agr_model_link_set(int'(torus.coord(link.node_index)), int'(link.port), 0));
    end
  endfunction

  function bit work_pending();
    return down_links.size() != 0 || noticed_epoch > active_epoch;
  endfunction

  // every node is ready before any commit and committed before the next epoch, and a fault merged
  // into an epoch already written gets one more epoch
  task reconfigure();
    busy = 1'b1;
    while (work_pending()) begin
      int target = (noticed_epoch > active_epoch) ? noticed_epoch : active_epoch + 1;
      while (active_epoch < target) begin
        apply_faults();
        write_epoch(active_epoch + 1);
        commit_epoch(active_epoch + 1);
        poll_once();
        if (noticed_epoch > target) target = noticed_epoch;
      end
      poll_once();
    end
    fault_waiting = 1'b0;
    busy = 1'b0;
  endtask

  // as the shared table programmer, but over the pairs of the bench's smaller table
  task load_node(int unsigned node, int unsigned epoch);
    agr_tb_table_programmer tables = hosts[node].tables;
    agr_tb_apb_manager apb = hosts[node].apb;
    int id = int'(torus.coord(node));
    int base = agr_model_node_active(id);
    logic [NumTorusPorts-1:0] dirs = NumTorusPorts'(agr_model_up_dirs(int'(epoch), id));
    int unsigned apb_idle = apb.max_idle;
    int unsigned pairs[$];
    bit accepted;
    tables.start(epoch, accepted);
    round_owed = 1'b1;
    if (!accepted) return;
    apb.write(RegTableDirs, 32'(dirs));
    apb.max_idle = 0;
    for (int unsigned pair = 0; pair < table_pairs; pair++) begin
      apb.write(RegTableData, tables.model_pair(epoch, pair, base));
      if (tables.in_torus(2 * pair) || tables.in_torus(2 * pair + 1)) pairs.push_back(pair);
    end
    apb.max_idle = apb_idle;
    tables.check_table(epoch, base, pairs);
    apb.read_expect(RegTableDirs, 32'(dirs));
    tables.finish_table(epoch);
  endtask

  task write_epoch(int epoch);
    while (map_updates != 0) @(posedge hosts[0].apb.vif.clk);
    if (hardware_source) begin
      compute_epoch(epoch);
      return;
    end
    void'(agr_model_build(int'(register_epoch(epoch))));
    fork
      begin
        for (int unsigned n = 0; n < torus.count; n++) begin
          automatic int unsigned node = n;
          if (failed[node]) continue;
          fork
            load_node(node, register_epoch(epoch));
          join_none
        end
        wait fork;
      end
    join
  endtask

  // hardware table source

  task for_live_nodes_write(logic [ApbAddrWidth-1:0] address, logic [31:0] data);
    fork
      begin
        for (int unsigned n = 0; n < torus.count; n++) begin
          automatic int unsigned node = n;
          if (failed[node]) continue;
          fork
            hosts[node].apb.write(address, data);
          join_none
        end
        wait fork;
      end
    join
  endtask

  // set once at bring-up, with no window open and no table being written
  task select_hardware_source();
    hardware_source = 1'b1;
    for_live_nodes_write(RegTableSource, 32'h1);
    for (int unsigned n = 0; n < torus.count; n++) begin
      if (!failed[n]) hosts[n].apb.read_expect(RegTableSource, 32'h1, 32'h1);
    end
    $display("[%0d] manager: table source is the hardware at every node", current_cycle);
  endtask

  function bit epoch_ahead(int unsigned epoch, int unsigned than);
    int unsigned difference = (epoch - than) & 255;
    return difference >= 1 && difference <= 127;
  endfunction

  // Every distinct notice seen on a link goes into the model's map, as each controller writes it
  // when it records or defers the notice, with the fault kind and sequence number it carried and
  // in the order the notices were first seen. A notice first seen once its epoch is committed is
  // no longer recorded by any node, so it is left out.
  function void take_notices();
    int unsigned active = (active_epoch < 0) ? 0 : register_epoch(active_epoch);
    int unsigned keys[$];
    foreach (agr_tb_net_monitor::notice_first[key]) if (!notice_applied.exists(key)) keys.push_back(key);
    keys.sort() with (agr_tb_net_monitor::notice_first[item]);
    foreach (keys[i]) begin
      int unsigned key = keys[i];
      int unsigned epoch = key >> 16;
      agr_control_flit_t copy = agr_tb_net_monitor::notice_copy[key];
      notice_applied[key] = 1'b1;
      if (active_epoch >= 0 && !epoch_ahead(epoch, active)) begin
        $display("[%0d] manager: notice of epoch %0d from %03h port %0d seen after its commit",
                 current_cycle, epoch, (key >> 3) & 12'hfff, key & 7);
        continue;
      end
      void'(agr_model_map_notice_fields(int'(epoch), int'((key >> 3) & 12'hfff), int'(key & 7),
                                        int'(copy.fault), int'(copy.last_seq), 0));
    end
  endfunction

  // A start refused while the unit still computes the same epoch after a restart is waited out
  // like an accepted one. Any other outcome must be the model's.
  task start_compute(int unsigned node, int unsigned epoch);
    agr_tb_apb_manager apb = hosts[node].apb;
    int id = int'(torus.coord(node));
    bit accepted;
    logic [31:0] status;
    apb.write(RegComputeStart, 32'(epoch));
    apb.read(RegComputeStatus, status);
    started_count++;
    if (status[2] && status[1:0] != 2'b00 && int'(status[15:8]) == int'(epoch)) begin
      compute_refusals++;
      $display("[%0d] manager: node %s refused the start of epoch %0d while computing it, status 0x%08h",
               current_cycle, torus.label(node), epoch, status);
      return;
    end
    accepted = agr_model_node_begin(id, int'(epoch)) == 0;
    if (status[2] == accepted || (accepted && int'(status[15:8]) != int'(epoch))) begin
      fail_at_cycle($sformatf("manager: node %s start of epoch %0d, status 0x%08h, model %s",
                              torus.label(node), epoch, status, accepted ? "accepts" : "refuses"));
    end
  endtask

  task start_everywhere(int unsigned epoch);
    started_count = 0;
    if (start_gap != 0) begin
      foreach (start_order[i]) begin
        if (failed[start_order[i]]) continue;
        start_compute(start_order[i], epoch);
        repeat (start_gap) @(posedge hosts[0].apb.vif.clk);
      end
      return;
    end
    fork
      begin
        for (int unsigned n = 0; n < torus.count; n++) begin
          automatic int unsigned node = n;
          if (failed[node]) continue;
          fork
            start_compute(node, epoch);
          join_none
        end
        wait fork;
      end
    join
  endtask

  // READY with BUSY clear, polled while the unit computes
  task wait_compute_ready(int unsigned node, int unsigned epoch, longint unsigned started);
    logic [31:0] status;
    int unsigned restarts_seen = 0;
    forever begin
      hosts[node].apb.read(RegComputeStatus, status);
      if (status[1] && !status[0]) break;
      if (start_again_on_restart && status[0] && int'(status[31:16]) > restarts_seen) begin
        restarts_seen = status[31:16];
        start_compute(node, epoch);
        continue;
      end
      if (current_cycle - started > compute_limit) begin
        fail_at_cycle($sformatf("manager: node %s status 0x%08h, epoch %0d not ready after %0d cycles",
                                torus.label(node), status, epoch, compute_limit));
        return;
      end
      repeat (16) @(posedge hosts[node].apb.vif.clk);
    end
    if (int'(status[15:8]) != int'(epoch)) begin
      fail_at_cycle($sformatf("manager: node %s ready with status 0x%08h, expected epoch %0d",
                              torus.label(node), status, epoch));
    end
  endtask

  // one round of WINDOW and COMPUTE_STATUS reads, issued to every node at once: nodes whose
  // unit has left READY, restarted by a late notice, and nodes with a flood under way
  task check_round(output int unsigned restarted, output int unsigned flooding);
    int unsigned not_ready = 0;
    int unsigned busy_nodes = 0;
    fork
      begin
        for (int unsigned n = 0; n < torus.count; n++) begin
          automatic int unsigned node = n;
          if (failed[node]) continue;
          fork
            begin
              logic [31:0] window;
              logic [31:0] status;
              hosts[node].apb.read(RegWindow, window);
              hosts[node].apb.read(RegComputeStatus, status);
              if (window[1]) busy_nodes++;
              if (!status[1] || status[0]) not_ready++;
            end
          join_none
        end
        wait fork;
      end
    join
    restarted = not_ready;
    flooding = busy_nodes;
  endtask

  // signature, reached nodes and cycles of the ready bank against the model and the budget
  task check_compute_result(int unsigned node, int unsigned epoch, int unsigned signature,
                            int unsigned nodes);
    agr_tb_apb_manager apb = hosts[node].apb;
    int unsigned budget = 16 * torus.count + 512;
    logic [31:0] value;
    apb.read(RegComputeStatus, value);
    if (value[31:16] != 0) begin
      $display("[%0d] manager: node %s computation of epoch %0d restarted %0d times", current_cycle,
               torus.label(node), epoch, value[31:16]);
      compute_restarts += value[31:16];
    end
    apb.read(RegComputeSignature, value);
    signatures[value]++;
    if (value !== signature) begin
      fail_at_cycle($sformatf("manager: node %s signature 0x%08h for epoch %0d, model 0x%08h",
                              torus.label(node), value, epoch, signature));
    end
    apb.read(RegComputeNodes, value);
    if (int'(value[12:0]) != int'(nodes)) begin
      fail_at_cycle($sformatf("manager: node %s reached %0d nodes in epoch %0d, model %0d",
                              torus.label(node), value[12:0], epoch, nodes));
    end
    apb.read(RegComputeCycles, value);
    if (int'(value[23:0]) > compute_worst) compute_worst = value[23:0];
    if (int'(value[23:0]) > int'(budget)) begin
      fail_at_cycle($sformatf("manager: node %s computed epoch %0d in %0d cycles, budget %0d",
                              torus.label(node), epoch, value[23:0], budget));
    end
  endtask

  // the ready bank read back pair by pair, drain flags and parity from the previous active table
  task check_ready_bank(int unsigned node, int unsigned epoch);
    agr_tb_table_programmer tables = hosts[node].tables;
    int id = int'(torus.coord(node));
    int base = agr_model_node_active(id);
    int unsigned pairs[$];
    for (int unsigned pair = 0; pair < table_pairs; pair++) begin
      if (tables.in_torus(2 * pair) || tables.in_torus(2 * pair + 1)) pairs.push_back(pair);
    end
    tables.check_table(epoch, base, pairs);
    pairs_checked += pairs.size();
    hosts[node].apb.read_expect(RegTableDirs, 32'(agr_model_up_dirs(int'(epoch), id)));
    hosts[node].apb.read_expect(RegTableStatus, (32'd2 << 8) | (32'(epoch & 3) << 12),
                                32'h0000_3300);
    void'(agr_model_node_finish(id));
  endtask

  // Flood over, a start at every node, every node ready, and one more round of reads. A round
  // that finds a flood under way or a unit restarted goes back to the flood wait and starts
  // every node again, where a unit still busy with the epoch refuses. Then the signatures and
  // tables are checked.
  task compute_epoch(int epoch);
    int unsigned number = register_epoch(epoch);
    int unsigned signature;
    int unsigned nodes;
    int unsigned restarted;
    int unsigned flooding;
    int unsigned passes = 0;
    longint unsigned begun = current_cycle;
    longint unsigned started;
    do begin
      wait_flood_over();
      take_notices();
      void'(agr_model_build_map(int'(number), 0));
      started = current_cycle;
      start_everywhere(number);
      round_owed = 1'b1;
      fork
        begin
          for (int unsigned n = 0; n < torus.count; n++) begin
            automatic int unsigned node = n;
            if (failed[node]) continue;
            fork
              wait_compute_ready(node, number, started);
            join_none
          end
          wait fork;
        end
      join
      check_round(restarted, flooding);
      compute_rounds++;
      passes++;
      compute_passes++;
      if (restarted != 0 || flooding != 0) begin
        $display("[%0d] manager: epoch %0d, %0d units restarted and %0d nodes flooding after the round, starting again",
                 current_cycle, epoch, restarted, flooding);
      end
    end while ((restarted != 0 || flooding != 0) && passes < 8);
    if (restarted != 0 || flooding != 0) begin
      fail_at_cycle($sformatf("manager: epoch %0d still restarting after %0d passes", epoch,
                              passes));
    end
    round_owed = 1'b0;

    // again with every notice seen until the last round
    take_notices();
    void'(agr_model_build_map(int'(number), 0));
    signature = agr_model_map_signature(int'(number));
    nodes = agr_model_map_nodes(int'(number));
    signatures.delete();
    fork
      begin
        for (int unsigned n = 0; n < torus.count; n++) begin
          automatic int unsigned node = n;
          if (failed[node]) continue;
          fork
            begin
              check_compute_result(node, number, signature, nodes);
              check_ready_bank(node, number);
            end
          join_none
        end
        wait fork;
      end
    join
    if (signatures.num() != 1) begin
      fail_at_cycle($sformatf("manager: %0d distinct signatures for epoch %0d", signatures.num(),
                              epoch));
    end
    $display("[%0d] manager: epoch %0d computed at every node in %0d cycles and %0d passes, signature 0x%08h, %0d nodes reached",
             current_cycle, epoch, current_cycle - begun, passes, signature, nodes);
  endtask

  // the flood and its far-end declarations are over once a round of reads, issued to every node
  // at once, finds FLOOD_BUSY clear everywhere
  task wait_flood_over();
    longint unsigned started = current_cycle;
    bit busy_seen;
    do begin
      busy_seen = 1'b0;
      fork
        begin
          for (int unsigned n = 0; n < torus.count; n++) begin
            automatic int unsigned node = n;
            if (failed[node]) continue;
            fork
              begin
                logic [31:0] window;
                hosts[node].apb.read(RegWindow, window);
                if (window[1]) busy_seen = 1'b1;
              end
            join_none
          end
          wait fork;
        end
      join
      if (busy_seen && current_cycle - started > flood_limit) begin
        fail_at_cycle($sformatf("manager: FLOOD_BUSY still set after %0d cycles", flood_limit));
        busy_seen = 1'b0;
      end
    end while (busy_seen);
    round_owed = 1'b0;
  endtask

  task commit_epoch(int epoch);
    wait_flood_over();
    commit_start.push_back(current_cycle);
    fork
      begin
        for (int unsigned n = 0; n < torus.count; n++) begin
          automatic int unsigned node = n;
          if (failed[node]) continue;
          fork
            begin
              bit accepted;
              hosts[node].tables.commit(register_epoch(epoch), accepted);
              if (!accepted) begin
                fail_at_cycle($sformatf("manager: node %s refused the commit of epoch %0d",
                                        torus.label(node), epoch));
              end
            end
          join_none
        end
        wait fork;
      end
    join
    take_notices();
    active_epoch = epoch;
    commits++;
    commit_cycles.push_back(current_cycle);
    void'(agr_model_map_commit(int'(register_epoch(epoch))));
    $display("[%0d] manager: epoch %0d committed at every node", current_cycle, epoch);
  endtask

  // first tables after reset, which may take any epoch number
  task initial_tables(int first = 0);
    write_epoch(first);
    commit_epoch(first);
  endtask

  // The pod's map, as the model holds it, written field by field into the map of a node that
  // rejoins after its own reset. Its reset sweep must be over first, which map_access waits for.
  task copy_map(int unsigned node);
    int unsigned written = 0;
    for (int unsigned r = 0; r < torus.count; r++) begin
      agr_node_t row = torus.coord(r);
      for (int unsigned p = 0; p < NumTorusPorts; p++) begin
        logic [31:0] field = 32'(agr_model_map_field(int'(row), int'(p)));
        if (!torus.port_used(p) || field == 0) continue;
        map_access(node, 1'b1, row, p, field);
        written++;
      end
    end
    $display("[%0d] manager: %0d map fields written at rejoining node %s", current_cycle, written,
             torus.label(node));
  endtask

  // A node back from its own reset holds no table and a clear map. Once the bench has written
  // its registers, the manager copies the pod's map into it, retrains both ends of its links and
  // clears their fields at every node. Its first begin and commit come with the next epoch,
  // which the manager builds everywhere as usual.
  task rejoin(int unsigned node, logic [NumTorusPorts-1:0] ports);
    logic [NumTorusPorts-1:0] far_ports[];
    far_ports = new[torus.count];
    foreach (far_ports[n]) far_ports[n] = '0;
    void'(agr_model_node_reset(int'(torus.coord(node))));
    copy_map(node);

    // Both ends of every link, the far ends first because they are down. Training completes once
    // the far ends' retry stores are empty, after their recovery time-out at the latest.
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (!ports[p]) continue;
      far_ports[torus.neighbor(node, p)][p^1] = 1'b1;
    end
    foreach (far_ports[n]) if (far_ports[n] != 0) hosts[n].apb.write(RegLinkRetrain, 32'(far_ports[n]));
    fork
      begin
        foreach (far_ports[n]) begin
          automatic int unsigned far = n;
          if (far_ports[far] == 0) continue;
          fork
            hosts[far].wait_links_up(far_ports[far], 8000, 6000);
          join_none
        end
        hosts[node].wait_links_up(ports, 8000, 6000);
        wait fork;
      end
    join
    $display("[%0d] manager: links 0x%02h of node %s retrained at both ends", current_cycle, ports,
             torus.label(node));

    // the retrained links are up again in every map, the rejoining node's included
    failed[node] = 1'b0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      int unsigned far = torus.neighbor(node, p);
      if (!ports[p]) continue;
      void'(agr_model_link_tables(int'(torus.coord(node)), p, 1));
      update_map(torus.coord(node), p, '0);
      update_map(torus.coord(far), p ^ 1, '0);
    end
  endtask

  task wait_idle();
    while (fault_waiting || busy) @(posedge hosts[0].apb.vif.clk);
  endtask

  // one node's commit, for sweeps that commit the nodes of an epoch at different times
  task commit_node(int unsigned node, int epoch, output longint unsigned done);
    bit accepted;
    if (round_owed) wait_flood_over();
    hosts[node].tables.commit(register_epoch(epoch), accepted);
    done = current_cycle;
    if (!accepted) begin
      fail_at_cycle($sformatf("manager: node %s refused the commit of epoch %0d", torus.label(node),
                              epoch));
    end
  endtask

  // the epoch counts as committed once the last node of a sweep has taken it
  function void close_sweep(int epoch, longint unsigned started);
    take_notices();
    commit_start.push_back(started);
    active_epoch = epoch;
    commits++;
    commit_cycles.push_back(current_cycle);
    void'(agr_model_map_commit(int'(register_epoch(epoch))));
    $display("[%0d] manager: epoch %0d committed at every node, sweep from %0d", current_cycle,
             epoch, started);
  endfunction

  // MAP_DATA is refused while a sweep runs, so the status is read first. The manager starts no
  // commit while it updates a map, so a refusal after a clear status is an error
  task map_access(int unsigned node, bit write, agr_node_t row, int unsigned port,
                  inout logic [31:0] field);
    agr_tb_apb_manager apb = hosts[node].apb;
    logic [31:0] status;
    logic [31:0] data;
    bit error;
    longint unsigned started = current_cycle;
    do begin
      apb.read(RegMapStatus, status);
      if (status[0] && current_cycle - started > 5000) begin
        fail_at_cycle($sformatf("manager: node %s map sweep still running after 5000 cycles",
                                torus.label(node)));
        return;
      end
    end while (status[0]);
    apb.write(RegMapAddr, 32'(row) | (32'(port) << 16));
    apb.transfer(write, RegMapData, 32'(field), data, error);
    if (error) begin
      fail_at_cycle($sformatf("manager: node %s map %s of row %03h port %0d got pslverr",
                              torus.label(node), write ? "write" : "read", row, port));
      return;
    end
    if (!write) field = data;
  endtask

  // one field written at every live node, and in the model's map
  task update_map(agr_node_t row, int unsigned port, logic [31:0] field);
    map_updates++;
    void'(agr_model_map_write(int'(row), int'(port), int'(field)));
    fork
      begin
        for (int unsigned n = 0; n < torus.count; n++) begin
          automatic int unsigned node = n;
          automatic logic [31:0] value = field;
          if (failed[node]) continue;
          fork
            map_access(node, 1'b1, row, port, value);
          join_none
        end
        wait fork;
      end
    join
    map_updates--;
    $display("[%0d] manager: map row %03h port %0d written with 0x%08h at every node",
             current_cycle, row, port, field);
  endtask

  // a BEGIN of any epoch but the active one plus one is refused and leaves both banks as they were
  task try_begin(int unsigned node, int epoch);
    agr_tb_apb_manager apb = hosts[node].apb;
    logic [31:0] epochs_before;
    logic [31:0] epochs_after;
    logic [31:0] status_before;
    logic [31:0] status_after;
    bit accepted;
    apb.read(RegTableEpoch, epochs_before);
    apb.read(RegTableStatus, status_before);
    hosts[node].tables.start(register_epoch(epoch), accepted);
    apb.read(RegTableEpoch, epochs_after);
    apb.read(RegTableStatus, status_after);
    $display("[%0d] manager: begin of epoch %0d at node %s %s, table epochs 0x%04h", current_cycle,
             epoch, torus.label(node), status_after[17] ? "refused" : "accepted",
             epochs_after[15:0]);
    if (accepted) fail_at_cycle($sformatf("manager: the model takes a begin of epoch %0d", epoch));
    if (!status_after[17] || epochs_after[15:0] !== epochs_before[15:0] ||
        status_after[13:0] !== status_before[13:0]) begin
      fail_at_cycle($sformatf(
                    "manager: begin of epoch %0d at node %s, table epochs 0x%04h then 0x%04h, status 0x%08h then 0x%08h",
                    epoch, torus.label(node), epochs_before[15:0], epochs_after[15:0],
                    status_before, status_after));
    end
  endtask

endclass
