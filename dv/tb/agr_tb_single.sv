module agr_tb_single;
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;
  import agr_tb_pkg::*;
  import agr_link_bfm_pkg::*;

  localparam agr_cfg_t Cfg = AgrDefaultCfg;

  // a field with the link part and origin bit given and the rest of the origin part zero
  function automatic agr_map_field_t agr_tb_map_field(bit down, bit pending, bit origin,
                                                      agr_epoch_t epoch);
    agr_map_field_t field = '0;
    field.down = down;
    field.pending = pending;
    field.origin = origin;
    field.epoch = epoch;
    return field;
  endfunction

  // the bits these map checks compare: the link part and the origin bit
  function automatic agr_map_field_t agr_tb_map_checked(agr_map_field_t field);
    return agr_tb_map_field(field.down, field.pending, field.origin, field.epoch);
  endfunction
  localparam int unsigned Latency = 3;
  localparam int unsigned RouterUpLimit = 4 * Latency;
  localparam int unsigned SizeX = 4;
  localparam int unsigned SizeY = 4;
  localparam int unsigned SizeZ = 4;
  localparam int unsigned HereX = SizeX - 1;
  localparam int unsigned HereY = 1;
  localparam int unsigned HereZ = 2;
  localparam int unsigned ZeroLoadTarget = 5;
  localparam int unsigned EscapeEntryTarget = 4;

  agr_tb_clock_if clock_if ();
  agr_tb_node #(
      .Cfg(Cfg)
  ) node (
      .clk(clock_if.clk)
  );

  // one emulated neighbour per torus port, each behind its own pair of phy channels
  virtual agr_tb_phy_if port_vif[NumTorusPorts];
  virtual agr_tb_phy_if neighbour_vif[NumTorusPorts];
  agr_link_bfm bfm[NumTorusPorts];
  bit bfm_running;

  // transmit words of the router in the cycle they leave, for the latency measurement
  typedef struct {
    longint unsigned cycle;
    agr_phy_word_t   word;
  } timed_word_t;
  timed_word_t tx_log[NumTorusPorts][$];
  timed_word_t rx_log[NumTorusPorts][$];
  bit logging;

  for (genvar p = 0; p < NumTorusPorts; p++) begin : g_port
    agr_tb_phy_if neighbour_if (.clk(clock_if.clk));

    initial begin
      port_vif[p] = node.g_port[p].phy_if;
      neighbour_vif[p] = neighbour_if;
      neighbour_if.tx = '0;
    end

    // the neighbour sees the word of the cycle that just ended and answers in the next one
    always @(posedge clock_if.clk) begin
      agr_phy_word_t word;
      if (bfm_running) begin
        bfm[p].step(neighbour_if.rx.word, 1'b0, neighbour_if.rx.los, word);
        neighbour_if.tx.word <= word;
      end
      if (logging && node.g_port[p].phy_if.tx.word.valid && node.g_port[p].phy_if.tx.word.ctrl.is_data)
        tx_log[p].push_back('{current_cycle - 1, node.g_port[p].phy_if.tx.word});
      if (logging && node.g_port[p].phy_if.rx.word.valid && node.g_port[p].phy_if.rx.word.ctrl.is_data)
        rx_log[p].push_back('{current_cycle - 1, node.g_port[p].phy_if.rx.word});
    end
  end

  // bench objects
  agr_tb_clock clock;
  agr_tb_reset reset;
  agr_tb_watchdog watchdog;
  agr_tb_scoreboard scoreboard;
  agr_tb_host host;
  agr_tb_phy_channel to_router[NumTorusPorts];
  agr_tb_phy_channel to_neighbour[NumTorusPorts];
  agr_tb_phy_monitor monitor[NumTorusPorts];
  agr_tb_cut_tracker cut_tracker;
  agr_tb_node_env env;
  agr_tb_random random;
  string test_name;

  agr_node_t here;
  agr_node_t dim_last;
  int unsigned here_id;
  int unsigned misroute_limit;
  int unsigned active_epoch;
  longint unsigned commit_cycle;

  // what the bench knows of every packet it sends into the router
  typedef struct {
    agr_tb_packet packet;
    int unsigned in_port;
    agr_route_word_t word;
    bit drained;
    int escape_decision;
  } sent_record_t;
  sent_record_t records[int unsigned];

  // adaptive packets that left on channel 1, by id, with the cycle their head left
  longint unsigned escape_entries[int unsigned];

  // packets that left on each port, being assembled per channel
  agr_tb_packet open_frame[NumTorusPorts][NumVcs];
  agr_route_word_t open_word[NumTorusPorts][NumVcs];
  int unsigned arrivals[NumTorusPorts][NumVcs];
  int unsigned arrived_ids[NumTorusPorts][$];
  int unsigned expected_drains;
  int unsigned poisoned_ids[$];

  // access phase of the last register read, in the cycle numbering of the counters
  longint unsigned read_access_cycle;

  always @(posedge clock_if.clk)
    if (node.apb_if.req.psel === 1'b1 && node.apb_if.req.penable === 1'b1 &&
        node.apb_if.rsp.pready === 1'b1 && node.apb_if.req.pwrite === 1'b0)
      read_access_cycle = current_cycle - 1;

  function automatic void fail(string text);
    agr_tb_pkg::fail($sformatf("[%0d] %s", current_cycle, text));
  endfunction

  function automatic int unsigned neighbour(int unsigned port);
    return int'(agr_model_neighbor(int'(here_id), int'(port)));
  endfunction

  function automatic int unsigned live_mask();
    return int'(agr_model_live_ports(int'(here_id)));
  endfunction

  // packets into the router from neighbour in_port
  function automatic agr_tb_packet neighbour_packet(
      int unsigned in_port, int unsigned dst, int unsigned vc, int unsigned length = 0,
      int unsigned misroute = 0, bit escape = 1'b0, bit phase_down = 1'b0, bit count = 1'b1,
      int epoch = -1);
    agr_tb_packet packet;
    agr_route_word_t word;
    agr_flit_t flits[$];
    agr_flit_t flit;
    sent_record_t record;
    if (vc == VcControl) length = 1;
    packet = agr_tb_packet::create(random, NodeWidth'(neighbour(in_port)), NodeWidth'(dst), length);
    word = packet.beats[0][RouteWordWidth-1:0];
    word.misroute = MisrouteWidth'(misroute);
    word.escape = escape;
    word.phase_down = phase_down;
    word.epoch = EpochWidth'(epoch >= 0 ? epoch : active_epoch);
    packet.beats[0][RouteWordWidth-1:0] = word;
    // a control flit of kind zero is taken and ignored by the controller
    if (vc == VcControl) packet.beats[0][1:0] = ControlNone;
    for (int i = 0; i < packet.length; i++) begin
      flit.poison = 1'b0;
      flit.vc = VcWidth'(vc);
      flit.data = packet.beats[i];
      if (packet.length == 1) flit.ftype = FlitHeadTail;
      else if (i == 0) flit.ftype = FlitHead;
      else if (i == packet.length - 1) flit.ftype = FlitTail;
      else flit.ftype = FlitBody;
      flits.push_back(flit);
    end
    bfm[in_port].push_packet(flits);
    record.packet = packet;
    record.in_port = in_port;
    record.word = word;
    record.drained = 1'b0;
    record.escape_decision = -1;
    records[packet.id] = record;
    if (count && vc != VcControl) scoreboard.expect_packet(packet);
    return packet;
  endfunction

  function automatic agr_tb_packet host_packet(int unsigned dst, int unsigned length = 0);
    agr_tb_packet packet;
    sent_record_t record;
    agr_route_word_t word;
    packet = host.send(NodeWidth'(dst), length);
    word = packet.beats[0][RouteWordWidth-1:0];
    word.epoch = EpochWidth'(active_epoch);
    record.packet = packet;
    record.in_port = PortNode;
    record.word = word;
    record.drained = 1'b0;
    record.escape_decision = -1;
    records[packet.id] = record;
    return packet;
  endfunction

  // a packet that left the router on a torus port: legal port, channel and header rewrite
  function automatic void check_departure(int unsigned port, int unsigned vc, agr_tb_packet frame,
                                          agr_route_word_t word);
    sent_record_t record;
    int unsigned  min_ports;
    int unsigned  nonmin_ports;
    int unsigned  decision;
    int unsigned  id;
    int unsigned  misroute;
    id = agr_tb_packet::id_of(frame.beats[0]);
    arrivals[port][vc]++;
    arrived_ids[port].push_back(id);
    if (!records.exists(id)) begin
      fail($sformatf("port %0d vc%0d: packet id %0d was never sent", port, vc, id));
      return;
    end
    record = records[id];
    if (word.dst != record.word.dst || word.src != record.word.src ||
        word.length != record.word.length || word.reinjected != record.word.reinjected)
      fail($sformatf("%s: routing word %h left as %h", record.packet.describe(), record.word, word
           ));

    // an adaptive packet that timed out enters escape on the active table's port
    if (!record.word.escape && vc == VcEscape) begin
      escape_entries[id] = current_cycle;
      record.word.escape = 1'b1;
      record.word.epoch  = EpochWidth'(active_epoch);
      // an entry granted just before a commit carries the epoch of the table it was read with
      if (word.epoch == EpochWidth'(active_epoch - 1)) begin
        record.escape_decision = agr_model_escape_route(int'(here_id), int'(record.word.dst),
                                                        int'(active_epoch), 0, -1);
        record.escape_decision[5:4] = word.epoch;
      end
    end

    if (record.word.escape) begin
      if (record.escape_decision >= 0) decision = record.escape_decision;
      else
        decision = int'(agr_model_escape_route(
            int'(here_id),
            int'(record.word.dst),
            int'(record.word.epoch),
            int'(record.word.phase_down),
            -1
        ));
      if (decision[7:6] != 0)
        fail($sformatf(
             "%s: left on port %0d, model action %0d reason %0d",
             record.packet.describe(),
             port,
             decision[7:6],
             decision[11:8]
             ));
      else if (port != decision[2:0] || vc != VcEscape || !word.escape ||
               word.phase_down != decision[3] || word.epoch != decision[5:4] ||
               word.misroute != record.word.misroute)
        fail($sformatf(
             "%s: escape hop on port %0d vc%0d phase %0d epoch %0d, model port %0d phase %0d epoch %0d",
             record.packet.describe(),
             port,
             vc,
             word.phase_down,
             word.epoch,
             decision[2:0],
             decision[3],
             decision[5:4]
             ));
    end else begin
      min_ports = int'(agr_model_min_ports(int'(here_id), int'(record.word.dst), -1));
      nonmin_ports = int'(agr_model_nonmin_ports(
          int'(here_id),
          int'(record.word.dst),
          int'(record.in_port),
          int'(record.word.misroute),
          int'(misroute_limit),
          -1
      ));
      misroute = record.word.misroute;
      if (nonmin_ports[port] && !min_ports[port]) misroute = (misroute == 7) ? 7 : misroute + 1;
      if (!min_ports[port] && !nonmin_ports[port])
        fail($sformatf(
             "%s from port %0d misroute %0d: left on port %0d, minimal %06b, non-minimal %06b",
             record.packet.describe(),
             record.in_port,
             record.word.misroute,
             port,
             min_ports[5:0],
             nonmin_ports[5:0]
             ));
      if (vc < VcAdaptive0)
        fail($sformatf("%s: adaptive packet on channel %0d", record.packet.describe(), vc));
      if (word.escape)
        fail($sformatf("%s: escape bit set on an adaptive hop", record.packet.describe()));
      if (word.misroute != misroute)
        fail($sformatf(
             "%s: misroute %0d after the hop, expected %0d",
             record.packet.describe(),
             word.misroute,
             misroute
             ));
      // a packet routed before a commit keeps the epoch it was routed with, and a frame taken
      // before a commit can have been stamped before the swap
      if (word.epoch != EpochWidth'(active_epoch) && word.epoch != record.word.epoch &&
          !(record.in_port == PortNode && !record.word.reinjected &&
            record.packet.last_accept_cycle <= commit_cycle &&
            word.epoch == EpochWidth'(active_epoch - 1)))
        fail($sformatf(
             "%s: epoch %0d after the hop, active %0d",
             record.packet.describe(),
             word.epoch,
             active_epoch
             ));
    end
    scoreboard.deliver(frame, record.word.dst);
  endfunction

  // assemble the flits each neighbour accepted into packets
  function automatic void collect(int unsigned port);
    agr_flit_t flit;
    agr_tb_packet frame;
    int unsigned vc;
    while (bfm[port].received.size() != 0) begin
      flit = bfm[port].received.pop_front();
      vc   = flit.vc;
      // control flits of the router's own controller carry no packet of the scoreboard
      if (vc >= NumVcs || vc == VcControl) continue;
      if (flit.poison) begin
        if (open_frame[port][vc] != null)
          poisoned_ids.push_back(agr_tb_packet::id_of(open_frame[port][vc].beats[0]));
        open_frame[port][vc] = null;
        continue;
      end
      if (is_head(flit.ftype)) begin
        frame = new();
        frame.beats.push_back(flit.data);
        open_frame[port][vc] = frame;
        open_word[port][vc]  = flit.data[RouteWordWidth-1:0];
      end else if (open_frame[port][vc] != null) begin
        open_frame[port][vc].beats.push_back(flit.data);
      end
      if (is_tail(flit.ftype) && open_frame[port][vc] != null) begin
        frame = open_frame[port][vc];
        open_frame[port][vc] = null;
        frame.length = frame.beats.size();
        frame.id = agr_tb_packet::id_of(frame.beats[0]);
        check_departure(port, vc, frame, open_word[port][vc]);
      end
    end
  endfunction

  always @(posedge clock_if.clk) begin
    if (bfm_running) for (int p = 0; p < NumTorusPorts; p++) collect(p);
  end

  // heads on the receive interfaces, escape channel state and heads crossing onto channel 1,
  // all sampled at one edge so that their cycles compare
  typedef struct {
    longint unsigned cycle;
    int unsigned     port;
    int unsigned     id;
  } probe_head_t;
  bit probing;
  longint unsigned probe_start;
  bit escape_avail[NumTorusPorts][$];
  probe_head_t probe_rx[$];
  probe_head_t probe_cross[$];

  always @(posedge clock_if.clk) begin
    if (probing) begin
      if (escape_avail[0].size() == 0) probe_start = current_cycle;
      for (int p = 0; p < NumTorusPorts; p++) begin
        escape_avail[p].push_back(node.dut.u_switch.avail[p][VcEscape]);
        if (node.phy_rx[p].word.valid && node.phy_rx[p].word.ctrl.is_data &&
            is_head(node.phy_rx[p].word.ctrl.ftype))
          probe_rx.push_back('{current_cycle, p, agr_tb_packet::id_of(node.phy_rx[p].word.data)});
      end
      for (int i = 0; i < NumPorts; i++)
        if (node.dut.xbar_in[i].valid && node.dut.xbar_in[i].flit.vc == VcEscape &&
            node.dut.xbar_in[i].out_port < NumTorusPorts && is_head(node.dut.xbar_in[i].flit.ftype))
          probe_cross.push_back('{current_cycle, node.dut.xbar_in[i].out_port,
                                  agr_tb_packet::id_of(node.dut.xbar_in[i].flit.data)});
    end
  end

  // heads of drained packets on channel 0 of output 7
  int unsigned drained_ids[$];

  always @(posedge clock_if.clk)
    if (node.dut.drain_valid && node.dut.drain_flit.vc == VcControl && is_head(node.dut.drain_flit.ftype))
      drained_ids.push_back(agr_tb_packet::id_of(node.dut.drain_flit.data));

  // rising edges of irq_o, and heads discarded on channel 1 of output 7
  typedef struct {
    longint unsigned cycle;
    int unsigned id;
  } timed_id_t;
  longint unsigned irq_rises[$];
  timed_id_t discarded_heads[$];
  logic irq_last;

  always @(posedge clock_if.clk) begin
    if (node.irq === 1'b1 && irq_last !== 1'b1) irq_rises.push_back(current_cycle);
    irq_last = node.irq;
    if (node.dut.drain_valid && node.dut.drain_flit.vc == VcEscape &&
        is_head(node.dut.drain_flit.ftype))
      discarded_heads.push_back('{current_cycle, agr_tb_packet::id_of(node.dut.drain_flit.data)});
  end

  function automatic longint discard_cycle(int unsigned id);
    foreach (discarded_heads[i]) if (discarded_heads[i].id == id) return longint'(discarded_heads[i].cycle);
    return -1;
  endfunction

  task automatic start_probes();
    for (int p = 0; p < NumTorusPorts; p++) escape_avail[p].delete();
    probe_rx.delete();
    probe_cross.delete();
    @(negedge clock_if.clk);
    probing = 1'b1;
  endtask

  function automatic longint unsigned probe_arrival(int unsigned id);
    foreach (probe_rx[i]) if (probe_rx[i].id == id) return probe_rx[i].cycle;
    return 0;
  endfunction

  function automatic int probe_crossing(int unsigned id);
    foreach (probe_cross[i]) if (probe_cross[i].id == id) return i;
    return -1;
  endfunction

  // Cycles from the later of the time-out and channel 1 of the escape port being available to
  // the head crossing the crossbar. The time-out falls timeout cycles after the head's first
  // allocation, two cycles after it was on the receive interface, and the channel counts as
  // available from the start of the run of available cycles that ends at the grant, or from the
  // crossing of an earlier head onto that channel within the run. A single-flit packet takes and
  // frees the channel in one cycle, so the run does not show it.
  function automatic int entry_latency(int unsigned id, int unsigned timeout);
    longint unsigned arrival;
    longint unsigned timed_out;
    longint unsigned free_from;
    longint unsigned grant;
    int crossing;
    int unsigned port;
    arrival  = probe_arrival(id);
    crossing = probe_crossing(id);
    if (arrival == 0 || crossing < 0) return -1;
    port = probe_cross[crossing].port;
    timed_out = arrival + 2 + timeout;
    grant = probe_cross[crossing].cycle - 1;
    free_from = grant;
    while (free_from > probe_start && escape_avail[port][free_from-1-probe_start])
      free_from--;
    for (int i = 0; i < crossing; i++)
      if (probe_cross[i].port == port && probe_cross[i].cycle > free_from)
        free_from = probe_cross[i].cycle;
    if (!escape_avail[port][grant-probe_start])
      fail($sformatf("packet %0d crossed onto port %0d with channel 1 unavailable", id, port));
    if (grant < timed_out)
      fail($sformatf("packet %0d entered escape %0d cycles before its time-out", id,
                     timed_out - grant));
    return int'(probe_cross[crossing].cycle - (timed_out > free_from ? timed_out : free_from));
  endfunction

  // a port p whose neighbour can be reached only through p, and the escape port towards it
  task automatic find_escape_pair(output int unsigned blocked, output int unsigned escape);
    int unsigned decision;
    blocked = NumTorusPorts;
    for (int p = NumTorusPorts - 1; p >= 0 && blocked == NumTorusPorts; p--) begin
      if (agr_model_min_ports(int'(here_id), int'(neighbour(p)), -1) != (1 << p)) continue;
      decision = agr_model_escape_route(int'(here_id), int'(neighbour(p)), int'(active_epoch), 0, -1);
      if (decision[7:6] != 0) continue;
      blocked = p;
      escape  = decision[2:0];
    end
    if (blocked == NumTorusPorts) $fatal(1, "no port with a single minimal port");
  endtask

  // helpers
  task automatic cycles(int unsigned n);
    repeat (n) @(posedge clock_if.clk);
  endtask

  task automatic wait_links_up(int unsigned limit = 5000);
    int unsigned waited = 0;
    logic [31:0] status;
    bit all_up;
    longint unsigned neighbours_up;
    do begin
      all_up = 1'b1;
      for (int p = 0; p < NumTorusPorts; p++) if (bfm[p].state != BfmUp) all_up = 1'b0;
      if (!all_up) cycles(1);
      if (++waited > limit) $fatal(1, "links not up after %0d cycles", limit);
    end while (!all_up);

    // A neighbour that ends its training after the router entered the ready phase is up a few
    // cycles before the router, which goes up only once the neighbour's ready word has crossed
    // the channel, so the router's status is polled for that time.
    neighbours_up = current_cycle;
    for (int p = 0; p < NumTorusPorts; p++) begin
      host.apb.read(RegLinkStatus + 16'(4 * p), status);
      while (!status[0] && current_cycle - neighbours_up < RouterUpLimit)
        host.apb.read(RegLinkStatus + 16'(4 * p), status);
      if (!status[0]) fail($sformatf("port %0d link status 0x%08h after training", p, status));
    end
  endtask

  function automatic bit neighbours_quiet();
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (bfm[p].queued() != 0 || bfm[p].retry_flit.size() != 0 || bfm[p].far_in_use() != 0)
        return 1'b0;
      for (int v = 0; v < NumVcs; v++) if (open_frame[p][v] != null) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_delivered(int unsigned limit = 8000);
    int unsigned waited = 0;
    while (!neighbours_quiet() || !host.source.quiet() || scoreboard.outstanding() != 0) begin
      cycles(1);
      if (++waited > limit) begin
        for (int p = 0; p < NumTorusPorts; p++) begin
          $display("%s", bfm[p].summary());
          $display(
              "  %s: queued %0d, unacknowledged %0d, credits in use %0d/%0d/%0d/%0d/%0d, buffered %0d",
              bfm[p].name, bfm[p].queued(), bfm[p].retry_flit.size(), bfm[p].far_occupancy[0],
              bfm[p].far_occupancy[1], bfm[p].far_occupancy[2], bfm[p].far_occupancy[3],
              bfm[p].far_occupancy[4], bfm[p].buffered());
          for (int v = 0; v < NumVcs; v++)
          if (open_frame[p][v] != null)
            $display(
                "  port %0d vc%0d holds %0d flits of packet %0d",
                p,
                v,
                open_frame[p][v].beats.size(),
                agr_tb_packet::id_of(
                    open_frame[p][v].beats[0]
                )
            );
        end
        for (int i = 0; i < NumNodeCounters; i++) begin
          logic [31:0] value;
          read_node_counter(i, value);
          $display("  node counter %0d = %0d", i, value);
        end
        scoreboard.show_outstanding();
        $fatal(1, "traffic not delivered after %0d cycles, %0d packets outstanding", limit,
               scoreboard.outstanding());
      end
    end
  endtask

  function automatic void hold_all(bit hold);
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].hold_buffer = hold;
  endfunction

  task automatic read_node_counter(int unsigned index, output logic [31:0] value);
    host.apb.read(RegNodeCounters + 16'(4 * index), value);
  endtask

  // tests
  task automatic test_all_ports();
    int unsigned vc;
    int unsigned dst;
    // held far buffers must spread heads over the adaptive channels, not time them out
    host.apb.write(RegBlockedTimeout, 32'hFFFF);
    for (int round = 0; round < 3; round++) begin
      for (int q = 0; q < NumTorusPorts; q++) begin
        for (int p = 0; p < NumTorusPorts; p++) begin
          if (p == q) continue;
          for (vc = VcAdaptive0; vc <= VcAdaptive2; vc++)
          void'(neighbour_packet(q, neighbour(p), vc));
        end
        for (vc = VcAdaptive0; vc <= VcAdaptive2; vc++) void'(neighbour_packet(q, here_id, vc));
      end
      for (int p = 0; p < NumTorusPorts; p++) void'(host_packet(neighbour(p)));

      // full far buffers make the router spread packets over all three adaptive channels
      if (round > 0) begin
        hold_all(1'b1);
        cycles(300);
        hold_all(1'b0);
      end
      wait_delivered();
    end

    // control flits are taken by the controller and their slots come back at once
    for (int q = 0; q < NumTorusPorts; q++)
      for (int i = 0; i < 3 * Cfg.BufDepth; i++)
        void'(neighbour_packet(q, here_id, VcControl, 1, 0, 0, 0, 0));
    wait_delivered();

    // every output port and adaptive channel carried traffic
    for (int p = 0; p < NumTorusPorts; p++)
      for (vc = VcAdaptive0; vc <= VcAdaptive2; vc++)
        if (arrivals[p][vc] == 0) fail($sformatf("port %0d never sent on channel %0d", p, vc));
  endtask

  // several packets with different routes queued on one input channel
  task automatic test_queued_routes();
    int unsigned blocked_port;
    int unsigned other_port;
    int unsigned in_port;
    agr_tb_packet first;
    agr_tb_packet second;
    agr_tb_packet third;
    agr_tb_packet fillers[$];
    int unsigned escape_a;
    int unsigned escape_b;
    int unsigned decision;
    for (int unsigned vc = VcAdaptive0; vc <= VcAdaptive2; vc++) begin
      for (int unsigned source = 0; source < NumTorusPorts; source++) begin
        in_port = source;
        blocked_port = (in_port + 1 + random.range(0, 4)) % NumTorusPorts;
        other_port = (blocked_port + 1) % NumTorusPorts;
        if (other_port == in_port) other_port = (other_port + 1) % NumTorusPorts;

        // back to back
        first  = neighbour_packet(in_port, neighbour(blocked_port), vc);
        second = neighbour_packet(in_port, here_id, vc);
        third  = neighbour_packet(in_port, neighbour(other_port), vc);
        void'(neighbour_packet(in_port, neighbour(blocked_port), vc, 1));
        void'(neighbour_packet(in_port, here_id, vc, 1));
        wait_delivered();
      end
    end

    // the escape channel, each head with its own table route
    escape_a = 0;
    escape_b = 0;
    for (int d = 1; d < 4096 && escape_b == 0; d++) begin
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      decision = agr_model_escape_route(int'(here_id), d, int'(active_epoch), 0, -1);
      if (decision[7:6] != 0) continue;
      if (escape_a == 0) escape_a = d;
      else if (decision[2:0] != agr_model_escape_route(
              int'(here_id), escape_a, int'(active_epoch), 0, -1
          ) % 8)
        escape_b = d;
    end
    if (escape_b == 0) $fatal(1, "no two escape routes with different ports");
    for (int unsigned source = 0; source < NumTorusPorts; source++) begin
      void'(neighbour_packet(source, escape_a, VcEscape, 0, 0, 1'b1));
      void'(neighbour_packet(source, here_id, VcEscape, 0, 0, 1'b1));
      void'(neighbour_packet(source, escape_b, VcEscape, 0, 0, 1'b1));
    end
    wait_delivered();

    // the first packet waits for its port while two more queue behind it
    in_port = PortZPlus;
    blocked_port = PortXPlus;
    other_port = PortYMinus;
    block_port(blocked_port, VcAdaptive0, '{PortXMinus, PortYPlus, PortZMinus}, fillers);
    first  = neighbour_packet(in_port, neighbour(blocked_port), VcAdaptive1, 3, misroute_limit);
    second = neighbour_packet(in_port, here_id, VcAdaptive1, 2);
    third  = neighbour_packet(in_port, neighbour(other_port), VcAdaptive1, 4);
    cycles(200);
    if (arrived(other_port, third.id)) fail("a packet overtook the blocked one on its channel");
    bfm[blocked_port].hold_buffer = 1'b0;
    wait_delivered();
  endtask

  // two and then three packets with different routes wait behind a blocked head, on every
  // adaptive channel and on the escape channel
  task automatic test_queued_channels();
    localparam int unsigned InPort = PortZPlus;
    localparam int unsigned BlockedPort = PortXPlus;
    localparam int unsigned OtherPort = PortYMinus;
    int unsigned channels[4] = '{VcAdaptive0, VcAdaptive1, VcAdaptive2, VcEscape};
    int unsigned escape_blocked;
    int unsigned escape_other;
    int unsigned decision;
    int unsigned vc;
    bit escape;
    agr_tb_packet fillers[$];
    agr_tb_packet first;
    agr_tb_packet followers[$];

    // escape destinations whose table port is x+, and another port
    escape_blocked = 0;
    escape_other   = 0;
    for (int d = 0; d < 4096; d++) begin
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      decision = agr_model_escape_route(int'(here_id), d, int'(active_epoch), 0, -1);
      if (decision[7:6] != 0) continue;
      if (decision[2:0] == BlockedPort && escape_blocked == 0) escape_blocked = d;
      if (decision[2:0] != BlockedPort && decision[2:0] != InPort && escape_other == 0)
        escape_other = d;
    end
    if (escape_blocked == 0 || escape_other == 0) $fatal(1, "no escape destinations for the test");

    foreach (channels[c]) begin
      for (int count = 2; count <= 3; count++) begin
        vc = channels[c];
        escape = vc == VcEscape;

        // x+ full, then the first head for x+
        if (escape) begin
          bfm[BlockedPort].hold_buffer = 1'b1;
          for (int i = 0; i < 5; i++)
          void'(neighbour_packet(PortXMinus, escape_blocked, VcEscape, MaxPacketFlits, 0, 1'b1));
          cycles(300);
          first = neighbour_packet(InPort, escape_blocked, VcEscape, 3, 0, 1'b1);
        end else begin
          block_port(BlockedPort, VcAdaptive0, '{PortXMinus, PortYPlus, PortZMinus}, fillers);
          first = neighbour_packet(InPort, neighbour(BlockedPort), vc, 3, misroute_limit);
        end

        // one for this node, and one for another port
        followers.delete();
        followers.push_back(neighbour_packet(InPort, here_id, vc, 2, 0, escape));
        if (count == 3)
          followers.push_back(neighbour_packet(
                              InPort, escape ? escape_other : neighbour(OtherPort), vc, 4, 0, escape
                              ));
        cycles(200);
        if (scoreboard.is_finished(first.id))
          fail($sformatf("channel %0d: the blocked head left", vc));
        foreach (followers[i])
        if (scoreboard.is_finished(followers[i].id))
          fail($sformatf("channel %0d: %s overtook the blocked head", vc, followers[i].describe()));

        bfm[BlockedPort].hold_buffer = 1'b0;
        wait_delivered();
      end
    end
  endtask

  // the lowest destination whose escape route under the active table leaves by the port
  function automatic int unsigned escape_destination(int unsigned port);
    int unsigned decision;
    for (int d = 0; d < 4096; d++) begin
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      decision = agr_model_escape_route(int'(here_id), d, int'(active_epoch), 0, -1);
      if (decision[7:6] == 0 && decision[2:0] == port) return d;
    end
    $fatal(1, "no escape route uses port %0d", port);
    return here_id;
  endfunction

  // Fill the far buffer of a port so that its adaptive channels have no credit. The fillers are
  // at the misroute limit, so they cannot leave anywhere else. An escape packet then takes the
  // escape share, which leaves channel 1 two slots as a full shared part does. Control flits
  // sent to the port later can take those two slots, so a test that sends notices there and
  // needs channel 1 open leaves the escape share free.
  task automatic block_port(input int unsigned port, input int unsigned vc,
                            input int unsigned inputs[3], output agr_tb_packet fillers[$],
                            input bit fill_escape = 1'b1);
    int unsigned escape_dst;
    fillers.delete();
    bfm[port].hold_buffer = 1'b1;
    for (int i = 0; i < 9; i++)
      fillers.push_back(neighbour_packet(
                        inputs[i%3], neighbour(port), vc, MaxPacketFlits, misroute_limit));
    cycles(300);
    if (!fill_escape) return;
    escape_dst = escape_destination(port);
    void'(neighbour_packet(inputs[0], escape_dst, VcEscape, Cfg.BufEscapeShare, 0, 1'b1));
    cycles(100);
  endtask

  function automatic bit arrived(int unsigned port, int unsigned id);
    foreach (arrived_ids[port][i]) if (arrived_ids[port][i] == id) return 1'b1;
    return 1'b0;
  endfunction

  // the router sits on the dateline of x, and a packet at the limit must not misroute
  task automatic test_misroute_dateline();
    agr_tb_packet below;
    agr_tb_packet at_limit;
    agr_tb_packet fillers  [$];
    int unsigned  target;
    target = neighbour(PortXPlus);
    if (agr_model_min_ports(int'(here_id), int'(target), -1) != (1 << PortXPlus))
      $fatal(1, "x+ is not the only minimal port to %03h", target);

    // the packet at the limit must wait for x+ here, not time out into escape
    host.apb.write(RegBlockedTimeout, 32'hFFFF);
    block_port(PortXPlus, VcAdaptive0, '{PortXMinus, PortYMinus, PortZMinus}, fillers);
    below = neighbour_packet(PortZPlus, target, VcAdaptive2, 2, misroute_limit - 1);
    at_limit = neighbour_packet(PortYPlus, target, VcAdaptive2, 2, misroute_limit);
    cycles(300);
    for (int p = 0; p < NumTorusPorts; p++)
      if (arrived(p, at_limit.id))
        fail($sformatf("packet at the misroute limit left on port %0d", p));
    bfm[PortXPlus].hold_buffer = 1'b0;
    wait_delivered();
    if (arrived(PortXPlus, below.id)) fail("packet below the limit waited for the blocked port");
    if (!arrived(PortXPlus, at_limit.id)) fail("packet at the limit did not leave on x+");

    // a count of 6 under a limit of 7 leaves with 7, which never wraps
    misroute_limit = 7;
    host.apb.write(RegMisrouteLimit, 32'd7);
    block_port(PortXPlus, VcAdaptive0, '{PortXMinus, PortYMinus, PortZMinus}, fillers);
    below = neighbour_packet(PortYPlus, target, VcAdaptive1, 1, 6);
    cycles(200);
    bfm[PortXPlus].hold_buffer = 1'b0;
    wait_delivered();
    if (arrived(PortXPlus, below.id)) fail("packet with count 6 waited for the blocked port");
  endtask

  // escape packets follow the table, drained ones leave on the drain output
  task automatic test_escape_table();
    int unsigned decision;
    int unsigned dst;
    int unsigned in_port;
    bit phase;
    logic [31:0] drained_before;
    logic [31:0] drained_after;
    int unsigned drains;
    // drained packets stay in the drain buffer, because this test follows no reinjection
    force node.dut.reinject_ready = 1'b0;
    read_node_counter(NodeCountDrained, drained_before);
    drains = 0;
    for (int i = 0; i < 200; i++) begin
      dst = agr_model_node(random.range(0, SizeX - 1), random.range(0, SizeY - 1),
                           random.range(0, SizeZ - 1));
      if (dst == here_id) continue;
      in_port = random.range(0, NumTorusPorts - 1);
      phase = random.range(0, 1);
      decision =
          agr_model_escape_route(int'(here_id), int'(dst), int'(active_epoch), int'(phase), -1);
      if (decision[7:6] == 0) begin
        void'(neighbour_packet(in_port, dst, VcEscape, 0, 0, 1'b1, phase));
      end else begin
        void'(neighbour_packet(in_port, dst, VcEscape, 0, 0, 1'b1, phase, 1'b0));
        drains++;
      end
    end
    wait_delivered();
    cycles(50);
    read_node_counter(NodeCountDrained, drained_after);
    if (drained_after - drained_before != drains)
      fail($sformatf("%0d escape packets drained, model %0d", drained_after - drained_before, drains
           ));
    $display("escape packets: %0d hops checked, %0d drained", 200 - drains, drains);
  endtask

  // drained escape packets land in the drain buffer, then spill to the ring
  task automatic test_drain_ring();
    localparam logic [AxiAddrWidth-1:0] RingBase = 48'h0001_2340_0000;
    localparam int unsigned RingSlots = 16;
    int unsigned decision;
    int unsigned dst;
    int unsigned drains;
    int unsigned flits;
    int unsigned length;
    logic [31:0] status;
    logic [31:0] write_ptr;
    logic [31:0] read_ptr;
    logic [31:0] value;
    agr_tb_event_t events[$];
    int unsigned spill_events;
    int unsigned error_events;

    // reinjection is held off for the whole test, so the drained packets stay in the buffer
    // and the ring where the registers can see them
    force node.dut.reinject_ready = 1'b0;
    write_ring(RingBase, RingSlots);
    host.apb.read(RegRing, value);
    if (value != RingBase[31:0]) fail($sformatf("RING_BASE_LO reads %h", value));
    host.apb.read(RegRing + 16'h8, value);
    if (value != 32'(RingSlots)) fail($sformatf("RING_SIZE reads %0d", value));
    host.apb.read(RegDrainHighWater, value);
    if (value != 32'd2048) fail($sformatf("DRAIN_HIGH_WATER resets to %0d", value));

    // escape packets whose table entry drains them at this node
    drains = 0;
    flits  = 0;
    for (int i = 0; i < 400 && drains < RingSlots - 4; i++) begin
      dst = agr_model_node(random.range(0, SizeX - 1), random.range(0, SizeY - 1),
                           random.range(0, SizeZ - 1));
      if (dst == here_id) continue;
      decision = agr_model_escape_route(int'(here_id), int'(dst), int'(active_epoch), 1, -1);
      if (decision[7:6] == 0) continue;
      length = random.range(1, MaxPacketFlits);
      void'(neighbour_packet(
          random.range(0, NumTorusPorts - 1), dst, VcEscape, length, 0, 1'b1, 1'b1, 1'b0
      ));
      drains++;
      flits += length;
    end
    if (drains == 0) $fatal(1, "no escape packet is drained in this table");
    wait_delivered();
    cycles(100);

    // below the high-water mark they stay in the buffer
    host.apb.read(RegDrainStatus, status);
    if (status[11:0] != 12'(flits) || status[21:12] != 10'(drains)) begin
      fail($sformatf("DRAIN_STATUS %h, expected %0d flits in %0d packets", status, flits, drains));
    end
    host.apb.read(RegRing + 16'hC, write_ptr);
    if (write_ptr != 0 || host.memory.write_bursts != 0) fail("spill below the high-water mark");

    // with the mark at zero every packet goes to the ring, one burst each
    host.apb.write(RegDrainHighWater, 32'd0);
    cycles(2000);
    host.apb.read(RegDrainStatus, status);
    host.apb.read(RegRing + 16'hC, write_ptr);
    host.apb.read(RegRing + 16'h10, read_ptr);
    if (status[21:0] != '0) fail($sformatf("DRAIN_STATUS %h after the spill", status));
    if (write_ptr != 32'(drains) || read_ptr != 0) begin
      fail($sformatf("ring pointers %0d and %0d after %0d spills", write_ptr, read_ptr, drains));
    end
    if (host.memory.write_bursts != drains) begin
      fail($sformatf("%0d write bursts for %0d drained packets", host.memory.write_bursts, drains));
    end
    host.read_events(events);
    spill_events = 0;
    foreach (events[i])
      if (events[i].kind == EventDrain && events[i].source == 5'(EventSrcDrain)) spill_events++;
    if (spill_events != 1) fail($sformatf("%0d spill events logged", spill_events));

    // a write error on the next slot keeps the packets in the buffer, logged with an interrupt
    host.memory.error_addresses.push_back(RingBase + AxiAddrWidth'(drains) * 512);
    for (int i = 0, sent = 0; i < 400 && sent < 2; i++) begin
      dst = agr_model_node(random.range(0, SizeX - 1), random.range(0, SizeY - 1),
                           random.range(0, SizeZ - 1));
      if (dst == here_id) continue;
      decision = agr_model_escape_route(int'(here_id), int'(dst), int'(active_epoch), 1, -1);
      if (decision[7:6] == 0) continue;
      void'(neighbour_packet(
          random.range(0, NumTorusPorts - 1), dst, VcEscape, 3, 0, 1'b1, 1'b1, 1'b0
      ));
      sent++;
    end
    wait_delivered();
    cycles(1000);
    host.apb.read(RegDrainStatus, status);
    host.apb.read(RegRing + 16'hC, write_ptr);
    if (status[11:0] != 12'd6 || status[21:12] != 10'd2) begin
      fail($sformatf("DRAIN_STATUS %h after two write errors, expected both packets kept", status));
    end
    if (write_ptr != 32'(drains)) fail("ring write pointer moved on a write error");
    events.delete();
    host.read_events(events);
    error_events = 0;
    foreach (events[i]) if (events[i].kind == EventAxiError) error_events++;
    // the second packet's burst is given up without a log entry when it was already in flight
    if (error_events < 1 || error_events > 2) begin
      fail($sformatf("%0d write errors logged for two failed bursts", error_events));
    end
    host.apb.read(RegIrqStatus, value);
    if (!value[EventAxiError]) fail("no interrupt cause for the write error");
    $display("drain ring: %0d packets of %0d flits drained and spilled", drains, flits);
  endtask

  // heads wait for x+, then its link is cut
  task automatic test_cut_waiting();
    agr_tb_packet adaptive;
    agr_tb_packet escape;
    agr_tb_packet x_fillers[$];
    agr_tb_packet y_fillers[$];
    int unsigned target;
    int unsigned escape_target;
    int unsigned decision;
    logic [31:0] drained_before;
    logic [31:0] drained_after;
    read_node_counter(NodeCountDrained, drained_before);

    // the heads here must wait for their ports, not time out into escape
    host.apb.write(RegBlockedTimeout, 32'hFFFF);

    // an adaptive head whose only minimal ports are x+ and y+, both full
    target = agr_model_node((HereX + 1) % SizeX, (HereY + 1) % SizeY, HereZ);
    block_port(PortXPlus, VcAdaptive0, '{PortXMinus, PortYMinus, PortZMinus}, x_fillers);
    block_port(PortYPlus, VcAdaptive1, '{PortXMinus, PortYMinus, PortZMinus}, y_fillers);
    adaptive = neighbour_packet(PortZPlus, target, VcAdaptive2, 3, misroute_limit);

    // an escape head whose table port is x+, behind another escape packet that holds channel 1
    escape_target = 0;
    for (int d = 0; d < 4096 && escape_target == 0; d++) begin
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      decision = agr_model_escape_route(int'(here_id), d, int'(active_epoch), 0, -1);
      if (decision[7:6] == 0 && decision[2:0] == PortXPlus) escape_target = d;
    end
    if (escape_target == 0) $fatal(1, "no escape route uses x+");
    void'(neighbour_packet(
        PortZMinus, escape_target, VcEscape, MaxPacketFlits, 0, 1'b1, 1'b0, 1'b0
    ));
    cycles(50);
    escape = neighbour_packet(PortYMinus, escape_target, VcEscape, 2, 0, 1'b1, 1'b0, 1'b0);
    cycles(100);

    // cut both directions
    void'(agr_model_link_set(int'(here_id), PortXPlus, 0));
    to_router[PortXPlus].cut(agr_tb_phy_channel::CutLossOfSignal);
    to_neighbour[PortXPlus].cut(agr_tb_phy_channel::CutLossOfSignal);
    foreach (x_fillers[i])
      if (!arrived(PortXPlus, x_fillers[i].id)) scoreboard.excuse(x_fillers[i], here_id);
    cycles(300);
    for (int v = 0; v < NumVcs; v++) open_frame[PortXPlus][v] = null;
    if (arrived(PortYPlus, adaptive.id)) fail("adaptive head left on y+ while y+ was full");

    // the escape head is drained, the adaptive head takes y+ once it has room
    bfm[PortYPlus].hold_buffer = 1'b0;
    cycles(300);
    if (!arrived(PortYPlus, adaptive.id)) fail("adaptive head did not leave on y+");
    read_node_counter(NodeCountDrained, drained_after);
    if (drained_after - drained_before != 1)
      fail($sformatf(
           "%0d packets drained after the cut, expected the escape head only",
           drained_after - drained_before
           ));
    for (int i = 0; i < monitor[PortXPlus].tx_heads.size(); i++)
      if (agr_tb_packet::id_of(monitor[PortXPlus].tx_heads[i].data) == adaptive.id)
        fail("adaptive head was sent on the cut port");
  endtask

  // the escape head drained at the cut is logged with the port-down reason
  task automatic test_cut_waiting_log();
    agr_tb_event_t events[$];
    agr_tb_event_t drains[$];
    sent_record_t record;
    bit found;
    host.read_events(events);
    events.delete();
    test_cut_waiting();
    host.read_events(events);
    foreach (events[i]) if (events[i].kind == EventDrain) drains.push_back(events[i]);
    if (drains.size() != 1) begin
      fail($sformatf("%0d drain events after the cut, expected 1", drains.size()));
      return;
    end
    found = 1'b0;
    foreach (records[id])
      if (records[id].word.escape && records[id].word == drains[0].header) begin
        found  = 1'b1;
        record = records[id];
      end
    if (!found) fail($sformatf("drain event header %h matches no escape packet", drains[0].header));
    else if (drains[0].port != record.in_port || drains[0].source != EventSrcInput + record.in_port ||
             drains[0].epoch != record.word.epoch || drains[0].info[2:0] != VcEscape ||
             drains[0].info[3])
      fail($sformatf(
           "%s: drain event port %0d source %0d epoch %0d info 0x%02h",
           record.packet.describe(),
           drains[0].port,
           drains[0].source,
           drains[0].epoch,
           drains[0].info
           ));
  endtask

  function automatic int sent_port(int unsigned id);
    for (int p = 0; p < NumTorusPorts; p++)
    foreach (monitor[p].tx_heads[i])
    if (agr_tb_packet::id_of(monitor[p].tx_heads[i].data) == id) return p;
    return -1;
  endfunction

  function automatic bit head_sent(int unsigned id);
    return sent_port(id) >= 0;
  endfunction

  // escape heads wait for a full escape channel on y- while the next table is committed, and are
  // then drained or restamped by their new entries
  task automatic test_escape_swap();
    localparam int unsigned BlockedPort = PortYMinus;
    localparam int unsigned NextEpoch = 1;
    int unsigned drain_dst[$];
    int unsigned keep_dst[$];
    int unsigned decision;
    int unsigned entry;
    int unsigned fillers[$];
    agr_tb_packet packet;
    agr_tb_packet drained_front;
    agr_tb_packet drained_queued;
    agr_tb_packet kept_front;
    agr_tb_packet kept_queued;
    agr_tb_event_t events[$];
    agr_tb_event_t drain_events[$];
    agr_tb_packet drained[2];
    logic [31:0] drained_before;
    logic [31:0] value;
    sent_record_t record;
    bit accepted;
    int unsigned commits;

    // drained packets stay in the drain buffer, because this test follows no reinjection
    force node.dut.reinject_ready = 1'b0;

    // the next table as the manager computes it after a fault of node 0, which moves the root
    for (int p = 0; p < NumTorusPorts; p++)
      void'(agr_model_link_set(agr_model_node(0, 0, 0), p, 0));
    void'(agr_model_build(NextEpoch));
    if (agr_model_live_ports(int'(here_id)) != 6'h3F) $fatal(1, "the fault reaches this node");

    // destinations whose old escape hop is y-, split by the drain flag of their new entry
    for (int d = 0; d < 4096; d++) begin
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      decision = agr_model_escape_route(int'(here_id), d, int'(active_epoch), 0, -1);
      if (decision[7:6] != 0 || decision[2:0] != BlockedPort || decision[3]) continue;
      entry = agr_model_entry(NextEpoch, int'(here_id), d, int'(active_epoch));
      if (entry[8]) drain_dst.push_back(d);
      else if (entry[7]) keep_dst.push_back(d);
    end
    if (drain_dst.size() < 2 || keep_dst.size() < 3)
      $fatal(
          1, "%0d drain and %0d restamp destinations behind y-", drain_dst.size(), keep_dst.size()
      );
    $display("drain destinations %p, restamp destinations %p", drain_dst, keep_dst);

    // written and finished ahead of the test, so that the commit is the only change
    host.tables.load(NextEpoch);

    // five escape packets of 40 flits fill the reserved and shared slots of y-, and the last one
    // keeps channel 1 with its tail still here
    bfm[BlockedPort].hold_buffer = 1'b1;
    for (int i = 0; i < 5; i++) begin
      packet = neighbour_packet(PortXPlus, keep_dst[0], VcEscape, MaxPacketFlits, 0, 1'b1);
      record = records[packet.id];
      record.escape_decision =
          agr_model_escape_route(int'(here_id), int'(keep_dst[0]), int'(active_epoch), 0, -1);
      records[packet.id] = record;
      fillers.push_back(packet.id);
    end
    cycles(300);
    if (!head_sent(fillers[4]) || arrived(BlockedPort, fillers[4]))
      $fatal(1, "the last filler does not hold channel 1 of y-");

    // heads that wait for y-, two of them queued behind another escape packet
    drained_front = neighbour_packet(PortXMinus, drain_dst[0], VcEscape, 3, 0, 1'b1, 1'b0, 1'b0);
    kept_front = neighbour_packet(PortZPlus, keep_dst[1], VcEscape, 2, 0, 1'b1);
    kept_queued = neighbour_packet(PortXMinus, keep_dst[2], VcEscape, 4, 0, 1'b1);
    drained_queued = neighbour_packet(PortZPlus, drain_dst[1], VcEscape, 1, 0, 1'b1, 1'b0, 1'b0);
    drained = '{drained_front, drained_queued};
    cycles(200);
    foreach (drained[i])
      if (head_sent(drained[i].id))
        fail($sformatf("%s left before the commit", drained[i].describe()));
    if (head_sent(kept_front.id) || head_sent(kept_queued.id))
      fail("an escape head left on y- while it was full");
    read_node_counter(NodeCountDrained, drained_before);
    host.read_events(events);
    foreach (events[i]) if (events[i].kind == EventDrain) fail("drain event before the commit");
    events.delete();

    host.tables.commit(NextEpoch, accepted);
    if (!accepted) $fatal(1, "commit of epoch %0d refused", NextEpoch);
    active_epoch = NextEpoch;
    foreach (drain_dst[i]) begin
      decision = agr_model_escape_route(int'(here_id), int'(drain_dst[i]), 0, 0, -1);
      if (decision[7:6] != 1 || decision[11:8] != 1)
        $fatal(1, "model does not drain %03h by its flag: 0x%03h", drain_dst[i], decision);
    end

    // the head at the front is drained at once, the restamped ones still wait for y-
    cycles(100);
    read_node_counter(NodeCountDrained, value);
    if (value - drained_before != 1)
      fail($sformatf("%0d packets drained after the commit, expected 1", value - drained_before));
    if (head_sent(drained_front.id)) fail("the flagged head was sent");
    if (head_sent(kept_front.id) || head_sent(kept_queued.id))
      fail("an escape head left on y- while it was full");

    bfm[BlockedPort].hold_buffer = 1'b0;
    wait_delivered();
    cycles(50);
    read_node_counter(NodeCountDrained, value);
    if (value - drained_before != 2)
      fail($sformatf("%0d packets drained after the commit, expected 2", value - drained_before));
    foreach (drained[i])
      if (head_sent(drained[i].id)) fail($sformatf("%s was sent", drained[i].describe()));
    if (!arrived(BlockedPort, kept_front.id) || !arrived(BlockedPort, kept_queued.id))
      fail("a restamped head did not leave on y-");
    foreach (fillers[i])
      if (!arrived(BlockedPort, fillers[i])) fail($sformatf("filler %0d did not leave on y-", i));

    // one drain event per flagged head, channel 1 and the epoch rule bit, header as received
    host.read_events(events);
    commits = 0;
    foreach (events[i]) begin
      if (events[i].kind == EventDrain) drain_events.push_back(events[i]);
      if (events[i].kind == EventCommit) begin
        commits++;
        if (events[i].epoch != NextEpoch || events[i].source != EventSrcTable)
          fail($sformatf("commit event epoch %0d source %0d", events[i].epoch, events[i].source));
      end
    end
    if (commits != 1) fail($sformatf("%0d commit events, expected 1", commits));
    if (drain_events.size() != 2)
      fail($sformatf("%0d drain events, expected 2", drain_events.size()));
    foreach (drain_events[i]) begin
      int match = -1;
      foreach (drained[j]) if (drain_events[i].header == records[drained[j].id].word) match = j;
      if (match < 0) begin
        fail($sformatf("drain event with header %h matches no flagged head", drain_events[i].header
             ));
        continue;
      end
      record = records[drained[match].id];
      if (drain_events[i].port != record.in_port ||
          drain_events[i].source != EventSrcInput + record.in_port ||
          drain_events[i].epoch != record.word.epoch || drain_events[i].info[2:0] != VcEscape ||
          !drain_events[i].info[3])
        fail($sformatf(
             "%s: drain event port %0d source %0d epoch %0d info 0x%02h",
             drained[match].describe(),
             drain_events[i].port,
             drain_events[i].source,
             drain_events[i].epoch,
             drain_events[i].info
             ));
    end
    host.apb.read(RegEventLost, value);
    if (value[15:0] != 0) fail($sformatf("%0d events lost", value[15:0]));
  endtask

  task automatic test_backpressure();
    int unsigned dst;
    int unsigned q;
    host.sink.ready_percent = 40;
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 60; i++) begin
        q   = random.range(0, NumTorusPorts);
        dst = (random.range(0, 5) == 0) ? here_id : neighbour(random.range(0, NumTorusPorts - 1));
        if (q == NumTorusPorts) void'(host_packet(dst == here_id ? neighbour(0) : dst));
        else void'(neighbour_packet(q, dst, random.range(VcAdaptive0, VcAdaptive2)));
      end
      for (int p = 0; p < NumTorusPorts; p++) begin
        bfm[p].hold_buffer = random.range(0, 1);
        bfm[p].free_one_in = random.range(1, 4);
        bfm[p].send_one_in = random.range(1, 3);
      end
      cycles(random.range(100, 400));
      hold_all(1'b0);
    end
    host.sink.ready_percent = 100;
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].send_one_in = 1;
    wait_delivered(50_000);
  endtask

  // bit errors on every phy channel, then the zero-load latency once they stop
  task automatic test_bit_errors();
    int unsigned dst;
    int unsigned q;
    for (int p = 0; p < NumTorusPorts; p++) begin
      bfm[p].check_crc = 1'b0;
      to_router[p].set_error_rate(1, 100);
      to_neighbour[p].set_error_rate(1, 100);
    end
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 80; i++) begin
        q   = random.range(0, NumTorusPorts);
        dst = (random.range(0, 5) == 0) ? here_id : neighbour(random.range(0, NumTorusPorts - 1));
        if (q == NumTorusPorts) void'(host_packet(dst == here_id ? neighbour(0) : dst));
        else void'(neighbour_packet(q, dst, random.range(VcAdaptive0, VcAdaptive2)));
      end
      wait_delivered();
    end
    for (int p = 0; p < NumTorusPorts; p++) begin
      to_router[p].set_error_rate(0);
      to_neighbour[p].set_error_rate(0);
      $display("port %0d: %0d and %0d words damaged", p, to_router[p].errors_injected,
               to_neighbour[p].errors_injected);
    end
    test_zero_load();
  endtask

  // bit errors at one word in 10,000 on every phy channel until enough have been seen, then the
  // zero-load latency once they stop
  task automatic test_rare_bit_errors();
    localparam int unsigned MinErrors = 20;
    localparam int unsigned MaxRounds = 400;
    int unsigned injected;
    int unsigned carried;
    int unsigned rounds;
    int unsigned dst;
    int unsigned q;
    logic [31:0] counted;
    for (int p = 0; p < NumTorusPorts; p++) begin
      bfm[p].check_crc = 1'b0;
      to_router[p].set_error_rate(1, 10_000);
      to_neighbour[p].set_error_rate(1, 10_000);
    end
    injected = 0;
    rounds   = 0;
    while (injected < MinErrors && rounds < MaxRounds) begin
      for (int i = 0; i < 150; i++) begin
        q   = random.range(0, NumTorusPorts);
        dst = (random.range(0, 5) == 0) ? here_id : neighbour(random.range(0, NumTorusPorts - 1));
        if (q == NumTorusPorts) void'(host_packet(dst == here_id ? neighbour(0) : dst));
        else void'(neighbour_packet(q, dst, random.range(VcAdaptive0, VcAdaptive2)));
      end
      wait_delivered();
      rounds++;
      injected = 0;
      carried  = 0;
      for (int p = 0; p < NumTorusPorts; p++) begin
        injected += to_router[p].errors_injected + to_neighbour[p].errors_injected;
        carried += to_router[p].words_carried + to_neighbour[p].words_carried;
      end
    end
    for (int p = 0; p < NumTorusPorts; p++) begin
      to_router[p].set_error_rate(0);
      to_neighbour[p].set_error_rate(0);
    end
    $display("MEASURED rare_bit_errors=%0d words=%0d rounds=%0d", injected, carried, rounds);
    if (injected < MinErrors)
      fail($sformatf("%0d bit errors in %0d rounds, wanted %0d", injected, rounds, MinErrors));

    // every damaged word that reached the router was counted
    for (int p = 0; p < NumTorusPorts; p++) begin
      host.apb.read(RegPortCounters + 16'(32 * p + 4 * PortCountCrcError), counted);
      if (counted != monitor[p].rx_bad_words)
        fail($sformatf(
             "port %0d counted %0d crc errors, %0d bad words arrived",
             p,
             counted,
             monitor[p].rx_bad_words
             ));
    end
    test_zero_load();
  endtask

  // a lone packet from x- to the node beyond x+, on an idle router
  task automatic test_zero_load();
    agr_tb_packet packet;
    longint unsigned rx_cycle;
    longint unsigned tx_cycles[$];
    int unsigned latency;
    int unsigned gap;
    cycles(100);
    for (int p = 0; p < NumTorusPorts; p++) begin
      tx_log[p].delete();
      rx_log[p].delete();
      bfm[p].free_one_in = 1;
    end
    logging = 1'b1;
    packet  = neighbour_packet(PortXMinus, neighbour(PortXPlus), VcAdaptive0, MaxPacketFlits);
    wait_delivered();
    logging  = 1'b0;

    rx_cycle = 0;
    foreach (rx_log[PortXMinus][i])
      if (is_head(
              rx_log[PortXMinus][i].word.ctrl.ftype
          ) && agr_tb_packet::id_of(
              rx_log[PortXMinus][i].word.data
          ) == packet.id)
        rx_cycle = rx_log[PortXMinus][i].cycle;
    foreach (tx_log[PortXPlus][i]) begin
      if (tx_log[PortXPlus][i].word.data[31:0] == packet.id && !is_head(
              tx_log[PortXPlus][i].word.ctrl.ftype
          ) || is_head(
              tx_log[PortXPlus][i].word.ctrl.ftype
          ) && agr_tb_packet::id_of(
              tx_log[PortXPlus][i].word.data
          ) == packet.id)
        tx_cycles.push_back(tx_log[PortXPlus][i].cycle);
    end
    if (rx_cycle == 0 || tx_cycles.size() != MaxPacketFlits)
      $fatal(
          1, "packet not seen whole: rx head at %0d, %0d flits sent", rx_cycle, tx_cycles.size()
      );
    latency = tx_cycles[0] - rx_cycle;
    gap = 0;
    for (int i = 1; i < tx_cycles.size(); i++)
      if (tx_cycles[i] - tx_cycles[i-1] > gap) gap = tx_cycles[i] - tx_cycles[i-1];
    $display("MEASURED zero_load_latency=%0d", latency);
    $display("MEASURED body_gap=%0d", gap);
    if (latency != ZeroLoadTarget)
      fail($sformatf("zero-load latency %0d, target %0d", latency, ZeroLoadTarget));
    if (gap != 1) fail($sformatf("body flits %0d cycles apart", gap));
  endtask

  // a router reset while it holds packets looks like a node fault to the neighbours, which
  // give up what they had in flight and train again
  task automatic test_reset_traffic();
    int unsigned dst;
    logic [31:0] id_value;
    bit id_error;
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].abandon_on_reset = 1'b1;
    for (int i = 0; i < 120; i++) begin
      dst = (random.range(0, 5) == 0) ? here_id : neighbour(random.range(0, NumTorusPorts - 1));
      void'(neighbour_packet(
          random.range(0, NumTorusPorts - 1), dst, random.range(VcAdaptive0, VcAdaptive2)
      ));
    end
    hold_all(1'b1);
    cycles(random.range(150, 400));

    for (int p = 0; p < NumTorusPorts; p++) begin
      bfm[p].far_heartbeat = 0;
      bfm[p].abandon();
      for (int v = 0; v < NumTorusPorts; v++) bfm[p].tx_queue[v%NumVcs].delete();
      for (int v = 0; v < NumVcs; v++) open_frame[p][v] = null;
    end
    scoreboard.excuse_outstanding(here_id);
    watchdog.forget_all();
    reset_router();
    hold_all(1'b0);

    // a register access starts in the first cycle out of reset
    host.apb.transfer(1'b0, RegId, '0, id_value, id_error, '1, 1'b1);
    if (id_error || id_value != AgrIdValue)
      fail($sformatf("ID reads 0x%08h, pslverr %0d, right after reset", id_value, id_error));
    configure();
    wait_links_up();
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].far_heartbeat = 32;
    test_all_ports();
  endtask

  // an adaptive head meets a stream of escape packets on x+. No escape entry is ever granted, so
  // the escape heads stay in the head class and round robin lets it out within two of them.
  task automatic test_escape_turn();
    localparam int unsigned EscapeInput = PortZPlus;
    localparam int unsigned AdaptiveInput = PortYMinus;
    localparam int unsigned StreamPackets = 12;
    int unsigned escape_target;
    int unsigned decision;
    int unsigned stream_ids[int unsigned];
    int unsigned sent;
    int unsigned overtaking;
    longint unsigned arrival;
    longint unsigned departure;
    agr_tb_packet packet;
    agr_tb_packet adaptive;
    agr_tb_flit_record_t head;

    escape_target = 0;
    for (int d = 0; d < 4096 && escape_target == 0; d++) begin
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      decision = agr_model_escape_route(int'(here_id), d, int'(active_epoch), 0, -1);
      if (decision[7:6] == 0 && decision[2:0] == PortXPlus) escape_target = d;
    end
    if (escape_target == 0) $fatal(1, "no escape route uses x+");
    bfm[PortXPlus].free_one_in = 1;

    for (int round = 0; round < 3; round++) begin
      stream_ids.delete();
      for (int i = 0; i < StreamPackets; i++) begin
        packet = neighbour_packet(EscapeInput, escape_target, VcEscape, MaxPacketFlits, 0, 1'b1);
        stream_ids[packet.id] = 1;
      end

      // the adaptive packet joins once three escape packets are out
      do begin
        cycles(1);
        sent = 0;
        foreach (monitor[PortXPlus].tx_heads[i])
        if (stream_ids.exists(agr_tb_packet::id_of(monitor[PortXPlus].tx_heads[i].data))) sent++;
      end while (sent < 3);
      adaptive = neighbour_packet(AdaptiveInput, neighbour(PortXPlus), VcAdaptive0 + round,
                                  MaxPacketFlits, misroute_limit);
      wait_delivered();

      arrival = 0;
      foreach (monitor[AdaptiveInput].rx_heads[i])
      if (agr_tb_packet::id_of(monitor[AdaptiveInput].rx_heads[i].data) == adaptive.id)
        arrival = monitor[AdaptiveInput].rx_heads[i].cycle;
      departure = 0;
      foreach (monitor[PortXPlus].tx_heads[i])
      if (agr_tb_packet::id_of(monitor[PortXPlus].tx_heads[i].data) == adaptive.id)
        departure = monitor[PortXPlus].tx_heads[i].cycle;
      if (arrival == 0 || departure == 0)
        $fatal(1, "adaptive head not seen: arrived %0d, left %0d", arrival, departure);
      overtaking = 0;
      foreach (monitor[PortXPlus].tx_heads[i]) begin
        head = monitor[PortXPlus].tx_heads[i];
        if (!stream_ids.exists(agr_tb_packet::id_of(head.data))) continue;
        if (head.cycle > arrival && head.cycle < departure) overtaking++;
      end
      $display("round %0d: %0d escape heads left on x+ while the adaptive head waited", round,
               overtaking);
      if (overtaking > 2)
        fail($sformatf("%0d escape heads overtook a waiting adaptive head on x+", overtaking));
    end
  endtask

  // reset itself counts nothing, and the ejection unit logs nothing without a poisoned packet
  task automatic test_reset_state();
    logic [31:0] value;
    agr_tb_event_t events[$];
    for (int i = 0; i < NumNodeCounters; i++) begin
      read_node_counter(i, value);
      if (value != 0) fail($sformatf("node counter %0d reads %0d before any traffic", i, value));
    end
    for (int round = 0; round < 2; round++) begin
      host.read_events(events);
      foreach (events[i])
      if (events[i].source == EventSrcEject)
        fail($sformatf(
             "ejection event of kind %0d, info %0d, without a poisoned packet",
             events[i].kind,
             events[i].info
             ));
      events.delete();
      host.apb.read(RegIrqStatus, value);
      if (value[EventPoisonDrop]) fail($sformatf("poison-drop interrupt, status 0x%08h", value));
      for (int i = 0; i < 20; i++) begin
        void'(neighbour_packet(random.range(0, NumTorusPorts - 1), here_id, VcAdaptive0));
        void'(host_packet(neighbour(random.range(0, NumTorusPorts - 1))));
      end
      wait_delivered();
      cycles(50);
    end
  endtask

  // adaptive heads wait for a full port until they time out and enter escape on another port
  task automatic test_escape_entry();
    localparam int unsigned Rounds = 6;
    int unsigned timeout;
    int unsigned blocked;
    int unsigned escape;
    int unsigned inputs[3];
    int unsigned tracked[$];
    int unsigned in_count;
    int latency;
    int worst;
    int unsigned stream_dst[NumTorusPorts];
    int unsigned decision;
    agr_tb_packet fillers[$];
    agr_tb_packet packet;
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 32;
    host.apb.write(RegBlockedTimeout, 32'(timeout));
    find_escape_pair(blocked, escape);
    in_count = 0;
    for (int p = 0; p < NumTorusPorts && in_count < 3; p++)
      if (p != blocked && p != escape) inputs[in_count++] = p;
    $display("blocked port %0d, escape port %0d, time-out %0d", blocked, escape, timeout);

    // escape packets that stream through every input while its heads time out
    foreach (stream_dst[q]) stream_dst[q] = here_id;
    for (int d = 0; d < 4096; d++) begin
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      decision = agr_model_escape_route(int'(here_id), d, int'(active_epoch), 0, -1);
      if (decision[7:6] != 0 || decision[2:0] == blocked) continue;
      foreach (stream_dst[q]) if (stream_dst[q] == here_id && decision[2:0] != q) stream_dst[q] = d;
    end

    start_probes();
    for (int round = 0; round < Rounds; round++) begin
      block_port(blocked, VcAdaptive0, inputs, fillers);
      for (int q = 0; q < NumTorusPorts; q++) begin
        if (q == blocked) continue;
        for (int vc = VcAdaptive0; vc <= VcAdaptive2; vc++) begin
          if (vc == VcAdaptive0 && (q == inputs[0] || q == inputs[1] || q == inputs[2])) continue;
          packet = neighbour_packet(q, neighbour(blocked), vc, random.range(1, MaxPacketFlits),
                                    misroute_limit);
          tracked.push_back(packet.id);
        end
      end
      cycles(timeout - 8);
      for (int q = 0; q < NumTorusPorts; q++)
        if (q != blocked && stream_dst[q] != here_id)
          for (int i = 0; i < 3; i++)
            void'(neighbour_packet(q, stream_dst[q], VcEscape, MaxPacketFlits, 0, 1'b1));
      cycles(158 + 9 * tracked.size() / (round + 1));
      bfm[blocked].hold_buffer = 1'b0;
      wait_delivered();
    end
    probing = 1'b0;

    worst = 0;
    foreach (tracked[i]) begin
      if (!escape_entries.exists(tracked[i])) begin
        fail($sformatf("packet %0d did not enter escape", tracked[i]));
        continue;
      end
      latency = entry_latency(tracked[i], timeout);
      if (latency < 0) fail($sformatf("packet %0d not seen at the probes", tracked[i]));
      if (latency > worst) worst = latency;
    end
    $display("MEASURED escape_entry timeout=%0d packets=%0d worst=%0d", timeout, tracked.size(),
             worst);
    if (worst > 4) fail($sformatf("escape entry took %0d cycles, bound 4", worst));
  endtask

  // an escape packet arrives while timed-out heads of other inputs crowd its escape port; the
  // turn lets it out before a second entry packet starts on that channel
  task automatic test_escape_turn_entry();
    localparam int unsigned Rounds = 4;
    localparam int unsigned EntryBound = 2;
    int unsigned blocked;
    int unsigned escape;
    int unsigned escape_input;
    int unsigned inputs[3];
    int unsigned in_count;
    int unsigned entries[int unsigned];
    int unsigned overtaking;
    int crossing;
    longint unsigned arrival;
    agr_tb_packet fillers[$];
    agr_tb_packet packet;
    agr_tb_packet escape_packet;
    find_escape_pair(blocked, escape);
    in_count = 0;
    escape_input = NumTorusPorts;
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == blocked || p == escape) continue;
      if (in_count < 3) inputs[in_count++] = p;
      else escape_input = p;
    end
    bfm[escape].free_one_in = 2;

    for (int round = 0; round < Rounds; round++) begin
      start_probes();
      block_port(blocked, VcAdaptive0, inputs, fillers);
      entries.delete();
      for (int i = 0; i < 3; i++)
        for (int vc = VcAdaptive1; vc <= VcAdaptive2; vc++) begin
          packet = neighbour_packet(inputs[i], neighbour(blocked), vc, MaxPacketFlits,
                                    misroute_limit);
          entries[packet.id] = 1;
        end
      foreach (fillers[i]) entries[fillers[i].id] = 1;

      // the escape packet arrives once the entries stream out
      cycles(60);
      escape_packet = neighbour_packet(escape_input, neighbour(blocked), VcEscape,
                                       MaxPacketFlits, 0, 1'b1);
      cycles(300);
      bfm[blocked].hold_buffer = 1'b0;
      wait_delivered();
      probing = 1'b0;

      arrival  = probe_arrival(escape_packet.id);
      crossing = probe_crossing(escape_packet.id);
      if (arrival == 0 || crossing < 0) $fatal(1, "escape packet not seen at the probes");
      overtaking = 0;
      foreach (probe_cross[i])
        if (entries.exists(probe_cross[i].id) && probe_cross[i].port == escape &&
            probe_cross[i].cycle > arrival && i < crossing)
          overtaking++;
      $display("round %0d: %0d entry packets started on port %0d while the escape head waited",
               round, overtaking, escape);
      if (overtaking > EntryBound)
        fail($sformatf("%0d entry packets overtook a waiting escape head, bound %0d", overtaking,
                       EntryBound));
    end
  endtask

  // An escape head waits on an input whose own timed-out heads keep entering escape on the same
  // port, while another input streams escape heads to it. Each entry granted from that input
  // must not move the heads' order past its escape head, so the head leaves before the second
  // escape head of the other input.
  task automatic test_escape_turn_order();
    localparam int unsigned Rounds = 3;
    localparam int unsigned StreamPackets = 8;
    localparam int unsigned HeadBound = 1;
    int unsigned blocked;
    int unsigned escape;
    int unsigned entry_input;
    int unsigned stream_input;
    int unsigned stream_ids[int unsigned];
    int unsigned overtaking;
    int crossing;
    longint unsigned arrival;
    agr_tb_packet fillers[$];
    agr_tb_packet packet;
    agr_tb_packet waiting;
    // a short time-out keeps an entry waiting at every turn of the entries
    host.apb.write(RegBlockedTimeout, 32'd8);
    find_escape_pair(blocked, escape);
    entry_input = NumTorusPorts;
    stream_input = NumTorusPorts;
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == blocked || p == escape) continue;
      if (entry_input == NumTorusPorts) entry_input = p;
      else if (stream_input == NumTorusPorts) stream_input = p;
    end
    bfm[escape].free_one_in = 2;

    for (int round = 0; round < Rounds; round++) begin
      start_probes();
      block_port(blocked, VcAdaptive0, '{entry_input, entry_input, entry_input}, fillers);
      for (int vc = VcAdaptive1; vc <= VcAdaptive2; vc++)
        for (int i = 0; i < 3; i++)
          void'(neighbour_packet(entry_input, neighbour(blocked), vc, MaxPacketFlits,
                                 misroute_limit));
      stream_ids.delete();
      for (int i = 0; i < StreamPackets; i++) begin
        packet = neighbour_packet(stream_input, neighbour(blocked), VcEscape, MaxPacketFlits, 0,
                                  1'b1);
        stream_ids[packet.id] = 1;
      end

      // the escape head joins once entries and the stream share the port
      cycles(60);
      waiting = neighbour_packet(entry_input, neighbour(blocked), VcEscape, MaxPacketFlits, 0,
                                 1'b1);
      cycles(600);
      bfm[blocked].hold_buffer = 1'b0;
      wait_delivered();
      probing = 1'b0;

      arrival  = probe_arrival(waiting.id);
      crossing = probe_crossing(waiting.id);
      if (arrival == 0 || crossing < 0) $fatal(1, "escape head not seen at the probes");
      overtaking = 0;
      foreach (probe_cross[i])
        if (stream_ids.exists(probe_cross[i].id) && probe_cross[i].port == escape &&
            probe_cross[i].cycle > arrival && i < crossing)
          overtaking++;
      $display("round %0d: %0d escape heads of input %0d left on port %0d while the head of input %0d waited",
               round, overtaking, stream_input, escape, entry_input);
      if (overtaking > HeadBound)
        fail($sformatf("%0d escape heads of another input overtook a waiting escape head, bound %0d",
                       overtaking, HeadBound));
    end
  endtask

  // the node holds ejection back for longer than the time-out; heads for this node wait and are
  // ejected, never sent into escape or drained
  task automatic test_eject_backpressure();
    logic [31:0] drained_before;
    logic [31:0] drained_after;
    logic [31:0] entered_before;
    logic [31:0] entered_after;
    int unsigned offered;
    agr_tb_packet packets[$];
    host.apb.write(RegBlockedTimeout, 32'd32);
    read_node_counter(NodeCountDrained, drained_before);
    for (int round = 0; round < 3; round++) begin
      host.sink.max_stall = 1_000_000;
      host.sink.ready_percent = 0;
      host.apb.read(RegPortCounters + 16'(32 * PortNode + 4 * PortCountFlitOut), entered_before);
      offered = 0;
      for (int q = 0; q < NumTorusPorts; q++)
        for (int vc = VcAdaptive0; vc <= VcAdaptive2; vc++) begin
          packets.push_back(neighbour_packet(q, here_id, vc, random.range(1, MaxPacketFlits)));
          offered += packets[$].length;
        end
      cycles(200 + 100 * round);

      // with TREADY held low the ejection buffer takes exactly its own depth
      host.apb.read(RegPortCounters + 16'(32 * PortNode + 4 * PortCountFlitOut), entered_after);
      if (offered >= Cfg.EjectDepth && entered_after - entered_before != Cfg.EjectDepth)
        fail($sformatf("%0d flits entered the ejection buffer while ejection was held, expected %0d",
                       entered_after - entered_before, Cfg.EjectDepth));
      foreach (packets[i])
        if (scoreboard.is_finished(packets[i].id))
          fail($sformatf("%s delivered while ejection was held", packets[i].describe()));
      host.sink.ready_percent = 100;
      host.sink.max_stall = 12;
      wait_delivered();
      packets.delete();
    end
    read_node_counter(NodeCountDrained, drained_after);
    if (drained_after != drained_before)
      fail($sformatf("%0d packets drained", drained_after - drained_before));
    if (escape_entries.size() != 0)
      fail($sformatf("%0d packets entered escape", escape_entries.size()));
  endtask

  // at the dateline of x the only minimal port is x+, and a head at the misroute limit cannot
  // misroute around it; it times out and enters escape
  task automatic test_dateline_escape();
    agr_tb_packet fillers[$];
    agr_tb_packet at_limit[$];
    int unsigned target;
    int latency;
    target = neighbour(PortXPlus);
    if (agr_model_min_ports(int'(here_id), int'(target), -1) != (1 << PortXPlus))
      $fatal(1, "x+ is not the only minimal port to %03h", target);
    host.apb.write(RegBlockedTimeout, 32'd32);
    start_probes();
    block_port(PortXPlus, VcAdaptive0, '{PortXMinus, PortYMinus, PortZMinus}, fillers);
    at_limit.push_back(neighbour_packet(PortYPlus, target, VcAdaptive2, 2, misroute_limit));
    at_limit.push_back(neighbour_packet(PortZPlus, target, VcAdaptive1, 5, misroute_limit));
    cycles(300);
    bfm[PortXPlus].hold_buffer = 1'b0;
    wait_delivered();
    probing = 1'b0;
    foreach (at_limit[i]) begin
      if (!escape_entries.exists(at_limit[i].id)) begin
        fail($sformatf("%s did not enter escape", at_limit[i].describe()));
        continue;
      end
      latency = entry_latency(at_limit[i].id, 32);
      if (latency < 0 || latency > 4)
        fail($sformatf("%s entered escape %0d cycles late", at_limit[i].describe(), latency));
    end
  endtask

  // the commit lands in the cycle a blocked timer expires, while single-flit packets arrive back
  // to back on the same input; the head enters escape under the new table within the bound
  task automatic test_swap_on_timeout();
    localparam int unsigned Timeout = 48;
    // the model numbers epochs 0 to 3
    localparam int unsigned MaxRounds = 3;
    localparam int unsigned InPort = PortZPlus;
    int unsigned blocked;
    int unsigned escape;
    int unsigned inputs[3];
    int unsigned in_count;
    int unsigned entry;
    int unsigned epoch;
    int unsigned offset;
    int latency;
    bit coincided;
    bit accepted;
    int unsigned deferred;
    longint unsigned expire_cycle;
    longint unsigned swap_cycle;
    longint unsigned issue_cycle;
    agr_tb_packet fillers[$];
    agr_tb_packet head;

    // a fault of node 0 moves the root, so the next table differs from the first
    for (int p = 0; p < NumTorusPorts; p++)
      void'(agr_model_link_set(agr_model_node(0, 0, 0), p, 0));
    host.apb.write(RegBlockedTimeout, 32'(Timeout));
    find_escape_pair(blocked, escape);
    if (blocked == InPort || escape == InPort) $fatal(1, "input port is the blocked or escape port");
    in_count = 0;
    for (int p = 0; p < NumTorusPorts && in_count < 3; p++)
      if (p != blocked && p != InPort) inputs[in_count++] = p;

    // no idle cycles on the register bus, so the commit takes the same time in every round
    host.apb.max_idle = 0;
    offset = 8;
    coincided = 1'b0;
    for (int round = 0; round < MaxRounds && !coincided; round++) begin
      epoch = active_epoch + 1;
      void'(agr_model_build(epoch));
      entry = agr_model_entry(epoch, int'(here_id), int'(neighbour(blocked)), int'(active_epoch));
      if (entry[8] || !entry[7]) $fatal(1, "entry of %03h in epoch %0d is 0x%03h", neighbour(blocked),
                                        epoch, entry);
      host.tables.load(epoch);

      start_probes();
      block_port(blocked, VcAdaptive0, inputs, fillers);
      head = neighbour_packet(InPort, neighbour(blocked), VcAdaptive2, 3, misroute_limit);

      // single-flit packets for this node arrive back to back on channel 3 of the same input
      wait (node.dut.g_port[InPort].u_input.u_deadlock_detector.count_q[VcAdaptive2] ==
            Timeout - 30);
      for (int i = 0; i < 40; i++) void'(neighbour_packet(InPort, here_id, VcAdaptive1, 1));

      // the commit is issued so that the swap falls on the expiry cycle
      wait (node.dut.g_port[InPort].u_input.u_deadlock_detector.count_q[VcAdaptive2] ==
            Timeout - offset);
      @(negedge clock_if.clk);
      issue_cycle = current_cycle;
      deferred = 0;
      fork
        begin
          host.tables.commit(epoch, accepted);
          if (!accepted) $fatal(1, "commit of epoch %0d refused", epoch);
          active_epoch = epoch;
        end
        begin
          wait (node.dut.table_state.swap);
          swap_cycle = current_cycle;
        end
        begin
          wait (node.dut.g_port[InPort].u_input.enter_escape[VcAdaptive2]);
          expire_cycle = current_cycle;
        end
        // arriving heads that lose the table port to the read of the timed-out head
        repeat (offset + 12) begin
          @(posedge clock_if.clk);
          if (node.dut.g_port[InPort].u_input.u_route.deferred) deferred++;
        end
      join
      cycles(20);
      bfm[blocked].hold_buffer = 1'b0;
      wait_delivered();
      probing = 1'b0;

      latency = entry_latency(head.id, Timeout);
      $display("round %0d: commit issued %0d, swap %0d, expiry %0d, entry latency %0d, %0d heads deferred",
               round, issue_cycle, swap_cycle, expire_cycle, latency, deferred);
      if (!escape_entries.exists(head.id)) fail("the timed-out head did not enter escape");
      else if (latency < 0 || latency > 4)
        fail($sformatf("escape entry at the commit took %0d cycles, bound 4", latency));
      if (swap_cycle == expire_cycle) begin
        coincided = 1'b1;
        if (deferred == 0) fail("no arriving head met the table read at the commit");
      end
      else offset = offset + int'(swap_cycle) - int'(expire_cycle);
    end
    if (!coincided) fail("the swap never fell on the expiry cycle");
    else $display("MEASURED escape_entry_at_commit=%0d", latency);
  endtask

  // a table word with bad parity, written into the memory model behind the design's back, makes
  // its destination unreachable at that input only
  task automatic test_parity();
    localparam int unsigned InPort = PortYPlus;
    int unsigned target;
    int unsigned pair;
    int unsigned half;
    int unsigned bank;
    logic [2*TableEntryWidth-1:0] saved;
    logic [2*TableEntryWidth-1:0] corrupt;
    logic [31:0] unreachable_before;
    logic [31:0] unreachable_after;
    agr_tb_packet lost[$];
    agr_tb_event_t events[$];
    int unsigned logged;

    target = neighbour(PortXPlus);
    pair = target >> 1;
    half = target & 1;
    bank = node.dut.table_state.active_bank;
    if (bank == 0) saved = node.dut.u_table_mgr.g_copy[InPort].g_bank[0].u_ram.g_flops.memory[pair];
    else saved = node.dut.u_table_mgr.g_copy[InPort].g_bank[1].u_ram.g_flops.memory[pair];
    corrupt = saved;
    corrupt[half*TableEntryWidth+TableEntryWidth-1] ^= 1'b1;
    if (bank == 0) node.dut.u_table_mgr.g_copy[InPort].g_bank[0].u_ram.g_flops.memory[pair] = corrupt;
    else node.dut.u_table_mgr.g_copy[InPort].g_bank[1].u_ram.g_flops.memory[pair] = corrupt;
    host.read_events(events);
    events.delete();
    read_node_counter(NodeCountUnreachable, unreachable_before);

    lost.push_back(neighbour_packet(InPort, target, VcAdaptive0, 3, 0, 1'b0, 1'b0, 1'b0));
    lost.push_back(neighbour_packet(InPort, target, VcEscape, 2, 0, 1'b1, 1'b0, 1'b0));
    void'(neighbour_packet(PortZPlus, target, VcAdaptive0, 3));
    void'(neighbour_packet(InPort, neighbour(PortXMinus), VcAdaptive1, 3));
    wait_delivered();
    cycles(50);
    if (bank == 0) node.dut.u_table_mgr.g_copy[InPort].g_bank[0].u_ram.g_flops.memory[pair] = saved;
    else node.dut.u_table_mgr.g_copy[InPort].g_bank[1].u_ram.g_flops.memory[pair] = saved;

    read_node_counter(NodeCountUnreachable, unreachable_after);
    if (unreachable_after - unreachable_before != lost.size())
      fail($sformatf("%0d packets discarded, expected %0d", unreachable_after - unreachable_before,
                     lost.size()));
    foreach (lost[i]) if (head_sent(lost[i].id)) fail($sformatf("%s was sent", lost[i].describe()));
    host.read_events(events);
    logged = 0;
    foreach (events[i])
      if (events[i].kind == EventUnreachable && events[i].port == InPort &&
          events[i].header.dst == target)
        logged++;
    if (logged != lost.size()) fail($sformatf("%0d unreachable events, expected %0d", logged,
                                              lost.size()));
    void'(neighbour_packet(InPort, target, VcAdaptive0, 3));
    wait_delivered();
  endtask

  // a worm holds x+ with the far buffer full when the x dimension is set to size one while the
  // link stays up; the flits still wait for credit. Adaptive packets fill their part of the
  // shared slots first and escape packets the rest.
  task automatic test_send_rule();
    localparam int unsigned Port = PortXPlus;
    agr_tb_packet packets[$];
    agr_node_t single;
    int unsigned errors_before;
    int unsigned escape_dst;
    host.apb.write(RegBlockedTimeout, 32'hFFFF);
    escape_dst = escape_destination(Port);
    errors_before = bfm[Port].errors;
    bfm[Port].hold_buffer = 1'b1;
    packets.push_back(neighbour_packet(PortYPlus, neighbour(Port), VcAdaptive0, MaxPacketFlits,
                                       misroute_limit));
    packets.push_back(neighbour_packet(PortYMinus, neighbour(Port), VcAdaptive1, MaxPacketFlits,
                                       misroute_limit));
    packets.push_back(neighbour_packet(PortZPlus, neighbour(Port), VcAdaptive2, MaxPacketFlits,
                                       misroute_limit));
    for (int i = 0; i < 5; i++)
      packets.push_back(neighbour_packet(PortZMinus, neighbour(Port), VcAdaptive0,
                                         MaxPacketFlits, misroute_limit));
    cycles(300);
    if (bfm[Port].buffer_shared() != Cfg.BufDepth - NumVcs * Cfg.BufReserved - Cfg.BufEscapeShare)
      fail($sformatf("adaptive packets took %0d shared slots", bfm[Port].buffer_shared()));
    for (int i = 0; i < 2; i++)
      packets.push_back(neighbour_packet(PortXMinus, escape_dst, VcEscape, MaxPacketFlits, 0,
                                         1'b1));
    cycles(300);
    if (bfm[Port].buffer_shared() != Cfg.BufDepth - NumVcs * Cfg.BufReserved)
      fail($sformatf("%0d shared slots in use after the escape packets",
                     bfm[Port].buffer_shared()));

    single = dim_last;
    single.x = '0;
    host.apb.write(RegTorusSize, 32'(single));
    cycles(400);
    if (bfm[Port].errors != errors_before)
      fail($sformatf("%0d errors at the neighbour while x had size one", bfm[Port].errors -
                     errors_before));
    host.apb.write(RegTorusSize, 32'(dim_last));
    bfm[Port].hold_buffer = 1'b0;
    wait_delivered();
  endtask

  // Channel 1 alone fills its reserved slots and every shared one. With the adaptive part of the
  // shared slots in use, a head on a full adaptive channel waits while channel 1 still takes its
  // reserved slots and the escape share. A freed shared slot then goes to channel 1 alone and a
  // freed reserved slot to its own channel, each within one credit loop.
  task automatic test_escape_share();
    localparam int unsigned Port = PortXPlus;
    localparam int unsigned CreditLoop = 2 * Latency + 9;
    localparam int unsigned Shared = 38;
    localparam int unsigned AdaptiveShared = 29;
    int unsigned inputs[3] = '{PortYPlus, PortYMinus, PortZPlus};
    int unsigned escape_dst;
    int unsigned escape_held;
    longint unsigned freed_cycle;
    agr_tb_packet probe;
    if (Cfg.BufDepth - NumVcs * Cfg.BufReserved != Shared ||
        Shared - Cfg.BufEscapeShare != AdaptiveShared)
      $fatal(1, "buffer sizes changed");
    host.apb.write(RegBlockedTimeout, 32'hFFFF);
    escape_dst = escape_destination(Port);

    // channel 1 alone: 40 of 45 flits
    bfm[Port].hold_buffer = 1'b1;
    for (int i = 0; i < 5; i++)
      void'(neighbour_packet(PortXMinus, escape_dst, VcEscape, MaxPacketFlits, 0, 1'b1));
    cycles(200);
    if (bfm[Port].rx_buffer[VcEscape].size() != Cfg.BufReserved + Shared)
      fail($sformatf("channel 1 alone took %0d flits", bfm[Port].rx_buffer[VcEscape].size()));
    bfm[Port].hold_buffer = 1'b0;
    wait_delivered();
    while (bfm[Port].buffered() != 0) cycles(1);
    cycles(2 * CreditLoop);

    // the adaptive part in use, then a head on every adaptive channel's last reserved slot
    fill_port(Port, inputs);
    probe = neighbour_packet(PortZMinus, neighbour(Port), VcAdaptive1, 1, misroute_limit);
    cycles(100);
    if (head_sent(probe.id)) fail("an adaptive head left with the adaptive share in use");

    // channel 1 takes its reserved slots and the escape share, and no more
    for (int i = 0; i < 2; i++)
      void'(neighbour_packet(PortXMinus, escape_dst, VcEscape, MaxPacketFlits, 0, 1'b1));
    cycles(200);
    if (bfm[Port].rx_buffer[VcEscape].size() != Cfg.BufReserved + Cfg.BufEscapeShare ||
        bfm[Port].buffer_shared() != Shared)
      fail($sformatf("channel 1 took %0d flits beside the adaptive share, %0d shared in use",
                     bfm[Port].rx_buffer[VcEscape].size(), bfm[Port].buffer_shared()));
    if (head_sent(probe.id)) fail("an adaptive head left with the shared part full");

    // a shared slot freed on channel 1 goes to channel 1 alone
    @(negedge clock_if.clk);
    void'(bfm[Port].rx_buffer[VcEscape].pop_front());
    bfm[Port].freed[VcEscape]++;
    escape_held = bfm[Port].rx_buffer[VcEscape].size();
    freed_cycle = current_cycle;
    while (bfm[Port].rx_buffer[VcEscape].size() == escape_held && current_cycle < freed_cycle + 100)
      cycles(1);
    if (bfm[Port].rx_buffer[VcEscape].size() != escape_held + 1)
      fail("no escape flit took a freed shared slot");
    else if (current_cycle > freed_cycle + CreditLoop)
      fail($sformatf("escape flit %0d cycles after a shared slot was freed",
                     current_cycle - freed_cycle));
    $display("MEASURED escape_share freed shared slot to escape flit: %0d cycles",
             current_cycle - freed_cycle);
    cycles(50);
    if (head_sent(probe.id)) fail("an adaptive head left for a shared slot past the share");

    // a reserved slot freed on channel 3 goes to the waiting head
    @(negedge clock_if.clk);
    void'(bfm[Port].rx_buffer[VcAdaptive1].pop_front());
    bfm[Port].freed[VcAdaptive1]++;
    freed_cycle = current_cycle;
    while (!head_sent(probe.id) && current_cycle < freed_cycle + 100) cycles(1);
    if (!head_sent(probe.id)) fail("the adaptive head did not take a freed reserved slot");
    else if (current_cycle > freed_cycle + CreditLoop)
      fail($sformatf("adaptive head %0d cycles after a reserved slot was freed",
                     current_cycle - freed_cycle));
    if (bfm[Port].rx_buffer[VcEscape].size() != escape_held + 1)
      fail("an escape flit took a reserved slot of channel 3");

    bfm[Port].hold_buffer = 1'b0;
    wait_delivered();
  endtask

  // The head of two minimal ports takes the one with more free adaptive credits. One port holds
  // twelve escape flits, the other eight escape flits and two on an adaptive channel, so the
  // choice depends on counting shared slots only above each channel's reserved two.
  task automatic test_port_ranking();
    localparam int unsigned Shared = 38;
    localparam int unsigned AdaptiveShared = 29;
    int unsigned dst;
    int unsigned mask;
    int unsigned ports[2];
    int unsigned escape_lengths[2][$];
    int unsigned input_port;
    int unsigned free_credits[2];
    int unsigned shared;
    int unsigned expected;
    int chosen;
    agr_tb_packet probe;
    if (Cfg.BufDepth - NumVcs * Cfg.BufReserved != Shared ||
        Shared - Cfg.BufEscapeShare != AdaptiveShared)
      $fatal(1, "buffer sizes changed");
    host.apb.write(RegBlockedTimeout, 32'hFFFF);

    // a destination with two minimal ports, and an input that is neither
    dst = here_id;
    for (int d = 0; d < 4096 && dst == here_id; d++) begin
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      mask = agr_model_min_ports(int'(here_id), d, -1);
      if ($countones(mask) == 2) dst = d;
    end
    if (dst == here_id) $fatal(1, "no destination with two minimal ports");
    ports[0] = $clog2(mask & -mask);
    ports[1] = $clog2(mask & ~(mask & -mask));
    input_port = 0;
    while (input_port == ports[0] || input_port == ports[1]) input_port++;
    escape_lengths[0] = '{MaxPacketFlits, 12 - MaxPacketFlits};
    escape_lengths[1] = '{8};

    // both far buffers held, then filled
    foreach (ports[i]) begin
      if (agr_model_min_ports(int'(here_id), int'(neighbour(ports[i])), -1) != (1 << ports[i]))
        $fatal(1, "port %0d is not the only minimal port to its neighbour", ports[i]);
      bfm[ports[i]].hold_buffer = 1'b1;
      foreach (escape_lengths[i][k])
        void'(neighbour_packet(input_port, escape_destination(ports[i]), VcEscape,
                               escape_lengths[i][k], 0, 1'b1));
    end
    void'(neighbour_packet(input_port, neighbour(ports[1]), VcAdaptive0, 2, misroute_limit));
    cycles(150);
    if (bfm[ports[0]].rx_buffer[VcEscape].size() != 12 ||
        bfm[ports[1]].rx_buffer[VcEscape].size() != 8 || bfm[ports[1]].buffered() != 10)
      fail($sformatf("far buffers hold %0d and %0d escape flits, %0d in all at port %0d",
                     bfm[ports[0]].rx_buffer[VcEscape].size(),
                     bfm[ports[1]].rx_buffer[VcEscape].size(), bfm[ports[1]].buffered(),
                     ports[1]));

    // free adaptive credits as specified, from the far buffers
    foreach (ports[i]) begin
      shared = bfm[ports[i]].buffer_shared();
      free_credits[i] = shared < AdaptiveShared ? AdaptiveShared - shared : 0;
      for (int v = VcAdaptive0; v < NumVcs; v++)
        if (bfm[ports[i]].rx_buffer[v].size() < Cfg.BufReserved)
          free_credits[i] += Cfg.BufReserved - bfm[ports[i]].rx_buffer[v].size();
    end
    expected = free_credits[1] > free_credits[0] ? ports[1] : ports[0];
    if (expected != ports[1]) $fatal(1, "the fill does not favour port %0d", ports[1]);

    probe = neighbour_packet(input_port, dst, VcAdaptive0, 1, misroute_limit);
    cycles(50);
    chosen = sent_port(probe.id);
    if (chosen != int'(expected))
      fail($sformatf("head took port %0d with %0d and %0d free credits at ports %0d and %0d",
                     chosen, free_credits[0], free_credits[1], ports[0], ports[1]));
    $display("MEASURED port_ranking free credits %0d at port %0d and %0d at port %0d, took %0d",
             free_credits[0], ports[0], free_credits[1], ports[1], chosen);

    foreach (ports[i]) bfm[ports[i]].hold_buffer = 1'b0;
    wait_delivered();
  endtask

  // a new notice from a distant node leaves on every other live port 5 cycles after it was
  // received, and is acknowledged on its arrival port
  task automatic test_notice_forward();
    localparam int unsigned InPort = PortXMinus;
    agr_control_flit_t notice;
    agr_control_flit_t ack;
    agr_flit_t flit;
    agr_flit_t flits[$];
    agr_node_t origin;
    longint unsigned rx_cycle = 0;
    cycles(100);
    origin = NodeWidth'(here_id);
    origin.x = (origin.x + 2) % 4;
    notice = '0;
    notice.kind = ControlNotice;
    notice.epoch = agr_epoch_t'(active_epoch + 1);
    notice.origin = origin;
    notice.origin_port = PortZPlus;
    notice.fault = FaultTimeout;
    notice.last_seq = 8'h5a;
    ack = notice;
    ack.kind = ControlAck;
    flit.poison = 1'b0;
    flit.ftype = FlitHeadTail;
    flit.vc = VcControl;
    flit.data = notice;
    flits.push_back(flit);
    bfm[InPort].push_packet(flits);
    cycles(200);

    foreach (monitor[InPort].rx_heads[i])
      if (monitor[InPort].rx_heads[i].vc == VcControl && monitor[InPort].rx_heads[i].data == notice)
        rx_cycle = monitor[InPort].rx_heads[i].cycle;
    if (rx_cycle == 0) fail("notice never reached the router");
    for (int p = 0; p < NumTorusPorts; p++) begin
      int unsigned copies = 0;
      int unsigned acks = 0;
      longint unsigned tx_cycle = 0;
      foreach (monitor[p].tx_heads[i]) begin
        if (monitor[p].tx_heads[i].vc != VcControl) continue;
        if (monitor[p].tx_heads[i].data == notice) begin
          copies++;
          if (tx_cycle == 0) tx_cycle = monitor[p].tx_heads[i].cycle;
        end
        if (monitor[p].tx_heads[i].data == ack) acks++;
      end
      if (p == InPort) begin
        if (copies != 0 || acks != 1)
          fail($sformatf("arrival port sent %0d copies and %0d acknowledgments", copies, acks));
      end else if (live_mask() & (1 << p)) begin
        if (copies != 1 || acks != 0)
          fail($sformatf("port %0d sent %0d copies and %0d acknowledgments", p, copies, acks));
        else begin
          $display("MEASURED notice_forward_port%0d=%0d", p, tx_cycle - rx_cycle);
          if (tx_cycle - rx_cycle != ZeroLoadTarget)
            fail($sformatf(
                 "notice left port %0d %0d cycles after it arrived", p, tx_cycle - rx_cycle));
        end
      end
    end
    host.apb.read_expect(RegWindow, (32'(active_epoch + 1) << 8) | 32'h1, 32'h0000_ff01);
  endtask

  // a notice from neighbour InPort with a distant origin that names no link of this node
  function automatic agr_control_flit_t push_notice(int unsigned in_port, int unsigned index,
                                                    int unsigned epoch);
    agr_control_flit_t notice;
    agr_flit_t flit;
    agr_flit_t flits[$];
    agr_node_t origin;
    origin = NodeWidth'(here_id);
    origin.x = (origin.x + 2) % 4;
    origin.y = CoordWidth'(index % 4);
    origin.z = CoordWidth'(index / 4 % 4);
    notice = '0;
    notice.kind = ControlNotice;
    notice.epoch = agr_epoch_t'(epoch);
    notice.origin = origin;
    notice.origin_port = PortWidth'(index / 16);
    notice.fault = FaultTimeout;
    flit.poison = 1'b0;
    flit.ftype = FlitHeadTail;
    flit.vc = VcControl;
    flit.data = notice;
    flits.push_back(flit);
    bfm[in_port].push_packet(flits);
    return notice;
  endfunction

  function automatic int unsigned count_acks(int unsigned port);
    int unsigned count = 0;
    foreach (monitor[port].tx_heads[i]) begin
      agr_control_flit_t control = agr_control_flit_t'(monitor[port].tx_heads[i].data);
      if (monitor[port].tx_heads[i].vc == VcControl && control.kind == ControlAck) count++;
    end
    return count;
  endfunction

  // The record holds 32 notices, and a 33rd is deferred into the map and acknowledged. With no
  // entry freed before the commit, the commit clears its owed bit and it is never forwarded.
  task automatic test_record_full();
    localparam int unsigned InPort = PortXMinus;
    localparam logic [ApbAddrWidth-1:0] RegDeferredCount = 16'h012C;
    agr_tb_event_t events[$];
    agr_control_flit_t last;
    logic [31:0] value;
    logic [31:0] expected;
    int unsigned received;
    int unsigned deferred;
    int unsigned refused;
    int unsigned copies;
    host.apb.write(RegResendTimeout, 32'd0);
    cycles(100);
    host.read_events(events);
    // paced so that every recorded notice is forwarded before the next
    for (int i = 0; i <= Cfg.RecordDepth; i++) begin
      last = push_notice(InPort, i, active_epoch + 1);
      cycles(20);
    end
    cycles(100);
    if (count_acks(InPort) != Cfg.RecordDepth + 1)
      fail($sformatf("%0d acknowledgments for %0d notices into a record of %0d",
                     count_acks(InPort), Cfg.RecordDepth + 1, Cfg.RecordDepth));
    events.delete();
    host.read_events(events);
    received = 0;
    deferred = 0;
    refused = 0;
    foreach (events[i]) begin
      if (events[i].source != EventSrcControl || events[i].kind != EventNotice) continue;
      if (events[i].info == 1) received++;
      if (events[i].info == 6) deferred++;
      if (events[i].info == 3) refused++;
    end
    if (received != Cfg.RecordDepth || deferred != 1 || refused != 0)
      fail($sformatf("%0d notices recorded, %0d deferred and %0d refused", received, deferred,
                     refused));
    host.apb.read_expect(RegDeferredCount, 32'd1);

    // the deferred notice waits in its origin field, owed
    expected = (32'h1 << 10) | (32'h1 << 9) | (32'h1 << 8) | 32'(last.epoch) |
        (32'(last.epoch) << 11) | (32'(last.fault) << 19) | (32'(last.last_seq) << 21) |
        (32'h1 << 29);
    host.apb.write(RegMapAddr, 32'(last.origin) | (32'(last.origin_port) << 16));
    host.apb.read_expect(RegMapData, expected);
    host.apb.read_expect(RegWindow, 32'h2, 32'h2);

    // the commit clears the owed bit, the notice is never forwarded and the flood is over
    commit_next_table(active_epoch + 1);
    host.apb.read_expect(RegWindow, 32'(active_epoch) << 8, 32'h0000_ff01);
    cycles(200);
    host.apb.write(RegMapAddr, 32'(last.origin) | (32'(last.origin_port) << 16));
    host.apb.read_expect(RegMapData, expected & ~((32'h1 << 29) | (32'h1 << 9)));
    host.apb.read_expect(RegWindow, 32'h0, 32'h2);
    copies = 0;
    for (int p = 0; p < NumTorusPorts; p++)
      foreach (monitor[p].tx_heads[i]) begin
        agr_control_flit_t control = agr_control_flit_t'(monitor[p].tx_heads[i].data);
        if (monitor[p].tx_heads[i].vc == VcControl && control.kind == ControlNotice &&
            control.origin == last.origin && control.origin_port == last.origin_port &&
            control.epoch == last.epoch)
          copies++;
      end
    if (copies != 0) fail($sformatf("the deferred notice was forwarded %0d times", copies));

    // after the commit a notice of the next epoch finds room
    void'(push_notice(InPort, 0, active_epoch + 1));
    cycles(100);
    if (count_acks(InPort) != Cfg.RecordDepth + 2)
      fail("notice of the next epoch not acknowledged after the commit");
    host.apb.read_expect(RegWindow, (32'(active_epoch + 1) << 8) | 32'h1, 32'h0000_ff01);
  endtask

  // window helpers: a notice of the next epoch from a distant node opens the window, and the
  // commit of that epoch closes it
  task automatic open_window(input agr_protocol_e protocol);
    logic [31:0] window;
    int unsigned waited;
    host.apb.write(RegProtocol, 32'(protocol));
    // origin at this node's y and z, port Z+
    void'(push_notice(PortXMinus, 16 * PortZPlus + 4 * HereZ + HereY, active_epoch + 1));
    waited = 0;
    do begin
      cycles(10);
      host.apb.read(RegWindow, window);
      if (++waited > 100) $fatal(1, "window did not open, WINDOW 0x%08h", window);
    end while (!window[0]);
  endtask

  task automatic close_window();
    logic [31:0] window;
    commit_next_table(active_epoch + 1);
    host.apb.read(RegWindow, window);
    if (window[0]) fail($sformatf("window still open after the commit, WINDOW 0x%08h", window));
  endtask

  // Drained packets leave on channel 0 of output 7 and come back through the injection input
  // after the commit, so each is expected there once more with the routing word of a reinjected
  // packet under the committed epoch. Returns the ids drained since the last call, and checks
  // that the log gave each a window-drain entry.
  task automatic expect_reinjection(ref int unsigned by_window[$]);
    agr_tb_event_t events[$];
    int unsigned logged;
    host.read_events(events);
    logged = 0;
    foreach (events[i]) if (events[i].kind == EventDrain && events[i].info[4]) logged++;
    if (logged != drained_ids.size())
      fail($sformatf("%0d window drain events for %0d drained packets", logged,
                     drained_ids.size()));
    expect_reinjected_drains(by_window);
  endtask

  function automatic bit listed(const ref int unsigned ids[$], input int unsigned id);
    foreach (ids[i]) if (ids[i] == id) return 1'b1;
    return 1'b0;
  endfunction

  // heads blocked behind a full port time out inside a window: ud-sel keeps them waiting until
  // the commit and then lets them enter escape, fa-sel drains them for reinjection after it
  task automatic test_window_timeout();
    agr_protocol_e protocol;
    string name;
    agr_tb_packet fillers[$];
    agr_tb_packet waiting[$];
    agr_tb_event_t events[$];
    int unsigned by_window[$];
    int unsigned blocked;
    int unsigned escape;
    logic [31:0] drained_before;
    logic [31:0] drained_after;
    if (!$value$plusargs("protocol=%s", name)) name = "ud-sel";
    protocol = (name == "fa-sel") ? ProtocolFaSel : ProtocolUdSel;
    find_escape_pair(blocked, escape);

    host.apb.write(RegBlockedTimeout, 32'hFFFF);
    block_port(blocked, VcAdaptive0, '{(blocked + 1) % 6, (blocked + 2) % 6, (blocked + 3) % 6},
               fillers, 1'b0);
    host.apb.write(RegBlockedTimeout, 32'd32);
    open_window(protocol);
    host.read_events(events);
    read_node_counter(NodeCountDrained, drained_before);
    for (int q = 0; q < NumTorusPorts; q++)
      if (q != blocked)
        waiting.push_back(neighbour_packet(q, neighbour(blocked), VcAdaptive2, 3, misroute_limit));
    cycles(200);

    foreach (waiting[i]) begin
      if (escape_entries.exists(waiting[i].id))
        fail($sformatf("%s entered escape inside the window", waiting[i].describe()));
      if (head_sent(waiting[i].id))
        fail($sformatf("%s left inside the window", waiting[i].describe()));
    end
    expect_reinjection(by_window);
    read_node_counter(NodeCountDrained, drained_after);
    if (protocol == ProtocolFaSel) begin
      foreach (waiting[i])
        if (!listed(by_window, waiting[i].id))
          fail($sformatf("%s was not drained at its time-out", waiting[i].describe()));
    end else if (drained_after != drained_before) begin
      fail($sformatf("%0d packets drained in a ud-sel window", drained_after - drained_before));
    end

    // the escape port is the blocked one, so one entry at a time gets its channel 1
    close_window();
    cycles(20);
    if (protocol == ProtocolUdSel) begin
      bit any = 1'b0;
      foreach (waiting[i]) any |= head_sent(waiting[i].id);
      if (!any) fail("no timed-out head entered escape after the commit");
    end
    bfm[blocked].hold_buffer = 1'b0;
    wait_delivered();
    if (protocol == ProtocolUdSel)
      foreach (waiting[i])
        if (!escape_entries.exists(waiting[i].id))
          fail($sformatf("%s left adaptively", waiting[i].describe()));
  endtask

  // a static window drains every packet older than the pending epoch where its head is, heads
  // already waiting included, while packets that hold an output channel go on and packets for
  // this node are ejected. The drained ones leave again after the commit.
  task automatic test_window_static();
    agr_tb_packet fillers[$];
    agr_tb_packet waiting[$];
    agr_tb_packet later[$];
    agr_tb_packet local_packets[$];
    int unsigned by_window[$];
    int unsigned blocked;
    int unsigned escape;
    find_escape_pair(blocked, escape);
    host.apb.write(RegBlockedTimeout, 32'hFFFF);
    block_port(blocked, VcAdaptive0, '{(blocked + 1) % 6, (blocked + 2) % 6, (blocked + 3) % 6},
               fillers);
    for (int q = 0; q < NumTorusPorts; q++)
      if (q != blocked)
        waiting.push_back(neighbour_packet(q, neighbour(blocked), VcAdaptive2, 3, misroute_limit));
    cycles(100);

    open_window(ProtocolStatic);
    for (int q = 0; q < NumTorusPorts; q++) begin
      if (q == blocked) continue;
      later.push_back(neighbour_packet(q, neighbour((q + 2) % 6 == blocked ? (q + 3) % 6 :
                                                   (q + 2) % 6), VcAdaptive1, 2));
      local_packets.push_back(neighbour_packet(q, here_id, VcAdaptive1, 2));
    end
    cycles(100);
    expect_reinjection(by_window);
    foreach (waiting[i])
      if (!listed(by_window, waiting[i].id))
        fail($sformatf("waiting %s was not drained when the window opened",
                       waiting[i].describe()));
    foreach (later[i])
      if (!listed(by_window, later[i].id))
        fail($sformatf("%s arriving in the window was not drained", later[i].describe()));
    foreach (local_packets[i])
      if (!scoreboard.is_finished(local_packets[i].id))
        fail($sformatf("%s for this node was not ejected", local_packets[i].describe()));
    foreach (fillers[i])
      if (head_sent(fillers[i].id) && listed(by_window, fillers[i].id))
        fail($sformatf("%s was drained after its head left", fillers[i].describe()));

    close_window();
    bfm[blocked].hold_buffer = 1'b0;
    wait_delivered();
  endtask

  // an escape head waits for a full escape channel while single-flit packets arrive back to back
  // on another channel of its input; at the commit its table read still takes the port at once.
  // The bound counts clock edges from the swap cycle to the one that shows the head routed again,
  // which is three cycles of work: the swap, the read and the route.
  task automatic test_escape_reread();
    localparam int unsigned InPort = PortZPlus;
    localparam int unsigned ReadBound = 4;
    localparam int unsigned NextEpoch = 1;
    int unsigned blocked;
    int unsigned target;
    int unsigned decision;
    int unsigned entry;
    int unsigned deferred;
    longint unsigned swap_cycle;
    longint unsigned routed_cycle;
    bit accepted;
    agr_tb_packet head;
    agr_tb_packet packet;
    sent_record_t record;

    for (int p = 0; p < NumTorusPorts; p++)
      void'(agr_model_link_set(agr_model_node(0, 0, 0), p, 0));
    void'(agr_model_build(NextEpoch));
    target = 0;
    for (int d = 0; d < 4096 && target == 0; d++) begin
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      decision = agr_model_escape_route(int'(here_id), d, int'(active_epoch), 0, -1);
      if (decision[7:6] != 0 || decision[2:0] == InPort || decision[3]) continue;
      entry = agr_model_entry(NextEpoch, int'(here_id), d, int'(active_epoch));
      if (!entry[8] && entry[7]) begin
        target  = d;
        blocked = decision[2:0];
      end
    end
    if (target == 0) $fatal(1, "no escape destination kept by the next table");
    host.tables.load(NextEpoch);

    // escape packets fill the far buffer of the escape port, the last one keeps channel 1
    bfm[blocked].hold_buffer = 1'b1;
    for (int i = 0; i < 5; i++) begin
      packet = neighbour_packet((InPort + 1 + i % 3) % NumTorusPorts == blocked ?
                                (InPort + 4) % NumTorusPorts : (InPort + 1 + i % 3) % NumTorusPorts,
                                target, VcEscape, MaxPacketFlits, 0, 1'b1);
      record = records[packet.id];
      record.escape_decision =
          agr_model_escape_route(int'(here_id), int'(target), int'(active_epoch), 0, -1);
      records[packet.id] = record;
    end
    cycles(300);
    head = neighbour_packet(InPort, target, VcEscape, 2, 0, 1'b1);
    cycles(50);
    if (node.dut.g_port[InPort].u_input.channel_q[VcEscape].state != 2'd1)
      $fatal(1, "the escape head is not waiting at the front of its channel");

    // a stream of single-flit packets for this node keeps the lookahead busy
    for (int i = 0; i < 60; i++) void'(neighbour_packet(InPort, here_id, VcAdaptive1, 1));
    cycles(20);
    deferred = 0;
    fork
      begin
        host.tables.commit(NextEpoch, accepted);
        if (!accepted) $fatal(1, "commit of epoch %0d refused", NextEpoch);
        active_epoch = NextEpoch;
      end
      begin
        wait (node.dut.table_state.swap);
        swap_cycle = current_cycle;
        do begin
          @(posedge clock_if.clk);
          if (node.dut.g_port[InPort].u_input.u_route.deferred) deferred++;
        end while (node.dut.g_port[InPort].u_input.channel_q[VcEscape].state != 2'd1 ||
                   current_cycle == swap_cycle + 1);
        routed_cycle = current_cycle;
      end
    join
    $display("MEASURED escape_reread_at_commit=%0d", routed_cycle - swap_cycle);
    if (routed_cycle - swap_cycle > ReadBound)
      fail($sformatf("escape head routed again %0d cycles after the swap, bound %0d",
                     routed_cycle - swap_cycle, ReadBound));
    if (deferred == 0) fail("no arriving head met the table read at the commit");

    bfm[blocked].hold_buffer = 1'b0;
    wait_delivered();
    if (!arrived(blocked, head.id)) fail("the escape head did not leave on its port");
  endtask

  // The drain unit's event strobes are forced, because no traffic lines events up to the cycle.
  // Every event must end in the log or in EVENT_LOST.
  task automatic drain_events_logged(output int unsigned logged);
    agr_tb_event_t events[$];
    logic [31:0] count;
    logged = 0;
    do begin
      events.delete();
      host.read_events(events);
      foreach (events[i]) begin
        if (events[i].source != 5'(EventSrcDrain))
          fail($sformatf("event of kind %0d from source %0d", events[i].kind, events[i].source));
        else logged++;
      end
      cycles(4);
      host.apb.read(RegEventCount, count);
    end while (count[6:0] != 0);
  endtask

  task automatic test_drain_event_lost();
    localparam int unsigned Burst = 70;
    agr_tb_event_t events[$];
    logic [31:0] value;
    int unsigned logged;

    host.read_events(events);
    host.apb.write(RegEventLost, 32'h0);
    host.apb.write(RegIrqStatus, 32'hFFFF);
    cycles(10);

    // a spill event waits behind a no-credit event, and a second spill event follows it
    @(negedge clock_if.clk);
    force node.dut.u_drain.u_log.full_i = 1'b1;
    force node.dut.u_drain.u_log.spill_i = 1'b1;
    @(negedge clock_if.clk);
    release node.dut.u_drain.u_log.full_i;
    @(negedge clock_if.clk);
    release node.dut.u_drain.u_log.spill_i;
    cycles(10);
    host.apb.read(RegEventLost, value);
    drain_events_logged(logged);
    if (logged + value[15:0] != 3)
      fail($sformatf("3 drain events, %0d logged and %0d lost", logged, value[15:0]));
    if (value[15:0] != 1) fail($sformatf("EVENT_LOST %0d after a replaced spill event", value[15:0]));
    host.apb.read(RegIrqStatus, value);
    if (!value[0]) fail("no lost-event interrupt cause for a replaced spill event");

    // poison drops back to back into a log that fills
    host.apb.write(RegEventLost, 32'h0);
    @(negedge clock_if.clk);
    force node.dut.u_drain.u_log.poison_i = 1'b1;
    repeat (Burst) @(negedge clock_if.clk);
    release node.dut.u_drain.u_log.poison_i;
    cycles(10);
    host.apb.read(RegEventCount, value);
    if (value[6:0] != 7'd64) fail($sformatf("EVENT_COUNT %0d after %0d events", value[6:0], Burst));
    host.apb.read(RegEventLost, value);
    drain_events_logged(logged);
    if (logged + value[15:0] != Burst)
      fail($sformatf("%0d poison drops, %0d logged and %0d lost", Burst, logged, value[15:0]));
    $display("drain events: %0d poison drops, %0d logged, %0d lost", Burst, logged, value[15:0]);
  endtask

  // Fill one port's far buffer so that none of its adaptive channels is available: 31 flits on
  // channel 2, which take the adaptive part of the shared slots, then two flits on each of
  // channels 3 and 4. The packets are sent one at a time, so each takes the lowest-numbered
  // available channel. Channel 1 keeps its reserved slots and the escape share.
  task automatic fill_port(int unsigned port, int unsigned inputs[3]);
    int unsigned lengths[6] = '{9, 9, 9, 4, 2, 2};
    int unsigned shared;
    bfm[port].hold_buffer = 1'b1;
    foreach (lengths[i]) begin
      void'(neighbour_packet(inputs[i%3], neighbour(port), VcAdaptive0, lengths[i],
                             misroute_limit));
      cycles(40);
    end
    cycles(40);
    shared = 0;
    for (int v = 0; v < NumVcs; v++)
      if (bfm[port].rx_buffer[v].size() > Cfg.BufReserved)
        shared += bfm[port].rx_buffer[v].size() - Cfg.BufReserved;
    for (int v = VcAdaptive0; v <= VcAdaptive2; v++)
      if (bfm[port].rx_buffer[v].size() < Cfg.BufReserved)
        $fatal(1, "port %0d channel %0d holds %0d flits after the fill", port, v,
               bfm[port].rx_buffer[v].size());
    if (shared != Cfg.BufDepth - NumVcs * Cfg.BufReserved - Cfg.BufEscapeShare)
      $fatal(1, "port %0d has %0d shared flits in use after the fill", port, shared);
  endtask

  // Drain buffer and ring full inside an fa-sel window, while the injection input holds an
  // unreachable packet and then two packets that time out with every adaptive port full. The
  // unreachable one passes output 7 without credit, the timed-out ones are never drained: the
  // first leaves on its own port once that frees, the second enters escape after the commit,
  // and every drained packet is then reinjected.
  task automatic test_drain_full_inject();
    localparam logic [AxiAddrWidth-1:0] RingBase = 48'h0002_4680_0000;
    localparam int unsigned RingSlots = 2;
    localparam int unsigned DrainPackets = 370;
    localparam int unsigned HoldCycles = 300;
    int unsigned dead;
    int unsigned first_port;
    int unsigned second_port;
    int unsigned second_escape;
    int unsigned decision;
    int unsigned dst;
    int unsigned others[$];
    int unsigned inputs[3];
    int unsigned drains;
    int unsigned fill_waited;
    logic [31:0] status;
    logic [31:0] last_status;
    logic [31:0] value;
    logic [31:0] write_ptr;
    logic [31:0] read_ptr;
    logic [31:0] drained_before;
    logic [31:0] unreachable_before;
    logic [31:0] lost;
    agr_tb_event_t events[$];
    agr_tb_event_t unreachable_events[$];
    agr_route_word_t word;
    agr_tb_packet unreachable;
    agr_tb_packet unreachable_torus;
    agr_tb_packet first;
    agr_tb_packet second;
    agr_tb_packet packet;
    sent_record_t record;
    bit full_logged;
    bit accepted;

    // packets wait in the drain buffer and the ring for the whole window
    watchdog.age_limit = 40_000;
    misroute_limit = 0;
    host.apb.write(RegMisrouteLimit, 32'd0);
    host.apb.write(RegBlockedTimeout, 32'hFFFF);
    write_ring(RingBase, RingSlots);

    // epoch 1 loses a node two hops away in x and y, which makes it unreachable, and epoch 2,
    // the table of the window, is the same and written ahead
    dead = agr_model_node((HereX + 2) % SizeX, (HereY + 2) % SizeY, HereZ);
    for (int p = 0; p < NumTorusPorts; p++) void'(agr_model_link_set(int'(dead), p, 0));
    commit_next_table(1);
    if (agr_model_live_ports(int'(here_id)) != 6'h3F) $fatal(1, "the dead node is a neighbour");
    if (agr_model_entry(1, int'(here_id), int'(dead), 0) & 32'h80)
      $fatal(1, "node %03h is still reachable", dead);
    void'(agr_model_build(2));
    host.tables.load(2);

    // two ports, each the only minimal port of its neighbour, and the escape port of the second,
    // which can be the second port itself because channel 1 keeps its reserved slots there
    first_port = NumTorusPorts;
    for (int p = 0; p < NumTorusPorts && first_port == NumTorusPorts; p++)
      for (int q = 0; q < NumTorusPorts; q++) begin
        if (q == p) continue;
        decision = agr_model_escape_route(int'(here_id), int'(neighbour(q)), 2, 0, -1);
        if (decision[7:6] != 0 || decision[2:0] == p) continue;
        if (agr_model_min_ports(int'(here_id), int'(neighbour(p)), -1) != (1 << p) ||
            agr_model_min_ports(int'(here_id), int'(neighbour(q)), -1) != (1 << q))
          continue;
        first_port = p;
        second_port = q;
        second_escape = decision[2:0];
        break;
      end
    if (first_port == NumTorusPorts) $fatal(1, "no two ports for the test");
    for (int p = 0; p < NumTorusPorts; p++)
      if (p != first_port && p != second_port) others.push_back(p);
    inputs = '{others[0], others[1], others[2]};
    fill_port(first_port, inputs);
    fill_port(second_port, inputs);
    $display("ports %0d and %0d full, escape port %0d, node %03h unreachable", first_port,
             second_port, second_escape, dead);

    host.apb.write(RegBlockedTimeout, 32'd32);
    open_window(ProtocolFaSel);

    // escape packets in the down phase with no down-phase port here are drained, and come back
    // through the injection input after the commit as adaptive packets under epoch 2
    read_node_counter(NodeCountDrained, drained_before);
    drains = 0;
    while (drains < DrainPackets) begin
      dst = agr_model_node(random.range(0, SizeX - 1), random.range(0, SizeY - 1),
                           random.range(0, SizeZ - 1));
      if (dst == here_id || dst == dead) continue;
      decision = agr_model_escape_route(int'(here_id), int'(dst), int'(active_epoch), 1, -1);
      if (decision[7:6] != 1) continue;
      packet = neighbour_packet(random.range(0, NumTorusPorts - 1), dst, VcEscape, MaxPacketFlits,
                                0, 1'b1, 1'b1);
      record = records[packet.id];
      record.in_port = PortNode;
      record.word.epoch = EpochWidth'(2);
      record.word.escape = 1'b0;
      record.word.phase_down = 1'b0;
      record.word.misroute = '0;
      record.word.reinjected = 1'b1;
      records[packet.id] = record;
      drains++;
    end

    // the buffer and the ring fill, and then nothing moves on the drain channel
    full_logged = 1'b0;
    last_status = '0;
    fill_waited = 0;
    do begin
      cycles(200);
      fill_waited += 200;
      events.delete();
      host.read_events(events);
      foreach (events[i])
        if (events[i].kind == EventDrain && events[i].source == 5'(EventSrcDrain) &&
            events[i].info == 7'd2)
          full_logged = 1'b1;
      last_status = status;
      host.apb.read(RegDrainStatus, status);
      if (fill_waited > 20_000) $fatal(1, "drain buffer not full, DRAIN_STATUS 0x%08h", status);
    end while (!status[30] || status != last_status);
    host.apb.read(RegRing + 16'hC, write_ptr);
    host.apb.read(RegRing + 16'h10, read_ptr);
    $display("[%0d] drain full: DRAIN_STATUS 0x%08h, ring pointers %0d and %0d", current_cycle,
             status, write_ptr, read_ptr);
    if (status[11:0] + MaxPacketFlits <= Cfg.DrainFlits && status[21:12] != 10'(Cfg.DrainDepth))
      fail($sformatf("DRAIN_STATUS 0x%08h with the drain channel stopped", status));
    if (!status[31]) fail($sformatf("spill off with the buffer full, DRAIN_STATUS 0x%08h", status));
    if (write_ptr != read_ptr) fail($sformatf("ring pointers %0d and %0d when full", write_ptr,
                                              read_ptr));
    if (host.memory.write_bursts != RingSlots)
      fail($sformatf("%0d write bursts into a ring of %0d slots", host.memory.write_bursts,
                     RingSlots));

    // the log is emptied, so that the injection unit's entry finds room
    do begin
      events.delete();
      host.read_events(events);
      foreach (events[i])
        if (events[i].kind == EventDrain && events[i].source == 5'(EventSrcDrain) &&
            events[i].info == 7'd2)
          full_logged = 1'b1;
    end while (events.size() != 0);
    host.apb.read(RegEventLost, lost);
    if (!full_logged && lost[15:0] == 0) fail("no drain event for the drain channel out of credit");
    host.apb.write(RegEventLost, 32'h0);
    read_node_counter(NodeCountDrained, value);
    read_node_counter(NodeCountUnreachable, unreachable_before);

    // the unreachable packet is discarded at once, without drain credit
    unreachable = host_packet(dead, 4);
    cycles(100);
    read_node_counter(NodeCountUnreachable, status);
    if (status - unreachable_before != 1)
      fail($sformatf("%0d packets discarded at the injection input with the drain buffer full",
                     status - unreachable_before));
    if (head_sent(unreachable.id)) fail("the unreachable packet was sent");
    scoreboard.excuse(unreachable, here_id);
    host.read_events(events);
    foreach (events[i]) if (events[i].kind == EventUnreachable) unreachable_events.push_back(events[i]);
    word = records[unreachable.id].word;
    word.epoch = EpochWidth'(active_epoch);
    if (unreachable_events.size() != 1)
      fail($sformatf("%0d unreachable events, expected 1", unreachable_events.size()));
    else if (unreachable_events[0].source != 5'(EventSrcInject) ||
             unreachable_events[0].port != PortNode || unreachable_events[0].info != 0 ||
             unreachable_events[0].epoch != word.epoch || unreachable_events[0].header != word)
      fail($sformatf(
           "unreachable event source %0d port %0d epoch %0d info %0d header %h, expected %h",
           unreachable_events[0].source,
           unreachable_events[0].port,
           unreachable_events[0].epoch,
           unreachable_events[0].info,
           unreachable_events[0].header,
           word
           ));

    // so is one that arrives on a torus input
    unreachable_torus = neighbour_packet(others[0], dead, VcAdaptive1, 5, 0, 1'b0, 1'b0, 1'b0);
    cycles(100);
    read_node_counter(NodeCountUnreachable, status);
    if (status - unreachable_before != 2)
      fail($sformatf("%0d packets discarded at a torus input with the drain buffer full",
                     status - unreachable_before - 1));
    if (head_sent(unreachable_torus.id)) fail("the unreachable packet of a torus input was sent");

    // a head that a torus input would drain at its time-out keeps bidding for its port
    first = host_packet(neighbour(first_port), 3);
    cycles(HoldCycles);
    if (head_sent(first.id)) fail("the first blocked packet left while its port was full");
    if (listed(drained_ids, first.id)) fail("the first blocked packet was drained");
    bfm[first_port].hold_buffer = 1'b0;
    cycles(100);
    if (!arrived(first_port, first.id))
      fail($sformatf("%s did not leave on port %0d once it had room", first.describe(),
                     first_port));
    if (escape_entries.exists(first.id)) fail("the first blocked packet entered escape");

    // the second waits for the commit and then enters escape
    second = host_packet(neighbour(second_port), 2);
    cycles(HoldCycles);
    if (head_sent(second.id)) fail("the second blocked packet left inside the window");
    if (listed(drained_ids, second.id)) fail("the second blocked packet was drained");
    read_node_counter(NodeCountDrained, status);
    if (status != value)
      fail($sformatf("%0d packets drained while the drain channel was stopped", status - value));
    host.apb.read(RegDrainStatus, status);
    if (!status[30]) fail($sformatf("ring no longer full inside the window, 0x%08h", status));

    host.tables.commit(2, accepted);
    if (!accepted) $fatal(1, "commit of epoch 2 refused");
    active_epoch = 2;
    commit_cycle = current_cycle;
    wait_window(1'b0);
    cycles(100);
    if (!escape_entries.exists(second.id) || !arrived(second_escape, second.id))
      fail($sformatf("%s did not enter escape on port %0d after the commit", second.describe(),
                     second_escape));

    // every drained packet is reinjected and leaves once
    bfm[second_port].hold_buffer = 1'b0;
    wait_delivered(40_000);
    cycles(200);
    read_node_counter(NodeCountDrained, status);
    if (status - drained_before != drains)
      fail($sformatf("%0d packets drained, %0d sent to be drained", status - drained_before,
                     drains));
    if (listed(drained_ids, first.id) || listed(drained_ids, second.id))
      fail("a packet of the injection input reached the drain channel");
    host.apb.read(RegDrainStatus, status);
    host.apb.read(RegRing + 16'hC, write_ptr);
    host.apb.read(RegRing + 16'h10, read_ptr);
    if (status[30:0] != 0 || write_ptr != read_ptr)
      fail($sformatf("DRAIN_STATUS 0x%08h, ring pointers %0d and %0d after reinjection", status,
                     write_ptr, read_ptr));
    if (host.memory.read_bursts != host.memory.write_bursts)
      fail($sformatf("%0d ring reads for %0d writes", host.memory.read_bursts,
                     host.memory.write_bursts));
  endtask

  // The commit takes effect on the cycle the injection input's blocked timer expires, and in a
  // second round one cycle before it. The head's minimal ports are full and misrouting is off,
  // so it times out, and its entry must be read again under the new table, whose escape port
  // differs from the old one. A commit written with its access phase in cycle s takes effect in
  // s + 1. The expiry cycle follows from the first offer, three cycles before the head would be
  // on the transmit interface at zero load (allocation, crossbar and link transmit), and that
  // zero-load time is measured first.
  task automatic test_inject_swap_on_timeout();
    localparam int unsigned Rounds = 2;
    int unsigned timeout;
    int unsigned blocked_ports;
    int unsigned free_port;
    int unsigned target;
    int unsigned old_escape;
    int unsigned new_escape;
    int unsigned decision;
    int unsigned others[$];
    int unsigned inputs[3];
    int unsigned epoch;
    int unsigned zero_load;
    int unsigned worst;
    int offset;
    int latency;
    bit torus_head;
    longint expiry;
    longint swap_cycle;
    longint left;
    logic [31:0] status;
    logic [31:0] unused;
    bit error;
    agr_tb_packet packet;
    agr_tb_packet head;

    if (!$value$plusargs("timeout=%d", timeout)) timeout = 32;
    torus_head = $test$plusargs("torus_head");
    misroute_limit = 0;
    host.apb.write(RegMisrouteLimit, 32'd0);
    host.apb.write(RegBlockedTimeout, 32'hFFFF);
    host.apb.max_idle = 0;
    host.source.gap_percent = 0;

    // A fault of node 0 moves the root in epoch 1 and its repair moves it back in epoch 2. The
    // target is a node with at most two minimal ports whose escape port moves both times.
    for (int round = 0; round < Rounds; round++) begin
      for (int p = 0; p < NumTorusPorts; p++)
        void'(agr_model_link_set(agr_model_node(0, 0, 0), p, round == 0 ? 0 : 1));
      void'(agr_model_build(round + 1));
    end
    target = here_id;
    for (int d = 0; d < 4096 && target == here_id; d++) begin
      bit moves = 1'b1;
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      blocked_ports = agr_model_min_ports(int'(here_id), d, -1);
      if ($countones(blocked_ports) > 2) continue;
      for (int e = 0; e < Rounds; e++) begin
        int unsigned older;
        int unsigned newer;
        older = agr_model_entry(e, int'(here_id), d, e);
        newer = agr_model_entry(e + 1, int'(here_id), d, e);
        if (!older[7] || !newer[7] || older[2:0] == newer[2:0] || newer[2:0] >= NumTorusPorts)
          moves = 1'b0;
      end
      if (moves) target = d;
    end
    if (target == here_id) $fatal(1, "no destination whose escape port moves with the root");
    for (int p = 0; p < NumTorusPorts; p++) if (!blocked_ports[p]) others.push_back(p);
    free_port = others[3];
    inputs = '{others[0], others[1], others[2]};
    $display("target %03h, minimal ports %06b, time-out %0d", target, blocked_ports[5:0], timeout);

    // zero-load time from the last beat to the transmit interface
    packet = host_packet(neighbour(free_port), 1);
    for (int waited = 0; waited < 500 && head_cycle(free_port, packet.id) < 0; waited++) cycles(1);
    if (head_cycle(free_port, packet.id) < 0) $fatal(1, "the zero-load packet did not leave");
    zero_load = int'(head_cycle(free_port, packet.id) - longint'(packet.last_accept_cycle));
    $display("MEASURED inject_zero_load_from_last_beat=%0d", zero_load);

    worst = 0;
    for (int round = 0; round < Rounds; round++) begin
      epoch = active_epoch + 1;
      offset = -round;
      host.tables.load(epoch);
      host.apb.write(RegBlockedTimeout, 32'hFFFF);
      for (int p = 0; p < NumTorusPorts; p++) if (blocked_ports[p]) fill_port(p, inputs);
      host.apb.write(RegBlockedTimeout, 32'(timeout));
      decision = agr_model_escape_route(int'(here_id), int'(target), int'(active_epoch), 0, -1);
      old_escape = decision[2:0];
      decision = agr_model_escape_route(int'(here_id), int'(target), int'(epoch), 0, -1);
      new_escape = decision[2:0];

      // the blocked head, and single-flit frames behind it that keep the injection input busy;
      // with +torus_head the head comes from a neighbour instead, first offered two cycles after
      // it was on the receive interface
      if (torus_head) begin
        longint arrival = -1;
        head = neighbour_packet(free_port, target, VcAdaptive2, 2);
        while (arrival < 0) begin
          cycles(1);
          foreach (monitor[free_port].rx_heads[i])
            if (agr_tb_packet::id_of(monitor[free_port].rx_heads[i].data) == head.id)
              arrival = longint'(monitor[free_port].rx_heads[i].cycle);
        end
        expiry = arrival + 2 + timeout;
      end else begin
        head = host_packet(target, 2);
        for (int i = 0; i < 8; i++) void'(host_packet(neighbour(free_port), 1));
        while (head.last_accept_cycle == 0) cycles(1);
        expiry = longint'(head.last_accept_cycle) + zero_load - 3 + timeout;
      end
      if (longint'(current_cycle) + 5 > expiry + offset)
        $fatal(1, "the head was taken too late to commit");
      while (longint'(current_cycle) < expiry + offset - 3) @(posedge clock_if.clk);
      @(negedge clock_if.clk);

      // The write is started in the middle of a cycle, so that every simulator begins its setup
      // phase at the next edge and its access phase falls in the cycle before expiry + offset.
      void'(agr_model_node_commit(int'(here_id), int'(epoch)));
      swap_cycle = 0;
      fork
        repeat (6) begin
          @(posedge clock_if.clk);
          if (node.dut.table_state.swap && swap_cycle == 0) swap_cycle = current_cycle - 1;
        end
      join_none
      host.apb.transfer(1'b1, RegCommit, 32'(epoch), unused, error);
      active_epoch = epoch;
      commit_cycle = current_cycle;

      host.apb.read(RegTableStatus, status);
      if (error || status[16] || status[5:4] != 2'(epoch))
        $fatal(1, "commit of epoch %0d not taken, TABLE_STATUS 0x%08h", epoch, status);

      for (int waited = 0; waited < 500 && head_cycle(new_escape, head.id) < 0; waited++) cycles(1);
      hold_all(1'b0);
      wait_delivered();
      left = head_cycle(new_escape, head.id);
      latency = int'(left - 2 - expiry);
      $display("round %0d: expiry %0d, commit in effect from %0d, swap seen %0d, left port %0d at %0d, entry latency %0d",
               round, expiry, expiry + offset, swap_cycle, new_escape, left, latency);
      if (left < 0 || !escape_entries.exists(head.id)) begin
        fail($sformatf("%s did not enter escape on port %0d of epoch %0d (old port %0d)",
                       head.describe(), new_escape, epoch, old_escape));
        continue;
      end
      foreach (monitor[new_escape].tx_heads[i])
        if (agr_tb_packet::id_of(monitor[new_escape].tx_heads[i].data) == head.id) begin
          agr_route_word_t word = monitor[new_escape].tx_heads[i].data[RouteWordWidth-1:0];
          if (monitor[new_escape].tx_heads[i].vc != VcEscape || word.epoch != EpochWidth'(epoch))
            fail($sformatf("%s left on channel %0d with epoch %0d, expected 1 and %0d",
                           head.describe(), monitor[new_escape].tx_heads[i].vc, word.epoch, epoch));
        end
      if (latency > int'(EscapeEntryTarget))
        fail($sformatf("escape entry %0d cycles after the time-out at the commit, bound %0d",
                       latency, EscapeEntryTarget));
      if (latency > int'(worst)) worst = latency;
    end
    $display("MEASURED inject_escape_entry_at_commit timeout=%0d worst=%0d", timeout, worst);
  endtask

  // One input's buffer is filled to the send rule's limit: every packet on it waits for a port
  // whose far buffer is full, so nothing leaves while the far end sends into the reserved slots
  // of every channel and all 38 shared ones. Control flits then arrive on channel 0, which the
  // controller takes at once. Nothing may be lost or reordered once the port frees.
  task automatic test_buffer_full();
    localparam int unsigned InPort = PortZPlus;
    localparam int unsigned BlockedPort = PortXPlus;
    localparam int unsigned Shared = 38;
    int unsigned escape_dst;
    int unsigned in_use;
    int unsigned shared;
    int unsigned freed_before[NumVcs];
    logic [31:0] flits_in;
    agr_tb_packet packets[$];
    if (Cfg.BufDepth - NumVcs * Cfg.BufReserved != Shared) $fatal(1, "buffer sizes changed");

    // the waiting heads must not time out into escape
    host.apb.write(RegBlockedTimeout, 32'hFFFF);

    // an escape destination whose table port is the blocked one
    escape_dst = escape_destination(BlockedPort);

    // the blocked port's far buffer is full on the adaptive channels and on channel 1
    fill_port(BlockedPort, '{PortXMinus, PortYPlus, PortYMinus});
    void'(neighbour_packet(PortZMinus, escape_dst, VcEscape, MaxPacketFlits, 0, 1'b1));
    void'(neighbour_packet(PortZMinus, escape_dst, VcEscape, 2, 0, 1'b1));
    cycles(100);
    if (bfm[BlockedPort].rx_buffer[VcEscape].size() != Cfg.BufReserved + Cfg.BufEscapeShare)
      $fatal(1, "channel 1 of the blocked port holds %0d flits",
             bfm[BlockedPort].rx_buffer[VcEscape].size());

    // packets on every data channel of the input, each waiting for the blocked port
    packets.push_back(neighbour_packet(InPort, escape_dst, VcEscape, MaxPacketFlits, 0, 1'b1));
    packets.push_back(neighbour_packet(InPort, neighbour(BlockedPort), VcAdaptive1, MaxPacketFlits,
                                       misroute_limit));
    packets.push_back(neighbour_packet(InPort, neighbour(BlockedPort), VcAdaptive2, MaxPacketFlits,
                                       misroute_limit));
    for (int i = 0; i < 5; i++)
      packets.push_back(neighbour_packet(InPort, neighbour(BlockedPort), VcAdaptive0,
                                         MaxPacketFlits, misroute_limit));
    cycles(300);

    // the far end holds every credit: two flits per channel and the whole shared part
    in_use = 0;
    shared = 0;
    for (int v = VcEscape; v < NumVcs; v++) begin
      in_use += bfm[InPort].far_occupancy[v];
      if (bfm[InPort].far_occupancy[v] < Cfg.BufReserved)
        fail($sformatf("channel %0d holds %0d flits of the input", v,
                       bfm[InPort].far_occupancy[v]));
      else shared += bfm[InPort].far_occupancy[v] - Cfg.BufReserved;
      freed_before[v] = bfm[InPort].far_freed[v];
    end
    if (shared != Shared || bfm[InPort].queued() == 0)
      fail($sformatf("%0d shared flits in use and %0d still queued at the far end", shared,
                     bfm[InPort].queued()));
    host.apb.read(RegPortCounters + 16'(32 * InPort + 4 * PortCountFlitIn), flits_in);
    if (flits_in < in_use) fail($sformatf("%0d flits accepted, %0d in use", flits_in, in_use));

    // control flits on channel 0 take the last two slots and come back at once
    for (int i = 0; i < 8; i++) void'(neighbour_packet(InPort, here_id, VcControl, 1, 0, 0, 0, 0));
    cycles(100);
    if (bfm[InPort].far_occupancy[VcControl] != 0 || bfm[InPort].tx_queue[VcControl].size() != 0)
      fail($sformatf("%0d control flits unreturned and %0d unsent with the buffer full",
                     bfm[InPort].far_occupancy[VcControl],
                     bfm[InPort].tx_queue[VcControl].size()));
    for (int v = VcEscape; v < NumVcs; v++)
      if (bfm[InPort].far_freed[v] != freed_before[v])
        fail($sformatf("channel %0d freed a slot while its packets were blocked", v));
    foreach (packets[i])
      if (head_sent(packets[i].id)) fail($sformatf("%s left on a full port", packets[i].describe()));

    bfm[BlockedPort].hold_buffer = 1'b0;
    wait_delivered();
    foreach (packets[i])
      if (!arrived(BlockedPort, packets[i].id))
        fail($sformatf("%s did not leave on port %0d", packets[i].describe(), BlockedPort));
  endtask

  // Every output but the notice's arrival port streams body flits of held packets when a new
  // notice arrives. The controller's copies win every output in one cycle and still leave 5
  // cycles after the notice was received, between flits of the streams, which lose nothing.
  task automatic test_control_priority();
    localparam int unsigned InPort = PortXMinus;
    localparam int unsigned Sources[NumTorusPorts] = '{PortYPlus, 0, PortYMinus, PortZPlus,
                                                       PortZMinus, PortXPlus};
    agr_control_flit_t notice;
    longint unsigned rx_cycle;
    longint unsigned tx_cycle;
    bit busy_before;
    bit busy_after;
    int unsigned copies;
    cycles(100);
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == InPort) continue;
      monitor[p].record_flits = 1'b1;
      for (int i = 0; i < 8; i++)
        void'(neighbour_packet(Sources[p], neighbour(p), VcAdaptive0, MaxPacketFlits,
                               misroute_limit));
    end
    cycles(40);

    notice = push_notice(InPort, 16 * PortZPlus, active_epoch + 1);
    wait_delivered();

    rx_cycle = 0;
    foreach (monitor[InPort].rx_heads[i])
      if (monitor[InPort].rx_heads[i].vc == VcControl && monitor[InPort].rx_heads[i].data == notice)
        rx_cycle = monitor[InPort].rx_heads[i].cycle;
    if (rx_cycle == 0) $fatal(1, "notice never reached the router");
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == InPort) continue;
      copies = 0;
      tx_cycle = 0;
      busy_before = 1'b0;
      busy_after = 1'b0;
      foreach (monitor[p].tx_flits[i]) begin
        if (monitor[p].tx_flits[i].vc == VcControl && monitor[p].tx_flits[i].data == notice) begin
          copies++;
          if (tx_cycle == 0) tx_cycle = monitor[p].tx_flits[i].cycle;
        end
      end
      foreach (monitor[p].tx_flits[i]) begin
        if (monitor[p].tx_flits[i].vc == VcControl) continue;
        if (monitor[p].tx_flits[i].cycle == tx_cycle - 1) busy_before = 1'b1;
        if (monitor[p].tx_flits[i].cycle == tx_cycle + 1) busy_after = 1'b1;
      end
      monitor[p].record_flits = 1'b0;
      $display("port %0d: notice %0d cycles after it arrived, data flits beside it %0d %0d", p,
               tx_cycle - rx_cycle, busy_before, busy_after);
      if (copies != 1) fail($sformatf("port %0d sent %0d copies of the notice", p, copies));
      else if (tx_cycle - rx_cycle != ZeroLoadTarget)
        fail($sformatf("notice left port %0d %0d cycles after it arrived under load", p,
                       tx_cycle - rx_cycle));
      if (!busy_before || !busy_after)
        $fatal(1, "port %0d was not streaming when the notice left, before %0d after %0d", p,
               busy_before, busy_after);
    end
  endtask

  // An escape head and escape entries wait on one input for a full channel 1. After the first
  // entry leaves, the turn is with heads while the input's round robin points at the next entry.
  // The head must leave before that entry, and nothing may stay behind.
  task automatic test_escape_turn_input();
    int unsigned blocked;
    int unsigned escape;
    int unsigned target;
    int unsigned others[$];
    int unsigned fill_inputs[3];
    int unsigned in_port;
    int unsigned fill_lengths[$];
    int unsigned escape_full;
    int head_departure;
    int entry_departure[$];
    agr_tb_packet head;
    agr_tb_packet entries[$];
    host.apb.write(RegBlockedTimeout, 32'd8);
    find_escape_pair(blocked, escape);
    target = neighbour(blocked);
    for (int p = 0; p < NumTorusPorts; p++) if (p != blocked && p != escape) others.push_back(p);
    foreach (fill_inputs[i]) fill_inputs[i] = others[i];
    in_port = others[3];
    $display("blocked port %0d, escape port %0d, input %0d", blocked, escape, in_port);

    // no adaptive credit on the blocked port, and channel 1 of the escape port full, which on
    // the blocked port itself takes its reserved slots and the escape share
    fill_port(blocked, fill_inputs);
    bfm[escape].hold_buffer = 1'b1;
    if (escape == blocked) begin
      fill_lengths = '{9, 2};
      escape_full = Cfg.BufReserved + Cfg.BufEscapeShare;
    end else begin
      fill_lengths = '{9, 9, 9, 9, 4};
      escape_full = Cfg.BufDepth - (NumVcs - 1) * Cfg.BufReserved;
    end
    foreach (fill_lengths[i]) begin
      void'(neighbour_packet(others[0], target, VcEscape, fill_lengths[i], 0, 1'b1));
      cycles(20);
    end
    cycles(40);
    if (bfm[escape].rx_buffer[VcEscape].size() != escape_full)
      $fatal(1, "channel 1 of port %0d holds %0d flits after the fill", escape,
             bfm[escape].rx_buffer[VcEscape].size());

    // the head is at the front of channel 1, the entries time out behind it on the input
    head = neighbour_packet(in_port, target, VcEscape, 1, 0, 1'b1);
    for (int vc = VcAdaptive0; vc <= VcAdaptive2; vc++)
      entries.push_back(neighbour_packet(in_port, target, vc, 1, misroute_limit));
    cycles(100);
    if (head_sent(head.id)) fail("escape head left on a full channel");

    bfm[escape].hold_buffer = 1'b0;
    cycles(200);
    bfm[blocked].hold_buffer = 1'b0;
    wait_delivered();

    head_departure = -1;
    foreach (monitor[escape].tx_heads[i]) begin
      int unsigned id = agr_tb_packet::id_of(monitor[escape].tx_heads[i].data);
      if (id == head.id) head_departure = i;
      foreach (entries[e]) if (id == entries[e].id) entry_departure.push_back(i);
    end
    if (head_departure < 0 || entry_departure.size() != entries.size())
      $fatal(1, "escape head or entries not seen on port %0d", escape);
    entry_departure.sort();
    if (entry_departure[1] < head_departure)
      fail($sformatf("two entries of input %0d left on port %0d before its escape head", in_port,
                     escape));
  endtask

  // A timed-out head waits for channel 1 of its escape port, which is full, while the next table
  // is committed, and the channel it needs frees only 40 cycles after the commit. In the first
  // round the new table repeats the old one, so the port stays and the head must take the new
  // epoch. In the second a fault of node 0 moves the root and the escape port with it, and the
  // old port stays full. The head must be read again under the new table, cross onto channel 1
  // of the new port within the escape-entry bound of that channel freeing, and leave once. In
  // the third the new table loses the target, and the head must be discarded and logged. With
  // +torus_head the head comes from a neighbour, otherwise from the host.
  task automatic test_escape_wait_commit();
    localparam int unsigned Timeout = 32;
    localparam int unsigned Rounds = 3;
    localparam int unsigned FreeDelay = 40;
    int unsigned target;
    int unsigned min_ports;
    int unsigned escape_port[Rounds+1];
    int unsigned entry;
    int unsigned decision;
    int unsigned others[$];
    int unsigned inputs[3];
    int unsigned in_port;
    int unsigned epoch;
    int unsigned old_port;
    int unsigned new_port;
    int unsigned worst;
    int unsigned copies;
    int unsigned logged;
    int crossing;
    longint unsigned arrival;
    longint unsigned swap_cycle;
    longint unsigned release_cycle;
    longint unsigned grant;
    longint unsigned free_from;
    longint unsigned counted_from;
    int latency;
    bit torus_head;
    bit accepted;
    agr_tb_event_t events[$];
    agr_tb_packet head;

    torus_head = $test$plusargs("torus_head");
    misroute_limit = 0;
    host.apb.write(RegMisrouteLimit, 32'd0);

    // epoch 1 repeats epoch 0, and epoch 2 is built with every link of node 0 down
    void'(agr_model_build(1));
    for (int p = 0; p < NumTorusPorts; p++) void'(agr_model_link_set(agr_model_node(0, 0, 0), p, 0));
    void'(agr_model_build(2));

    // a target with at most two minimal ports, reachable in epochs 0 to 2, whose escape port
    // moves from epoch 1 to epoch 2
    target = here_id;
    for (int d = 0; d < 4096 && target == here_id; d++) begin
      bit fits = 1'b1;
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      min_ports = agr_model_min_ports(int'(here_id), d, -1);
      if ($countones(min_ports) != 2) continue;
      for (int e = 0; e < Rounds; e++) begin
        entry = agr_model_entry(e, int'(here_id), d, e == 0 ? 0 : e - 1);
        escape_port[e] = entry[2:0];
        if (!entry[7] || escape_port[e] >= NumTorusPorts) fits = 1'b0;
      end
      if (fits && escape_port[0] == escape_port[1] && escape_port[1] != escape_port[2]) target = d;
    end
    if (target == here_id) $fatal(1, "no destination whose escape port moves with the root");

    // epoch 3 loses the target, which is no neighbour of this node
    for (int p = 0; p < NumTorusPorts; p++) void'(agr_model_link_set(int'(target), p, 0));
    void'(agr_model_build(3));
    entry = agr_model_entry(3, int'(here_id), int'(target), 2);
    if (entry[7]) $fatal(1, "target %03h reachable in epoch 3", target);
    escape_port[3] = NumTorusPorts;

    min_ports = agr_model_min_ports(int'(here_id), int'(target), -1);
    for (int p = 0; p < NumTorusPorts; p++) if (!min_ports[p]) others.push_back(p);
    inputs = '{others[0], others[1], others[2]};
    in_port = NumTorusPorts;
    foreach (others[i])
      if (others[i] != escape_port[1] && others[i] != escape_port[2]) in_port = others[i];
    $display("target %03h, minimal ports %06b, escape ports %0d %0d %0d, head from %s", target,
             min_ports[5:0], escape_port[0], escape_port[1], escape_port[2],
             torus_head ? $sformatf("port %0d", in_port) : "the host");

    worst = 0;
    for (int round = 0; round < Rounds; round++) begin
      epoch = active_epoch + 1;
      old_port = escape_port[active_epoch];
      new_port = escape_port[epoch];
      host.tables.load(epoch);

      // Every minimal port full, and channel 1 of the old and the new escape port full. On a
      // minimal port the adaptive fill takes its part of the shared slots, and channel 1 has its
      // own and the escape share.
      host.apb.write(RegBlockedTimeout, 32'hFFFF);
      for (int p = 0; p < NumTorusPorts; p++) if (min_ports[p]) fill_port(p, inputs);
      for (int p = 0; p < NumTorusPorts; p++) begin
        int unsigned fill_dst = here_id;
        int unsigned fill_in = NumTorusPorts;
        int unsigned lengths[$];
        if (p != old_port && p != new_port) continue;
        if (min_ports[p]) lengths = '{9, 2};
        else lengths = '{9, 9, 9, 9, 4};
        for (int d = 0; d < 4096 && fill_dst == here_id; d++) begin
          if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
          decision = agr_model_escape_route(int'(here_id), d, int'(active_epoch), 0, -1);
          if (decision[7:6] == 0 && decision[2:0] == p) fill_dst = d;
        end
        for (int q = NumTorusPorts - 1; q >= 0; q--) if (q != p && q != in_port) fill_in = q;
        bfm[p].hold_buffer = 1'b1;
        foreach (lengths[i]) begin
          void'(neighbour_packet(fill_in, fill_dst, VcEscape, lengths[i], 0, 1'b1));
          cycles(20);
        end
      end
      cycles(40);
      for (int p = 0; p < NumTorusPorts; p++)
        if ((p == old_port || p == new_port) &&
            bfm[p].rx_buffer[VcEscape].size() != (min_ports[p] ?
                                                  Cfg.BufReserved + Cfg.BufEscapeShare :
                                                  Cfg.BufDepth - (NumVcs - 1) * Cfg.BufReserved))
          $fatal(1, "channel 1 of port %0d holds %0d flits after the fill", p,
                 bfm[p].rx_buffer[VcEscape].size());
      host.apb.write(RegBlockedTimeout, 32'(Timeout));
      host.read_events(events);
      events.delete();

      // the head times out well before the commit
      if (torus_head) begin
        head = neighbour_packet(in_port, target, VcAdaptive2, 2);
        arrival = 0;
        while (arrival == 0) begin
          cycles(1);
          foreach (monitor[in_port].rx_heads[i])
            if (agr_tb_packet::id_of(monitor[in_port].rx_heads[i].data) == head.id)
              arrival = monitor[in_port].rx_heads[i].cycle;
        end
      end else begin
        head = host_packet(target, 2);
        while (head.last_accept_cycle == 0) cycles(1);
        arrival = head.last_accept_cycle;
      end
      while (current_cycle < arrival + Timeout + 100) cycles(1);
      if (head_sent(head.id)) fail($sformatf("%s left before the commit", head.describe()));

      start_probes();
      swap_cycle = 0;
      fork
        begin
          do @(posedge clock_if.clk); while (!node.dut.table_state.swap);
          swap_cycle = current_cycle;
        end
      join_none
      host.tables.commit(epoch, accepted);
      if (!accepted) $fatal(1, "commit of epoch %0d refused", epoch);
      active_epoch = epoch;
      commit_cycle = current_cycle;
      cycles(FreeDelay);
      if (head_sent(head.id)) fail($sformatf("%s left before its escape channel freed", head.describe()));

      // an unreachable entry discards the head on output 7, logged with its routing word
      if (new_port >= NumTorusPorts) begin
        probing = 1'b0;
        scoreboard.excuse(head, here_id);
        host.read_events(events);
        logged = 0;
        foreach (events[i])
          if (events[i].kind == EventUnreachable && events[i].header.src == records[head.id].word.src &&
              events[i].header.dst == records[head.id].word.dst &&
              events[i].header.length == records[head.id].word.length) begin
            logged++;
            if (events[i].port != (torus_head ? in_port : PortNode) ||
                events[i].source != (torus_head ? EventSrcInput + in_port : EventSrcInject))
              fail($sformatf("%s discarded with port %0d source %0d", head.describe(),
                             events[i].port, events[i].source));
          end
        $display("round %0d: epoch %0d, target unreachable, swap %0d, %0d unreachable events",
                 round, epoch, swap_cycle, logged);
        if (logged != 1)
          fail($sformatf("%s: %0d unreachable events after the commit, expected 1", head.describe(),
                         logged));
        hold_all(1'b0);
        wait_delivered();
        if (head_sent(head.id)) fail($sformatf("%s left on a torus port", head.describe()));
        continue;
      end

      bfm[new_port].hold_buffer = 1'b0;
      release_cycle = current_cycle;
      for (int waited = 0; waited < 500 && head_cycle(new_port, head.id) < 0; waited++) cycles(1);
      probing = 1'b0;
      hold_all(1'b0);
      wait_delivered();

      // exactly one departure, on channel 1 of the new port with the new epoch and phase
      copies = 0;
      decision = agr_model_escape_route(int'(here_id), int'(target), int'(epoch), 0, -1);
      for (int p = 0; p < NumTorusPorts; p++)
        foreach (monitor[p].tx_heads[i])
          if (agr_tb_packet::id_of(monitor[p].tx_heads[i].data) == head.id) begin
            agr_route_word_t word = monitor[p].tx_heads[i].data[RouteWordWidth-1:0];
            copies++;
            if (p != new_port || monitor[p].tx_heads[i].vc != VcEscape || !word.escape ||
                word.epoch != EpochWidth'(epoch) || word.phase_down != decision[3])
              fail($sformatf(
                   "%s left on port %0d channel %0d escape %0d epoch %0d phase %0d, expected port %0d channel 1 epoch %0d phase %0d",
                   head.describe(), p, monitor[p].tx_heads[i].vc, word.escape, word.epoch,
                   word.phase_down, new_port, epoch, decision[3]));
          end
      if (copies != 1) fail($sformatf("%s left the router %0d times", head.describe(), copies));

      // from the later of the swap and channel 1 of the new port being available to the crossing
      crossing = probe_crossing(head.id);
      if (crossing < 0) begin
        fail($sformatf("%s not seen crossing onto channel 1", head.describe()));
        continue;
      end
      grant = probe_cross[crossing].cycle - 1;
      free_from = grant;
      while (free_from > probe_start && escape_avail[new_port][free_from-1-probe_start]) free_from--;
      if (!escape_avail[new_port][grant-probe_start])
        fail($sformatf("%s crossed with channel 1 of port %0d unavailable", head.describe(), new_port));
      counted_from = free_from > swap_cycle ? free_from : swap_cycle;
      latency = int'(probe_cross[crossing].cycle - counted_from);
      $display("round %0d: epoch %0d, ports %0d to %0d, swap %0d, released %0d, available from %0d, crossed %0d, entry latency %0d",
               round, epoch, old_port, new_port, swap_cycle, release_cycle, free_from,
               probe_cross[crossing].cycle, latency);
      if (free_from <= swap_cycle)
        fail($sformatf("channel 1 of port %0d was available before the commit", new_port));
      if (latency > int'(EscapeEntryTarget))
        fail($sformatf("escape entry %0d cycles after its channel freed, bound %0d", latency,
                       EscapeEntryTarget));
      if (latency > int'(worst)) worst = latency;
    end
    $display("MEASURED escape_entry_after_commit_wait input=%s worst=%0d",
             torus_head ? "torus" : "inject", worst);
  endtask

  // A timed-out head waits for channel 1 of its escape port, which has no credit, when a commit
  // lands. It must be waiting at the swap, be read again under the new table, and enter escape
  // on the new table's port.
  task automatic test_commit_busy_escape();
    localparam int unsigned Timeout = 32;
    localparam int unsigned NextEpoch = 1;
    int unsigned blocked;
    int unsigned escape;
    int unsigned target;
    int unsigned others[$];
    int unsigned fill_inputs[3];
    int unsigned in_port;
    int unsigned fill_lengths[$];
    int unsigned entry;
    int unsigned decision;
    int unsigned new_port;
    bit accepted;
    bit waited;
    agr_tb_packet head;

    // a fault of node 0 moves the root, so the next table differs from the first
    for (int p = 0; p < NumTorusPorts; p++)
      void'(agr_model_link_set(agr_model_node(0, 0, 0), p, 0));
    void'(agr_model_build(NextEpoch));
    host.apb.write(RegBlockedTimeout, 32'(Timeout));
    find_escape_pair(blocked, escape);
    target = neighbour(blocked);
    entry = agr_model_entry(NextEpoch, int'(here_id), int'(target), int'(active_epoch));
    if (!entry[7]) $fatal(1, "%03h is not reachable in epoch %0d", target, NextEpoch);
    host.tables.load(NextEpoch);
    for (int p = 0; p < NumTorusPorts; p++) if (p != blocked && p != escape) others.push_back(p);
    foreach (fill_inputs[i]) fill_inputs[i] = others[i];
    in_port = others[3];
    $display("blocked port %0d, escape port %0d, input %0d", blocked, escape, in_port);

    // no adaptive credit on the blocked port and none on channel 1 of the escape port
    fill_port(blocked, fill_inputs);
    bfm[escape].hold_buffer = 1'b1;
    if (escape == blocked) fill_lengths = '{9, 2};
    else fill_lengths = '{9, 9, 9, 9, 4};
    foreach (fill_lengths[i]) begin
      void'(neighbour_packet(others[0], target, VcEscape, fill_lengths[i], 0, 1'b1));
      cycles(20);
    end
    cycles(40);

    head = neighbour_packet(in_port, target, VcAdaptive2, 1, misroute_limit);
    cycles(Timeout + 40);
    if (head_sent(head.id)) fail("the head left while every port it may take was full");

    fork
      begin
        host.tables.commit(NextEpoch, accepted);
        if (!accepted) $fatal(1, "commit of epoch %0d refused", NextEpoch);
        active_epoch = NextEpoch;
      end
      begin
        wait (node.dut.table_state.swap);
        case (in_port)
          0: waited = node.dut.g_port[0].u_input.channel_q[VcAdaptive2].entering;
          1: waited = node.dut.g_port[1].u_input.channel_q[VcAdaptive2].entering;
          2: waited = node.dut.g_port[2].u_input.channel_q[VcAdaptive2].entering;
          3: waited = node.dut.g_port[3].u_input.channel_q[VcAdaptive2].entering;
          4: waited = node.dut.g_port[4].u_input.channel_q[VcAdaptive2].entering;
          default: waited = node.dut.g_port[5].u_input.channel_q[VcAdaptive2].entering;
        endcase
      end
    join
    if (!waited) fail("the timed-out head was not waiting for escape at the swap");
    decision = agr_model_escape_route(int'(here_id), int'(target), NextEpoch, 0, -1);
    if (decision[7:6] != 0)
      $fatal(1, "escape decision 0x%03h to %03h in epoch %0d", decision, target, NextEpoch);
    new_port = decision[2:0];

    bfm[escape].hold_buffer = 1'b0;
    cycles(200);
    bfm[blocked].hold_buffer = 1'b0;
    wait_delivered();
    if (!escape_entries.exists(head.id)) fail("the timed-out head did not enter escape");
    else if (!arrived(new_port, head.id))
      fail($sformatf("the timed-out head did not leave on port %0d of the new table", new_port));
  endtask

  // An escape packet arrives while the window of the fault that took its escape port is open.
  // It must be drained and counted, and never sent on a torus port.
  task automatic test_escape_fault_window();
    int unsigned target;
    int unsigned decision;
    logic [31:0] drained_before;
    logic [31:0] drained_after;
    agr_tb_packet escape;

    target = 0;
    for (int d = 0; d < 4096 && target == 0; d++) begin
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      decision = agr_model_escape_route(int'(here_id), d, int'(active_epoch), 0, -1);
      if (decision[7:6] == 0 && decision[2:0] == PortXPlus) target = d;
    end
    if (target == 0) $fatal(1, "no escape route uses x+");

    cut_link(PortXPlus);
    host.apb.read_expect(RegWindow, 32'h1, 32'h1);
    read_node_counter(NodeCountDrained, drained_before);
    escape = neighbour_packet(PortYMinus, target, VcEscape, 2, 0, 1'b1, 1'b0, 1'b0);
    cycles(200);
    host.apb.read_expect(RegWindow, 32'h1, 32'h1);
    read_node_counter(NodeCountDrained, drained_after);
    if (drained_after - drained_before != 1)
      fail($sformatf("%0d packets drained in the window, expected the escape packet only",
                     drained_after - drained_before));
    if (head_sent(escape.id)) fail("escape packet for a port that is down was sent");
  endtask

  // Single-flit escape packets arrive back to back on one input while the next table is
  // committed, so that one head is routed in the commit cycle and first offered in the swap
  // cycle. Heads offered from the swap cycle on must leave by the new table, on its escape port
  // and epoch, or with +drain drained by its flag and reinjected. Every earlier head leaves by
  // the old table.
  task automatic test_escape_swap_grant();
    localparam int unsigned NextEpoch = 1;
    localparam int unsigned Packets = 40;
    localparam int unsigned CommitAfter = 12;
    bit drain_flag;
    bit accepted;
    int unsigned old_epoch;
    int unsigned target;
    int unsigned in_port;
    int unsigned old_port;
    int unsigned new_port;
    int unsigned old_decision;
    int unsigned new_decision;
    int unsigned decision;
    int unsigned entry;
    int unsigned renewed;
    int unsigned offered_at_swap;
    int unsigned fault_node;
    int unsigned fault_port;
    longint unsigned cycle;
    longint unsigned swap_cycle;
    longint unsigned arrival[int unsigned];
    longint rx_cycle;
    longint tx_cycle;
    logic [31:0] drained_before;
    logic [31:0] value;
    sent_record_t record;
    agr_tb_packet stream[$];

    drain_flag = $test$plusargs("drain");
    old_epoch  = active_epoch;

    // The loss of node 0 moves the root and drains some destinations here. Single links are
    // tried in turn for one that moves the escape port of a destination.
    target = here_id;
    for (int fault = -1; fault < int'(SizeX * SizeY * SizeZ * NumTorusPorts) && target == here_id;
         fault++) begin
      if (drain_flag != (fault < 0)) continue;
      if (fault < 0) begin
        for (int p = 0; p < NumTorusPorts; p++)
          void'(agr_model_link_set(agr_model_node(0, 0, 0), p, 0));
      end else begin
        fault_port = fault % NumTorusPorts;
        fault_node = agr_model_node(fault / NumTorusPorts % SizeX,
                                    fault / NumTorusPorts / SizeX % SizeY,
                                    fault / NumTorusPorts / (SizeX * SizeY));
        if (fault_node == here_id || agr_model_neighbor(fault_node, fault_port) == here_id)
          continue;
        void'(agr_model_link_set(fault_node, fault_port, 0));
      end
      void'(agr_model_build(NextEpoch));

      for (int d = 0; d < 4096 && target == here_id; d++) begin
        if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
        decision = agr_model_escape_route(int'(here_id), d, int'(old_epoch), 0, -1);
        if (decision[7:6] != 0) continue;
        entry = agr_model_entry(NextEpoch, int'(here_id), d, int'(old_epoch));
        if (drain_flag ? !entry[8] :
            (entry[8] || !entry[7] || entry[2:0] >= NumTorusPorts || entry[2:0] == decision[2:0]))
          continue;
        target = d;
        old_decision = decision;
        new_port = drain_flag ? NumTorusPorts : entry[2:0];
      end
      if (target == here_id && fault >= 0) void'(agr_model_link_set(fault_node, fault_port, 1));
    end
    if (target == here_id) $fatal(1, "no destination drained or moved by the next table");
    if (live_mask() != 6'h3F) $fatal(1, "the fault reaches this node");
    old_port = old_decision[2:0];
    in_port  = NumTorusPorts;
    for (int p = NumTorusPorts - 1; p >= 0; p--) if (p != old_port && p != new_port) in_port = p;
    $display("target %03h from port %0d, escape port %0d, next table %s", target, in_port,
             old_port, drain_flag ? "drains it" : $sformatf("moves it to port %0d", new_port));

    host.tables.load(NextEpoch);
    read_node_counter(NodeCountDrained, drained_before);
    host.apb.max_idle = 0;

    for (int i = 0; i < Packets; i++) begin
      stream.push_back(neighbour_packet(in_port, target, VcEscape, 1, 0, 1'b1));
      record = records[stream[i].id];
      record.escape_decision = old_decision;
      records[stream[i].id] = record;
    end

    // receive heads and the swap sampled at one edge so that their cycles compare
    cycle = 0;
    swap_cycle = 0;
    fork
      begin
        while (swap_cycle == 0 || arrival.size() < Packets) begin
          @(posedge clock_if.clk);
          cycle++;
          if (node.phy_rx[in_port].word.valid && node.phy_rx[in_port].word.ctrl.is_data &&
              is_head(node.phy_rx[in_port].word.ctrl.ftype))
            arrival[agr_tb_packet::id_of(node.phy_rx[in_port].word.data)] = cycle;
          if (node.dut.table_state.swap && swap_cycle == 0) begin
            swap_cycle = cycle;
            // a head is first offered two cycles after it was received
            new_decision = agr_model_escape_route(int'(here_id), int'(target), int'(old_epoch), 0,
                                                  -1);
            foreach (stream[i])
              if (!arrival.exists(stream[i].id) || arrival[stream[i].id] + 2 >= swap_cycle) begin
                record = records[stream[i].id];
                record.escape_decision = new_decision;
                // a drained packet comes back through the injection input as a new head
                if (drain_flag) begin
                  record.in_port = PortNode;
                  record.word.epoch = EpochWidth'(NextEpoch);
                  record.word.misroute = '0;
                  record.word.escape = 1'b0;
                  record.word.phase_down = 1'b0;
                  record.word.reinjected = 1'b1;
                  record.escape_decision = -1;
                end
                records[stream[i].id] = record;
              end
          end
        end
      end
      begin
        wait (arrival.size() >= CommitAfter);
        host.tables.commit(NextEpoch, accepted);
        if (!accepted) $fatal(1, "commit of epoch %0d refused", NextEpoch);
        active_epoch = NextEpoch;
      end
    join
    if (drain_flag ? new_decision[7:6] != 1 || new_decision[11:8] != 1 :
        new_decision[7:6] != 0 || new_decision[2:0] != new_port ||
        new_decision[5:4] != NextEpoch)
      $fatal(1, "model decision 0x%03h under the next table", new_decision);
    wait_delivered();
    cycles(50);

    // the case: one head first offered in the swap cycle, behind a head that left at zero load
    offered_at_swap = 0;
    renewed = 0;
    foreach (stream[i]) begin
      if (arrival[stream[i].id] + 2 == swap_cycle) offered_at_swap++;
      if (arrival[stream[i].id] + 3 == swap_cycle) begin
        rx_cycle = -1;
        foreach (monitor[in_port].rx_heads[j])
          if (agr_tb_packet::id_of(monitor[in_port].rx_heads[j].data) == stream[i].id)
            rx_cycle = longint'(monitor[in_port].rx_heads[j].cycle);
        tx_cycle = head_cycle(old_port, stream[i].id);
        if (rx_cycle < 0 || tx_cycle - rx_cycle != ZeroLoadTarget)
          fail($sformatf("%s, the head before the swap, left %0d cycles after it arrived",
                         stream[i].describe(), tx_cycle - rx_cycle));
      end
    end
    if (offered_at_swap != 1)
      fail($sformatf("%0d heads first offered in the swap cycle, expected 1", offered_at_swap));

    // each head left once, by the table its first offer falls under
    foreach (stream[i]) begin
      bit late = arrival[stream[i].id] + 2 >= swap_cycle;
      bit drained = listed(drained_ids, stream[i].id);
      renewed += late;
      if (late && drain_flag) begin
        if (!drained)
          fail($sformatf("%s, offered %0d cycles after the swap, was not drained",
                         stream[i].describe(), arrival[stream[i].id] + 2 - swap_cycle));
      end else begin
        if (drained) fail($sformatf("%s was drained", stream[i].describe()));
        if (!arrived(late ? new_port : old_port, stream[i].id))
          fail($sformatf("%s, received at %0d with the swap at %0d, did not leave on port %0d",
                         stream[i].describe(), arrival[stream[i].id], swap_cycle,
                         late ? new_port : old_port));
      end
    end
    if (drain_flag) begin
      read_node_counter(NodeCountDrained, value);
      if (value - drained_before != renewed)
        fail($sformatf("%0d packets drained, expected %0d", value - drained_before, renewed));
    end
    $display("swap at %0d, %0d heads by the old table, %0d by the new", swap_cycle,
             Packets - renewed, renewed);
  endtask

  // link map registers
  task automatic map_write(agr_node_t row, int unsigned port, agr_map_field_t field);
    host.apb.write(RegMapAddr, 32'(row) | (32'(port) << 16));
    host.apb.write(RegMapData, 32'(field));
  endtask

  task automatic map_read(agr_node_t row, int unsigned port, output agr_map_field_t field);
    logic [31:0] value;
    host.apb.write(RegMapAddr, 32'(row) | (32'(port) << 16));
    host.apb.read(RegMapData, value);
    if (value[31:MapFieldWidth] != 0)
      fail($sformatf("MAP_DATA of row %03h port %0d reads 0x%08h", row, port, value));
    field = value[MapFieldWidth-1:0];
  endtask

  // polls MAP_STATUS and returns the cycles it read SWEEP
  task automatic wait_map_sweep(output int unsigned waited, input int unsigned limit);
    logic [31:0] status;
    longint unsigned start = current_cycle;
    do begin
      host.apb.read(RegMapStatus, status);
      if (current_cycle - start > limit) begin
        fail($sformatf("MAP_STATUS still reads 0x%08h after %0d cycles", status, limit));
        break;
      end
    end while (status[0]);
    waited = int'(current_cycle - start);
  endtask

  // the bench's neighbours and records forget the traffic of a reset router
  task automatic forget_traffic();
    for (int p = 0; p < NumTorusPorts; p++) begin
      bfm[p].abandon_on_reset = 1'b1;
      bfm[p].far_heartbeat = 0;
      bfm[p].abandon();
      for (int v = 0; v < NumVcs; v++) bfm[p].tx_queue[v].delete();
      for (int v = 0; v < NumVcs; v++) open_frame[p][v] = null;
    end
    scoreboard.excuse_outstanding(here_id);
    watchdog.forget_all();
  endtask

  // The PHY monitors follow the router's packets up to the reset, because its transmitters go
  // on sending the packets they hold until then. Resyncing them earlier would lose the head of
  // a packet whose body is still sent, in whichever order the simulator runs the monitors.
  task automatic reset_router();
    reset.apply();
    for (int p = 0; p < NumTorusPorts; p++) monitor[p].resync();
  endtask

  // A reset in the middle of the reset sweep restarts it. In the first cycle after each reset a
  // MAP_DATA access gets PSLVERR and MAP_STATUS reads SWEEP, and once the sweep is over every
  // field written before reads zero. A notice taken while the sweep runs is forwarded at once
  // and reaches the map after it.
  task automatic test_map_reset();
    int unsigned rows[$];
    int unsigned ports[$];
    agr_map_field_t field;
    agr_control_flit_t notice;
    agr_node_t far_row;
    logic [31:0] value;
    bit error;
    int unsigned waited;
    int unsigned sweep_cycles;
    longint unsigned arrival = 0;
    longint unsigned departure = 0;
    sweep_cycles = Cfg.TableDepth + 16;
    wait_map_sweep(waited, sweep_cycles);
    rows = '{0, 1, 63, Cfg.TableDepth / 2 - 1, Cfg.TableDepth / 2, Cfg.TableDepth - 2,
             Cfg.TableDepth - 1};
    for (int i = 0; i < 5; i++) rows.push_back(random.range(0, Cfg.TableDepth - 1));
    foreach (rows[i]) begin
      ports.push_back(random.range(0, NumTorusPorts - 1));
      field = MapFieldWidth'(random.word());
      field.down = 1'b1;
      map_write(NodeWidth'(rows[i]), ports[i], field);
      map_read(NodeWidth'(rows[i]), ports[i], field);
      if (!field.down) fail($sformatf("row %0d port %0d not written", rows[i], ports[i]));
    end

    for (int round = 0; round < 2; round++) begin
      forget_traffic();
      reset.apply();
      cycles(random.range(Cfg.TableDepth / 8, Cfg.TableDepth - Cfg.TableDepth / 8));
      forget_traffic();
      reset.apply();
      if (round == 0) host.apb.transfer(1'b0, RegMapData, '0, value, error, '1, 1'b1);
      else host.apb.transfer(1'b1, RegMapData, 32'h7ff, value, error, '1, 1'b1);
      if (!error)
        fail($sformatf("MAP_DATA %s in the first cycle after reset without pslverr",
                       round == 0 ? "read" : "write"));
      host.apb.read(RegMapStatus, value);
      if (value != 32'h1) fail($sformatf("MAP_STATUS reads 0x%08h just after reset", value));
      host.apb.transfer(1'b0, RegMapData, '0, value, error);
      if (!error) fail("MAP_DATA read during the reset sweep without pslverr");
      wait_map_sweep(waited, sweep_cycles);
      $display("MEASURED map reset sweep over %0d cycles after reset (%0d rows)",
               current_cycle - reset.release_cycle, Cfg.TableDepth);
      foreach (rows[i]) begin
        map_read(NodeWidth'(rows[i]), ports[i], field);
        if (field != 0)
          fail($sformatf("row %0d port %0d reads 0x%03h after the reset sweep", rows[i], ports[i],
                         field));
      end
    end

    // a notice while the sweep runs, forwarded at once and written to the map after it
    forget_traffic();
    reset.apply();
    host.configure(misroute_limit);
    host.apb.write(RegHeartbeat, 32'd32);
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].far_heartbeat = 32;
    for (int waited_up = 0; waited_up < Cfg.TableDepth / 2; waited_up++) begin
      bit all_up = 1'b1;
      for (int p = 0; p < NumTorusPorts; p++) if (bfm[p].state != BfmUp) all_up = 1'b0;
      if (all_up) break;
      cycles(1);
    end
    notice = push_notice(PortXMinus, 16 * PortZPlus + 5, 1);
    for (int i = 0; i < 200 && arrival == 0; i++) begin
      cycles(1);
      foreach (monitor[PortXMinus].rx_heads[j])
      if (monitor[PortXMinus].rx_heads[j].vc == VcControl &&
          monitor[PortXMinus].rx_heads[j].data == FlitWidth'(notice))
        arrival = monitor[PortXMinus].rx_heads[j].cycle;
    end
    host.apb.read(RegMapStatus, value);
    if (arrival == 0) fail("the notice did not arrive during the reset sweep");
    else if (value != 32'h1)
      fail($sformatf("the reset sweep was over when the notice arrived, MAP_STATUS 0x%08h", value));
    cycles(20);
    foreach (monitor[PortYPlus].tx_heads[j])
    if (monitor[PortYPlus].tx_heads[j].vc == VcControl &&
        monitor[PortYPlus].tx_heads[j].data == FlitWidth'(notice))
      departure = monitor[PortYPlus].tx_heads[j].cycle;
    $display("MEASURED notice forward during the reset sweep: %0d cycles", departure - arrival);
    if (departure == 0 || departure - arrival != ZeroLoadTarget)
      fail($sformatf("notice left port %0d %0d cycles after it arrived during the sweep",
                     PortYPlus, longint'(departure) - longint'(arrival)));
    wait_map_sweep(waited, sweep_cycles);
    cycles(20);
    map_read(notice.origin, notice.origin_port, field);
    if (agr_tb_map_checked(field) != agr_tb_map_field(1'b1, 1'b1, 1'b1, notice.epoch))
      fail($sformatf("origin field 0x%03h after a notice during the sweep", field));
    far_row = notice.origin;
    far_row.z = far_row.z == dim_last.z ? '0 : far_row.z + 1'b1;
    map_read(far_row, PortZMinus, field);
    if (agr_tb_map_checked(field) != agr_tb_map_field(1'b1, 1'b1, 1'b0, notice.epoch))
      fail($sformatf("far-end field 0x%03h after a notice during the sweep", field));

    configure();
    wait_links_up();
    test_all_ports();
  endtask

  // table compute unit
  localparam int unsigned TorusNodes = SizeX * SizeY * SizeZ;
  localparam int unsigned ComputeBudget = 16 * TorusNodes + 512;
  localparam int unsigned StatusBusy = 0;
  localparam int unsigned StatusReady = 1;
  localparam int unsigned StatusRefused = 2;
  localparam int unsigned RefusedEpoch = 1;
  localparam int unsigned RefusedBusy = 2;
  localparam int unsigned RefusedWritten = 3;
  localparam int unsigned RestartInfo = 5;

  typedef struct {
    int unsigned kind;
    int unsigned port;
    int unsigned epoch;
    int unsigned info;
    int unsigned source;
  } log_entry_t;

  // the whole 8-bit epoch of every log entry, oldest first, each popped after it is read
  task automatic read_log(ref log_entry_t entries[$]);
    logic [31:0] count;
    logic [31:0] word;
    host.apb.read(RegEventCount, count);
    for (int i = 0; i < int'(count[6:0]); i++) begin
      host.apb.read(RegEventData, word);
      entries.push_back('{word[3:0], word[6:4], word[15:8], word[22:16], word[28:24]});
      host.apb.write(RegEventPop, 32'h0);
    end
  endtask

  task automatic compute_events(ref log_entry_t entries[$]);
    log_entry_t all[$];
    cycles(8);
    read_log(all);
    foreach (all[i]) if (all[i].source == EventSrcCompute) entries.push_back(all[i]);
  endtask

  function automatic string describe_entry(log_entry_t entry);
    return $sformatf("kind %0d port %0d epoch %0d info %0d", entry.kind, entry.port, entry.epoch,
                     entry.info);
  endfunction

  task automatic transfer_error(input bit write, input logic [ApbAddrWidth-1:0] address,
                                input logic [31:0] data, input bit expected, input string when);
    logic [31:0] value;
    bit error;
    host.apb.transfer(write, address, data, value, error);
    if (error != expected)
      fail($sformatf(
           "%s of 0x%04h %s %s pslverr",
           write ? "write" : "read",
           address,
           when,
           error ? "got" : "without"
           ));
  endtask

  task automatic set_table_source(bit hardware);
    host.apb.write(RegTableSource, 32'(hardware));
    host.apb.read_expect(RegTableSource, 32'(hardware));
  endtask

  task automatic table_source_refused(bit hardware, string when);
    logic [31:0] prior;
    host.apb.read(RegTableSource, prior);
    transfer_error(1'b1, RegTableSource, 32'(hardware), 1'b1, when);
    host.apb.read_expect(RegTableSource, prior);
  endtask

  // map writes over MAP_DATA, mirrored in the model's map
  task automatic write_link_field(int unsigned row, int unsigned port, agr_map_field_t field);
    map_write(NodeWidth'(row), port, field);
    void'(agr_model_map_write(int'(row), int'(port), int'(field)));
  endtask

  task automatic write_link_fault(int unsigned row, int unsigned port, int unsigned epoch,
                                  bit pending);
    agr_map_field_t field = '0;
    field.down = 1'b1;
    field.pending = pending;
    field.epoch = agr_epoch_t'(epoch);
    field.origin = 1'b1;
    write_link_field(row, port, field);
    field.origin = 1'b0;
    write_link_field(int'(agr_model_neighbor(int'(row), int'(port))), port ^ 1, field);
  endtask

  function automatic int unsigned random_torus_node();
    agr_node_t node;
    node.x = CoordWidth'(random.range(0, SizeX - 1));
    node.y = CoordWidth'(random.range(0, SizeY - 1));
    node.z = CoordWidth'(random.range(0, SizeZ - 1));
    return int'(node);
  endfunction

  // Each link is down for the computation of epoch, either settled or pending with that epoch
  // or an older one, or pending with the next epoch and so still live for it.
  task automatic write_map_faults(int unsigned epoch, int unsigned links);
    for (int i = 0; i < links; i++) begin
      int unsigned row = random_torus_node();
      int unsigned port = random.range(0, NumTorusPorts - 1);
      int unsigned kind = random.range(0, 3);
      case (kind)
        0: write_link_fault(row, port, random.range(0, 255), 1'b0);
        1: write_link_fault(row, port, epoch, 1'b1);
        2: write_link_fault(row, port, epoch - 1, 1'b1);
        default: write_link_fault(row, port, epoch + 1, 1'b1);
      endcase
    end
  endtask

  task automatic write_node_fault(int unsigned node_id, int unsigned epoch);
    for (int p = 0; p < NumTorusPorts; p++) write_link_fault(node_id, p, epoch, 1'b1);
  endtask

  task automatic start_compute(int unsigned epoch);
    logic [31:0] status;
    host.apb.write(RegComputeStart, 32'(epoch));
    host.apb.read(RegComputeStatus, status);
    if (!status[StatusBusy] || status[StatusRefused] || status[StatusReady] ||
        status[15:8] != epoch[7:0] || status[31:16] != 0)
      fail($sformatf("COMPUTE_STATUS 0x%08h after the start of epoch %0d", status, epoch));
  endtask

  // polls COMPUTE_STATUS until READY, and fails if the unit goes idle without it
  task automatic wait_compute_ready(output logic [31:0] status, input int unsigned limit);
    longint unsigned start = current_cycle;
    forever begin
      host.apb.read(RegComputeStatus, status);
      if (status[StatusReady]) break;
      if (!status[StatusBusy]) begin
        fail($sformatf("COMPUTE_STATUS 0x%08h, the unit stopped without a ready bank", status));
        break;
      end
      if (current_cycle - start > limit) begin
        fail($sformatf("COMPUTE_STATUS still 0x%08h %0d cycles after the start", status, limit));
        break;
      end
    end
  endtask

  // The ready bank against the model: node count, signature, cycles, up directions and every
  // entry pair of the torus, drain and parity included. Pairs outside the torus are not written
  // by the unit and are not read.
  task automatic check_computed(int unsigned epoch, int base);
    logic [31:0] value;
    logic [31:0] expected;
    int unsigned pairs = 0;
    int unsigned mismatches = 0;
    int unsigned drain_flags = 0;
    int unsigned nodes;
    void'(agr_model_build_map(int'(epoch), int'(here_id)));
    host.apb.read(RegComputeStatus, value);
    if (value[StatusBusy] || !value[StatusReady] || value[15:8] != epoch[7:0])
      fail($sformatf("COMPUTE_STATUS 0x%08h with the bank of epoch %0d", value, epoch));
    host.apb.read(RegComputeNodes, value);
    nodes = value;
    expected = 32'(agr_model_map_nodes(int'(epoch)));
    if (value != expected)
      fail($sformatf("COMPUTE_NODES %0d for epoch %0d, model %0d", value, epoch, expected));
    host.apb.read(RegComputeSignature, value);
    expected = 32'(agr_model_map_signature(int'(epoch)));
    if (value != expected)
      fail($sformatf("COMPUTE_SIGNATURE 0x%08h for epoch %0d, model 0x%08h", value, epoch, expected
           ));
    host.apb.read(RegComputeCycles, value);
    $display("MEASURED compute cycles %0dx%0dx%0d: %0d (limit %0d)", SizeX, SizeY, SizeZ, value,
             ComputeBudget);
    if (value > ComputeBudget || value == 0)
      fail($sformatf("COMPUTE_CYCLES %0d, limit %0d", value, ComputeBudget));
    host.apb.read_expect(RegTableDirs, 32'(agr_model_up_dirs(int'(epoch), int'(here_id))));
    host.apb.read_expect(RegTableStatus, (32'd2 << 8) | (32'(epoch & 3) << 12), 32'h0000_3300);
    host.apb.read_expect(RegTableEpoch, 32'(epoch & 8'hff) << 8, 32'h0000_ff00);
    for (int unsigned pair = 0; pair < Cfg.TableDepth / 2; pair++) begin
      if (!host.tables.in_torus(2 * pair) && !host.tables.in_torus(2 * pair + 1)) continue;
      expected = 32'(agr_model_entry_pair(int'(epoch), int'(here_id), int'(pair), base));
      host.apb.write(RegTableAddr, 32'(pair));
      host.apb.read(RegTableData, value);
      pairs++;
      drain_flags += value[8] + value[24];
      if (value !== expected) begin
        mismatches++;
        if (mismatches <= 8)
          fail($sformatf(
               "pair %0d of epoch %0d reads 0x%08h, model 0x%08h", pair, epoch, value, expected));
      end
    end
    if (mismatches != 0)
      fail($sformatf("%0d of %0d pairs differ from the model", mismatches, pairs));
    $display(
        "[%0d] epoch %0d computed: %0d nodes, %0d pairs read back, %0d drain flags, %0d differ",
        current_cycle, epoch, nodes, pairs, drain_flags, mismatches);
  endtask

  task automatic commit_computed(int unsigned epoch);
    logic [31:0] status;
    bit accepted;
    void'(agr_model_node_begin(int'(here_id), int'(epoch)));
    void'(agr_model_node_finish(int'(here_id)));
    host.tables.commit(epoch, accepted);
    if (!accepted) fail($sformatf("commit of the computed epoch %0d refused", epoch));
    void'(agr_model_map_commit(int'(epoch)));
    active_epoch = epoch;
    host.apb.read(RegComputeStatus, status);
    if (status[StatusBusy] || status[StatusReady] || status[15:8] != epoch[7:0])
      fail($sformatf("COMPUTE_STATUS 0x%08h after the commit of epoch %0d", status, epoch));
  endtask

  task automatic compute_and_check(int unsigned epoch, int base);
    logic [31:0] status;
    longint unsigned start_cycle;
    start_compute(epoch);
    start_cycle = current_cycle;
    wait_compute_ready(status, 4 * ComputeBudget + 2 * Cfg.TableDepth);
    $display("[%0d] epoch %0d ready %0d cycles after its start", current_cycle, epoch,
             current_cycle - start_cycle);
    check_computed(epoch, base);
  endtask

  // a start that must be refused for the cause info, with its event, and nothing else changed
  task automatic start_refused(int unsigned epoch, int unsigned info);
    logic [31:0] prior;
    logic [31:0] after;
    logic [31:0] table_before;
    log_entry_t entries[$];
    host.apb.read(RegComputeStatus, prior);
    host.apb.read(RegTableStatus, table_before);
    host.apb.write(RegComputeStart, 32'(epoch));
    host.apb.read(RegComputeStatus, after);
    if (!after[StatusRefused] || after[31:8] != prior[31:8])
      fail($sformatf(
           "COMPUTE_STATUS 0x%08h, then 0x%08h after a start of epoch %0d to refuse",
           prior,
           after,
           epoch
           ));
    if (info != RefusedBusy) begin
      if (after[1:0] != prior[1:0])
        fail($sformatf(
             "refused start of epoch %0d changed COMPUTE_STATUS 0x%08h to 0x%08h",
             epoch,
             prior,
             after
             ));
      host.apb.read_expect(RegTableStatus, table_before, 32'h0000_3300);
    end
    compute_events(entries);
    if (entries.size() != 1 || entries[0].kind != EventBeginRefused || entries[0].port != 0 ||
        entries[0].epoch != (epoch & 8'hff) || entries[0].info != info) begin
      fail($sformatf(
           "start of epoch %0d: %0d entries of the compute unit, expected one refusal %0d",
           epoch,
           entries.size(),
           info
           ));
      foreach (entries[i]) $display("  entry %s", describe_entry(entries[i]));
    end
  endtask

  // The second epoch's faults are written while the first bank is ready, and its start meets the
  // first commit's sweep. +node_fault takes a node down pending with epoch +fault_epoch.
  task automatic test_compute_tables();
    int unsigned waited;
    int unsigned node_fault;
    int unsigned fault_epoch;
    logic [31:0] window;
    logic [31:0] status;
    set_table_source(1'b1);
    wait_map_sweep(waited, Cfg.TableDepth + 16);
    write_map_faults(1, random.range(2, 5));
    if (!$value$plusargs("fault_epoch=%d", fault_epoch)) fault_epoch = 1;
    if ($value$plusargs("node_fault=%d", node_fault)) write_node_fault(node_fault, fault_epoch);
    for (int epoch = 1; epoch <= 2; epoch++) begin
      start_compute(epoch);
      if (epoch == 2) host.apb.read_expect(RegMapStatus, 32'h1);
      host.apb.read_expect(RegTableStatus, (32'd1 << 8) | (32'(epoch & 3) << 12), 32'h0000_3300);
      cycles(4);
      host.apb.read(RegWindow, window);
      if (window[0] || window[15:8] != epoch[7:0])
        fail($sformatf("WINDOW 0x%08h after the start of epoch %0d", window, epoch));
      wait_compute_ready(status, 4 * ComputeBudget);
      check_computed(epoch, int'(active_epoch));
      if (epoch == 1) write_map_faults(2, random.range(2, 5));
      commit_computed(epoch);
    end
  endtask

  task automatic test_compute_refused();
    logic [31:0] status;
    log_entry_t entries[$];
    int unsigned waited;

    // release and reset values
    host.apb.read_expect(RegVersion, 32'h0001_0200);
    host.apb.read_expect(RegTableSource, 32'h0);
    host.apb.read_expect(RegComputeStatus, 32'h0);
    host.apb.read_expect(RegComputeNodes, 32'h0);
    host.apb.read_expect(RegComputeCycles, 32'h0);
    host.apb.read_expect(RegComputeSignature, 32'h0);

    // software source
    host.apb.read(RegComputeStatus, status);
    transfer_error(1'b1, RegComputeStart, 32'd1, 1'b1, "in the software source");
    host.apb.read_expect(RegComputeStatus, status);
    host.apb.read_expect(RegTableStatus, 32'h0, 32'h0000_0300);
    compute_events(entries);
    if (entries.size() != 0) fail("COMPUTE_START in the software source logged an entry");

    // wrong epoch, which raises the interrupt bit of its kind
    set_table_source(1'b1);
    host.apb.write(RegIrqStatus, 32'hffff);
    host.apb.read_expect(RegIrqStatus, 32'h0, 32'h0000_8000);
    start_refused(0, RefusedEpoch);
    host.apb.read_expect(RegIrqStatus, 32'h0000_8000, 32'h0000_8000);
    start_refused(2, RefusedEpoch);
    start_refused(8'h81, RefusedEpoch);

    // busy, which is checked ahead of the epoch, two starts back to back behind the accepted one
    start_compute(1);
    host.apb.write(RegComputeStart, 32'd1);
    host.apb.write(RegComputeStart, 32'd3);
    host.apb.read(RegComputeStatus, status);
    if (!status[StatusBusy] || !status[StatusRefused] || status[31:8] != 32'h0000_01)
      fail($sformatf("COMPUTE_STATUS 0x%08h after two starts while busy", status));
    compute_events(entries);
    if (entries.size() != 2 || entries[0].kind != EventBeginRefused ||
        entries[1].kind != EventBeginRefused || entries[0].epoch != 1 || entries[1].epoch != 3 ||
        entries[0].info != RefusedBusy || entries[1].info != RefusedBusy ||
        entries[0].port != 0 || entries[1].port != 0) begin
      fail($sformatf("%0d compute unit entries for two starts while busy", entries.size()));
      foreach (entries[i]) $display("  entry %s", describe_entry(entries[i]));
    end
    wait_compute_ready(status, 4 * ComputeBudget);
    check_computed(1, int'(active_epoch));

    // a start with a ready bank computes again, and a wrong epoch is refused beside it
    start_refused(2, RefusedEpoch);
    compute_and_check(1, int'(active_epoch));
    commit_computed(1);

    // a bank written over APB, which is checked ahead of the epoch
    wait_map_sweep(waited, Cfg.TableDepth + 16);
    host.apb.write(RegTableCtrl, 32'h1 | (32'd2 << 8));
    host.apb.read_expect(RegTableStatus, (32'd1 << 8) | (32'd2 << 12), 32'h0002_3300);
    start_refused(2, RefusedWritten);
    start_refused(5, RefusedWritten);

    // the finished bank is no longer in the writing state
    host.apb.write(RegTableCtrl, 32'h2);
    host.apb.read_expect(RegTableStatus, (32'd2 << 8) | (32'd2 << 12), 32'h0000_3300);
    start_refused(3, RefusedEpoch);
    compute_and_check(2, int'(active_epoch));
    commit_computed(2);
  endtask

  // the unit stays busy through every access, or the access is repeated after a new start
  task automatic access_while_busy(bit write, logic [ApbAddrWidth-1:0] address, logic [31:0] data,
                                   bit expected, int unsigned epoch);
    logic [31:0] prior;
    logic [31:0] after;
    for (int attempt = 0; attempt < 4; attempt++) begin
      host.apb.read(RegComputeStatus, prior);
      if (!prior[StatusBusy]) begin
        if (!prior[StatusReady]) wait_compute_ready(prior, 4 * ComputeBudget);
        start_compute(epoch);
        continue;
      end
      transfer_error(write, address, data, expected, "while the unit is busy");
      host.apb.read(RegComputeStatus, after);
      if (after[StatusBusy] && after[31:16] == prior[31:16]) return;
    end
    fail($sformatf("the unit never stayed busy through an access of 0x%04h", address));
  endtask

  task automatic test_compute_pslverr();
    agr_control_flit_t notice;
    logic [31:0] status;
    agr_map_field_t field;
    int unsigned waited;
    int unsigned row;
    host.apb.write(RegResendTimeout, 32'd0);

    // a bank written over APB holds the source
    host.apb.write(RegTableCtrl, 32'h1 | (32'd1 << 8));
    table_source_refused(1'b1, "with a bank in the writing state");
    host.apb.write(RegTableCtrl, 32'h2);
    set_table_source(1'b1);

    // busy
    wait_map_sweep(waited, Cfg.TableDepth + 16);
    write_map_faults(1, 3);
    row = random_torus_node();
    host.apb.write(RegMapAddr, 32'(row) | (32'(PortYPlus) << 16));
    start_compute(1);
    access_while_busy(1'b1, RegTableCtrl, 32'h1 | (32'd1 << 8), 1'b1, 1);
    access_while_busy(1'b1, RegTableCtrl, 32'h2, 1'b1, 1);
    access_while_busy(1'b1, RegTableDirs, 32'h3f, 1'b1, 1);
    access_while_busy(1'b1, RegTableData, 32'h00f6_00f6, 1'b1, 1);
    access_while_busy(1'b0, RegMapData, 32'h0, 1'b1, 1);
    access_while_busy(1'b1, RegMapData, 32'h7ff, 1'b1, 1);
    access_while_busy(1'b1, RegTableSource, 32'h0, 1'b1, 1);
    access_while_busy(1'b0, RegTableData, 32'h0, 1'b1, 1);
    host.apb.read_expect(RegTableSource, 32'h1);
    wait_compute_ready(status, 4 * ComputeBudget);
    check_computed(1, int'(active_epoch));

    // ready
    transfer_error(1'b1, RegTableCtrl, 32'h1 | (32'd1 << 8), 1'b1, "with the unit's bank ready");
    transfer_error(1'b1, RegTableCtrl, 32'h2, 1'b1, "with the unit's bank ready");
    transfer_error(1'b1, RegTableDirs, 32'h3f, 1'b1, "with the unit's bank ready");
    transfer_error(1'b1, RegTableData, 32'h00f6_00f6, 1'b1, "with the unit's bank ready");
    map_read(NodeWidth'(row), PortYPlus, field);
    if (agr_tb_map_checked(field) != agr_tb_map_checked(agr_map_field_t'(agr_model_map_field(int'(row), PortYPlus))))
      fail($sformatf("MAP_DATA 0x%03h with the unit's bank ready", field));
    host.apb.write(RegMapData, 32'(field));
    host.apb.read(RegComputeStatus, status);
    if (!status[StatusReady] || status[31:16] != 0)
      fail($sformatf("COMPUTE_STATUS 0x%08h after a MAP_DATA write beside the ready bank", status));
    set_table_source(1'b0);
    set_table_source(1'b1);
    check_computed(1, int'(active_epoch));
    commit_computed(1);

    // idle in the hardware source: an APB table write is taken, and holds the source
    wait_map_sweep(waited, Cfg.TableDepth + 16);
    host.apb.write(RegTableCtrl, 32'h1 | (32'd2 << 8));
    host.apb.write(RegTableDirs, 32'h15);
    host.apb.write(RegTableData, 32'h00f6_00f6);
    table_source_refused(1'b0, "with a bank in the writing state");
    host.apb.write(RegTableCtrl, 32'h2);
    set_table_source(1'b0);
    set_table_source(1'b1);

    // open window
    late_notice(16 * PortZPlus + 7, active_epoch + 1, notice);
    wait_window(1'b1);
    table_source_refused(1'b0, "in an open window");
    compute_and_check(2, int'(active_epoch));
    table_source_refused(1'b0, "in an open window");
    commit_computed(2);
    wait_window(1'b0);
    set_table_source(1'b0);
  endtask

  // a notice of epoch from neighbour X- with a distant origin, mirrored in the model's map
  task automatic late_notice(int unsigned index, int unsigned epoch,
                             output agr_control_flit_t notice);
    notice = push_notice(PortXMinus, index, epoch);
    void'(agr_model_map_notice(int'(epoch), int'(notice.origin), int'(notice.origin_port)));
  endtask

  // two restart entries per notice, one for each end of its link
  task automatic expect_restart_entries(agr_control_flit_t notice);
    log_entry_t entries[$];
    int unsigned ports = 0;
    int unsigned link_ports;
    compute_events(entries);
    foreach (entries[i]) begin
      if (entries[i].kind != EventNotice || entries[i].info != RestartInfo ||
          entries[i].epoch != notice.epoch)
        fail($sformatf(
             "compute unit entry %s after a notice of epoch %0d",
             describe_entry(
                 entries[i]
             ),
             notice.epoch
             ));
      else ports |= 1 << entries[i].port;
    end
    link_ports = (1 << notice.origin_port) | (1 << (notice.origin_port ^ 1));
    if (entries.size() != 2 || ports != link_ports)
      fail($sformatf(
           "%0d restart entries on ports 0x%02h for a notice on port %0d",
           entries.size(),
           ports,
           notice.origin_port
           ));
  endtask

  task automatic test_compute_restart();
    localparam int unsigned Epoch = 1;
    agr_control_flit_t notice;
    log_entry_t entries[$];
    logic [31:0] status;
    int unsigned waited;
    bit fell;
    host.apb.write(RegResendTimeout, 32'd0);
    set_table_source(1'b1);
    wait_map_sweep(waited, Cfg.TableDepth + 16);
    write_map_faults(Epoch, 2);

    // a notice of the next epoch during the computation leaves it running
    start_compute(Epoch);
    late_notice(16 * PortYPlus + 5, Epoch + 1, notice);
    cycles(40);
    host.apb.read(RegComputeStatus, status);
    if (!status[StatusBusy])
      fail($sformatf("COMPUTE_STATUS 0x%08h, the computation ended before the notice", status));
    wait_compute_ready(status, 4 * ComputeBudget);
    if (status[31:16] != 0)
      fail($sformatf("COMPUTE_STATUS 0x%08h after a notice of epoch %0d", status, Epoch + 1));
    compute_events(entries);
    if (entries.size() != 0)
      fail($sformatf(
           "%0d compute unit entries after a notice of epoch %0d", entries.size(), Epoch + 1));
    check_computed(Epoch, int'(active_epoch));

    // a notice of the computed epoch after the bank is ready restarts it, and a commit meanwhile
    // is refused
    late_notice(16 * PortZMinus + 9, Epoch, notice);
    fell = 1'b0;
    for (int i = 0; i < 100 && !fell; i++) begin
      host.apb.read(RegComputeStatus, status);
      fell = !status[StatusReady];
    end
    if (!fell) fail("READY stayed set after a notice of the computed epoch");
    host.apb.write(RegCommit, 32'(Epoch));
    host.apb.read(RegTableStatus, status);
    if (!status[16] || status[9:8] != 2'd1)
      fail($sformatf("TABLE_STATUS 0x%08h after a commit during a restart", status));
    wait_compute_ready(status, 4 * ComputeBudget);
    if (status[31:16] != 2)
      fail($sformatf("COMPUTE_STATUS 0x%08h after a notice beside the ready bank", status));
    expect_restart_entries(notice);
    check_computed(Epoch, int'(active_epoch));

    // a new start clears the count, and a notice during the computation restarts it
    start_compute(Epoch);
    late_notice(16 * PortXPlus + 2, Epoch, notice);
    cycles(40);
    host.apb.read(RegComputeStatus, status);
    if (!status[StatusBusy] || status[StatusReady])
      fail($sformatf("COMPUTE_STATUS 0x%08h, the computation ended before the notice", status));
    wait_compute_ready(status, 4 * ComputeBudget);
    if (status[31:16] != 2)
      fail($sformatf("COMPUTE_STATUS 0x%08h after a notice during the computation", status));
    expect_restart_entries(notice);
    check_computed(Epoch, int'(active_epoch));
    commit_computed(Epoch);

    // after the commit a notice of that epoch is old, and the idle unit does not start
    notice = push_notice(PortXMinus, 16 * PortYMinus + 3, Epoch);
    cycles(60);
    host.apb.read(RegComputeStatus, status);
    if (status[1:0] != 0 || status[31:16] != 2)
      fail($sformatf("COMPUTE_STATUS 0x%08h after an old notice", status));
    entries.delete();
    compute_events(entries);
    if (entries.size() != 0)
      fail($sformatf("%0d compute unit entries after an old notice", entries.size()));

    // the window of the next epoch stays open after the commit
    wait_map_sweep(waited, Cfg.TableDepth + 16);
    compute_and_check(Epoch + 1, int'(active_epoch));
    commit_computed(Epoch + 1);
    wait_window(1'b0);
  endtask

  // A reset in mid-computation returns the unit to idle and the map to its reset sweep. An access
  // in the first cycle after reset completes with one wait state, and a start during the sweep
  // is computed after it with no wait counted. With no active bank any epoch can be started, and
  // +first_epoch picks it.
  task automatic test_compute_reset();
    logic [31:0] status;
    logic [31:0] value;
    bit error;
    int unsigned waited;
    int unsigned epoch;
    int unsigned rows[$];
    agr_map_field_t field;
    longint unsigned sweep_end;
    set_table_source(1'b1);
    wait_map_sweep(waited, Cfg.TableDepth + 16);
    epoch = 1;
    for (int round = 0; round < 2; round++) begin
      rows.delete();
      for (int i = 0; i < 3; i++) begin
        rows.push_back(random_torus_node());
        write_link_fault(rows[i], PortZPlus, epoch, 1'b1);
      end
      start_compute(epoch);
      cycles(random.range(1, 2 * TorusNodes));
      host.apb.read(RegComputeStatus, status);
      if (!status[StatusBusy]) fail($sformatf("COMPUTE_STATUS 0x%08h before the reset", status));

      forget_traffic();
      reset_router();
      if (round == 0) begin
        host.apb.transfer(1'b0, RegComputeStatus, '0, value, error, '1, 1'b1);
        if (error || value != 0 || host.apb.last_wait_states != 1)
          fail($sformatf(
               "COMPUTE_STATUS read in the first cycle after reset: 0x%08h, pslverr %0d, %0d waits",
               value,
               error,
               host.apb.last_wait_states
               ));
        host.apb.read_expect(RegTableSource, 32'h0);
      end else begin
        host.apb.transfer(1'b1, RegTableSource, 32'h1, value, error, '1, 1'b1);
        if (error || host.apb.last_wait_states != 1)
          fail($sformatf(
               "TABLE_SOURCE write in the first cycle after reset: pslverr %0d, %0d wait states",
               error,
               host.apb.last_wait_states
               ));
        host.apb.read_expect(RegTableSource, 32'h1);
      end
      host.apb.read_expect(RegMapStatus, 32'h1);
      host.apb.read_expect(RegComputeStatus, 32'h0);
      host.apb.read_expect(RegComputeNodes, 32'h0);
      host.apb.read_expect(RegComputeCycles, 32'h0);
      host.apb.read_expect(RegComputeSignature, 32'h0);
      host.apb.read_expect(RegTableStatus, 32'h0, 32'h0000_0301);

      // a start during the reset sweep waits for it
      void'(agr_model_reset(SizeX, SizeY, SizeZ));
      host.configure(misroute_limit);
      host.apb.write(RegHeartbeat, 32'd32);
      for (int p = 0; p < NumTorusPorts; p++) bfm[p].far_heartbeat = 32;
      set_table_source(1'b1);
      if ($value$plusargs("first_epoch=%d", epoch)) epoch = (epoch + round) % 256;
      else epoch = random.range(0, 255);
      start_compute(epoch);
      cycles(Cfg.TableDepth / 2);
      host.apb.read_expect(RegMapStatus, 32'h1);
      host.apb.read_expect(RegComputeStatus, 32'h1 | (32'(epoch) << 8));
      wait_map_sweep(waited, Cfg.TableDepth + 16);
      sweep_end = current_cycle;
      wait_compute_ready(status, 4 * ComputeBudget);
      $display("[%0d] epoch %0d ready %0d cycles after the reset sweep", current_cycle, epoch,
               current_cycle - sweep_end);
      check_computed(epoch, -1);
      foreach (rows[i]) begin
        map_read(NodeWidth'(rows[i]), PortZPlus, field);
        if (field != 0)
          fail($sformatf(
               "row %03h port %0d reads 0x%03h after the reset sweep", rows[i], PortZPlus, field));
      end
      epoch = (epoch + 1) % 256;
    end
    commit_computed((epoch + 255) % 256);
    cycles(4);
    host.apb.read(RegWindow, value);
    if (value[0] || value[15:8] != active_epoch[7:0])
      fail($sformatf("WINDOW 0x%08h after the first commit, of epoch %0d", value, active_epoch));
    wait_links_up();
    test_all_ports();
  endtask

  task automatic test_source_window();
    agr_control_flit_t notice;
    int unsigned waited;
    bit accepted;
    host.apb.write(RegResendTimeout, 32'd0);

    // software source, window opened by a distant notice
    late_notice(16 * PortYMinus + 6, active_epoch + 1, notice);
    wait_window(1'b1);
    table_source_refused(1'b1, "in an open window");
    void'(agr_model_build(int'(active_epoch + 1)));
    host.tables.load(active_epoch + 1);
    table_source_refused(1'b1, "in an open window with the table ready");
    host.tables.commit(active_epoch + 1, accepted);
    if (!accepted) fail($sformatf("commit of epoch %0d refused", active_epoch + 1));
    active_epoch++;
    void'(agr_model_map_commit(int'(active_epoch)));
    wait_window(1'b0);
    set_table_source(1'b1);

    // hardware source, the next window
    late_notice(16 * PortZPlus + 10, active_epoch + 1, notice);
    wait_window(1'b1);
    table_source_refused(1'b0, "in an open window");
    wait_map_sweep(waited, Cfg.TableDepth + 16);
    compute_and_check(active_epoch + 1, int'(active_epoch));
    table_source_refused(1'b0, "in an open window with the computed table ready");
    commit_computed(active_epoch + 1);
    wait_window(1'b0);
    set_table_source(1'b0);
  endtask

  // user flits that leave the router, and frames and flits it takes, before its first commit
  bit before_first_commit;
  int unsigned early_departures;
  int unsigned early_ejections;
  int unsigned early_frames;

  for (genvar p = 0; p < NumTorusPorts; p++) begin : g_early
    always @(posedge clock_if.clk) begin
      if (before_first_commit && node.g_port[p].phy_if.tx.word.valid === 1'b1 &&
          node.g_port[p].phy_if.tx.word.ctrl.is_data === 1'b1 &&
          node.g_port[p].phy_if.tx.word.ctrl.vc != VcControl)
        early_departures++;
    end
  end

  always @(posedge clock_if.clk) begin
    if (before_first_commit) begin
      if (node.eject_if.req.tvalid === 1'b1 && node.eject_if.rsp.tready === 1'b1)
        early_ejections++;
      if (node.inject_if.req.tvalid === 1'b1 && node.inject_if.rsp.tready === 1'b1)
        early_frames++;
    end
  end

  // a first commit after reset taken with an epoch of 129 or above, once per table source
  bit first_commit_taken;
  int unsigned first_commit_epoch;
  bit first_commit_computed;

  cover_first_commit_high_epoch :
  cover property (@(posedge clock_if.clk) first_commit_taken && first_commit_epoch >= 129 &&
                  !first_commit_computed);
  cover_first_computed_commit_high_epoch :
  cover property (@(posedge clock_if.clk) first_commit_taken && first_commit_epoch >= 129 &&
                  first_commit_computed);

  // WINDOW four cycles after the access that should have set it
  task automatic expect_window(bit open, bit pending_valid, int unsigned pending, string when);
    logic [31:0] window;
    cycles(4);
    host.apb.read(RegWindow, window);
    if (window[0] !== open || window[2] !== pending_valid || window[15:8] !== pending[7:0])
      fail($sformatf("WINDOW 0x%08h %s, expected open %0d, pending epoch %0d %s", window, when,
                     open, pending, pending_valid ? "set" : "unset"));
  endtask

  // A reset in mid-traffic, then traffic from the neighbours and the host while no table is
  // committed. The first table after reset takes +first_epoch in the software source or, with
  // +source=hardware, from the compute unit. No window opens at its begin or its commit, nothing
  // leaves the router before the commit, and everything held is delivered once after it.
  task automatic test_first_epoch();
    int unsigned first;
    int unsigned waited;
    bit hardware;
    string source_name;
    logic [31:0] value;
    logic [31:0] status;
    bit error;
    bit accepted;
    agr_control_flit_t notice;
    logic [NumTorusPorts-1:0] dirs;
    int unsigned held[$];
    int unsigned forget_lead;
    if (!$value$plusargs("first_epoch=%d", first)) first = random.range(0, 255);
    first = first % 256;
    if (!$value$plusargs("forget_lead=%d", forget_lead)) forget_lead = 0;
    hardware = $value$plusargs("source=%s", source_name) && source_name == "hardware";
    host.apb.write(RegResendTimeout, 32'd0);
    watchdog.age_limit = 20_000;

    // traffic in flight through and into the router when it is reset
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].abandon_on_reset = 1'b1;
    for (int i = 0; i < 60; i++) begin
      int unsigned dst = random.chance(1, 5) ? here_id : neighbour(random.range(0, NumTorusPorts - 1));
      void'(neighbour_packet(random.range(0, NumTorusPorts - 1), dst,
                             random.range(VcAdaptive0, VcAdaptive2)));
      if (i % 4 == 0) void'(host_packet(neighbour(random.range(0, NumTorusPorts - 1))));
    end
    cycles(random.range(20, 120));
    forget_traffic();
    void'(host.source.flush());
    cycles(forget_lead);
    reset_router();

    // frames finished between the bench's forgetting and the reset are lost as well
    for (int p = 0; p < NumTorusPorts; p++)
      for (int v = 0; v < NumVcs; v++) open_frame[p][v] = null;
    scoreboard.excuse_outstanding(here_id);
    watchdog.forget_all();

    // first cycle after reset
    host.apb.transfer(1'b0, RegTableStatus, '0, value, error, '1, 1'b1);
    if (error || value[0] !== 1'b0 || host.apb.last_wait_states != 1)
      fail($sformatf("TABLE_STATUS read in the first cycle after reset: 0x%08h, pslverr %0d, %0d waits",
                     value, error, host.apb.last_wait_states));
    before_first_commit = 1'b1;
    host.apb.read_expect(RegWindow, 32'h0, 32'h0000_ff07);
    host.apb.read_expect(RegTableEpoch, 32'h0, 32'h0000_ffff);

    void'(agr_model_reset(SizeX, SizeY, SizeZ));
    host.configure(misroute_limit);
    host.apb.write(RegHeartbeat, 32'd32);
    host.apb.write(RegResendTimeout, 32'd0);
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].far_heartbeat = 32;
    wait_links_up();
    if (hardware) set_table_source(1'b1);

    // packets offered while the router has no table
    active_epoch = first;
    for (int i = 0; i < 24; i++) begin
      int unsigned dst = random.chance(1, 4) ? here_id : neighbour(random.range(0, NumTorusPorts - 1));
      agr_tb_packet packet = neighbour_packet(random.range(0, NumTorusPorts - 1), dst,
                                              random.range(VcAdaptive0, VcAdaptive2));
      held.push_back(packet.id);
    end
    for (int i = 0; i < 6; i++) begin
      agr_tb_packet packet = host_packet(neighbour(i));
      held.push_back(packet.id);
    end
    cycles(300);

    // a distant notice is forwarded and opens no window
    notice = push_notice(PortXMinus, 16 * PortYPlus + 7, first);
    void'(agr_model_map_notice(int'(first), int'(notice.origin), int'(notice.origin_port)));
    cycles(60);
    for (int p = 0; p < NumTorusPorts; p++) begin
      int unsigned copies = 0;
      foreach (monitor[p].tx_heads[i])
        if (monitor[p].tx_heads[i].vc == VcControl && monitor[p].tx_heads[i].data == notice)
          copies++;
      if (p != PortXMinus && copies != 1)
        fail($sformatf("port %0d sent %0d copies of a notice before the first table", p, copies));
    end
    expect_window(1'b0, 1'b0, 0, "after a notice with no table");

    // the first table
    if (hardware) begin
      wait_map_sweep(waited, Cfg.TableDepth + 16);
      start_compute(first);
      expect_window(1'b0, 1'b1, first, $sformatf("after the first start, of epoch %0d", first));
      wait_compute_ready(status, 4 * ComputeBudget);
      check_computed(first, -1);
    end else begin
      void'(agr_model_build(int'(first)));
      host.tables.begin_table(first, dirs);
      host.apb.read(RegTableStatus, status);
      if (status[17]) fail($sformatf("first begin, of epoch %0d, refused", first));
      expect_window(1'b0, 1'b1, first, $sformatf("after the first begin, of epoch %0d", first));
      host.tables.finish_table(first);
    end
    expect_window(1'b0, 1'b1, first, "with the first table ready");
    if (early_departures != 0 || early_ejections != 0)
      fail($sformatf("%0d user flits sent and %0d beats ejected before the first commit",
                     early_departures, early_ejections));
    if (early_frames != 0)
      fail($sformatf("%0d beats injected before the first commit", early_frames));

    if (hardware) begin
      commit_computed(first);
    end else begin
      host.tables.commit(first, accepted);
      if (!accepted) fail($sformatf("first commit, of epoch %0d, refused", first));
    end
    before_first_commit = 1'b0;
    commit_cycle = current_cycle;
    expect_window(1'b0, 1'b1, first, "after the first commit");
    host.apb.read_expect(RegTableEpoch, 32'(first), 32'h0000_00ff);
    host.apb.read_expect(RegTableStatus, 32'h1 | (32'(first & 3) << 4), 32'h0000_0031);
    first_commit_epoch = first;
    first_commit_computed = hardware;
    first_commit_taken = agr_tb_pkg::failures == 0;
    cycles(1);
    first_commit_taken = 1'b0;
    $display("[%0d] first epoch %0d committed, %0d packets held", current_cycle, first,
             held.size());

    // held traffic, then traffic on every port
    wait_delivered();
    foreach (held[i])
      if (!scoreboard.is_finished(held[i]))
        fail($sformatf("packet %0d offered before the first commit was not delivered", held[i]));
    expect_window(1'b0, 1'b1, first, "after the held traffic");
    test_all_ports();
  endtask

  task automatic read_port_counter(input int unsigned port, input int unsigned index,
                                   output logic [31:0] value, output longint unsigned access);
    host.apb.read(RegPortCounters + 16'(32 * port + 4 * index), value);
    @(negedge clock_if.clk);
    access = read_access_cycle;
  endtask

  // ring base and size
  task automatic write_ring(logic [AxiAddrWidth-1:0] base, int unsigned slots);
    host.apb.write(RegRing, base[31:0]);
    host.apb.write(RegRing + 16'h4, 32'(base[AxiAddrWidth-1:32]));
    host.apb.write(RegRing + 16'h8, 32'(slots));
  endtask

  task automatic wait_window_register(bit open, int unsigned limit = 200);
    logic [31:0] window;
    longint unsigned start = current_cycle;
    do begin
      host.apb.read(RegWindow, window);
      if (current_cycle - start > limit) $fatal(1, "WINDOW.OPEN not %0d after %0d cycles", open, limit);
    end while (window[0] != open);
  endtask

  // Inputs 0 to 3 send full-rate streams of escape packets whose epoch no bank holds, so every
  // one is drained and output 7 is the bottleneck. The drain buffer writes them beside the
  // spill's reads (+beside=spill, inside a window), beside reinjection (+beside=reinject), or
  // with no read at all (+beside=none, inside a window with the spill off). +gaps breaks the
  // read stream up through W backpressure or held neighbour buffers.
  task automatic test_drain_write_rate();
    localparam logic [AxiAddrWidth-1:0] RingBase = 48'h0000_4000_0000;
    localparam int unsigned RingSlots = 64;
    localparam int unsigned PacketsPerInput = 40;
    localparam int unsigned Inputs = 4;
    localparam int unsigned FirstRead = 150;
    localparam int unsigned SecondRead = 600;
    string beside;
    bit gaps;
    bit spill;
    bit window;
    bit measuring;
    int unsigned dst;
    int unsigned waited;
    int unsigned flits;
    int unsigned span;
    agr_tb_packet packet;
    sent_record_t record;
    logic [31:0] first_count;
    logic [31:0] second_count;
    logic [31:0] drained_before;
    logic [31:0] drained_after;
    logic [31:0] value;
    longint unsigned start;
    longint unsigned first_access;
    longint unsigned second_access;

    if (!$value$plusargs("beside=%s", beside)) beside = "spill";
    if (!(beside inside {"spill", "reinject", "none"})) $fatal(1, "unknown +beside=%s", beside);
    spill = beside == "spill";
    window = beside != "reinject";
    gaps = $test$plusargs("gaps");

    // ring and memory
    host.apb.write(RegResendTimeout, 32'd0);
    write_ring(RingBase, RingSlots);
    host.apb.write(RegDrainHighWater, spill ? 32'd0 : 32'd2048);
    host.memory.ready_percent = (gaps && spill) ? 40 : 100;
    host.memory.min_response_delay = 1;
    host.memory.max_response_delay = 1;
    wait_map_sweep(waited, 10000);

    // a declared port 5 holds drained packets until the commit
    if (window) begin
      void'(agr_model_link_set(int'(here_id), PortZMinus, 0));
      host.apb.write(RegFaultDeclare, 32'(1 << PortZMinus));
      wait_window_register(1'b1);
    end

    // Each packet is expected once, as the reinjected packet it becomes. A held neighbour
    // buffer stops reinjected packets at input 6, which stalls the drain buffer's reads.
    read_node_counter(NodeCountDrained, drained_before);
    start = current_cycle;
    for (int i = 0; i < PacketsPerInput; i++)
      for (int port = 0; port < Inputs; port++) begin
        do dst = random_torus_node(); while (dst == here_id);
        packet = neighbour_packet(port, dst, VcEscape, MaxPacketFlits, 0, 1'b1, 1'b0, 1'b1,
                                  active_epoch + 2);
        record = records[packet.id];
        record.in_port = PortNode;
        record.word.escape = 1'b0;
        record.word.misroute = '0;
        record.word.phase_down = 1'b0;
        record.word.reinjected = 1'b1;
        record.word.epoch = EpochWidth'(active_epoch);
        records[packet.id] = record;
      end
    measuring = 1'b1;
    if (gaps && !spill)
      fork
        while (measuring) begin
          hold_all(1'b1);
          cycles(random.range(10, 40));
          hold_all(1'b0);
          cycles(random.range(10, 40));
        end
      join_none

    // output 7 over the measured span
    while (current_cycle < start + FirstRead) cycles(1);
    read_port_counter(PortService, PortCountFlitOut, first_count, first_access);
    while (current_cycle < start + SecondRead) cycles(1);
    read_port_counter(PortService, PortCountFlitOut, second_count, second_access);
    measuring = 1'b0;
    hold_all(1'b0);
    flits = second_count - first_count;
    span = int'(second_access - first_access);
    $display("MEASURED drain_write_rate beside=%s%s: %0d flits in %0d cycles, %0.3f flit/cycle",
             beside, gaps ? " gaps" : "", flits, span, real'(flits) / real'(span));
    if (flits < span)
      fail($sformatf("output 7 took %0d flits in %0d cycles, read beside: %s", flits, span, beside));
    if (spill && host.memory.write_bursts == 0) fail("no spill during the measurement");

    // every packet comes back once, from the buffer or the ring
    if (window) begin
      host.memory.ready_percent = 100;
      wait_window_register(1'b1);
      commit_next_table(active_epoch + 1);
      commit_cycle = current_cycle;
      wait_window_register(1'b0);
    end
    wait_delivered(40000);
    cycles(100);
    read_node_counter(NodeCountDrained, drained_after);
    if (drained_after - drained_before != PacketsPerInput * Inputs)
      fail($sformatf("%0d packets drained, expected %0d", drained_after - drained_before,
                     PacketsPerInput * Inputs));
    host.apb.read_expect(RegDrainStatus, 32'h0, 32'hC03F_FFFF);
    host.apb.read_expect(RegNodeCounters + 16'(4 * NodeCountRingLost), 32'h0);
    host.apb.read(RegRing + 16'hC, value);
    host.apb.read_expect(RegRing + 16'h10, value);
    if (host.memory.read_bursts != host.memory.write_bursts)
      fail($sformatf("%0d ring writes and %0d reads", host.memory.write_bursts,
                     host.memory.read_bursts));
    if (!spill && host.memory.write_bursts != 0)
      fail($sformatf("%0d spills above the high-water mark", host.memory.write_bursts));
    $display("drain_write_rate: %0d packets drained, %0d spilled and read back",
             drained_after - drained_before, host.memory.write_bursts);
  endtask

  // Three worms on channels 2 to 4 of one input, one ejected here and two for neighbours, are
  // cut by loss of signal while each has 2 to 7 flits in. Each must be logged once as CUT.
  task automatic test_cut_log();
    int unsigned port;
    int unsigned eject_vc;
    int unsigned sent[NumVcs];
    int unsigned ports[$];
    agr_tb_packet packets[NumVcs];
    agr_tb_event_t events[$];
    agr_tb_event_t cuts[$];
    agr_tb_event_t others[$];
    bit seen[NumVcs];
    int unsigned downs;
    int unsigned drops;
    int unsigned notices;
    int unsigned opens;
    logic [31:0] lost_before;
    logic [31:0] lost_after;
    logic [31:0] poison_before;
    logic [31:0] poison_after;

    if (!$value$plusargs("port=%d", port)) port = random.range(0, NumTorusPorts - 1);
    host.apb.write(RegResendTimeout, 32'd0);
    host.read_events(events);
    events.delete();
    host.apb.read(RegEventLost, lost_before);
    read_node_counter(NodeCountPoisonDrop, poison_before);

    // the head and 2 to 7 flits of each worm, about one flit in four cycles
    for (int q = 0; q < NumTorusPorts; q++)
      if (q != port && agr_model_min_ports(int'(here_id), int'(neighbour(q)), -1) == (1 << q))
        ports.push_back(q);
    ports.shuffle();
    if (ports.size() < 2) $fatal(1, "fewer than two neighbours with one minimal port");
    eject_vc = random.range(VcAdaptive0, NumVcs - 1);
    bfm[port].send_one_in = 4;
    for (int v = VcAdaptive0; v < NumVcs; v++) begin
      packets[v] = neighbour_packet(port, v == eject_vc ? here_id : neighbour(ports.pop_front()),
                                    v, MaxPacketFlits);
      sent[v] = random.range(2, 7);
      while (bfm[port].tx_queue[v].size() > sent[v]) void'(bfm[port].tx_queue[v].pop_back());
    end
    while (bfm[port].queued() != 0) cycles(1);
    cycles(Latency + 2);

    // loss of signal, and the far end leaves the up state
    void'(agr_model_link_set(int'(here_id), int'(port), 0));
    to_router[port].cut(agr_tb_phy_channel::CutLossOfSignal);
    to_neighbour[port].cut(agr_tb_phy_channel::CutLossOfSignal);
    cycles(200);
    bfm[port].send_one_in = 1;
    for (int v = 0; v < NumVcs; v++) open_frame[port][v] = null;

    // the log
    host.read_events(events);
    host.apb.read(RegEventLost, lost_after);
    read_node_counter(NodeCountPoisonDrop, poison_after);
    foreach (events[i]) begin
      $display("cut_log: kind %0d source %0d port %0d epoch %0d info 0x%02h header %016h",
               events[i].kind, events[i].source, events[i].port, events[i].epoch, events[i].info,
               events[i].header);
      if (events[i].kind == EventCut && events[i].source == EventSrcInput + port) cuts.push_back(events[i]);
      else if (events[i].kind == EventLinkDown && events[i].source == EventSrcLink + port &&
               events[i].port == port && events[i].info[1:0] == FaultLossOfSignal)
        downs++;
      else if (events[i].kind == EventPoisonDrop && events[i].source == EventSrcEject &&
               events[i].port == PortNode &&
               events[i].header == records[packets[eject_vc].id].word)
        drops++;
      else if (events[i].kind == EventNotice && events[i].source == EventSrcControl &&
               events[i].port == port && events[i].info == 0)
        notices++;
      else if (events[i].kind == EventWindowOpen && events[i].source == EventSrcControl)
        opens++;
      else others.push_back(events[i]);
    end
    foreach (cuts[i]) begin
      int unsigned v = cuts[i].info[2:0];
      if (cuts[i].port != port || v < VcAdaptive0 || v >= NumVcs || seen[v] ||
          cuts[i].epoch != EpochWidth'(active_epoch) ||
          cuts[i].header != records[packets[v].id].word)
        fail($sformatf("CUT entry port %0d epoch %0d info 0x%02h header %016h", cuts[i].port,
                       cuts[i].epoch, cuts[i].info, cuts[i].header));
      else seen[v] = 1'b1;
    end
    $display("MEASURED cut_log port %0d: %0d CUT entries of 3, %0d lost", port, cuts.size(),
             lost_after[15:0] - lost_before[15:0]);
    if (cuts.size() != 3)
      fail($sformatf("%0d CUT entries of source %0d for three worms cut with %0d, %0d and %0d flits in",
                     cuts.size(), EventSrcInput + port, sent[2], sent[3], sent[4]));
    if (lost_after[15:0] != lost_before[15:0])
      fail($sformatf("EVENT_LOST went from %0d to %0d", lost_before[15:0], lost_after[15:0]));
    if (downs != 1 || drops != 1 || notices != 1 || opens != 1 || others.size() != 0)
      fail($sformatf("%0d link-down, %0d poison-drop, %0d declaration and %0d window entries, %0d others",
                     downs, drops, notices, opens, others.size()));
    if (poison_after - poison_before != 1)
      fail($sformatf("POISON_DROP counted %0d packets", poison_after - poison_before));
    for (int v = VcAdaptive0; v < NumVcs; v++) scoreboard.excuse(packets[v], here_id);

    // the worms for the neighbours leave with poisoned tails
    for (int v = VcAdaptive0; v < NumVcs; v++)
      if (v != eject_vc && !listed(poisoned_ids, packets[v].id))
        fail($sformatf("%s left without a poisoned tail", packets[v].describe()));
  endtask

  // a node outside the programmed torus, whose table entry is unreachable
  function automatic int unsigned outside_node();
    agr_node_t node_id = here;
    node_id.x = CoordWidth'(SizeX + 1);
    return int'(node_id);
  endfunction

  // refused commits, one at a time, until the log holds 64 entries
  task automatic fill_log();
    logic [31:0] count;
    host.apb.read(RegEventCount, count);
    while (count[6:0] < 7'd64) begin
      host.apb.write(RegCommit, 32'(active_epoch + 2));
      cycles(4);
      host.apb.read(RegEventCount, count);
    end
    cycles(20);
    host.apb.read_expect(RegEventCount, 32'd64, 32'h7F);
  endtask

  // pops until the log stays empty
  task automatic drain_log(ref agr_tb_event_t events[$]);
    logic [31:0] count;
    do begin
      host.read_events(events);
      cycles(40);
      host.apb.read(RegEventCount, count);
    end while (count[6:0] != 0);
  endtask

  // a notice of the far end of port, as that node would flood it
  function automatic void push_far_notice(int unsigned via, int unsigned port,
                                          logic [SeqWidth-1:0] last_seq);
    agr_control_flit_t notice = '0;
    agr_flit_t flit;
    agr_flit_t flits[$];
    notice.kind = ControlNotice;
    notice.epoch = agr_epoch_t'(active_epoch + 1);
    notice.origin = NodeWidth'(neighbour(port));
    notice.origin_port = PortWidth'(port ^ 1);
    notice.fault = FaultLossOfSignal;
    notice.last_seq = last_seq;
    flit.poison = 1'b0;
    flit.ftype = FlitHeadTail;
    flit.vc = VcControl;
    flit.data = notice;
    flits.push_back(flit);
    bfm[via].push_packet(flits);
  endfunction

  function automatic bit same_entry(agr_tb_event_t entry, agr_event_kind_e kind, int unsigned source,
                                    int unsigned port, int unsigned vc, agr_route_word_t word);
    return entry.kind == kind && entry.source == 5'(source) && entry.port == PortWidth'(port) &&
           entry.info[2:0] == 3'(vc) && entry.epoch == word.epoch && entry.header == word;
  endfunction

  // With the log full and only UNREACHABLE enabled, a discard that waits in its input still
  // raises irq_o within three cycles of leaving towards output 7. Two drains hold the input's
  // holding register, so the discard is the one offered, four more fill the queue and the next
  // one is lost.
  task automatic test_irq_waiting();
    localparam int unsigned Queued = 4;
    int unsigned port;
    int unsigned dst;
    agr_tb_packet packet;
    agr_tb_packet discards[$];
    sent_record_t record;
    agr_tb_event_t events[$];
    agr_tb_event_t from_input[$];
    int unsigned refusals;
    int unsigned others;
    longint due;
    longint unsigned pop_access;
    logic [31:0] value;
    logic [31:0] discarded_before;
    logic [31:0] discarded_after;

    if (!$value$plusargs("port=%d", port)) port = random.range(0, NumTorusPorts - 1);
    host.read_events(events);
    events.delete();
    host.apb.write(RegEventLost, 32'h0);
    host.apb.write(RegIrqEnable, 32'(1 << EventUnreachable));
    host.apb.write(RegIrqStatus, 32'hFFFF);
    read_node_counter(NodeCountUnreachable, discarded_before);
    cycles(5);
    if (node.irq !== 1'b0) fail("irq_o high with no enabled cause");
    fill_log();

    // two drains fill the input's holding register
    for (int i = 0; i < 2; i++) begin
      do dst = random_torus_node(); while (dst == here_id || dst == neighbour(port));
      packet = neighbour_packet(port, dst, VcEscape, 1, 0, 1'b1, 1'b0, 1'b1, active_epoch + 2);
      record = records[packet.id];
      record.in_port = PortNode;
      record.word.escape = 1'b0;
      record.word.reinjected = 1'b1;
      records[packet.id] = record;
    end
    cycles(60);
    host.apb.read_expect(RegEventCount, 32'd64, 32'h7F);
    host.apb.read(RegIrqStatus, value);
    if (!value[EventDrain]) fail($sformatf("IRQ_STATUS 0x%04h after two drains", value[15:0]));
    if (node.irq !== 1'b0) fail("irq_o high after drains with only UNREACHABLE enabled");

    // the discard waits in the input, and its interrupt does not
    irq_rises.delete();
    discards.push_back(neighbour_packet(port, outside_node(), VcAdaptive0, 2, 0, 1'b0, 1'b0, 1'b0));
    for (int waited = 0; waited < 200 && discard_cycle(discards[0].id) < 0; waited++) cycles(1);
    cycles(10);
    due = discard_cycle(discards[0].id);
    if (due < 0) fail("the unreachable packet never left towards output 7");
    else if (irq_rises.size() == 0) fail("irq_o stayed low after the unreachable packet fell due");
    else begin
      $display("MEASURED irq_waiting port %0d: irq_o %0d cycles after the discard fell due", port,
               longint'(irq_rises[0]) - due);
      if (longint'(irq_rises[0]) < due || longint'(irq_rises[0]) > due + 3)
        fail($sformatf("irq_o rose in cycle %0d, the discard fell due in cycle %0d", irq_rises[0],
                       due));
    end
    host.apb.read(RegIrqStatus, value);
    if (!value[EventUnreachable] || value[0])
      fail($sformatf("IRQ_STATUS 0x%04h with the discard waiting", value[15:0]));
    host.apb.read_expect(RegEventCount, 32'd64, 32'h7F);
    host.apb.read_expect(RegEventLost, 32'd0, 32'hFFFF);

    // four more fill the queue, and the fifth beyond the offered one is lost
    for (int i = 0; i <= Queued; i++)
      discards.push_back(neighbour_packet(port, outside_node(), VcAdaptive0, 2, 0, 1'b0, 1'b0,
                                          1'b0));
    for (int waited = 0; waited < 400 && discard_cycle(discards[$].id) < 0; waited++) cycles(1);
    cycles(20);
    read_node_counter(NodeCountUnreachable, discarded_after);
    if (discarded_after - discarded_before != discards.size())
      fail($sformatf("UNREACHABLE counted %0d of %0d discards", discarded_after - discarded_before,
                     discards.size()));
    host.apb.read_expect(RegEventCount, 32'd64, 32'h7F);
    host.apb.read(RegEventLost, value);
    if (value[15:0] != 16'd1) fail($sformatf("EVENT_LOST %0d after eight departures into a full log",
                                             value[15:0]));
    host.apb.read(RegIrqStatus, value);
    if (!value[0]) fail($sformatf("IRQ_STATUS 0x%04h without LOST", value[15:0]));

    // the refusals, then the input's seven kept entries in the order they fell due
    host.apb.read(RegEventCount, value);
    @(negedge clock_if.clk);
    pop_access = read_access_cycle;
    drain_log(events);
    foreach (events[i]) begin
      if (events[i].source == 5'(EventSrcInput + port)) from_input.push_back(events[i]);
      else if (events[i].source == 5'(EventSrcTable) && events[i].kind == EventCommitRefused)
        refusals++;
      else begin
        others++;
        $display("irq_waiting: entry of kind %0d from source %0d", events[i].kind, events[i].source);
      end
    end
    if (refusals != 64 || others != 0)
      fail($sformatf("%0d refusals and %0d other entries besides the input's", refusals, others));
    if (from_input.size() != 2 + Queued + 1)
      fail($sformatf("%0d entries of input %0d, expected %0d", from_input.size(), port, 3 + Queued));
    foreach (from_input[i]) begin
      if (i < 2) begin
        if (from_input[i].kind != EventDrain || from_input[i].info[2:0] != VcEscape)
          fail($sformatf("entry %0d of the input: kind %0d info 0x%02h", i, from_input[i].kind,
                         from_input[i].info));
      end else if (i - 2 < discards.size() &&
                   !same_entry(from_input[i], EventUnreachable, EventSrcInput + port, port,
                               VcAdaptive0, records[discards[i-2].id].word))
        fail($sformatf("entry %0d of the input: kind %0d port %0d epoch %0d info 0x%02h header %016h, expected the discard of %016h",
                       i, from_input[i].kind, from_input[i].port, from_input[i].epoch,
                       from_input[i].info, from_input[i].header, records[discards[i-2].id].word));
    end

    // the waiting discard is stamped when it reached the holding register, after the first pop
    if (from_input.size() > 2 &&
        reset.release_cycle + longint'(from_input[2].time_stamp) + 8 < pop_access)
      fail($sformatf("the waiting discard is stamped %0d, the log was first popped in cycle %0d",
                     from_input[2].time_stamp, pop_access - reset.release_cycle));
    host.apb.read_expect(RegEventLost, 32'd1, 32'hFFFF);
    host.apb.write(RegIrqStatus, 32'hFFFF);
    cycles(4);
    if (node.irq !== 1'b0) fail("irq_o high after IRQ_STATUS was cleared");
    wait_delivered();
  endtask

  // Two worms of one input are cut while the log is full and the input's holding register holds
  // two discards, so both cuts wait in the input. The far end's notice then loops a stored packet
  // back into the input on one of the cut channels. Every CUT must keep its own head's routing
  // word, and nothing is lost.
  task automatic test_cut_word();
    int unsigned port;
    int unsigned from;
    int unsigned via;
    int unsigned vc;
    int unsigned other;
    int unsigned ports[$];
    int unsigned refusals;
    int unsigned downs;
    int unsigned others;
    int unsigned cut_index[NumVcs];
    agr_tb_packet transit;
    agr_tb_packet worms[2];
    agr_tb_packet discards[$];
    agr_route_word_t stored_word;
    sent_record_t record;
    agr_tb_event_t events[$];
    agr_tb_event_t input_entries[$];
    agr_tb_event_t link_cuts[$];
    logic [31:0] lost_before;
    logic [31:0] lost_after;
    logic [31:0] flit_in_before;
    logic [31:0] flit_in;
    longint unsigned access;
    logic [SeqWidth-1:0] accepted;
    bit found;

    if (!$value$plusargs("port=%d", port)) port = random.range(0, NumTorusPorts - 1);
    host.apb.write(RegResendTimeout, 32'd0);
    host.apb.write(RegRecoveryTimeout, 32'd0);
    host.read_events(events);
    events.delete();
    host.apb.read(RegEventLost, lost_before);
    for (int q = 0; q < NumTorusPorts; q++)
      if (q != port && agr_model_min_ports(int'(here_id), int'(neighbour(q)), -1) == (1 << q))
        ports.push_back(q);
    ports.shuffle();
    if (ports.size() < 3) $fatal(1, "fewer than three neighbours with one minimal port");
    from = ports[0];
    via = ports[1];
    fill_log();

    // two discards hold the input's holding register
    for (int i = 0; i < 2; i++)
      discards.push_back(neighbour_packet(port, outside_node(), VcAdaptive0, 1, 0, 1'b0, 1'b0,
                                          1'b0));
    cycles(40);
    host.apb.read_expect(RegEventCount, 32'd64, 32'h7F);

    // a slow packet for the neighbour on port, through input from
    bfm[from].send_one_in = 12;
    transit = neighbour_packet(from, neighbour(port), VcAdaptive0, MaxPacketFlits);
    found = 1'b0;
    for (int waited = 0; waited < 300 && !found; waited++) begin
      cycles(1);
      foreach (monitor[port].tx_heads[i])
        if (agr_tb_packet::id_of(monitor[port].tx_heads[i].data) == transit.id) begin
          found = 1'b1;
          vc = monitor[port].tx_heads[i].vc;
          stored_word = monitor[port].tx_heads[i].data[RouteWordWidth-1:0];
        end
    end
    if (!found) $fatal(1, "the packet for neighbour %0d never left on port %0d", neighbour(port), port);
    do other = random.range(VcAdaptive0, NumVcs - 1); while (other == vc);

    // worms on the transit's channel and one other, head and 2 to 4 flits each
    bfm[port].send_one_in = 3;
    worms[0] = neighbour_packet(port, neighbour(ports[1]), vc, MaxPacketFlits);
    worms[1] = neighbour_packet(port, neighbour(ports[2]), other, MaxPacketFlits);
    foreach (worms[i]) begin
      int unsigned keep = random.range(2, 4);
      int unsigned v = i == 0 ? vc : other;
      while (bfm[port].tx_queue[v].size() > keep) void'(bfm[port].tx_queue[v].pop_back());
    end
    while (bfm[port].queued() != 0) cycles(1);
    cycles(Latency + 2);
    if (bfm[from].tx_queue[VcAdaptive0].size() == 0)
      $fatal(1, "the transit packet was whole before the cut");
    read_port_counter(port, PortCountFlitIn, flit_in_before, access);

    // loss of signal both ways, then the far end's notice with the last number it accepted
    // The model learns of the fault once the router has stopped sending on the link, because
    // a flit of the transit can still leave in the cycles before the loss of signal arrives.
    accepted = bfm[port].rx_expected - 1'b1;
    to_router[port].cut(agr_tb_phy_channel::CutLossOfSignal);
    to_neighbour[port].cut(agr_tb_phy_channel::CutLossOfSignal);
    cycles(2 * Latency + 4);
    void'(agr_model_link_set(int'(here_id), int'(port), 0));
    record = records[transit.id];
    record.in_port = port;
    records[transit.id] = record;
    cycles(10);
    push_far_notice(via, port, accepted);

    // the transit comes back into the input, counted as arriving flits
    flit_in = flit_in_before;
    for (int waited = 0; waited < 2000 && flit_in - flit_in_before < transit.length; waited += 10) begin
      cycles(10);
      read_port_counter(port, PortCountFlitIn, flit_in, access);
    end
    bfm[from].send_one_in = 1;
    bfm[port].send_one_in = 1;
    if (flit_in - flit_in_before != transit.length)
      fail($sformatf("%0d flits looped back into input %0d, the stored packet has %0d",
                     flit_in - flit_in_before, port, transit.length));
    cycles(100);
    for (int v = 0; v < NumVcs; v++) open_frame[port][v] = null;
    host.apb.read_expect(RegEventCount, 32'd64, 32'h7F);

    // the log
    drain_log(events);
    host.apb.read(RegEventLost, lost_after);
    foreach (cut_index[v]) cut_index[v] = 0;
    foreach (events[i]) begin
      if (events[i].source == 5'(EventSrcInput + port)) begin
        input_entries.push_back(events[i]);
        $display("cut_word: input entry kind %0d info 0x%02h header %016h time %0d",
                 events[i].kind, events[i].info, events[i].header, events[i].time_stamp);
      end else if (events[i].source == 5'(EventSrcLink + port)) begin
        $display("cut_word: link entry kind %0d info 0x%02h header %016h time %0d",
                 events[i].kind, events[i].info, events[i].header, events[i].time_stamp);
        if (events[i].kind == EventLinkDown && events[i].info[1:0] == FaultLossOfSignal) downs++;
        else if (events[i].kind == EventCut) link_cuts.push_back(events[i]);
        else others++;
      end else if (events[i].source == 5'(EventSrcTable) && events[i].kind == EventCommitRefused)
        refusals++;
      else if (events[i].source != 5'(EventSrcControl)) begin
        others++;
        $display("cut_word: entry kind %0d source %0d", events[i].kind, events[i].source);
      end
    end
    $display("MEASURED cut_word port %0d channels %0d and %0d: %0d entries, %0d lost", port, vc,
             other, events.size(), lost_after[15:0] - lost_before[15:0]);
    if (refusals != 64 || downs != 1 || others != 0)
      fail($sformatf("%0d refusals, %0d link-down entries, %0d others", refusals, downs, others));
    if (lost_after[15:0] != lost_before[15:0])
      fail($sformatf("EVENT_LOST went from %0d to %0d", lost_before[15:0], lost_after[15:0]));

    // the input: both discards, then one cut per worm with its own head's word
    foreach (discards[i])
      if (i >= input_entries.size() ||
          !same_entry(input_entries[i], EventUnreachable, EventSrcInput + port, port, VcAdaptive0,
                      records[discards[i].id].word))
        fail($sformatf("input entry %0d is not the discard of %016h", i,
                       records[discards[i].id].word));
    for (int i = 0; i < input_entries.size(); i++) begin
      agr_tb_event_t entry = input_entries[i];
      int unsigned v = entry.info[2:0];
      if (entry.kind != EventCut) continue;
      if (v != vc && v != other) begin
        fail($sformatf("CUT of channel %0d, no worm was cut there", v));
        continue;
      end
      if (cut_index[v] != 0) fail($sformatf("second CUT of channel %0d", v));
      cut_index[v] = i;
      if (!same_entry(entry, EventCut, EventSrcInput + port, port, v,
                      records[worms[v == vc ? 0 : 1].id].word))
        fail($sformatf("CUT of channel %0d: port %0d epoch %0d header %016h, its worm's head %016h%s",
                       v, entry.port, entry.epoch, entry.header,
                       records[worms[v == vc ? 0 : 1].id].word,
                       entry.header == stored_word ? " (the looped-back head)" : ""));
    end
    if (cut_index[vc] == 0 || cut_index[other] == 0)
      fail($sformatf("CUT entries of channels %0d and %0d at positions %0d and %0d", vc, other,
                     cut_index[vc], cut_index[other]));

    // the link: one CUT of the looped-back packet, and its head left the store before the
    // input's cut of that channel reached its holding register
    if (link_cuts.size() != 1)
      fail($sformatf("%0d CUT entries of link %0d, one packet was stored", link_cuts.size(), port));
    else begin
      if (link_cuts[0].info[2:0] != 3'(vc) || !link_cuts[0].info[3] || link_cuts[0].port != port ||
          link_cuts[0].header != stored_word || link_cuts[0].epoch != stored_word.epoch)
        fail($sformatf("link CUT info 0x%02h port %0d header %016h, stored %016h on channel %0d",
                       link_cuts[0].info, link_cuts[0].port, link_cuts[0].header, stored_word, vc));
      if (cut_index[vc] != 0 && input_entries[cut_index[vc]].time_stamp <= link_cuts[0].time_stamp)
        fail($sformatf("input CUT stamped %0d, before the loop-back's CUT at %0d: the case was not reached",
                       input_entries[cut_index[vc]].time_stamp, link_cuts[0].time_stamp));
    end

    // the worms leave as poisoned fragments, and the transit is delivered once
    foreach (worms[i]) scoreboard.excuse(worms[i], here_id);
    foreach (worms[i])
      if (!listed(poisoned_ids, worms[i].id))
        fail($sformatf("%s left without a poisoned tail", worms[i].describe()));
    for (int waited = 0; waited < 2000 && !scoreboard.is_finished(transit.id); waited++) cycles(1);
    if (!scoreboard.is_finished(transit.id)) begin
      commit_next_table(active_epoch + 1);
      wait_delivered();
    end
  endtask

  // The packet open on each channel of port at the end of the test whose tail never left, with
  // the routing word its head was sent with. Nothing is sent on a link after it went down.
  function automatic void open_on_port(int unsigned port, ref agr_route_word_t words[NumVcs],
                                       ref bit open[NumVcs]);
    foreach (open[v]) open[v] = 1'b0;
    foreach (monitor[port].tx_flits[i]) begin
      agr_tb_flit_record_t flit = monitor[port].tx_flits[i];
      if (flit.vc >= NumVcs || flit.vc == VcControl) continue;
      if (is_head(flit.ftype)) begin
        open[flit.vc] = 1'b1;
        words[flit.vc] = flit.data[RouteWordWidth-1:0];
      end
      if (is_tail(flit.ftype)) open[flit.vc] = 1'b0;
    end
  endfunction

  function automatic bit head_received(int unsigned port, int unsigned id);
    foreach (monitor[port].rx_heads[i])
      if (agr_tb_packet::id_of(monitor[port].rx_heads[i].data) == id) return 1'b1;
    return 1'b0;
  endfunction

  // Every link but the spare's loses signal in one cycle under traffic through the router, and
  // the far end's notice of one of them arrives through the spare at the same time. With a small
  // recovery time-out, each link's first CUT follows its LINK_DOWN at once while the inputs and
  // the controller report too. The log is read throughout, so it always has room.
  task automatic test_link_event_pair();
    localparam int unsigned PacketsPerPort = 3;
    localparam int unsigned MinCutSpacing = 18;
    int unsigned spare;
    int unsigned port;
    int unsigned timeout;
    int unsigned lead;
    int unsigned excused;
    logic [NumTorusPorts-1:0] cut_ports;
    agr_tb_packet by_channel[NumTorusPorts][NumVcs][$];
    int unsigned open_input[NumTorusPorts][NumVcs];
    agr_route_word_t open_words[NumVcs];
    bit open[NumVcs];
    agr_tb_event_t events[$];
    agr_tb_event_t link_entries[NumTorusPorts][$];
    agr_tb_event_t input_cuts[NumTorusPorts][$];
    logic [SeqWidth-1:0] accepted;
    logic [31:0] lost_before;
    logic [31:0] lost_after;
    longint unsigned cut_cycle;
    bit whole;

    if (!$value$plusargs("spare=%d", spare)) spare = random.range(0, NumTorusPorts - 1);
    do port = random.range(0, NumTorusPorts - 1); while (port == spare);
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 1;
    if (!$value$plusargs("lead=%d", lead)) lead = 0;
    cut_ports = ~(NumTorusPorts'(1) << spare);
    host.apb.write(RegResendTimeout, 32'd0);
    host.apb.write(RegRecoveryTimeout, 32'(timeout));
    host.read_events(events);
    events.delete();
    host.apb.read(RegEventLost, lost_before);
    for (int q = 0; q < NumTorusPorts; q++) monitor[q].record_flits = 1'b1;

    // worms across the router to the opposite neighbour, about one flit in three cycles, and
    // packets of the host for every cut neighbour
    whole = $test$plusargs("whole");
    for (int q = 0; q < NumTorusPorts; q++) begin
      if (q == spare) continue;
      bfm[q].send_one_in = 3;
      for (int k = 0; k < PacketsPerPort && !whole; k++) begin
        int unsigned v = VcAdaptive0 + k % (NumVcs - VcAdaptive0);
        by_channel[q][v].push_back(neighbour_packet(q, neighbour(q ^ 1), v, MaxPacketFlits));
      end
      void'(host_packet(neighbour(q), MaxPacketFlits));
    end
    if (whole) cycles(random.range(45, 50));
    else cycles(random.range(30, 60));

    // the notice leaves the spare's neighbour lead cycles before the cuts
    accepted = bfm[port].rx_expected - 1'b1;
    push_far_notice(spare, port, accepted);
    cycles(lead);
    foreach (open_input[q, v]) begin
      int unsigned heads_left = 0;
      open_input[q][v] = 0;
      if (!cut_ports[q] || bfm[q].tx_queue[v].size() == 0 || is_head(bfm[q].tx_queue[v][0].ftype))
        continue;
      foreach (bfm[q].tx_queue[v][i]) if (is_head(bfm[q].tx_queue[v][i].ftype)) heads_left++;
      open_input[q][v] = by_channel[q][v].size() - heads_left;
    end
    for (int q = 0; q < NumTorusPorts; q++) begin
      if (!cut_ports[q]) continue;
      to_router[q].cut(agr_tb_phy_channel::CutLossOfSignal);
      to_neighbour[q].cut(agr_tb_phy_channel::CutLossOfSignal);
    end
    cut_cycle = current_cycle;

    // the model learns of the faults once the router has stopped sending on the links
    cycles(2 * Latency + 4);
    for (int q = 0; q < NumTorusPorts; q++)
      if (cut_ports[q]) void'(agr_model_link_set(int'(here_id), q, 0));

    // the log, read as the fault plays out
    while (current_cycle < cut_cycle + 1000) begin
      host.read_events(events);
      cycles(2);
    end
    drain_log(events);
    host.apb.read(RegEventLost, lost_after);
    for (int q = 0; q < NumTorusPorts; q++) begin
      bfm[q].send_one_in = 1;
      for (int v = 0; v < NumVcs; v++) open_frame[q][v] = null;
    end
    foreach (events[i]) begin
      if (events[i].source < EventSrcInput) link_entries[events[i].source].push_back(events[i]);
      else if (events[i].source < EventSrcInput + NumTorusPorts && events[i].kind == EventCut)
        input_cuts[events[i].source - EventSrcInput].push_back(events[i]);
    end
    if (lost_after[15:0] != lost_before[15:0])
      fail($sformatf("EVENT_LOST went from %0d to %0d with the log read throughout",
                     lost_before[15:0], lost_after[15:0]));

    // each cut link: one LINK_DOWN, then a CUT for every packet left open on its transmitter
    for (int q = 0; q < NumTorusPorts; q++) begin
      int unsigned downs = 0;
      int unsigned cuts = 0;
      longint down_time = -1;
      longint last_cut = -1;
      bit matched[NumVcs];
      foreach (link_entries[q][i]) begin
        agr_tb_event_t entry = link_entries[q][i];
        $display("link_event_pair: link %0d kind %0d info 0x%02h header %016h time %0d", q,
                 entry.kind, entry.info, entry.header, entry.time_stamp);
        if (entry.kind == EventLinkDown) begin
          downs++;
          down_time = longint'(entry.time_stamp);
          if (q != port && entry.info[1:0] != FaultLossOfSignal)
            fail($sformatf("LINK_DOWN of port %0d with cause %0d", q, entry.info[1:0]));
        end else if (entry.kind == EventCut) begin
          if (cuts == 0 && down_time >= 0) begin
            $display("MEASURED link_event_pair port %0d: first CUT %0d cycles after LINK_DOWN", q,
                     longint'(entry.time_stamp) - down_time);
            if (longint'(entry.time_stamp) - down_time < MinCutSpacing)
              fail($sformatf("first CUT of link %0d %0d cycles after its LINK_DOWN", q,
                             longint'(entry.time_stamp) - down_time));
          end
          if (last_cut >= 0 && longint'(entry.time_stamp) - last_cut < MinCutSpacing)
            fail($sformatf("CUT entries of link %0d %0d cycles apart", q,
                           longint'(entry.time_stamp) - last_cut));
          last_cut = longint'(entry.time_stamp);
          cuts++;
        end else fail($sformatf("entry of kind %0d from link %0d", entry.kind, q));
      end
      if (downs != (cut_ports[q] ? 1 : 0))
        fail($sformatf("%0d LINK_DOWN entries of port %0d", downs, q));
      if (!cut_ports[q]) continue;
      open_on_port(q, open_words, open);
      foreach (matched[v]) matched[v] = 1'b0;
      foreach (link_entries[q][i]) begin
        agr_tb_event_t entry = link_entries[q][i];
        int unsigned v = entry.info[2:0];
        if (entry.kind != EventCut || v >= NumVcs || !open[v] || entry.header != open_words[v])
          continue;
        if (matched[v]) fail($sformatf("two CUT entries of link %0d for %016h", q, entry.header));
        matched[v] = 1'b1;
        if (q != port && entry.info[3])
          fail($sformatf("link %0d looped back %016h, whose head was sent, at the time-out", q,
                         entry.header));
      end
      for (int v = 0; v < NumVcs; v++)
        if (open[v] && !matched[v])
          fail($sformatf("no CUT of link %0d for %016h on channel %0d, open when the link went down",
                         q, open_words[v], v));
    end

    // each cut input: one CUT for every worm whose tail was still at the neighbour
    for (int q = 0; q < NumTorusPorts; q++)
      for (int v = VcAdaptive0; v < NumVcs; v++) begin
        agr_tb_packet worm;
        int unsigned found = 0;
        if (open_input[q][v] == 0) continue;
        worm = by_channel[q][v][open_input[q][v] - 1];
        scoreboard.excuse(worm, here_id);
        if (!head_received(q, worm.id)) continue;
        foreach (input_cuts[q][i])
          if (same_entry(input_cuts[q][i], EventCut, EventSrcInput + q, q, v, records[worm.id].word))
            found++;
        if (found != 1)
          fail($sformatf("%0d CUT entries of input %0d for %s, cut on channel %0d", found, q,
                         worm.describe(), v));
      end
    $display("MEASURED link_event_pair: %0d entries, %0d lost", events.size(),
             lost_after[15:0] - lost_before[15:0]);

    // packets the fault stranded in the window or discarded from the stores
    cycles(2000);
    excused = scoreboard.outstanding();
    scoreboard.excuse_outstanding(here_id);
    $display("link_event_pair: %0d packets excused after the fault", excused);
  endtask

  task automatic run_test();
    case (test_name)
      "all_ports": test_all_ports();
      "queued_routes": test_queued_routes();
      "queued_channels": test_queued_channels();
      "misroute_dateline": test_misroute_dateline();
      "escape_table": test_escape_table();
      "drain_ring": test_drain_ring();
      "cut_waiting": test_cut_waiting();
      "cut_waiting_log": test_cut_waiting_log();
      "escape_swap": test_escape_swap();
      "backpressure": test_backpressure();
      "zero_load": test_zero_load();
      "bit_errors": test_bit_errors();
      "rare_bit_errors": test_rare_bit_errors();
      "reset_traffic": test_reset_traffic();
      "escape_turn": test_escape_turn();
      "reset_state": test_reset_state();
      "escape_entry": test_escape_entry();
      "escape_turn_entry": test_escape_turn_entry();
      "escape_turn_order": test_escape_turn_order();
      "eject_backpressure": test_eject_backpressure();
      "dateline_escape": test_dateline_escape();
      "swap_on_timeout": test_swap_on_timeout();
      "parity": test_parity();
      "send_rule": test_send_rule();
      "escape_share": test_escape_share();
      "port_ranking": test_port_ranking();
      "window_timeout": test_window_timeout();
      "window_static": test_window_static();
      "escape_reread": test_escape_reread();
      "inject_escape": test_inject_escape();
      "inject_no_drain": test_inject_no_drain();
      "throttle": test_throttle();
      "static_stop": test_static_stop();
      "reinject": test_reinject();
      "reinject_drained": test_reinject_drained();
      "notice_forward": test_notice_forward();
      "record_full": test_record_full();
      "drain_event_lost": test_drain_event_lost();
      "drain_full_inject": test_drain_full_inject();
      "inject_swap_on_timeout": test_inject_swap_on_timeout();
      "buffer_full": test_buffer_full();
      "control_priority": test_control_priority();
      "escape_turn_input": test_escape_turn_input();
      "escape_wait_commit": test_escape_wait_commit();
      "commit_busy_escape": test_commit_busy_escape();
      "escape_fault_window": test_escape_fault_window();
      "escape_swap_grant": test_escape_swap_grant();
      "map_reset": test_map_reset();
      "compute_tables": test_compute_tables();
      "compute_refused": test_compute_refused();
      "compute_pslverr": test_compute_pslverr();
      "compute_restart": test_compute_restart();
      "compute_reset": test_compute_reset();
      "source_window": test_source_window();
      "first_epoch": test_first_epoch();
      "select_cells": test_select_cells();
      "select_causes": test_select_causes();
      "select_load_count": test_select_load_count();
      "select_threshold": test_select_threshold();
      "select_rise": test_select_rise();
      "select_load_held": test_select_load_held();
      "select_first_interval": test_select_first_interval();
      "select_change_k": test_select_change_k();
      "select_latched": test_select_latched();
      "select_reset": test_select_reset();
      "select_reset_interval": test_select_reset_interval();
      "select_boundary": test_select_boundary();
      "select_two_rises": test_select_two_rises();
      "select_write_edge": test_select_write_edge();
      "select_commit_edge": test_select_commit_edge();
      "drain_write_rate": test_drain_write_rate();
      "cut_log": test_cut_log();
      "irq_waiting": test_irq_waiting();
      "cut_word": test_cut_word();
      "link_event_pair": test_link_event_pair();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  // programming as the manager does it: coordinates, sizes, and the first table
  task automatic configure();
    bit accepted;
    void'(agr_model_reset(SizeX, SizeY, SizeZ));
    void'(agr_model_build(0));
    host.configure(misroute_limit);
    host.apb.write(RegHeartbeat, 32'd32);
    host.tables.load(0);
    host.tables.commit(0, accepted);
    if (!accepted) $fatal(1, "first commit refused");
    active_epoch = 0;
  endtask

  task automatic cut_link(int unsigned port);
    logic [31:0] status;
    void'(agr_model_link_set(int'(here_id), int'(port), 0));
    to_router[port].cut(agr_tb_phy_channel::CutLossOfSignal);
    to_neighbour[port].cut(agr_tb_phy_channel::CutLossOfSignal);
    cycles(50);
    for (int v = 0; v < NumVcs; v++) open_frame[port][v] = null;
    host.apb.read(RegLinkStatus + 16'(4 * port), status);
    if (status[0]) $fatal(1, "port %0d still up after the cut", port);
  endtask

  function automatic longint head_cycle(int unsigned port, int unsigned id);
    foreach (monitor[port].tx_heads[i])
    if (agr_tb_packet::id_of(monitor[port].tx_heads[i].data) == id)
      return longint'(monitor[port].tx_heads[i].cycle);
    return -1;
  endfunction

  task automatic commit_next_table(int unsigned epoch);
    bit accepted;
    void'(agr_model_build(int'(epoch)));
    host.tables.load(epoch);
    host.tables.commit(epoch, accepted);
    if (!accepted) $fatal(1, "commit of epoch %0d refused", epoch);
    active_epoch = epoch;
  endtask

  // A neighbour's only minimal link is down and misrouting is off, so an injected packet has no
  // adaptive candidate. It must time out and leave on the escape port of the table that
  // excludes the link.
  task automatic test_inject_escape();
    localparam int unsigned DownPort = PortYPlus;
    int unsigned target;
    int unsigned escape_port;
    int unsigned timeout;
    int unsigned decision;
    int entry_delay;
    logic [31:0] drained_before;
    logic [31:0] drained_after;

    misroute_limit = 0;
    host.apb.write(RegMisrouteLimit, 32'd0);
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 32;
    host.apb.write(RegBlockedTimeout, 32'(timeout));
    target = neighbour(DownPort);
    if (agr_model_min_ports(int'(here_id), int'(target), -1) != (1 << DownPort))
      $fatal(1, "port %0d is not the only minimal port to %03h", DownPort, target);
    cut_link(DownPort);
    commit_next_table(1);
    decision = agr_model_escape_route(int'(here_id), int'(target), int'(active_epoch), 0, -1);
    if (decision[7:6] != 0) $fatal(1, "no escape route to %03h: 0x%03h", target, decision);
    escape_port = decision[2:0];
    $display("destination %03h, port %0d down, escape port %0d", target, DownPort, escape_port);
    read_node_counter(NodeCountDrained, drained_before);

    // each packet is timed against one of the same length to a live neighbour, from a source
    // without gaps
    host.source.gap_percent = 0;
    entry_delay = 0;
    for (int length = 1; length <= MaxPacketFlits; length += 4) begin
      longint unsigned sent_cycle[2];
      longint left_cycle[2];
      agr_tb_packet packets[2];
      int unsigned ports[2];
      ports = '{PortXPlus, escape_port};
      foreach (packets[i]) begin
        cycles(20);
        sent_cycle[i] = current_cycle;
        packets[i] = host_packet(i == 0 ? neighbour(PortXPlus) : target, length);
        for (int waited = 0; waited < 500 && head_cycle(ports[i], packets[i].id) < 0; waited++)
        cycles(1);
        wait_delivered();
        left_cycle[i] = head_cycle(ports[i], packets[i].id) - longint'(sent_cycle[i]);
      end
      if (!escape_entries.exists(packets[1].id) || head_cycle(escape_port, packets[1].id) < 0) begin
        fail($sformatf("%s did not leave on escape port %0d", packets[1].describe(), escape_port));
        continue;
      end
      if (left_cycle[1] - left_cycle[0] - longint'(timeout) > longint'(entry_delay))
        entry_delay = int'(left_cycle[1] - left_cycle[0] - longint'(timeout));
    end
    $display("MEASURED inject_escape_entry_timeout%0d=%0d", timeout, entry_delay);
    if (entry_delay > EscapeEntryTarget)
      fail($sformatf(
           "injected head entered escape %0d cycles after its time-out, target %0d",
           entry_delay,
           EscapeEntryTarget
           ));
    read_node_counter(NodeCountDrained, drained_after);
    if (drained_after != drained_before)
      fail($sformatf("%0d injected packets drained", drained_after - drained_before));
  endtask

  // The same packet injected before the new table: its escape port is the link that is down.
  // It must stay at the injection input, never drained, until the commit routes it again.
  task automatic test_inject_no_drain();
    localparam int unsigned DownPort = PortZMinus;
    int unsigned target;
    int unsigned decision;
    agr_tb_packet packet;
    logic [31:0] drained_before;
    logic [31:0] drained_after;

    misroute_limit = 0;
    host.apb.write(RegMisrouteLimit, 32'd0);
    target   = neighbour(DownPort);
    decision = agr_model_escape_route(int'(here_id), int'(target), int'(active_epoch), 0, -1);
    if (decision[7:6] != 0 || decision[2:0] != DownPort)
      $fatal(
          1, "the escape route to %03h does not use port %0d: 0x%03h", target, DownPort, decision
      );
    cut_link(DownPort);
    read_node_counter(NodeCountDrained, drained_before);

    packet = host_packet(target, 3);
    cycles(400);
    if (head_sent(packet.id)) fail($sformatf("%s left with no live port", packet.describe()));
    read_node_counter(NodeCountDrained, drained_after);
    if (drained_after != drained_before) fail("the injected head was drained");

    commit_next_table(1);
    decision = agr_model_escape_route(int'(here_id), int'(target), int'(active_epoch), 0, -1);
    if (decision[7:6] != 0) $fatal(1, "no escape route to %03h: 0x%03h", target, decision);
    wait_delivered();
    if (!escape_entries.exists(packet.id) || !arrived(decision[2:0], packet.id))
      fail($sformatf("%s did not leave on the new escape port %0d", packet.describe(), decision[2:0]
           ));
    read_node_counter(NodeCountDrained, drained_after);
    if (drained_after != drained_before) fail("the injected head was drained");
  endtask

  // frames whose first beat was taken in cycles from to to - 1
  function automatic int unsigned frames_taken(
      const ref agr_tb_packet packets[$], input longint unsigned from, input longint unsigned to);
    int unsigned count = 0;
    foreach (packets[i])
    if (packets[i].first_accept_cycle != 0 && packets[i].first_accept_cycle >= from &&
        packets[i].first_accept_cycle < to)
      count++;
    return count;
  endfunction

  // A window is opened by a software fault declaration on a port the test leaves idle, and
  // closed by the commit of a table that excludes that link, written before the window opens.
  task automatic prepare_window(int unsigned port);
    void'(agr_model_link_set(int'(here_id), int'(port), 0));
    void'(agr_model_build(int'(active_epoch + 1)));
    host.tables.load(active_epoch + 1);
  endtask

  // The far end's notice declares the port with the notice's own epoch. A software declaration
  // would take the epoch after the one that the table's BEGIN has already raised.
  task automatic open_declared_window(agr_protocol_e protocol, int unsigned port);
    agr_control_flit_t notice = '0;
    agr_flit_t flits[$];
    host.apb.write(RegProtocol, 32'(protocol));
    notice.kind = ControlNotice;
    notice.epoch = agr_epoch_t'(active_epoch + 1);
    notice.origin = NodeWidth'(neighbour(port));
    notice.origin_port = PortWidth'(port ^ 1);
    notice.fault = FaultTimeout;
    notice.last_seq = bfm[port].rx_expected - 1'b1;
    flits.push_back('{poison: 1'b0, ftype: FlitHeadTail, vc: VcControl, data: notice});
    bfm[(port + 2) % NumTorusPorts].push_packet(flits);
    wait_window(1'b1);
    for (int v = 0; v < NumVcs; v++) open_frame[port][v] = null;
  endtask

  task automatic close_declared_window();
    bit accepted;
    host.tables.commit(active_epoch + 1, accepted);
    if (!accepted) $fatal(1, "commit of epoch %0d refused", active_epoch + 1);
    active_epoch++;
    commit_cycle = current_cycle;
    wait_window(1'b0);
  endtask

  // the first cycle of each window state as the injection unit sees it, one after the controller
  bit window_seen;
  longint unsigned window_edge_cycle;

  always @(posedge clock_if.clk) begin
    if (node.dut.window.open === !window_seen) begin
      window_seen = !window_seen;
      window_edge_cycle = current_cycle;
    end
  end

  task automatic wait_window(bit open);
    int unsigned waited = 0;
    while (window_seen != open) begin
      @(posedge clock_if.clk);
      if (++waited > 200) $fatal(1, "window open not %0d after %0d cycles", open, waited);
    end
  endtask

  // A throttle window holds new frames to one per RATE cycles after a burst of BURST, and
  // injection is unlimited before and after it.
  task automatic test_throttle();
    localparam int unsigned Span = 1200;
    localparam int unsigned Free = 200;
    agr_tb_packet packets[$];
    longint unsigned opened;
    longint unsigned closed;
    int unsigned early;
    int unsigned held;
    int unsigned late;
    int unsigned expected;
    int unsigned rate;
    int unsigned burst;

    if (!$value$plusargs("rate=%d", rate)) rate = 12;
    if (!$value$plusargs("burst=%d", burst)) burst = 4;
    host.apb.write(RegThrottle, (burst << 16) | rate);
    host.source.gap_percent = 0;
    prepare_window(PortZMinus);
    for (int i = 0; i < 2 * Span / rate + 2 * Free; i++)
      packets.push_back(host_packet(neighbour(i % 2 == 0 ? PortXPlus : PortYMinus), 1));
    cycles(Free);
    open_declared_window(ProtocolThrottle, PortZMinus);
    opened = window_edge_cycle;
    cycles(Span);
    close_declared_window();
    closed = window_edge_cycle;
    cycles(Free);

    early = frames_taken(packets, opened - Free, opened);
    held = frames_taken(packets, opened, closed);
    late = frames_taken(packets, closed, closed + Free);
    // an empty bucket gains no token
    expected = (burst == 0) ? 0 : int'(closed - opened) / rate;
    $display("MEASURED throttle_frames_before=%0d during=%0d after=%0d cycles=%0d/%0d/%0d", early,
             held, late, Free, closed - opened, Free);
    $display("MEASURED throttle_rate_per_1000_cycles=%0d programmed=%0d",
             held * 1000 / (closed - opened), 1000 / rate);
    if (held < expected || (burst == 0 && held != 0) || held > expected + burst)
      fail($sformatf(
           "%0d frames taken in a throttle window of %0d cycles, rate %0d burst %0d",
           held,
           closed - opened,
           rate,
           burst
           ));
    if (early < Free / 2 || late < Free / 2)
      fail($sformatf("%0d and %0d frames taken in %0d cycles outside the window", early, late, Free
           ));
    wait_delivered();
  endtask

  // A static window stops new frames at once, lets the frames already taken leave, and
  // injection resumes when it closes.
  task automatic test_static_stop();
    localparam int unsigned Span = 600;
    agr_tb_packet packets[$];
    longint unsigned opened;
    longint unsigned closed;
    int unsigned held;
    int unsigned taken;

    prepare_window(PortZMinus);
    for (int i = 0; i < 60; i++)
      packets.push_back(host_packet(neighbour(random.range(PortXPlus, PortYMinus))));
    cycles(40);
    open_declared_window(ProtocolStatic, PortZMinus);
    opened = window_edge_cycle;
    cycles(Span);

    held  = frames_taken(packets, opened, current_cycle);
    taken = frames_taken(packets, 0, opened);
    $display("MEASURED static_frames_taken_before=%0d during=%0d", taken, held);
    if (held != 0) fail($sformatf("%0d frames taken in a static window", held));
    if (taken == 0 || taken == packets.size()) $fatal(1, "the window did not split the traffic");
    foreach (packets[i])
      if (packets[i].first_accept_cycle != 0 && packets[i].first_accept_cycle < opened &&
        !scoreboard.is_finished(
              packets[i].id
          ))
        fail($sformatf("%s, taken before the window, was held", packets[i].describe()));

    close_declared_window();
    closed = window_edge_cycle;
    wait_delivered();
    if (frames_taken(packets, closed, current_cycle) != packets.size() - taken)
      fail("injection did not resume when the window closed");
  endtask

  // drained packets offered to the injection unit as the drain unit feeds them, forced at the
  // top level in its place so that any length and header can be offered
  logic drained_valid;
  agr_flit_t drained_flit;
  agr_tb_packet drained_offers[$];

  function automatic agr_tb_packet drained_packet(int unsigned src, int unsigned dst,
                                                  int unsigned length);
    agr_tb_packet packet;
    agr_route_word_t word;
    sent_record_t record;
    packet = agr_tb_packet::create(random, NodeWidth'(src), NodeWidth'(dst), length);
    word = packet.beats[0][RouteWordWidth-1:0];
    record.packet = packet;
    record.in_port = PortNode;
    record.word = word;
    record.word.reinjected = 1'b1;
    record.word.epoch = EpochWidth'(active_epoch);
    record.drained = 1'b0;
    record.escape_decision = -1;
    records[packet.id] = record;

    // the header as it was drained, an escape packet of an older epoch with misroutes
    word.epoch = EpochWidth'(active_epoch - 1);
    word.misroute = MisrouteWidth'(random.range(1, 7));
    word.escape = 1'b1;
    word.phase_down = 1'b1;
    packet.beats[0][RouteWordWidth-1:0] = word;
    scoreboard.expect_packet(packet);
    drained_offers.push_back(packet);
    return packet;
  endfunction

  // Flits are driven and ready is read in the middle of the cycle, away from the edge, so that
  // every simulator orders them the same way against the logic. A flit moves at the next edge
  // when ready was high.
  task automatic feed_drained();
    agr_tb_packet packet;
    drained_valid = 1'b0;
    forever begin
      @(negedge clock_if.clk);
      drained_valid = 1'b0;
      if (drained_offers.size() == 0) continue;
      packet = drained_offers.pop_front();
      for (int i = 0; i < packet.length; i++) begin
        if (i > 0) @(negedge clock_if.clk);
        drained_valid = 1'b1;
        drained_flit = '{
            poison: 1'b0,
            ftype: agr_flit_type_e'({i == packet.length - 1, i == 0}),
            vc: '0,
            data: packet.beats[i]
        };
        while (node.dut.reinject_ready !== 1'b1) @(negedge clock_if.clk);
      end
    end
  endtask

  // Drained packets wait for the window to close, then take turns with new packets, oldest
  // first, with the epoch, misroute count, escape and phase bits rewritten.
  task automatic test_reinject();
    localparam int unsigned Span = 300;
    agr_tb_packet drained[$];
    agr_tb_packet fresh[$];
    int unsigned order[$];
    int unsigned run;
    int unsigned longest;
    longint unsigned opened;
    bit ready_seen;
    int unsigned gap_percent;

    // A Verilator build merges the forced net with the drain unit's output port, and the drain
    // unit then takes the bench's handshakes as its own. Its queue is held still, so it stays
    // empty in both simulators.
    force node.dut.reinject_valid = drained_valid;
    force node.dut.reinject_flit = drained_flit;
    force node.dut.u_drain.u_reinject.take = 1'b0;
    fork
      feed_drained();
    join_none

    // any length, every drained packet from another source
    prepare_window(PortZMinus);
    open_declared_window(ProtocolUdSel, PortZMinus);
    opened = current_cycle;
    for (int length = 1; length <= MaxPacketFlits; length++)
      drained.push_back(drained_packet(neighbour(PortZPlus), neighbour(length % PortZPlus), length
                        ));
    ready_seen = 1'b0;
    repeat (Span) begin
      cycles(1);
      ready_seen |= node.dut.reinject_ready === 1'b1;
    end
    if (ready_seen) fail("reinjection ready inside a window");
    foreach (drained[i])
      if (head_sent(drained[i].id))
        fail($sformatf("%s left inside the window", drained[i].describe()));
    close_declared_window();

    // new frames written while drained packets stand at the front of an empty new-packet buffer
    for (int i = 0; i < 8; i++) begin
      void'(host_packet(neighbour(random.range(0, NumTorusPorts - 1)), random.range(1, 9)));
      cycles(random.range(1, 6));
    end
    wait_delivered();

    // New and drained single-flit packets to one port, both held until the window closes. The
    // host offers its frames without gaps, so that both kinds wait at every turn.
    prepare_window(PortZPlus);
    open_declared_window(ProtocolStatic, PortZPlus);
    cycles(5);
    drained.delete();
    gap_percent = host.source.gap_percent;
    host.source.gap_percent = 0;
    for (int i = 0; i < 8; i++) begin
      drained.push_back(drained_packet(neighbour(PortYMinus), neighbour(PortXPlus), 1));
      fresh.push_back(host_packet(neighbour(PortXPlus), 1));
    end
    cycles(100);
    close_declared_window();
    wait_delivered();
    host.source.gap_percent = gap_percent;

    foreach (monitor[PortXPlus].tx_heads[i]) begin
      int unsigned id = agr_tb_packet::id_of(monitor[PortXPlus].tx_heads[i].data);
      foreach (drained[j]) if (drained[j].id == id) order.push_back(2 + j);
      foreach (fresh[j]) if (fresh[j].id == id) order.push_back(1);
    end
    run = 0;
    longest = 0;
    foreach (order[i]) begin
      run = (i > 0 && (order[i] == 1) == (order[i-1] == 1)) ? run + 1 : 1;
      if (run > longest && i < order.size() - 1) longest = run;
    end
    $display("reinjection order on x+ (1 new, 2 and up drained): %p", order);
    for (int p = 0; p < NumTorusPorts; p++)
      foreach (monitor[p].tx_heads[i])
        if (records.exists(agr_tb_packet::id_of(monitor[p].tx_heads[i].data))) begin
          agr_route_word_t word = monitor[p].tx_heads[i].data[RouteWordWidth-1:0];
          if (word.reinjected && word.phase_down)
            fail($sformatf(
                 "reinjected packet %0d left with the down phase",
                 agr_tb_packet::id_of(
                     monitor[p].tx_heads[i].data
                 )
                 ));
        end
    if (order.size() != 16) fail($sformatf("%0d of 16 packets left on x+", order.size()));
    if (longest > 2) fail($sformatf("%0d packets of one kind in a row", longest));
    for (int i = 0, last = 0; i < order.size(); i++)
      if (order[i] != 1) begin
        if (order[i] < last) fail("drained packets left out of order");
        last = order[i];
      end
    release node.dut.reinject_valid;
    release node.dut.reinject_flit;
    release node.dut.u_drain.u_reinject.take;
  endtask

  // An escape packet whose escape port was cut is drained here while the window is open, and
  // the drain unit hands it back after the commit. It leaves as an adaptive packet with the
  // rewritten routing word.
  task automatic test_reinject_drained();
    localparam int unsigned CutPort = PortXPlus;
    int unsigned target;
    int unsigned decision;
    agr_tb_packet packet;
    sent_record_t record;
    logic [31:0] drained_before;
    logic [31:0] drained_after;

    target = 0;
    for (int d = 0; d < 4096 && target == 0; d++) begin
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      decision = agr_model_escape_route(int'(here_id), d, int'(active_epoch), 0, -1);
      if (decision[7:6] == 0 && decision[2:0] == CutPort && agr_model_min_ports(
              int'(here_id), d, -1
          ) != (1 << CutPort))
        target = d;
    end
    if (target == 0) $fatal(1, "no escape route uses port %0d", CutPort);
    read_node_counter(NodeCountDrained, drained_before);
    cut_link(CutPort);
    wait_window(1'b1);

    packet = neighbour_packet(PortZMinus, target, VcEscape, 4, 0, 1'b1);
    record = records[packet.id];
    record.in_port = PortNode;
    record.word.escape = 1'b0;
    record.word.misroute = '0;
    record.word.phase_down = 1'b0;
    record.word.reinjected = 1'b1;
    records[packet.id] = record;
    cycles(300);
    read_node_counter(NodeCountDrained, drained_after);
    if (drained_after - drained_before != 1)
      fail($sformatf(
           "%0d packets drained, expected the escape packet", drained_after - drained_before));
    if (head_sent(packet.id)) fail("the drained packet left while the window was open");

    commit_next_table(1);
    wait_window(1'b0);
    wait_delivered();
    if (!head_sent(packet.id)) fail("the drained packet was not reinjected after the commit");
  endtask

  // automatic protocol selection

  localparam logic [ApbAddrWidth-1:0] LoadIntervalAddr = 16'h0160;
  localparam logic [ApbAddrWidth-1:0] LoadMediumAddr = 16'h0164;
  localparam logic [ApbAddrWidth-1:0] LoadHighAddr = 16'h0168;
  localparam logic [ApbAddrWidth-1:0] SeverityThresholdAddr = 16'h016C;
  localparam logic [ApbAddrWidth-1:0] ProtocolPolicyAddr = 16'h0170;
  localparam logic [ApbAddrWidth-1:0] SelectStatusAddr = 16'h0174;
  localparam logic [31:0] ProtocolAutoBit = 32'h10;
  localparam int unsigned SelectorSource = 18;
  localparam int unsigned Log2Min = 8;
  localparam int unsigned Log2Max = 16;
  localparam int unsigned Log2Reset = 10;
  localparam int unsigned MediumReset = 256;
  localparam int unsigned HighReset = 1024;
  localparam int unsigned ModerateReset = 3;
  localparam int unsigned SevereReset = 5;
  localparam int unsigned PolicyReset = 32'h3EFB5;
  // a notice on the receive interface in cycle a is recorded by cycle a + 2, and its choice acts
  // at the injection input three cycles after that
  localparam int unsigned SwitchBound = 5;

  agr_tb_load_counter load;
  int unsigned select_log2;
  int unsigned select_medium;
  int unsigned select_high;
  int unsigned select_moderate;
  int unsigned select_severe;
  int unsigned select_policy;
  bit select_auto;

  // what the bench delivered in the open window: distinct new notices, a port of this node
  // declared down, and the pending epochs
  int unsigned window_notices;
  bit window_port_down;
  int unsigned window_epochs;
  int unsigned next_notice;
  int expected_choices[$];
  int unsigned expected_epochs[$];
  agr_tb_event_t kept_events[$];
  agr_tb_event_t choice_events[$];

  // beats taken on the ejection stream count where the bench sees them
  always @(posedge clock_if.clk)
    if (load != null && node.eject_if.req.tvalid === 1'b1 && node.eject_if.rsp.tready === 1'b1)
      load.add(here_id, current_cycle - 1);

  // K of the settings, as the bench follows it: a write changes the register from the cycle
  // after its access phase, and an open window keeps the K of the cycle before. The window flag
  // is only taken for its timing.
  int unsigned register_log2 = Log2Reset;
  int unsigned settings_log2 = Log2Reset;
  int unsigned written_log2;
  bit log2_written;
  longint unsigned load_read_cycle;
  longint unsigned policy_write_cycle;
  longint unsigned commit_write_cycle;

  always @(posedge clock_if.clk) begin
    if (load != null && !reset.in_reset) begin
      if (log2_written) register_log2 = written_log2;
      log2_written = 1'b0;
      if (node.dut.window.open !== 1'b1 && settings_log2 != register_log2) begin
        settings_log2 = register_log2;
        load.change(here_id, current_cycle - 1, settings_log2);
      end
    end
    if (node.apb_if.req.psel === 1'b1 && node.apb_if.req.penable === 1'b1 &&
        node.apb_if.rsp.pready === 1'b1) begin
      if (node.apb_if.req.pwrite === 1'b1 && node.apb_if.req.paddr == LoadIntervalAddr &&
          node.apb_if.rsp.pslverr === 1'b0) begin
        written_log2 = node.apb_if.req.pwdata[4:0];
        if (written_log2 < Log2Min) written_log2 = Log2Min;
        if (written_log2 > Log2Max) written_log2 = Log2Max;
        log2_written = 1'b1;
      end
      if (node.apb_if.req.pwrite === 1'b0 && node.apb_if.req.paddr == SelectStatusAddr)
        load_read_cycle = current_cycle - 1;
      if (node.apb_if.req.pwrite === 1'b1 && node.apb_if.req.paddr == ProtocolPolicyAddr)
        policy_write_cycle = current_cycle - 1;
      if (node.apb_if.req.pwrite === 1'b1 && node.apb_if.req.paddr == RegCommit)
        commit_write_cycle = current_cycle - 1;
    end
  end

  task automatic watch_resets();
    forever begin
      @(reset.released);
      register_log2 = Log2Reset;
      settings_log2 = Log2Reset;
      log2_written = 1'b0;
      load.reset_node(here_id, reset.release_cycle + 2, Log2Reset);
    end
  endtask

  // settings of the next window, and the model's copy of them
  task automatic select_program(bit automatic_mode, int unsigned log2_length,
                                int unsigned medium_flits, int unsigned high_flits,
                                int unsigned moderate, int unsigned severe, int unsigned policy);
    select_auto = automatic_mode;
    select_log2 = log2_length;
    select_medium = medium_flits;
    select_high = high_flits;
    select_moderate = moderate;
    select_severe = severe;
    select_policy = policy;
    host.apb.write(LoadMediumAddr, 32'(medium_flits));
    host.apb.write(LoadHighAddr, 32'(high_flits));
    host.apb.write(SeverityThresholdAddr, (32'(severe) << 8) | 32'(moderate));
    host.apb.write(ProtocolPolicyAddr, 32'(policy));
    host.apb.write(LoadIntervalAddr, 32'(log2_length));
    host.apb.write(RegProtocol, automatic_mode ? ProtocolAutoBit : 32'(ProtocolUdSel));
    host.apb.write(RegResendTimeout, 32'd0);
  endtask

  // every log entry is kept here, the selector's choices apart
  task automatic collect_events();
    agr_tb_event_t events[$];
    host.read_events(events);
    foreach (events[i])
      if (events[i].source == SelectorSource) choice_events.push_back(events[i]);
      else kept_events.push_back(events[i]);
  endtask

  function automatic string describe_choice(int choice);
    string names[4] = '{"static", "ud-sel", "ud-sel/throttle", "ud-sel/fa-sel"};
    if (choice < 0) return "none";
    return $sformatf("%s (load class %0d, severity %0d)", names[choice[1:0]], choice[3:2],
                     choice[5:4]);
  endfunction

  // the logged choices against those of the model, in order, and the protocol in force
  bit choices_noted[int unsigned];

  task automatic check_choices(string when);
    int seen;
    logic [31:0] status;
    logic [31:0] window;
    cycles(20);
    collect_events();
    if (choice_events.size() != expected_choices.size())
      fail($sformatf("%s: %0d choices logged, expected %0d", when, choice_events.size(),
                     expected_choices.size()));
    foreach (expected_choices[i]) begin
      if (i >= choice_events.size()) break;
      seen = int'(choice_events[i].info[5:0]);
      if (choice_events[i].kind == EventWindowOpen && seen == expected_choices[i] &&
          choice_events[i].port == (i == 0 ? 0 : 1) &&
          choice_events[i].epoch == EpochWidth'(expected_epochs[i])) begin
        if (!choices_noted[i]) note_choice(i);
        choices_noted[i] = 1'b1;
      end else
        fail($sformatf("%s: choice %0d logged as kind %0d port %0d epoch %0d %s, expected %s epoch %0d",
                       when, i, choice_events[i].kind, choice_events[i].port,
                       choice_events[i].epoch, describe_choice(seen),
                       describe_choice(expected_choices[i]), expected_epochs[i]));
    end
    host.apb.read(SelectStatusAddr, status);
    host.apb.read(RegWindow, window);
    if (expected_choices.size() != 0 &&
        (status[29:28] != expected_choices[$][1:0] || status[25:24] != expected_choices[$][5:4] ||
         window[5:4] != expected_choices[$][1:0]))
      fail($sformatf("%s: SELECT_STATUS 0x%08h, WINDOW 0x%08h, expected %s in force", when, status,
                     window, describe_choice(expected_choices[$])));
  endtask

  // the cause that set the severity of a choice: 0 none, 1 moderate count, 2 severe count, 3 a
  // port of this node down, 4 a second pending epoch
  int unsigned expected_causes[$];

  function automatic void expect_choice(int choice);
    int unsigned cause = 0;
    if (choice[5:4] == 2) cause = window_epochs >= 2 ? 4 : 2;
    else if (choice[5:4] == 1) cause = window_port_down ? 3 : 1;
    expected_choices.push_back(choice);
    expected_epochs.push_back(active_epoch + window_epochs);
    expected_causes.push_back(cause);
  endfunction

  // choices the router logged as the model gave them
  bit [8:0] cell_hit;
  bit [4:0] cause_hit;
  bit rise_hit;
  bit static_switch_hit;
  bit unmeasured_hit;
  bit load_measured;

  cover_select_cell_0_0 : cover property (@(posedge clock_if.clk) cell_hit[0]);
  cover_select_cell_0_1 : cover property (@(posedge clock_if.clk) cell_hit[1]);
  cover_select_cell_0_2 : cover property (@(posedge clock_if.clk) cell_hit[2]);
  cover_select_cell_1_0 : cover property (@(posedge clock_if.clk) cell_hit[3]);
  cover_select_cell_1_1 : cover property (@(posedge clock_if.clk) cell_hit[4]);
  cover_select_cell_1_2 : cover property (@(posedge clock_if.clk) cell_hit[5]);
  cover_select_cell_2_0 : cover property (@(posedge clock_if.clk) cell_hit[6]);
  cover_select_cell_2_1 : cover property (@(posedge clock_if.clk) cell_hit[7]);
  cover_select_cell_2_2 : cover property (@(posedge clock_if.clk) cell_hit[8]);
  cover_select_moderate_count : cover property (@(posedge clock_if.clk) cause_hit[1]);
  cover_select_severe_count : cover property (@(posedge clock_if.clk) cause_hit[2]);
  cover_select_local_port_down : cover property (@(posedge clock_if.clk) cause_hit[3]);
  cover_select_second_epoch : cover property (@(posedge clock_if.clk) cause_hit[4]);
  cover_select_rise : cover property (@(posedge clock_if.clk) rise_hit);
  cover_select_switch_static : cover property (@(posedge clock_if.clk) static_switch_hit);
  cover_select_before_first_interval : cover property (@(posedge clock_if.clk) unmeasured_hit);

  task automatic note_choice(int unsigned index);
    int choice = expected_choices[index];
    cell_hit[3 * choice[3:2] + choice[5:4]] = 1'b1;
    cause_hit[expected_causes[index]] = 1'b1;
    rise_hit = index != 0;
    static_switch_hit = index != 0 && choice[1:0] == ProtocolStatic;
    unmeasured_hit = index == 0 && !load_measured;
    cycles(1);
    cell_hit = '0;
    cause_hit = '0;
    rise_hit = 1'b0;
    static_switch_hit = 1'b0;
    unmeasured_hit = 1'b0;
  endtask

  // The window opens on a distant notice of the next epoch, on the far end's notice of the link
  // of port, which declares that port down here two cycles later, or with cut on the loss of
  // signal of that link. Returns the cycle in which the injection input first sees the window,
  // one after the controller.
  task automatic select_open(output longint unsigned opened, input int port = -1,
                             input bit cut = 1'b0);
    int choice;
    int count;
    choice_events.delete();
    expected_choices.delete();
    expected_epochs.delete();
    expected_causes.delete();
    choices_noted.delete();
    void'(agr_model_window_latch(int'(here_id), int'(select_medium), int'(select_high),
                                 int'(select_moderate), int'(select_severe), int'(select_policy)));
    window_port_down = cut;
    window_epochs = 1;
    window_notices = cut ? 0 : 1;
    if (cut) begin
      cut_link(port);
      wait_window(1'b1);
    end else if (port >= 0) begin
      void'(agr_model_link_set(int'(here_id), port, 0));
      open_declared_window_auto(port);
    end else begin
      void'(push_notice(PortXMinus, next_notice++, active_epoch + 1));
      wait_window(1'b1);
    end
    opened = window_edge_cycle;
    // the class of the cycle before the controller opens the window
    count = load.last_count(here_id, opened - 3);
    load_measured = count >= 0;
    if (!select_auto) return;
    choice = agr_model_window_open(int'(here_id), count, int'(window_notices),
                                   int'(window_port_down), int'(window_epochs));
    $display("[%0d] window opened, load %0d, expected %s", current_cycle, count,
             describe_choice(choice));
    expect_choice(choice);

    // the far-end declaration counts after the opening
    if (port >= 0 && !cut) begin
      window_port_down = 1'b1;
      choice = agr_model_window_event(int'(here_id), int'(window_notices), 1, int'(window_epochs));
      if (choice >= 0) expect_choice(choice);
    end
  endtask

  task automatic open_declared_window_auto(int unsigned port);
    agr_control_flit_t notice = '0;
    agr_flit_t flits[$];
    notice.kind = ControlNotice;
    notice.epoch = agr_epoch_t'(active_epoch + 1);
    notice.origin = NodeWidth'(neighbour(port));
    notice.origin_port = PortWidth'(port ^ 1);
    notice.fault = FaultTimeout;
    notice.last_seq = bfm[port].rx_expected - 1'b1;
    flits.push_back('{poison: 1'b0, ftype: FlitHeadTail, vc: VcControl, data: notice});
    bfm[(port + 2) % NumTorusPorts].push_packet(flits);
    wait_window(1'b1);
    for (int v = 0; v < NumVcs; v++) open_frame[port][v] = null;
  endtask

  // distinct new notices of the pending epoch, or of the epoch after it for a second pending
  // epoch, each followed by the model's next choice
  task automatic select_notices(int unsigned count, bit second_epoch = 1'b0);
    int choice;
    for (int i = 0; i < count; i++) begin
      void'(push_notice(PortXMinus, next_notice++, active_epoch + (second_epoch ? 2 : 1)));
      window_notices++;
      if (second_epoch) window_epochs = 2;
      cycles(12);
      if (!select_auto) continue;
      choice = agr_model_window_event(int'(here_id), int'(window_notices), int'(window_port_down),
                                      int'(window_epochs));
      if (choice >= 0) begin
        $display("[%0d] severity rose, expected %s", current_cycle, describe_choice(choice));
        expect_choice(choice);
      end
    end
  endtask

  // commit of every pending epoch
  task automatic select_close();
    while (window_epochs > 0) begin
      commit_next_table(active_epoch + 1);
      commit_cycle = current_cycle;
      window_epochs--;
    end
    wait_window(1'b0);
    window_notices = 0;
    window_port_down = 1'b0;
  endtask

  // interval arithmetic of the bench
  function automatic longint unsigned interval_length();
    return longint'(1) << load.log2_length(here_id);
  endfunction

  function automatic longint unsigned next_interval_start();
    return load.interval_start(here_id, current_cycle) + interval_length();
  endfunction

  task automatic wait_mid_interval();
    while (current_cycle != load.interval_start(here_id, current_cycle) + interval_length() / 2)
      cycles(1);
  endtask

  // Traffic that takes user flits out of the router at every interface: host packets to
  // neighbours and neighbours' packets to this node, about the given number each interval,
  // offered at the start of each interval.
  bit load_running;
  task automatic run_load(int unsigned flits_per_interval);
    longint unsigned next;
    int unsigned sent;
    int unsigned length;
    load_running = 1'b1;
    while (load_running) begin
      sent = 0;
      while (sent < flits_per_interval && load_running) begin
        length = flits_per_interval - sent > MaxPacketFlits ? MaxPacketFlits :
            flits_per_interval - sent;
        if (random.chance(1, 2))
          void'(host_packet(neighbour(random.range(0, NumTorusPorts - 1)), length));
        else
          void'(neighbour_packet(random.range(0, NumTorusPorts - 1), here_id,
                                 random.range(VcAdaptive0, VcAdaptive2), length));
        sent += length;
      end
      next = next_interval_start() + 2 + random.range(0, 12);
      while (load_running && current_cycle < next) cycles(1);
    end
  endtask

  // packets offered at random cycles, so that flits leave across every interval boundary
  task automatic run_random_load(int unsigned packets_per_thousand);
    load_running = 1'b1;
    while (load_running) begin
      cycles(1);
      if (!random.chance(packets_per_thousand, 1000)) continue;
      if (random.chance(1, 2))
        void'(host_packet(neighbour(random.range(0, NumTorusPorts - 1))));
      else
        void'(neighbour_packet(random.range(0, NumTorusPorts - 1),
                               random.chance(1, 2) ? here_id :
                                                     neighbour(random.range(0, NumTorusPorts - 1)),
                               random.range(VcAdaptive0, VcAdaptive2)));
    end
  endtask

  // a burst of exactly the given number of user flits out of the router, all of it inside the
  // next interval, with nothing else leaving. Returns the bounds of that interval.
  task automatic exact_burst(int unsigned flits, output longint unsigned from,
                             output longint unsigned to);
    int unsigned sent = 0;
    int unsigned length;
    from = next_interval_start();
    to = from + interval_length();
    while (current_cycle < from + 4) cycles(1);
    while (sent < flits) begin
      length = flits - sent > MaxPacketFlits ? MaxPacketFlits : flits - sent;
      if ((sent / MaxPacketFlits) % 2 == 0)
        void'(host_packet(neighbour((sent / MaxPacketFlits) % NumTorusPorts), length));
      else
        void'(neighbour_packet((sent / MaxPacketFlits) % NumTorusPorts, here_id,
                               VcAdaptive0 + (sent / MaxPacketFlits) % 3, length));
      sent += length;
    end
    wait_delivered();
    if (current_cycle >= to) $fatal(1, "a burst of %0d flits did not fit an interval", flits);
    while (current_cycle < to) cycles(1);
    if (load.count(here_id, from, to) != flits)
      $fatal(1, "%0d flits left in the burst interval, %0d sent", load.count(here_id, from, to),
             flits);
  endtask

  // SELECT_STATUS against the bench's own count of the last interval completed two cycles
  // before the access phase, read away from a boundary
  task automatic check_load(string when);
    logic [31:0] value;
    longint unsigned from;
    longint unsigned to;
    longint unsigned offset;
    int expected;
    int expected_class;
    bit measured;
    do begin
      offset = current_cycle - load.interval_start(here_id, current_cycle);
      if (offset < 8 || offset > interval_length() - 8) cycles(1);
    end while (offset < 8 || offset > interval_length() - 8);
    host.apb.read(SelectStatusAddr, value);
    // the bus watcher takes the access cycle at the edge that ends the read
    @(negedge clock_if.clk);
    measured = load.last_interval(here_id, load_read_cycle - 1, from, to);
    expected = measured ? int'(load.count(here_id, from, to)) : 0;
    expected_class = measured ? agr_model_load_class(expected, int'(select_medium),
                                                     int'(select_high)) : 0;
    if (value[LoadCountWidth-1:0] != expected[LoadCountWidth-1:0] ||
        value[21:20] != expected_class[1:0] || value[31] != measured)
      fail($sformatf("%s: SELECT_STATUS 0x%08h, expected count %0d class %0d measured %0d (cycles %0d to %0d)",
                     when, value, expected, expected_class, measured, from, to - 1));
  endtask

  // each cell of a row differs from its neighbours in the row and the column
  function automatic int unsigned rotated_policy(int unsigned shift = 0);
    int unsigned policy = 0;
    for (int c = 0; c < 3; c++)
      for (int s = 0; s < 3; s++) policy |= (1 + (s + c + shift) % 3) << (2 * (3 * c + s));
    return policy;
  endfunction

  // One window at the load class of +row, opened at severity 0 by a distant notice and raised to
  // 1 and then 2 by more distinct notices, so that the three cells of the row are chosen in turn
  task automatic test_select_cells();
    localparam int unsigned Log2 = 9;
    localparam int unsigned Medium = 60;
    localparam int unsigned High = 150;
    int unsigned row;
    int unsigned per_interval[3] = '{0, 100, 220};
    longint unsigned opened;
    logic [31:0] status;
    if (!$value$plusargs("row=%d", row)) row = random.range(0, 2);
    select_program(1'b1, Log2, Medium, High, ModerateReset, SevereReset, rotated_policy());
    if (per_interval[row] != 0)
      fork
        run_load(per_interval[row]);
      join_none
    cycles(3 << Log2);
    wait_mid_interval();
    select_open(opened);
    check_choices("at the opening");
    if (expected_choices[0][3:2] != row)
      $fatal(1, "the load gave class %0d, not %0d", expected_choices[0][3:2], row);
    check_load("in the window");
    select_notices(ModerateReset - window_notices);
    check_choices("at the moderate count");
    select_notices(SevereReset - window_notices);
    check_choices("at the severe count");
    load_running = 1'b0;
    select_close();

    // severity and protocol of the last choice stay until the next window
    cycles(20);
    host.apb.read(SelectStatusAddr, status);
    if (status[25:24] != expected_choices[$][5:4] || status[29:28] != expected_choices[$][1:0])
      fail($sformatf("SELECT_STATUS 0x%08h after the window, expected %s kept", status,
                     describe_choice(expected_choices[$])));
    wait_delivered();
  endtask

  // The causes of severity: a port of this node going down (+cause=port_down), the far end's
  // notice of one of its links, whose declaration follows the opening (+cause=far_end), and then
  // or from severity 0 (+cause=second_epoch) a second pending epoch
  task automatic test_select_causes();
    string cause;
    longint unsigned opened;
    if (!$value$plusargs("cause=%s", cause)) cause = "port_down";
    select_program(1'b1, 9, 1000, 2000, ModerateReset, SevereReset, rotated_policy(1));
    cycles(3 << 9);
    wait_mid_interval();
    if (cause == "port_down") select_open(opened, PortZMinus, 1'b1);
    else if (cause == "far_end") select_open(opened, PortZMinus);
    else select_open(opened);
    check_choices($sformatf("at the opening by %s", cause));
    select_notices(1, 1'b1);
    check_choices("with a second pending epoch");
    select_close();
    wait_delivered();
  endtask

  // random traffic with the ejection stream held back and replays on every port, and
  // SELECT_STATUS against the bench's count at each read
  task automatic test_select_load_count();
    localparam int unsigned Log2 = 8;
    int unsigned replays = 0;
    int unsigned held_cycles = 0;
    bit counting = 1'b1;
    select_program(1'b1, Log2, 90, 180, ModerateReset, SevereReset, PolicyReset);
    host.sink.ready_percent = 40;
    host.sink.max_stall = 30;
    for (int p = 0; p < NumTorusPorts; p++) begin
      bfm[p].check_crc = 1'b0;
      to_neighbour[p].set_error_rate(30, 10000);
    end
    fork
      run_random_load(100);
      while (counting) begin
        @(posedge clock_if.clk);
        if (node.eject_if.req.tvalid === 1'b1 && node.eject_if.rsp.tready !== 1'b1) held_cycles++;
      end
    join_none
    cycles(2 << Log2);
    for (int i = 0; i < 80; i++) begin
      cycles(random.range(50, 400));
      check_load($sformatf("read %0d", i));
    end
    load_running = 1'b0;
    counting = 1'b0;
    for (int p = 0; p < NumTorusPorts; p++) to_neighbour[p].set_error_rate(0, 10000);
    host.sink.ready_percent = 100;
    host.sink.max_stall = 12;
    wait_delivered(20000);
    check_load("after the traffic");
    for (int p = 0; p < NumTorusPorts; p++) replays += monitor[p].tx_replayed_flits;
    $display("MEASURED select_load_replayed_flits=%0d eject_held_cycles=%0d", replays, held_cycles);
    if (replays == 0 || held_cycles == 0) $fatal(1, "no replay or no ejection backpressure");
  endtask

  // bursts of exactly one below and exactly on each threshold, each followed by a window
  task automatic test_select_threshold();
    localparam int unsigned Log2 = 9;
    localparam int unsigned Medium = 45;
    localparam int unsigned High = 90;
    int unsigned counts[4] = '{Medium - 1, Medium, High - 1, High};
    int unsigned classes[4] = '{0, 1, 1, 2};
    longint unsigned from;
    longint unsigned to;
    longint unsigned opened;
    select_program(1'b1, Log2, Medium, High, ModerateReset, SevereReset, PolicyReset);
    cycles(2 << Log2);
    foreach (counts[i]) begin
      exact_burst(counts[i], from, to);
      wait_mid_interval();
      check_load($sformatf("after a burst of %0d", counts[i]));
      select_open(opened);
      if (opened >= to + interval_length()) $fatal(1, "the window opened an interval late");
      if (expected_choices[0][3:2] != classes[i])
        $fatal(1, "the bench's count gave class %0d", expected_choices[0][3:2]);
      check_choices($sformatf("after a burst of %0d", counts[i]));
      select_close();
      wait_delivered();
      kept_events.delete();
    end
  endtask

  // drained packets leave again after the commit as reinjected ones
  task automatic expect_reinjected_drains(ref int unsigned drained[$]);
    sent_record_t record;
    foreach (drained_ids[i]) begin
      if (records.exists(drained_ids[i])) begin
        record = records[drained_ids[i]];
        record.in_port = PortNode;
        record.word.epoch = EpochWidth'(active_epoch + 1);
        record.word.misroute = '0;
        record.word.escape = 1'b0;
        record.word.phase_down = 1'b0;
        record.word.reinjected = 1'b1;
        record.escape_decision = -1;
        records[drained_ids[i]] = record;
      end
      drained.push_back(drained_ids[i]);
    end
    drained_ids.delete();
  endtask

  // first beat of the last frame taken before a cycle
  function automatic longint unsigned last_frame_taken(const ref agr_tb_packet packets[$],
                                                       input longint unsigned from,
                                                       input longint unsigned to);
    longint unsigned last = 0;
    foreach (packets[i])
      if (packets[i].first_accept_cycle >= from && packets[i].first_accept_cycle < to &&
          packets[i].first_accept_cycle > last)
        last = packets[i].first_accept_cycle;
    return last;
  endfunction

  // cycle the last control flit was on the receive interface of the port
  function automatic longint last_control_arrival(int unsigned port);
    for (int i = monitor[port].rx_heads.size() - 1; i >= 0; i--)
      if (monitor[port].rx_heads[i].vc == VcControl) return longint'(monitor[port].rx_heads[i].cycle);
    return -1;
  endfunction

  // A window opens in ud-sel and a rise of severity switches it into +into (fa-sel, static or
  // throttle)
  task automatic test_select_rise();
    localparam int unsigned Log2 = 9;
    string into_name;
    agr_protocol_e into;
    agr_tb_packet fillers[$];
    agr_tb_packet before_rise[$];
    agr_tb_packet after_rise[$];
    agr_tb_packet frames[$];
    int unsigned drained[$];
    int unsigned blocked;
    int unsigned escape;
    int unsigned policy;
    int unsigned target;
    longint unsigned opened;
    longint raised;
    longint switched;
    longint unsigned closed;
    longint unsigned span;
    int unsigned rate = 10;
    int unsigned burst = 3;
    int unsigned taken;
    if (!$value$plusargs("into=%s", into_name)) into_name = "fa-sel";
    into = into_name == "static" ? ProtocolStatic : into_name == "throttle" ? ProtocolThrottle :
        ProtocolFaSel;
    policy = 0;
    for (int c = 0; c < 3; c++)
      policy |= (32'(ProtocolUdSel) | (32'(into) << 2) | (32'(into) << 4)) << (6 * c);
    select_program(1'b1, Log2, 100000, 200000, ModerateReset, SevereReset, policy);
    host.apb.write(RegThrottle, (burst << 16) | rate);
    find_escape_pair(blocked, escape);
    target = neighbour(blocked == PortXPlus ? PortYMinus : PortXPlus);
    host.apb.write(RegBlockedTimeout, 32'hFFFF);
    block_port(blocked, VcAdaptive0, '{(blocked + 1) % 6, (blocked + 2) % 6, (blocked + 3) % 6},
               fillers);
    host.apb.write(RegBlockedTimeout, 32'd32);
    host.source.gap_percent = 0;
    wait_mid_interval();
    select_open(opened);
    check_choices("at the opening");

    // heads that time out in ud-sel wait, and frames are taken freely
    for (int q = 0; q < NumTorusPorts; q++)
      if (q != blocked)
        before_rise.push_back(neighbour_packet(q, neighbour(blocked), VcAdaptive2, 3,
                                               misroute_limit));
    if (into != ProtocolFaSel) for (int i = 0; i < 400; i++) frames.push_back(host_packet(target, 1));
    cycles(100);
    if (drained_ids.size() != 0) fail($sformatf("%0d packets drained in ud-sel", drained_ids.size()));
    foreach (before_rise[i])
      if (head_sent(before_rise[i].id)) fail($sformatf("%s left", before_rise[i].describe()));
    if (into != ProtocolFaSel && frames_taken(frames, opened, current_cycle) < 60)
      fail($sformatf("%0d frames taken in 100 cycles of ud-sel",
                     frames_taken(frames, opened, current_cycle)));

    // the rise
    select_notices(ModerateReset - window_notices);
    raised = last_control_arrival(PortXMinus);
    check_choices($sformatf("after the switch into %s", into_name));
    if (into == ProtocolFaSel) begin
      // a channel of their own, so that each reaches the front and times out after the switch
      for (int q = 0; q < NumTorusPorts; q++)
        if (q != blocked)
          after_rise.push_back(neighbour_packet(q, neighbour(blocked), VcAdaptive1, 3,
                                                misroute_limit));
      cycles(150);
      foreach (after_rise[i])
        if (!listed(drained_ids, after_rise[i].id))
          fail($sformatf("%s timed out after the switch into fa-sel and was not drained",
                         after_rise[i].describe()));
    end else if (into == ProtocolStatic) begin
      cycles(100);
      foreach (before_rise[i])
        if (!listed(drained_ids, before_rise[i].id))
          fail($sformatf("%s, waiting at the switch into static, was not drained",
                         before_rise[i].describe()));
      taken = frames_taken(frames, raised + SwitchBound, current_cycle);
      $display("MEASURED select_static_frames_after_switch=%0d", taken);
      if (taken != 0) fail($sformatf("%0d frames taken after the switch into static", taken));

      // Both choices are logged in the cycle they come into force, and the opening's is the
      // cycle the controller opens the window, which places the switch on the bench's cycles.
      // The injection input acts one cycle after it.
      if (choice_events.size() == 2) begin
        switched = longint'(choice_events[1].time_stamp) - longint'(choice_events[0].time_stamp) +
            longint'(opened) - 1;
        $display("MEASURED select_static_switch_after_notice=%0d last_frame_before_switch=%0d",
                 switched - raised, longint'(switched) -
                 longint'(last_frame_taken(frames, opened, longint'(switched) + 1)));
        if (frames_taken(frames, switched + 1, current_cycle) != 0)
          fail($sformatf("frames taken from cycle %0d, after the switch into static in %0d",
                         switched + 1, switched));
      end
    end else begin
      cycles(600);
      span = current_cycle - raised;
      taken = frames_taken(frames, raised + SwitchBound, current_cycle);
      $display("MEASURED select_throttle_frames=%0d cycles=%0d rate=%0d burst=%0d", taken, span,
               rate, burst);
      if (taken > burst + span / rate + 1 || taken + 2 < (span - SwitchBound) / rate)
        fail($sformatf("%0d frames taken in %0d cycles of throttle, rate %0d burst %0d", taken,
                       span, rate, burst));
    end

    expect_reinjected_drains(drained);
    select_close();
    closed = current_cycle;
    bfm[blocked].hold_buffer = 1'b0;
    wait_delivered(20000);
    if (into == ProtocolStatic && frames_taken(frames, closed, current_cycle) == 0)
      fail("injection did not resume after the window");
  endtask

  // heavy load before the window and none in it: a rise in the window keeps the class of the
  // opening, and the next window takes the new load
  task automatic test_select_load_held();
    localparam int unsigned Log2 = 8;
    longint unsigned opened;
    select_program(1'b1, Log2, 40, 100, ModerateReset, SevereReset, rotated_policy(2));
    fork
      run_load(150);
    join_none
    cycles(3 << Log2);
    wait_mid_interval();
    select_open(opened);
    check_choices("at the opening under load");
    load_running = 1'b0;
    wait_delivered();
    cycles(3 << Log2);
    check_load("with the load gone");
    select_notices(ModerateReset - window_notices);
    check_choices("after the load fell");
    select_close();
    cycles(2 << Log2);
    wait_mid_interval();
    select_open(opened);
    check_choices("in the next window");
    select_close();
  endtask

  // Windows opened from zero to four cycles after the last cycle of an interval that holds a
  // burst above the high threshold, after an empty one. The burst's class belongs to a window
  // that opens three or more cycles after it ends, and the empty interval's to an earlier one.
  task automatic test_select_boundary();
    localparam int unsigned Log2 = 8;
    localparam int unsigned Burst = 45;
    longint unsigned opened;
    longint unsigned pushed;
    longint unsigned from;
    longint unsigned to;
    longint unsigned target;
    int delay;
    int offset;
    int hits[5] = '{0, 0, 0, 0, 0};
    select_program(1'b1, Log2, 20, 40, ModerateReset, SevereReset, PolicyReset);
    cycles(2 << Log2);

    // delay from the notice's push to the controller's opening, at zero load
    wait_mid_interval();
    pushed = current_cycle;
    select_open(opened);
    delay = int'(opened - 1 - pushed);
    $display("MEASURED select_push_to_open=%0d", delay);
    check_choices("at the calibration window");
    select_close();
    wait_delivered();

    for (int trial = 0; trial < 10; trial++) begin
      offset = trial % 5;
      from = next_interval_start();
      to = from + interval_length();
      while (current_cycle < from + 4) cycles(1);
      for (int i = 0; i < Burst; i += MaxPacketFlits)
        void'(host_packet(neighbour(i / MaxPacketFlits % NumTorusPorts), MaxPacketFlits));
      wait_delivered();
      target = to - 1 + longint'(offset) - longint'(delay);
      if (current_cycle >= target) $fatal(1, "the burst took the whole interval");
      while (current_cycle < target) cycles(1);
      select_open(opened);
      if (load.count(here_id, from, to) != Burst)
        $fatal(1, "%0d flits in the burst interval", load.count(here_id, from, to));
      $display("[%0d] window opened %0d cycles after the burst interval ended", current_cycle,
               longint'(opened) - 1 - longint'(to - 1));
      if (longint'(opened) - 1 - longint'(to - 1) >= 0 && longint'(opened) - 1 - longint'(to - 1) < 5)
        hits[longint'(opened) - 1 - longint'(to - 1)]++;
      check_choices($sformatf("opened %0d cycles after an interval ended",
                              longint'(opened) - 1 - longint'(to - 1)));
      select_close();
      wait_delivered();
      kept_events.delete();
    end
    $display("MEASURED select_boundary_openings=%p", hits);
    foreach (hits[i]) if (hits[i] == 0) fail($sformatf("no window opened %0d cycles after an interval", i));
  endtask

  // A policy write whose access phase falls from four cycles before to one cycle after the
  // cycle the window opens. It applies to that window when its access phase is two or more
  // cycles before the opening, and to the next window otherwise.
  task automatic test_select_write_edge();
    localparam int unsigned Log2 = 9;
    int unsigned old_policy = rotated_policy(0);
    int unsigned new_policy = rotated_policy(1);
    longint unsigned opened;
    longint unsigned pushed;
    longint unsigned controller_open;
    int delay;
    int offset;
    int target;
    int correction = 0;
    int seen_offsets[int];
    logic [31:0] unused;
    bit error;
    select_program(1'b1, Log2, 1000, 2000, ModerateReset, SevereReset, old_policy);
    cycles(2 << Log2);
    wait_mid_interval();
    pushed = current_cycle;
    select_open(opened);
    delay = int'(opened - 1 - pushed);
    check_choices("at the calibration window");
    select_close();

    // each offset is aimed at until it is seen, with the aim corrected by the last miss, because
    // the notice's arrival can move by a cycle
    for (int trial = 0; trial < 20 && seen_offsets.size() < 6; trial++) begin
      target = -4;
      while (seen_offsets.exists(target)) target++;
      offset = target - correction;
      host.apb.write(ProtocolPolicyAddr, 32'(old_policy));
      select_policy = old_policy;
      cycles(50);
      wait_mid_interval();
      pushed = current_cycle;
      fork
        select_open(opened);
        begin
          // the setup phase one cycle before the access phase
          cycles(delay + offset - 1 > 0 ? delay + offset - 1 : 0);
          host.apb.transfer(1'b1, ProtocolPolicyAddr, 32'(new_policy), unused, error, '1, 1'b1);
        end
      join
      controller_open = opened - 1;
      correction = int'(longint'(policy_write_cycle) - longint'(controller_open)) - offset;
      offset = int'(longint'(policy_write_cycle) - longint'(controller_open));
      if (offset >= -4 && offset <= 1) seen_offsets[offset] = 1;
      if (offset <= -2) begin
        // the write was in time, so the model's choice takes the new policy
        expected_choices.delete();
        expected_epochs.delete();
        expected_causes.delete();
        void'(agr_model_window_latch(int'(here_id), int'(select_medium), int'(select_high),
                                     int'(select_moderate), int'(select_severe), int'(new_policy)));
        expect_choice(agr_model_window_open(int'(here_id), load.last_count(here_id, opened - 3),
                                            1, 0, 1));
      end
      $display("[%0d] policy written %0d cycles from the opening", current_cycle, offset);
      check_choices($sformatf("policy written %0d cycles from the opening", offset));
      host.apb.read_expect(ProtocolPolicyAddr, new_policy);
      select_close();

      // the next window takes the new policy in every case
      select_policy = new_policy;
      cycles(50);
      wait_mid_interval();
      select_open(opened);
      check_choices($sformatf("in the window after a write %0d cycles from an opening", offset));
      select_close();
    end
    for (int o = -4; o <= 1; o++)
      if (!seen_offsets.exists(o)) fail($sformatf("no policy write %0d cycles from an opening", o));
  endtask

  // A second notice of the window's epoch counted from two cycles before to one cycle after the
  // access phase of the commit that closes the window. The bank swaps on the edge that ends the
  // access phase, which is the window's last cycle. Counted before it, the notice raises the
  // severity (moderate threshold 2) and the choice is in force in the last cycle. Counted in it,
  // it changes nothing, and after it the window is closed and its epoch is no longer ahead. The
  // next window's count starts from zero in every case.
  task automatic test_select_commit_edge();
    localparam int unsigned Log2 = 9;
    longint unsigned opened;
    longint unsigned pushed;
    longint unsigned arrival;
    longint unsigned counted;
    longint unsigned committed;
    int push_to_arrival;
    int record_delay;
    int step;
    int target;
    int offset;
    int correction = 0;
    int choice;
    int seen_offsets[int];
    logic [31:0] unused;
    bit error;
    select_program(1'b1, Log2, 1000, 2000, 2, SevereReset, rotated_policy());
    cycles(2 << Log2);
    for (int trial = 0; trial < 16 && seen_offsets.size() < 4; trial++) begin
      target = -2;
      while (seen_offsets.exists(target)) target++;
      wait_mid_interval();
      pushed = current_cycle;
      select_open(opened);
      arrival = longint'(last_control_arrival(PortXMinus));
      push_to_arrival = int'(arrival - pushed);
      // the opener is counted one cycle after it is recorded and the window opens one after that
      record_delay = int'(opened - 1 - 2 - arrival);
      check_choices("at the opening");
      void'(agr_model_build(int'(active_epoch + 1)));
      host.tables.load(active_epoch + 1);
      cycles(20);

      // the commit's access phase so that the notice counts offset cycles after it
      step = push_to_arrival + record_delay + 1 - (target - correction);
      fork
        void'(push_notice(PortXMinus, next_notice++, active_epoch + 1));
        begin
          cycles(step - 1 > 0 ? step - 1 : 0);
          host.apb.transfer(1'b1, RegCommit, 32'(active_epoch + 1), unused, error, '1, 1'b1);
        end
      join
      void'(agr_model_node_commit(int'(here_id), int'(active_epoch + 1)));
      active_epoch++;
      commit_cycle = current_cycle;
      window_epochs = 0;
      wait_window(1'b0);
      $display("[%0d] window closed %0d cycles after the commit's access phase", current_cycle,
               longint'(window_edge_cycle) - 1 - longint'(commit_write_cycle));
      cycles(10);
      arrival = longint'(last_control_arrival(PortXMinus));
      counted = arrival + record_delay + 1;
      committed = commit_write_cycle;
      offset = int'(longint'(counted) - longint'(committed));
      correction = offset - (target - correction);
      if (offset >= -2 && offset <= 1) seen_offsets[offset] = 1;
      $display("[%0d] second notice counted %0d cycles from the commit's access phase",
               current_cycle, offset);
      if (offset < 0) begin
        window_notices++;
        choice = agr_model_window_event(int'(here_id), int'(window_notices), 0, 1);
        if (choice >= 0) expect_choice(choice);
      end
      check_choices($sformatf("notice counted %0d cycles from the commit", offset));

      // the next window from zero
      wait_mid_interval();
      select_open(opened);
      check_choices($sformatf("in the window after a notice %0d cycles from a commit", offset));
      select_close();
    end
    for (int o = -2; o <= 1; o++)
      if (!seen_offsets.exists(o)) fail($sformatf("no notice counted %0d cycles from a commit", o));
  endtask

  // two notices back to back on one port raise the severity in consecutive cycles, each rise
  // logged and in force one cycle after the one before
  task automatic test_select_two_rises();
    longint unsigned opened;
    int choice;
    select_program(1'b1, 9, 1000, 2000, 2, 3, rotated_policy());
    cycles(2 << 9);
    wait_mid_interval();
    select_open(opened);
    check_choices("at the opening");
    void'(push_notice(PortXMinus, next_notice++, active_epoch + 1));
    void'(push_notice(PortXMinus, next_notice++, active_epoch + 1));
    for (int i = 0; i < 2; i++) begin
      window_notices++;
      choice = agr_model_window_event(int'(here_id), int'(window_notices), 0, 1);
      if (choice >= 0) expect_choice(choice);
    end
    check_choices("after two notices back to back");
    if (choice_events.size() == 3 &&
        choice_events[2].time_stamp - choice_events[1].time_stamp != 1)
      fail($sformatf("rises logged %0d cycles apart",
                     choice_events[2].time_stamp - choice_events[1].time_stamp));
    select_close();
  endtask

  // K written in the first cycle after a reset, so that the first interval outlasts the first
  // commit. A window opened under load before it completes takes class 0.
  task automatic test_select_first_interval();
    logic [31:0] value;
    bit error;
    longint unsigned opened;
    forget_traffic();
    void'(host.source.flush());
    reset.apply();
    scoreboard.excuse_outstanding(here_id);
    watchdog.forget_all();
    host.apb.transfer(1'b1, LoadIntervalAddr, 32'(Log2Max), value, error, '1, 1'b1);
    if (error || host.apb.last_wait_states != 1)
      fail($sformatf("LOAD_INTERVAL write in the first cycle after reset: pslverr %0d, %0d waits",
                     error, host.apb.last_wait_states));
    configure();
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].far_heartbeat = 32;
    wait_links_up();
    select_program(1'b1, Log2Max, 10, 20, ModerateReset, SevereReset, rotated_policy());
    fork
      run_load(100);
    join_none
    cycles(3000);
    check_load("before the first interval completes");
    select_open(opened);
    if (load.last_count(here_id, opened) >= 0)
      $fatal(1, "the first interval completed before the window opened");
    check_choices("before the first interval completes");
    load_running = 1'b0;
    select_close();
    wait_delivered();
  endtask

  // intervals ended by changes of K under steady traffic, each checked against the bench
  task automatic test_select_change_k();
    int unsigned lengths[$] = '{8, 12, 9, 4, 11, 9, 20};
    longint unsigned opened;
    select_program(1'b1, 10, 200, 400, ModerateReset, SevereReset, PolicyReset);
    fork
      run_load(160);
    join_none
    cycles(3 << 10);
    foreach (lengths[i]) begin
      check_load($sformatf("before K is written with %0d", lengths[i]));
      host.apb.write(LoadIntervalAddr, 32'(lengths[i]));
      cycles(random.range(20, 200));
      check_load($sformatf("soon after K was written with %0d", lengths[i]));
      cycles((2 << load.log2_length(here_id)) + random.range(0, 300));
      check_load($sformatf("with K written with %0d", lengths[i]));
    end
    // a write inside a window acts from the cycle after the window's first closed cycle
    host.apb.write(LoadIntervalAddr, 32'd9);
    select_log2 = 9;
    cycles(2 << 9);
    wait_mid_interval();
    select_open(opened);
    check_choices("after changes of K");
    host.apb.write(LoadIntervalAddr, 32'd8);
    for (int i = 0; i < 3; i++) begin
      cycles(random.range(200, 500));
      check_load($sformatf("in a window after K was written with 8, read %0d", i));
    end
    if (load.log2_length(here_id) != 9) fail("the bench took K of 8 inside the window");
    select_close();
    cycles(random.range(20, 100));
    check_load("after the window that K was written in");
    cycles(3 << 8);
    check_load("after the window, with K at 8");
    load_running = 1'b0;
    wait_delivered();
  endtask

  // settings written inside a window act only from the next window on, the manual setting
  // included
  task automatic test_select_latched();
    longint unsigned opened;
    int unsigned first_policy = rotated_policy(0);
    int unsigned second_policy = rotated_policy(1);
    select_program(1'b1, 9, 1000, 2000, ModerateReset, SevereReset, first_policy);
    cycles(2 << 9);
    wait_mid_interval();
    select_open(opened);
    check_choices("in the first window");

    // thresholds that would raise the severity and the class at once, another policy and the
    // manual setting, all written in the window
    host.apb.write(SeverityThresholdAddr, (32'd2 << 8) | 32'd1);
    host.apb.write(ProtocolPolicyAddr, 32'(second_policy));
    host.apb.write(LoadMediumAddr, 32'd0);
    host.apb.write(LoadHighAddr, 32'd0);
    host.apb.write(RegProtocol, 32'(ProtocolFaSel));
    select_notices(ModerateReset - window_notices);
    check_choices("after a rise with new settings written");
    select_close();

    // the manual setting, latched at the next opening: no choice, the programmed protocol
    select_auto = 1'b0;
    cycles(200);
    select_open(opened);
    cycles(20);
    collect_events();
    if (choice_events.size() != 0)
      fail($sformatf("%0d choices in a manual window", choice_events.size()));
    host.apb.read_expect(RegWindow, 32'(ProtocolFaSel) << 4, 32'h30);
    select_close();

    // automatic again, with the thresholds and policy written in the first window
    select_program(1'b1, 9, 0, 0, 1, 2, second_policy);
    cycles(2 << 9);
    wait_mid_interval();
    select_open(opened);
    check_choices("in the window after the writes");
    select_close();
  endtask

  // a reset in the middle of a window that has switched, a read in the first cycle after it, and
  // selection after the first commit with the settings of reset
  task automatic test_select_reset();
    logic [31:0] value;
    bit error;
    longint unsigned opened;
    select_program(1'b1, 8, 10, 20, 1, 2, rotated_policy());
    fork
      run_load(60);
    join_none
    cycles(3 << 8);
    wait_mid_interval();
    select_open(opened);
    select_notices(2);
    check_choices("before the reset");
    load_running = 1'b0;
    cycles(random.range(1, 40));
    forget_traffic();
    void'(host.source.flush());
    reset.apply();
    scoreboard.excuse_outstanding(here_id);
    watchdog.forget_all();
    host.apb.transfer(1'b0, SelectStatusAddr, '0, value, error, '1, 1'b1);
    if (error || host.apb.last_wait_states != 1 || value != 32'h0)
      fail($sformatf("SELECT_STATUS 0x%08h, pslverr %0d, %0d waits in the first cycle after reset",
                     value, error, host.apb.last_wait_states));
    host.apb.read_expect(ProtocolPolicyAddr, PolicyReset);
    host.apb.read_expect(LoadIntervalAddr, Log2Reset);
    host.apb.read_expect(LoadMediumAddr, MediumReset);
    host.apb.read_expect(LoadHighAddr, HighReset);
    host.apb.read_expect(SeverityThresholdAddr, (32'(SevereReset) << 8) | ModerateReset);
    host.apb.read_expect(RegProtocol, 32'(ProtocolUdSel));
    choice_events.delete();
    collect_events();
    if (choice_events.size() != 0)
      fail($sformatf("%0d choices logged across the reset", choice_events.size()));
    window_epochs = 0;
    configure();
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].far_heartbeat = 32;
    wait_links_up();
    host.apb.write(RegProtocol, ProtocolAutoBit);
    host.apb.write(RegResendTimeout, 32'd0);
    select_auto = 1'b1;
    select_log2 = Log2Reset;
    select_medium = MediumReset;
    select_high = HighReset;
    select_moderate = ModerateReset;
    select_severe = SevereReset;
    select_policy = PolicyReset;
    fork
      run_load(300);
    join_none
    cycles(3 << Log2Reset);
    check_load("after reset");
    wait_mid_interval();
    select_open(opened);
    check_choices("in the first window after reset");
    load_running = 1'b0;
    select_close();
    wait_delivered();
  endtask

  // K keeps its reset value, so the first interval after reset runs from the first cycle after
  // reset F to L = F + 1023. No user flit can leave before the first commit, which takes longer
  // than that, so zero thresholds stand in for a count: the class is 0 until L + 2 and 2 from
  // then on. Reads are placed at L + 1 after one reset and at L + 2 after another. Traffic then
  // leaves in the cycles around the end of a later interval at the same K, whose bounds follow
  // from F only, and the counts on either side of it must match the bench's.
  task automatic test_select_reset_interval();
    localparam int unsigned Lead = 160;
    localparam int unsigned Tail = 120;
    longint unsigned length = longint'(1) << Log2Reset;
    longint unsigned first;
    longint unsigned last;
    longint unsigned boundary;
    longint unsigned stop;
    int unsigned step = 0;
    logic [31:0] value;

    for (int pass = 0; pass < 2; pass++) begin
      forget_traffic();
      void'(host.source.flush());
      reset.apply();
      scoreboard.excuse_outstanding(here_id);
      watchdog.forget_all();
      first = reset.release_cycle + 2;
      last = first + length - 1;
      if (load.log2_length(here_id) != Log2Reset || load.interval_start(here_id, last) != first)
        $fatal(1, "the bench does not take the first interval from cycle %0d", first);
      host.apb.write(LoadMediumAddr, 32'd0);
      host.apb.write(LoadHighAddr, 32'd0);
      select_medium = 0;
      select_high = 0;
      while (current_cycle < last - 12) cycles(1);
      read_status_at(last - 3 + pass, value);
      check_status($sformatf("read in cycle L - %0d", 3 - pass), value, 1'b1, first, last + 1);
      read_status_at(last - 1 + pass, value);
      check_status($sformatf("read in cycle L %0d", pass - 1), value, 1'b1, first, last + 1);
      read_status_at(last + 1 + pass, value);
      check_status($sformatf("read in cycle L + %0d", pass + 1), value, pass == 0, first,
                   last + 1);
      read_status_at(last + 4, value);
      check_status("read in cycle L + 4", value, 1'b0, first, last + 1);
    end

    configure();
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].far_heartbeat = 32;
    wait_links_up();
    host.apb.write(LoadMediumAddr, 32'd1);
    host.apb.write(LoadHighAddr, 32'd2);
    select_medium = 1;
    select_high = 2;
    $display("MEASURED select_reset_bring_up=%0d", current_cycle - first);

    // the first interval end at least Lead cycles ahead
    boundary = last;
    while (boundary < current_cycle + Lead + 20) boundary += length;
    if (load.interval_start(here_id, boundary + 1) != boundary + 1)
      $fatal(1, "the bench does not end an interval in cycle %0d", boundary);

    // host packets to neighbours and neighbours' packets to this node, about one flit a cycle
    // at each interface from Lead cycles before the boundary to Tail cycles after it
    host.source.gap_percent = 0;
    host.sink.ready_percent = 100;
    while (current_cycle < boundary - Lead) cycles(1);
    stop = boundary + Tail;
    while (current_cycle < stop) begin
      void'(host_packet(neighbour(step % NumTorusPorts), MaxPacketFlits));
      void'(neighbour_packet(step % NumTorusPorts, here_id, VcAdaptive0 + step % 3,
                             MaxPacketFlits));
      step++;
      cycles(MaxPacketFlits - 1);
    end
    wait_delivered();
    $display("MEASURED select_reset_boundary_flits=%0d,%0d interval_flits=%0d,%0d",
             load.count(here_id, boundary, boundary + 1),
             load.count(here_id, boundary + 1, boundary + 2),
             load.count(here_id, boundary + 1 - length, boundary + 1),
             load.count(here_id, boundary + 1, boundary + 1 + length));
    if (load.count(here_id, boundary, boundary + 1) == 0 ||
        load.count(here_id, boundary + 1, boundary + 2) == 0)
      fail($sformatf("no flit left in cycle %0d or %0d, the last and first of two intervals",
                     boundary, boundary + 1));

    // each interval once it has ended, away from its boundaries
    while (current_cycle < boundary + length / 2) cycles(1);
    host.apb.read(SelectStatusAddr, value);
    check_status("read after the interval that ends at the boundary", value, 1'b0,
                 boundary + 1 - length, boundary + 1);
    while (current_cycle < boundary + length + length / 2) cycles(1);
    host.apb.read(SelectStatusAddr, value);
    check_status("read after the interval that starts at the boundary", value, 1'b0,
                 boundary + 1, boundary + 1 + length);
  endtask

  // a SELECT_STATUS read whose access phase is in the given cycle
  task automatic read_status_at(longint unsigned access, output logic [31:0] value);
    bit error;
    if (current_cycle + 1 > access) $fatal(1, "cycle %0d is already past", access);
    while (current_cycle + 1 < access) cycles(1);
    host.apb.transfer(1'b0, SelectStatusAddr, '0, value, error, '1, 1'b1);
    @(negedge clock_if.clk);
    if (error || load_read_cycle != access)
      fail($sformatf("SELECT_STATUS read meant for cycle %0d had its access phase in cycle %0d",
                     access, load_read_cycle));
  endtask

  // SELECT_STATUS against the bench's count of cycles from to to - 1, or against reset values
  // before the first interval is measured
  function automatic void check_status(string when, logic [31:0] value, bit unmeasured,
                                       longint unsigned from, longint unsigned to);
    int expected = unmeasured ? 0 : int'(load.count(here_id, from, to));
    int expected_class = unmeasured ? 0 : agr_model_load_class(expected, int'(select_medium),
                                                                  int'(select_high));
    if (value[LoadCountWidth-1:0] != expected[LoadCountWidth-1:0] ||
        value[21:20] != expected_class[1:0] || value[31] != !unmeasured)
      fail($sformatf("%s: SELECT_STATUS 0x%08h, expected count %0d class %0d measured %0d (cycles %0d to %0d)",
                     when, value, expected, expected_class, !unmeasured, from, to - 1));
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all_ports";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    agr_tb_random::base_seed = seed;
    random = new("single");
    misroute_limit = 2;

    here = '{z: CoordWidth'(HereZ), y: CoordWidth'(HereY), x: CoordWidth'(HereX)};
    dim_last = '{
        z: CoordWidth'(SizeZ - 1),
        y: CoordWidth'(SizeY - 1),
        x: CoordWidth'(SizeX - 1)
    };
    here_id = int'(here);
    void'(agr_model_reset(SizeX, SizeY, SizeZ));

    clock = new(clock_if);
    watchdog = new("single", 400_000);
    watchdog.age_limit = 10_000;
    scoreboard = new("single", watchdog);
    cut_tracker = new("single");
    env = new("single", "host", "", here, dim_last, node.reset_if, node.apb_if, node.inject_if,
              node.eject_if, node.ring_if, scoreboard);
    env.add_listener(scoreboard);
    env.add_listener(cut_tracker);
    load = new();
    env.add_listener(load);
    node.cut_tracker = cut_tracker;
    node.node_id = here_id;
    reset = env.reset;
    host = env.host;
    host.idle();
    #0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      bfm[p] = new($sformatf("neighbour%0d", p), seed * 8 + p);
      bfm[p].check_order = 1'b0;
      bfm[p].keep_sent = 1'b0;
      bfm[p].far_heartbeat = 32;
      bfm[p].heartbeat = 32;
      bfm[p].link_down_timeout = 1024;
      bfm[p].ack_timeout = 64;
      env.attach_neighbour(p, port_vif[p], neighbour_vif[p], Latency);
      to_router[p] = env.inbound[p];
      to_neighbour[p] = env.outbound[p];
      monitor[p] = env.monitor[p];
    end

    clock.start();
    fork
      watch_resets();
      reset.apply(8);
      watchdog.run(clock_if);
    join_none
    env.run_channels();
    env.run_monitors('1);
    reset.wait_released();
    host.start();
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].power_up();
    bfm_running = 1'b1;
    configure();
    wait_links_up();

    run_test();

    cycles(100);
    for (int p = 0; p < NumTorusPorts; p++)
    $display(
        "port %0d packets out per channel: %0d %0d %0d %0d %0d",
        p,
        arrivals[p][0],
        arrivals[p][1],
        arrivals[p][2],
        arrivals[p][3],
        arrivals[p][4]
    );
    for (int p = 0; p < NumTorusPorts; p++) begin
      $display("%s", bfm[p].summary());
      if (bfm[p].errors != 0) fail($sformatf("%0d errors in %s", bfm[p].errors, bfm[p].name));
    end
    env.resolve_cuts(cut_tracker);
    void'(cut_tracker.final_check());
    if (scoreboard.final_check() != 0) fail("scoreboard errors");
    if (agr_tb_pkg::failures != 0) $fatal(1, "%0d failures", agr_tb_pkg::failures);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
