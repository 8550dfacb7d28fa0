class agr_tb_host;

  string name;
  agr_node_t coord;
  agr_node_t dim_last;
  int unsigned node;
  agr_tb_random random;
  agr_tb_apb_manager apb;
  agr_tb_axis_source source;
  agr_tb_axis_sink sink;
  agr_tb_axi_memory memory;
  agr_tb_table_programmer tables;
  agr_tb_scoreboard scoreboard;
  agr_tb_packet delivered[$];
  bit keep_delivered = 1'b0;

  // every cut entry read from the log, with the release cycle of the reset its time counts from
  agr_tb_reset reset;
  agr_tb_event_t cuts[$];
  longint unsigned cut_release[$];

  function new(string name, agr_node_t coord, agr_node_t dim_last, virtual agr_tb_apb_if apb_vif,
               virtual agr_tb_axis_if inject_vif, virtual agr_tb_axis_if eject_vif,
               virtual agr_tb_axi_if ring_vif, agr_tb_scoreboard scoreboard);
    this.name = name;
    this.coord = coord;
    this.dim_last = dim_last;
    this.node = int'(coord);
    this.scoreboard = scoreboard;
    random = new({name, ".traffic"});
    apb = new(apb_vif, name);
    source = new(inject_vif, name);
    sink = new(eject_vif, name);
    memory = new(ring_vif, name);
    tables = new(apb, name, node, dim_last);
  endfunction

  // inputs of the router driven to a quiet state before the first edge
  function void idle();
    apb.idle();
    source.idle();
    sink.idle();
    memory.idle();
  endfunction

  task start();
    fork
      source.run();
      sink.run();
      memory.run();
      forever begin
        agr_tb_packet packet;
        source.accepted.get(packet);
        scoreboard.expect_packet(packet);
      end
      forever begin
        agr_tb_packet frame;
        sink.received.get(frame);
        scoreboard.deliver(frame, coord);
        if (keep_delivered) delivered.push_back(frame);
      end
      forever begin
        agr_tb_packet packet;
        source.aborted.get(packet);
      end
    join_none
  endtask

  task configure(int unsigned misroute_limit = 2);
    apb.write(RegNode, 32'(coord));
    apb.write(RegTorusSize, 32'(dim_last));
    apb.write(RegMisrouteLimit, 32'(misroute_limit));
  endtask

  function agr_tb_packet send(agr_node_t dst, int unsigned length = 0);
    agr_tb_packet packet = agr_tb_packet::create(random, coord, dst, length);
    source.push(packet);
    return packet;
  endfunction

  // event log entries, oldest first, each popped after it is read
  task read_events(ref agr_tb_event_t events[$]);
    logic [31:0] count;
    apb.read(RegEventCount, count);
    for (int i = 0; i < int'(count[6:0]); i++) begin
      agr_tb_event_t entry;
      logic [31:0] words[4];
      for (int w = 0; w < 4; w++) apb.read(RegEventData + 16'(4 * w), words[w]);
      entry.kind = agr_event_kind_e'(words[0][3:0]);
      entry.port = words[0][6:4];
      entry.epoch = words[0][9:8];
      entry.info = words[0][22:16];
      entry.source = words[0][28:24];
      entry.header = {words[2], words[1]};
      entry.time_stamp = words[3];
      events.push_back(entry);
      if (entry.kind == EventCut) begin
        cuts.push_back(entry);
        cut_release.push_back(reset != null ? reset.release_cycle : 0);
      end
      apb.write(RegEventPop, 32'h0);
    end
  endtask

  // polls the link status of the ports in the mask, retraining a port that is neither up nor
  // training once retrain_after cycles have passed
  task wait_links_up(logic [NumTorusPorts-1:0] ports, int unsigned limit = 5000,
                     int unsigned retrain_after = 300);
    longint unsigned start = current_cycle;
    logic [NumTorusPorts-1:0] up = '0;
    logic [NumTorusPorts-1:0] retrained = '0;
    while ((up & ports) != ports) begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        logic [31:0] status;
        if (!ports[p] || up[p]) continue;
        apb.read(RegLinkStatus + 16'(4 * p), status);
        up[p] = status[0];
        if (!status[0] && !status[1] && !retrained[p] && current_cycle - start > retrain_after) begin
          apb.write(RegLinkRetrain, 32'(1 << p));
          retrained[p] = 1'b1;
        end
      end
      if (current_cycle - start > limit) begin
        fail_at_cycle($sformatf(
                      "%s: links 0x%02h not up after %0d cycles (up 0x%02h)", name, ports, limit, up
                      ));
        return;
      end
    end
  endtask

  task wait_quiet(int unsigned limit = 100000);
    int unsigned waited = 0;
    while (!source.quiet() || scoreboard.outstanding() != 0) begin
      @(posedge source.vif.clk);
      if (++waited >= limit) begin
        fail_at_cycle($sformatf(
                      "%s: traffic not drained after %0d cycles, %0d packets outstanding",

                      name,
                      limit,
                      scoreboard.outstanding()
                      ));
        return;
      end
    end
  endtask

endclass
