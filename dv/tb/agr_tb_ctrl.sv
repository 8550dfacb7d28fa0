module agr_tb_ctrl;
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;
  import agr_tb_pkg::*;
  import agr_link_bfm_pkg::*;

  localparam agr_cfg_t Cfg = AgrDefaultCfg;
  localparam int unsigned Latency = 3;
  localparam int unsigned SizeX = 4;
  localparam int unsigned SizeY = 4;
  localparam int unsigned SizeZ = 4;
  localparam int unsigned HereX = 1;
  localparam int unsigned HereY = 2;
  localparam int unsigned HereZ = 1;
  localparam int unsigned ForwardTarget = 5;
  localparam int unsigned DeclareTarget = 6;
  localparam int unsigned LinkDownTarget = 4;
  localparam int unsigned ResendTimeout = 100;
  localparam int unsigned ResendSlack = 8;
  localparam int unsigned Settle = 80;
  localparam int unsigned CreditLoop = 2 * Latency + 9;
  localparam int unsigned MapAccessLimit = 8;

  agr_tb_clock_if clock_if ();
  agr_tb_node #(
      .Cfg(Cfg)
  ) node (
      .clk(clock_if.clk)
  );

  // neighbours
  virtual agr_tb_phy_if port_vif[NumTorusPorts];
  virtual agr_tb_phy_if neighbour_vif[NumTorusPorts];
  agr_link_bfm bfm[NumTorusPorts];
  bit bfm_running;

  typedef struct {
    longint unsigned cycle;
    agr_control_flit_t flit;
  } control_record_t;
  control_record_t control_log[NumTorusPorts][$];
  bit auto_ack[NumTorusPorts];

  // bench observations for the cover points
  bit seen_deferral;
  bit seen_queue_full;
  bit seen_owed_recorded;
  bit seen_first_looked_up;
  bit seen_row_race;

  // A neighbour modelled as a controller of the same rules, whose record entries are held by
  // its other ports until the test releases them. It defers at a full record and forwards its
  // deferred notices later as resends, to this router as well.
  int unsigned peer_port;
  bit peer_active;
  bit peer_released;
  longint unsigned peer_gap;
  agr_tb_key_t peer_record[$];
  bit peer_queued[agr_tb_key_t];
  bit peer_expected[agr_tb_key_t];
  bit peer_resend[agr_tb_key_t];
  longint unsigned peer_sent_cycle[agr_tb_key_t];
  agr_control_flit_t peer_notices[agr_tb_key_t];
  agr_tb_key_t peer_owed[$];
  bit peer_seen[agr_tb_key_t];
  int unsigned peer_recorded[agr_tb_key_t];
  agr_tb_key_t peer_acks[$];
  longint unsigned peer_last_notice;

  for (genvar p = 0; p < NumTorusPorts; p++) begin : g_port
    agr_tb_phy_if neighbour_if (.clk(clock_if.clk));

    initial begin
      port_vif[p] = node.g_port[p].phy_if;
      neighbour_vif[p] = neighbour_if;
      neighbour_if.tx = '0;
    end

    always @(posedge clock_if.clk) begin
      agr_phy_word_t word;
      if (bfm_running) begin
        bfm[p].step(neighbour_if.rx.word, 1'b0, neighbour_if.rx.los, word);
        neighbour_if.tx.word <= word;
      end
    end
  end

  // declarations by software, seen at the register port
  longint unsigned declare_cycle[NumTorusPorts];
  always @(posedge clock_if.clk) begin
    if (node.apb_if.req.psel && node.apb_if.req.penable && node.apb_if.rsp.pready && node.apb_if.req.pwrite &&
        node.apb_if.req.paddr == RegFaultDeclare)
      for (int p = 0; p < NumTorusPorts; p++)
      if (node.apb_if.req.pwdata[p]) declare_cycle[p] = current_cycle;
  end

  // far notices towards the links
  typedef struct {
    longint unsigned cycle;
    int unsigned port;
    logic [SeqWidth-1:0] seq;
  } far_record_t;
  far_record_t far_log[$];
  always @(posedge clock_if.clk) begin
    if (bfm_running)
      for (int p = 0; p < NumTorusPorts; p++)
      if (node.dut.far_notice[p] === 1'b1) far_log.push_back('{current_cycle - 1, p, node.dut.far_seq[p]});
  end

  // link map operations of the controller as the map takes them
  localparam int unsigned OpWrite = 0;
  localparam int unsigned OpRowRead = 2;
  localparam int unsigned OpOwedClear = 3;
  typedef struct {
    longint unsigned cycle;
    int unsigned kind;
    agr_node_t row;
    int unsigned port;
    bit origin;
    bit owed;
  } map_op_record_t;
  map_op_record_t map_ops[$];
  always @(posedge clock_if.clk) begin
    if (bfm_running && node.dut.u_reconfig.map_op_valid_o === 1'b1 &&
        node.dut.u_reconfig.map_op_ready_i === 1'b1)
      map_ops.push_back('{current_cycle - 1, int'(node.dut.u_reconfig.map_op_o.kind),
                          node.dut.u_reconfig.map_op_o.row, int'(node.dut.u_reconfig.map_op_o.port),
                          node.dut.u_reconfig.map_op_o.origin, node.dut.u_reconfig.map_op_o.owed});
  end

  // bench objects
  agr_tb_clock clock;
  agr_tb_reset reset;
  agr_tb_watchdog watchdog;
  agr_tb_scoreboard scoreboard;
  agr_tb_host host;
  agr_tb_phy_channel to_router[NumTorusPorts];
  agr_tb_phy_monitor monitor[NumTorusPorts];
  agr_tb_node_env env;
  agr_tb_random random;
  agr_tb_ctrl_reference reference;
  string test_name;

  agr_node_t here;
  agr_node_t dim_last;
  int unsigned here_id;
  int unsigned next_origin;

  function automatic void fail(string text);
    agr_tb_pkg::fail($sformatf("[%0d] %s", current_cycle, text));
  endfunction

  function automatic int unsigned neighbour(int unsigned port);
    return int'(agr_model_neighbor(int'(here_id), int'(port)));
  endfunction

  // control flits the neighbours accepted, answered with an acknowledgment where enabled
  // the flits of a data packet on one channel
  function automatic void packet_flits(agr_tb_packet packet, int unsigned vc,
                                       output agr_flit_t data[$]);
    agr_flit_t flit;
    data.delete();
    for (int b = 0; b < packet.length; b++) begin
      flit.poison = 1'b0;
      flit.vc = VcWidth'(vc);
      flit.data = packet.beats[b];
      flit.ftype = b == 0 ? FlitHead : (b == packet.length - 1 ? FlitTail : FlitBody);
      data.push_back(flit);
    end
  endfunction

  function automatic agr_flit_t control_flit(agr_control_flit_t control);
    agr_flit_t flit;
    flit.poison = 1'b0;
    flit.vc = VcWidth'(VcControl);
    flit.ftype = FlitHeadTail;
    flit.data = control;
    return flit;
  endfunction

  // first cycle a notice with this key was on a receive interface, 0 for a notice of this node
  function automatic longint unsigned first_arrival(agr_tb_key_t key);
    longint unsigned first = 0;
    agr_control_flit_t control;
    for (int p = 0; p < NumTorusPorts; p++)
    for (int i = 0; i < monitor[p].rx_heads.size(); i++) begin
      control = monitor[p].rx_heads[i].data;
      if (monitor[p].rx_heads[i].vc == VcControl && control.kind == ControlNotice &&
          agr_tb_notice_key(control) == key &&
          (first == 0 || monitor[p].rx_heads[i].cycle < first))
        first = monitor[p].rx_heads[i].cycle;
    end
    return first;
  endfunction

  // on every port a first send goes out oldest first among the notices queued there
  function automatic void check_notice_order(int unsigned port, agr_control_flit_t flit);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    longint unsigned arrived;
    longint unsigned other;
    bit queued = 1'b0;
    foreach (reference.queued[port][i]) if (reference.queued[port][i] == key) queued = 1'b1;
    if (!queued || reference.from_owed.exists(key)) return;
    arrived = first_arrival(key);
    if (arrived == 0) return;
    foreach (reference.queued[port][i]) begin
      if (reference.queued[port][i] == key || reference.from_owed.exists(reference.queued[port][i]))
        continue;
      other = first_arrival(reference.queued[port][i]);
      if (other != 0 && other < arrived)
        fail($sformatf("port %0d: %s (arrived in cycle %0d) sent before %s (arrived in cycle %0d)",
                       port, agr_tb_key_text(key), arrived,
                       agr_tb_key_text(reference.queued[port][i]), other));
    end
  endfunction

  function automatic void take_controls(int unsigned port);
    agr_flit_t flit;
    agr_control_flit_t control;
    agr_control_flit_t answer;
    agr_flit_t flits[$];
    while (bfm[port].received.size() != 0) begin
      flit = bfm[port].received.pop_front();
      if (flit.vc != VcControl) continue;
      control = flit.data;
      control_log[port].push_back('{current_cycle, control});
      if (control.kind == ControlNotice) check_notice_order(port, control);
      reference.sent(port, control, current_cycle);
      if (peer_active && port == peer_port) peer_take(control);
      else if (control.kind == ControlNotice && auto_ack[port]) begin
        answer = control;
        answer.kind = ControlAck;
        answer.resend = 1'b0;
        flits.delete();
        flits.push_back(control_flit(answer));
        bfm[port].push_packet(flits);
        reference.receive(port, answer, NumTorusPorts);
      end
    end
  endfunction

  always @(posedge clock_if.clk) begin
    if (bfm_running) for (int p = 0; p < NumTorusPorts; p++) take_controls(p);
  end

  // stimulus
  function automatic agr_control_flit_t notice(agr_epoch_t epoch, int unsigned origin,
                                               int unsigned origin_port,
                                               agr_fault_kind_e fault = FaultTimeout,
                                               int unsigned last_seq = 0);
    agr_control_flit_t flit = '0;
    flit.kind = ControlNotice;
    flit.epoch = epoch;
    flit.origin = NodeWidth'(origin);
    flit.origin_port = PortWidth'(origin_port);
    flit.fault = fault;
    flit.last_seq = SeqWidth'(last_seq);
    return flit;
  endfunction

  // nodes two hops away in x, so that no notice from them names a link of this node
  function automatic int unsigned distant_origin();
    agr_node_t origin;
    origin.x = CoordWidth'((HereX + 2) % SizeX);
    origin.y = CoordWidth'(next_origin % SizeY);
    origin.z = CoordWidth'((next_origin / SizeY) % SizeZ);
    next_origin++;
    return int'(origin);
  endfunction

  function automatic int unsigned far_port_of(agr_control_flit_t flit);
    for (int p = 0; p < NumTorusPorts; p++)
    if (flit.origin == NodeWidth'(neighbour(p)) && flit.origin_port == PortWidth'(p ^ 1)) return p;
    return NumTorusPorts;
  endfunction

  function automatic int unsigned accepted_seq(int unsigned port);
    return int'(bfm[port].next_seq - 1'b1);
  endfunction

  function automatic void send_control(int unsigned port, agr_control_flit_t flit);
    agr_flit_t flits[$];
    int unsigned far_port = far_port_of(flit);
    flits.push_back(control_flit(flit));
    bfm[port].push_packet(flits);
    reference.receive(port, flit, far_port, far_port < NumTorusPorts ? accepted_seq(far_port) : 0);
  endfunction

  task automatic cycles(int unsigned n);
    repeat (n) @(posedge clock_if.clk);
  endtask

  task automatic settle(int unsigned extra = Settle);
    int unsigned waited = 0;
    bit busy;
    do begin
      busy = 1'b0;
      for (int p = 0; p < NumTorusPorts; p++) if (bfm[p].queued() != 0) busy = 1'b1;
      cycles(1);
      if (++waited > 20000) $fatal(1, "neighbours still sending after %0d cycles", waited);
    end while (busy);
    cycles(extra);
  endtask

  task automatic declare(int unsigned port);
    void'(reference.declare_software(port, accepted_seq(port)));
    host.apb.write(RegFaultDeclare, 32'(1 << port));
  endtask

  task automatic set_protocol(agr_protocol_e protocol);
    reference.protocol_register = protocol;
    host.apb.write(RegProtocol, 32'(protocol));
  endtask

  task automatic commit_epoch(agr_epoch_t epoch);
    bit accepted;
    void'(agr_model_build(int'(epoch)));
    host.tables.load(int'(epoch));
    reference.begin_table(epoch);
    host.tables.commit(int'(epoch), accepted);
    if (!accepted) fail($sformatf("commit of epoch %0d refused", epoch));
    reference.commit(epoch);
  endtask

  task automatic check_window(string when);
    agr_window_t window = node.dut.window;
    logic [31:0] value;
    host.apb.read(RegWindow, value);
    if (value[0] !== reference.open || value[15:8] !== reference.pending ||
        (reference.open && value[5:4] !== reference.protocol))
      fail($sformatf("%s: WINDOW reads 0x%08h, expected open %0b protocol %0d pending %0d", when,
                     value, reference.open, reference.protocol, reference.pending));
    if (window.open !== reference.open)
      fail($sformatf("%s: window open %0b, expected %0b", when, window.open, reference.open));
    if (reference.open && window.pending !== reference.pending)
      fail($sformatf("%s: pending epoch %0d, expected %0d", when, window.pending,
                     reference.pending));
    if (reference.open && window.protocol !== reference.protocol)
      fail($sformatf("%s: window protocol %0d, expected %0d", when, window.protocol,
                     reference.protocol));
  endtask

  task automatic check_link(int unsigned port, bit up);
    logic [31:0] status;
    host.apb.read(RegLinkStatus + 16'(4 * port), status);
    if (status[0] !== up) fail($sformatf("port %0d link up %0b, expected %0b", port, status[0], up));
  endtask

  // events of the controller, with the 8-bit epoch
  typedef struct {
    agr_event_kind_e kind;
    int unsigned port;
    agr_epoch_t epoch;
    int unsigned info;
    int unsigned source;
  } ctrl_event_t;

  task automatic read_events(ref ctrl_event_t events[$]);
    logic [31:0] count;
    logic [31:0] word;
    host.apb.read(RegEventCount, count);
    for (int i = 0; i < int'(count[6:0]); i++) begin
      host.apb.read(RegEventData, word);
      events.push_back('{agr_event_kind_e'(word[3:0]), word[6:4], word[15:8], word[22:16],
                         word[28:24]});
      host.apb.write(RegEventPop, 32'h0);
    end
  endtask

  function automatic int unsigned count_sent(int unsigned port, agr_control_kind_e kind,
                                             agr_tb_key_t key);
    int unsigned count = 0;
    for (int i = 0; i < control_log[port].size(); i++)
    if (control_log[port][i].flit.kind == kind && agr_tb_notice_key(control_log[port][i].flit) == key) count++;
    return count;
  endfunction

  function automatic longint unsigned rx_cycle(int unsigned port, agr_control_flit_t flit);
    for (int i = 0; i < monitor[port].rx_heads.size(); i++)
    if (monitor[port].rx_heads[i].vc == VcControl &&
        monitor[port].rx_heads[i].data == FlitWidth'(flit))
      return monitor[port].rx_heads[i].cycle;
    return 0;
  endfunction

  function automatic longint unsigned tx_cycle(int unsigned port, agr_control_flit_t flit);
    for (int i = 0; i < monitor[port].tx_heads.size(); i++)
    if (monitor[port].tx_heads[i].vc == VcControl &&
        monitor[port].tx_heads[i].data == FlitWidth'(flit))
      return monitor[port].tx_heads[i].cycle;
    return 0;
  endfunction

  function automatic agr_control_flit_t own_notice(agr_epoch_t epoch, int unsigned port,
                                                   agr_fault_kind_e fault);
    return notice(epoch, here_id, port, fault);
  endfunction

  function automatic bit sent_key(int unsigned port, agr_tb_key_t key);
    return count_sent(port, ControlNotice, key) != 0;
  endfunction

  function automatic agr_control_flit_t logged_notice(int unsigned port, agr_tb_key_t key);
    for (int i = 0; i < control_log[port].size(); i++)
    if (control_log[port][i].flit.kind == ControlNotice && agr_tb_notice_key(control_log[port][i].flit) == key)
      return control_log[port][i].flit;
    return '0;
  endfunction

  // tests
  task automatic test_forward();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    agr_control_flit_t flit = notice(1, distant_origin(), 2);
    longint unsigned arrival;
    longint unsigned departure;
    send_control(in_port, flit);
    settle();
    check_window("after a new notice");
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (count_sent(p, ControlNotice, agr_tb_notice_key(flit)) != (p == in_port ? 0 : 1))
        fail($sformatf("port %0d sent the notice %0d times", p,
                       count_sent(p, ControlNotice, agr_tb_notice_key(flit))));
      if (count_sent(p, ControlAck, agr_tb_notice_key(flit)) != (p == in_port ? 1 : 0))
        fail($sformatf("port %0d sent %0d acknowledgments", p,
                       count_sent(p, ControlAck, agr_tb_notice_key(flit))));
    end
    arrival = rx_cycle(in_port, flit);
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == in_port) continue;
      departure = tx_cycle(p, flit);
      if (arrival == 0 || departure == 0) continue;
      $display("MEASURED ctrl forward port %0d to %0d: %0d cycles (target %0d)", in_port, p,
               departure - arrival, ForwardTarget);
      if (departure - arrival != ForwardTarget)
        fail($sformatf("notice from port %0d left port %0d after %0d cycles", in_port, p,
                       departure - arrival));
    end
  endtask

  // later copies from a neighbour are resends, and the entry may be freed by then, so they
  // are found in the map
  task automatic test_duplicate();
    int unsigned first_port = random.range(0, NumTorusPorts - 1);
    int unsigned other_port = (first_port + 3) % NumTorusPorts;
    agr_control_flit_t flit = notice(1, distant_origin(), 4);
    send_control(first_port, flit);
    settle();
    send_control(first_port, resend_of(flit));
    settle();
    send_control(other_port, resend_of(flit));
    settle();
    for (int p = 0; p < NumTorusPorts; p++)
    if (count_sent(p, ControlNotice, agr_tb_notice_key(flit)) > 1)
      fail($sformatf("port %0d sent the notice %0d times", p,
                     count_sent(p, ControlNotice, agr_tb_notice_key(flit))));
    if (count_sent(first_port, ControlAck, agr_tb_notice_key(flit)) != 2)
      fail("both copies on the first port must be acknowledged");
    if (count_sent(other_port, ControlAck, agr_tb_notice_key(flit)) != 1)
      fail("the copy on another port must be acknowledged");
  endtask

  // of two copies in the same cycle the one on the lower port is the new one
  task automatic test_same_cycle();
    int unsigned lower_port = random.range(0, NumTorusPorts - 2);
    int unsigned upper_port = random.range(lower_port + 1, NumTorusPorts - 1);
    agr_control_flit_t flit = notice(1, distant_origin(), 1);
    agr_flit_t flits[$];
    flits.push_back(control_flit(flit));
    @(negedge clock_if.clk);
    bfm[lower_port].push_packet(flits);
    bfm[upper_port].push_packet(flits);
    reference.receive(lower_port, flit, NumTorusPorts);
    reference.receive(upper_port, flit, NumTorusPorts);
    settle();
    if (rx_cycle(lower_port, flit) != rx_cycle(upper_port, flit))
      fail($sformatf("copies arrived in cycles %0d and %0d, not together",
                     rx_cycle(lower_port, flit), rx_cycle(upper_port, flit)));
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (count_sent(p, ControlNotice, agr_tb_notice_key(flit)) != (p == lower_port ? 0 : 1))
        fail($sformatf("port %0d sent the notice %0d times", p,
                       count_sent(p, ControlNotice, agr_tb_notice_key(flit))));
      if (count_sent(p, ControlAck, agr_tb_notice_key(flit)) !=
          (p == lower_port || p == upper_port ? 1 : 0))
        fail($sformatf("port %0d sent %0d acknowledgments", p,
                       count_sent(p, ControlAck, agr_tb_notice_key(flit))));
    end
    check_window("after two copies");
  endtask

  // keys that differ in the origin, the origin port or the epoch alone are different notices
  task automatic test_two_origins();
    agr_control_flit_t flits[4];
    int unsigned ports[4] = '{PortXPlus, PortYMinus, PortZPlus, PortXMinus};
    flits[0] = notice(1, distant_origin(), 0);
    flits[1] = notice(1, distant_origin(), 0);
    flits[2] = notice(1, flits[0].origin, 4);
    flits[3] = notice(2, flits[0].origin, 0);
    for (int i = 0; i < 4; i++) send_control(ports[i], flits[i]);
    settle();
    for (int i = 0; i < 4; i++)
    for (int p = 0; p < NumTorusPorts; p++)
    if (p != ports[i] && count_sent(p, ControlNotice, agr_tb_notice_key(flits[i])) != 1)
      fail($sformatf("port %0d sent %s %0d times", p, agr_tb_key_text(agr_tb_notice_key(flits[i])),
                     count_sent(p, ControlNotice, agr_tb_notice_key(flits[i]))));
    check_window("after four keys");
  endtask

  task automatic test_old_epoch();
    agr_control_flit_t current = notice(0, distant_origin(), 0);
    agr_control_flit_t behind = notice(8'd255, distant_origin(), 3);
    send_control(PortZPlus, current);
    send_control(PortXMinus, behind);
    settle();
    check_window("after old notices");
    for (int p = 0; p < NumTorusPorts; p++)
    if (sent_key(p, agr_tb_notice_key(current)) || sent_key(p, agr_tb_notice_key(behind)))
      fail($sformatf("port %0d forwarded a notice of the active epoch or older", p));
  endtask

  // One neighbour holds back its acknowledgments, so 32 entries stay expected there and the
  // next notice is deferred and acknowledged. Once that neighbour acknowledges, the entries are
  // freed, and the owed path forwards the deferred notice on every live port as a resend.
  task automatic test_record_full();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned silent = (in_port + random.range(1, NumTorusPorts - 1)) % NumTorusPorts;
    agr_control_flit_t flits[$];
    agr_control_flit_t flit;
    ctrl_event_t events[$];
    int unsigned taken;
    host.apb.write(RegResendTimeout, 32'd0);
    read_events(events);
    events.delete();
    fill_record(in_port, silent, flits);
    flit = notice(2, distant_origin(), 5);
    send_control(in_port, flit);
    settle(200);
    if (reference.deferred != 1) fail("the reference did not defer the last notice");
    for (int p = 0; p < NumTorusPorts; p++)
    if (count_sent(p, ControlNotice, agr_tb_notice_key(flit)) != 0)
      fail($sformatf("port %0d forwarded a notice that found the record full", p));
    if (count_sent(in_port, ControlAck, agr_tb_notice_key(flit)) != 1)
      fail("a deferred notice was not acknowledged");
    check_window("with a full record");
    check_busy("with a full record");
    check_deferred("with a full record");
    map_expect(flit.origin, flit.origin_port, "with a deferred notice");

    release_record(silent, flits);
    if (reference.record.size() != 0 || reference.owed_recorded != 1)
      fail("the reference did not record the deferred notice from the owed path and free it");
    check_forwarded(flit, "deferred notice");
    read_events(events);
    taken = count_notice_events(events, 1);
    if (taken != Cfg.RecordDepth || count_notice_events(events, 6) != 1 ||
        count_notice_events(events, 3) != 0)
      fail($sformatf("%0d notices logged as new, %0d as deferred and %0d as refused, expected %0d, 1 and 0",
                     taken, count_notice_events(events, 6), count_notice_events(events, 3),
                     Cfg.RecordDepth));
    map_expect(flit.origin, flit.origin_port, "after the owed forward");
    check_window("after the record was freed");
    check_busy("after the record was freed");
  endtask

  task automatic test_resend();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned silent_port = (in_port + 2) % NumTorusPorts;
    agr_control_flit_t flit = notice(1, distant_origin(), 2);
    longint unsigned sends[$];
    int unsigned copy;
    host.apb.write(RegResendTimeout, ResendTimeout);
    auto_ack[silent_port] = 1'b0;
    send_control(in_port, flit);
    cycles(4 * ResendTimeout);
    for (int i = 0; i < control_log[silent_port].size(); i++)
    if (control_log[silent_port][i].flit.kind == ControlNotice &&
        agr_tb_notice_key(control_log[silent_port][i].flit) == agr_tb_notice_key(flit))
      sends.push_back(control_log[silent_port][i].cycle);
    $display("port %0d got the notice %0d times", silent_port, sends.size());
    copy = 0;
    for (int i = 0; i < control_log[silent_port].size(); i++) begin
      if (control_log[silent_port][i].flit.kind != ControlNotice ||
          agr_tb_notice_key(control_log[silent_port][i].flit) != agr_tb_notice_key(flit))
        continue;
      if (control_log[silent_port][i].flit.resend != (copy != 0))
        fail($sformatf("copy %0d to the silent neighbour carries resend %0b", copy,
                       control_log[silent_port][i].flit.resend));
      copy++;
    end
    if (sends.size() < 3) fail($sformatf("%0d sends to a silent neighbour in %0d cycles",
                                         sends.size(), 4 * ResendTimeout));
    for (int i = 1; i < sends.size(); i++) begin
      $display("MEASURED ctrl resend interval %0d cycles (time-out %0d)", sends[i] - sends[i-1],
               ResendTimeout);
      if (sends[i] - sends[i-1] > ResendTimeout + ResendSlack)
        fail($sformatf("resend %0d cycles after the previous send, time-out %0d",
                       sends[i] - sends[i-1], ResendTimeout));
    end

    // an acknowledgment ends the resends
    auto_ack[silent_port] = 1'b1;
    cycles(ResendTimeout + 2 * ResendSlack);
    sends.delete();
    for (int i = 0; i < control_log[silent_port].size(); i++)
    if (control_log[silent_port][i].flit.kind == ControlNotice &&
        agr_tb_notice_key(control_log[silent_port][i].flit) == agr_tb_notice_key(flit))
      sends.push_back(control_log[silent_port][i].cycle);
    cycles(3 * ResendTimeout);
    if (count_sent(silent_port, ControlNotice, agr_tb_notice_key(flit)) != sends.size())
      fail("resends went on after the acknowledgment");
  endtask

  // the acknowledgment reaches the router from two cycles before to two cycles after its port is
  // declared, one offset per port
  task automatic test_ack_declare();
    agr_control_flit_t flit;
    agr_control_flit_t answer;
    agr_flit_t flits[$];
    longint unsigned arrival;
    int unsigned apb_idle = host.apb.max_idle;
    host.apb.write(RegResendTimeout, ResendTimeout);
    host.apb.max_idle = 0;
    for (int round = 0; round < 5; round++) begin
      int unsigned port = round;
      int unsigned in_port = 5;
      flit = notice(1, distant_origin(), round);
      auto_ack[port] = 1'b0;
      send_control(in_port, flit);
      settle(20);
      answer = flit;
      answer.kind = ControlAck;
      flits.delete();
      flits.push_back(control_flit(answer));
      if (round < 2) begin
        automatic int unsigned declared = port;
        automatic bit done = 1'b0;
        fork
          begin
            declare(declared);
            done = 1'b1;
          end
        join_none
        cycles(2 - round);
        bfm[port].push_packet(flits);
        wait (done);
      end else begin
        bfm[port].push_packet(flits);
        cycles(round - 2);
        declare(port);
      end
      settle(2 * ResendTimeout);
      arrival = rx_cycle(port, answer);
      $display("round %0d: acknowledgment on the receive interface %0d cycles after the declaration",
               round, longint'(arrival) - longint'(declare_cycle[port]));
      if (count_sent(port, ControlNotice, agr_tb_notice_key(flit)) != 1)
        fail($sformatf("port %0d sent the notice %0d times around its declaration", port,
                       count_sent(port, ControlNotice, agr_tb_notice_key(flit))));
      check_link(port, 1'b0);
    end
    host.apb.max_idle = apb_idle;
  endtask

  task automatic test_declare();
    int unsigned port = random.range(0, NumTorusPorts - 1);
    agr_control_flit_t expected;
    longint unsigned departure;
    agr_tb_key_t key;
    key = reference.declare_software(port, accepted_seq(port));
    host.apb.write(RegFaultDeclare, 32'(1 << port));
    settle();
    expected = own_notice(1, port, FaultSoftware);
    check_window("after a declaration");
    check_link(port, 1'b0);
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == port) continue;
      if (!sent_key(p, key)) begin
        fail($sformatf("port %0d never sent the declared notice", p));
        continue;
      end
      if (logged_notice(p, key).fault != FaultSoftware)
        fail($sformatf("port %0d: notice with fault %0d", p, logged_notice(p, key).fault));
      departure = 0;
      for (int i = 0; i < monitor[p].tx_heads.size(); i++)
      if (departure == 0 && monitor[p].tx_heads[i].vc == VcControl &&
          agr_tb_notice_key(agr_control_flit_t'(monitor[p].tx_heads[i].data)) == key)
        departure = monitor[p].tx_heads[i].cycle;
      $display("MEASURED ctrl declare to transmit port %0d: %0d cycles (target %0d)", p,
               departure - declare_cycle[port], DeclareTarget);
      if (departure - declare_cycle[port] != DeclareTarget)
        fail($sformatf("declared notice on port %0d after %0d cycles", p,
                       departure - declare_cycle[port]));
    end
    if (expected.epoch != key[EpochNumWidth+NodeWidth+PortWidth-1-:EpochNumWidth])
      fail("reference epoch of the first declaration");
  endtask

  // loss of signal on one port, the notice 4 cycles after the link goes down
  task automatic test_link_down();
    int unsigned port = random.range(0, NumTorusPorts - 1);
    agr_tb_key_t key;
    agr_control_flit_t sent;
    longint unsigned down;
    longint unsigned departure;
    logic [SeqWidth-1:0] last_seq;
    send_control(port, notice(1, distant_origin(), 3));
    settle();
    last_seq = bfm[port].next_seq - 1'b1;
    key = reference.declare(port, reference.next_epoch(), FaultLossOfSignal, last_seq);
    to_router[port].cut(agr_tb_phy_channel::CutLossOfSignal);
    down = 0;
    repeat (200) begin
      cycles(1);
      if (down == 0 && node.dut.link_down[port] === 1'b1) down = current_cycle - 1;
    end
    settle();
    check_window("after a link went down");
    check_link(port, 1'b0);
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == port) continue;
      if (!sent_key(p, key)) begin
        fail($sformatf("port %0d never sent the notice of the failed link", p));
        continue;
      end
      sent = logged_notice(p, key);
      if (sent.fault != FaultLossOfSignal || sent.last_seq != last_seq)
        fail($sformatf("port %0d: notice with fault %0d and sequence %0d, expected %0d and %0d", p,
                       sent.fault, sent.last_seq, FaultLossOfSignal, last_seq));
      departure = tx_cycle(p, sent);
      $display("MEASURED ctrl link down to transmit port %0d: %0d cycles (target %0d)", p,
               departure - down, LinkDownTarget);
      if (departure - down != LinkDownTarget)
        fail($sformatf("notice of the failed link on port %0d after %0d cycles", p,
                       departure - down));
    end
  endtask

  task automatic test_merge();
    ctrl_event_t events[$];
    int unsigned merges = 0;
    read_events(events);
    events.delete();
    declare(PortXPlus);
    settle();
    declare(PortYPlus);
    settle();
    declare(PortZPlus);
    settle();
    check_window("after three declarations");
    if (reference.pending != 2 || reference.merges != 1) fail("reference merge");
    for (int p = 0; p < NumTorusPorts; p++)
    if (reference.live[p] && !sent_key(p, {8'd2, NodeWidth'(here_id), PortWidth'(PortZPlus)}))
      fail($sformatf("port %0d never sent the merged notice of epoch 2", p));
    read_events(events);
    foreach (events[i])
    if (events[i].source == EventSrcControl && events[i].kind == EventMerge) begin
      merges++;
      if (events[i].epoch != 2) fail($sformatf("merge logged with epoch %0d", events[i].epoch));
    end
    if (merges != 1) fail($sformatf("%0d merge events", merges));
  endtask

  task automatic test_far_end();
    int unsigned port = random.range(0, NumTorusPorts - 1);
    int unsigned in_port = (port + 2) % NumTorusPorts;
    agr_control_flit_t flit = notice(1, neighbour(port), port ^ 1, FaultLossOfSignal, 8'h5a);
    agr_tb_key_t own = {8'd1, NodeWidth'(here_id), PortWidth'(port)};
    bit recovered = 1'b0;
    send_control(in_port, flit);
    settle();
    check_window("after a far-end notice");
    check_link(port, 1'b0);
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == port) continue;
      if (!sent_key(p, own)) fail($sformatf("port %0d never sent the far-end declaration", p));
    end
    foreach (far_log[i]) if (far_log[i].port == port && far_log[i].seq == 8'h5a) recovered = 1'b1;
    if (!recovered) fail($sformatf("no far notice with sequence 0x5a on port %0d", port));
  endtask

  task automatic test_window();
    agr_control_flit_t flit;
    set_protocol(ProtocolFaSel);
    check_window("before any notice");
    send_control(PortXPlus, notice(1, distant_origin(), 0));
    settle();
    check_window("after the first notice");
    set_protocol(ProtocolStatic);
    send_control(PortYPlus, notice(2, distant_origin(), 1));
    settle();
    check_window("after a second epoch");
    commit_epoch(1);
    settle();
    check_window("after the commit of the older epoch");
    commit_epoch(2);
    settle();
    check_window("after the commit of the newest epoch");
    send_control(PortZPlus, notice(3, distant_origin(), 2));
    settle();
    check_window("in the next window");

    // a commit that has overtaken the far end's notice leaves it an old notice, only acknowledged
    flit = notice(3, neighbour(PortXMinus), PortXMinus ^ 1);
    commit_epoch(3);
    send_control(PortYMinus, flit);
    settle();
    check_window("after an overtaken far-end notice");
    check_link(PortXMinus, 1'b1);
    if (count_sent(PortYMinus, ControlAck, agr_tb_notice_key(flit)) != 1)
      fail("an overtaken far-end notice was not acknowledged");
  endtask

  // the input is full on every other channel while the neighbour sends notices back to back
  task automatic test_channel_zero();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned out_port = (in_port + 2) % NumTorusPorts;
    agr_control_flit_t flits[$];
    longint unsigned arrivals[$];
    agr_tb_packet packet;
    agr_flit_t data[$];
    agr_route_word_t word;
    int unsigned held;
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].hold_buffer = 1'b1;
    for (int i = 0; i < Cfg.BufDepth + 8; i++) begin
      int unsigned vc = VcEscape + i % (NumVcs - 1);
      packet = agr_tb_packet::create(random, NodeWidth'(neighbour(in_port)),
                                     NodeWidth'(neighbour(out_port)), MaxPacketFlits);
      word = packet.beats[0][RouteWordWidth-1:0];
      word.escape = vc == VcEscape;
      packet.beats[0][RouteWordWidth-1:0] = word;
      packet_flits(packet, vc, data);
      bfm[in_port].push_packet(data);
    end
    cycles(300);
    held = 0;
    for (int v = VcEscape; v < NumVcs; v++) begin
      $display("input %0d channel %0d holds %0d flits", in_port, v, bfm[in_port].far_occupancy[v]);
      held += bfm[in_port].far_occupancy[v];
    end
    if (held != Cfg.BufDepth - Cfg.BufReserved)
      fail($sformatf("the other channels hold %0d flits, not a full buffer", held));

    for (int i = 0; i < 12; i++) begin
      flits.push_back(notice(1, distant_origin(), i % 6));
      send_control(in_port, flits[i]);
    end
    cycles(100);
    foreach (flits[i]) arrivals.push_back(rx_cycle(in_port, flits[i]));
    // the reserved pair of slots comes back once per credit loop
    foreach (arrivals[i]) if (arrivals[i] == 0) fail($sformatf("notice %0d never arrived", i));
    for (int i = 2; i < arrivals.size(); i++)
    if (arrivals[i] - arrivals[i-2] > CreditLoop)
      fail($sformatf("notice %0d arrived in cycle %0d, two before it in %0d", i, arrivals[i],
                     arrivals[i-2]));
    $display("MEASURED ctrl back-to-back notices on a full input: %0d in %0d cycles", flits.size(),
             arrivals[arrivals.size()-1] - arrivals[0] + 1);
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].hold_buffer = 1'b0;
    settle(400);
  endtask

  // a commit sweep seen from node Z: active epoch 0, epochs 1 and 2 pending, and the
  // neighbour Y on port p announces epoch 3 for the link between them
  task automatic test_epoch_alias();
    int unsigned port = random.range(0, NumTorusPorts - 1);
    agr_control_flit_t flit = notice(3, neighbour(port), port ^ 1, FaultTimeout, 8'h21);
    agr_tb_key_t own = {8'd3, NodeWidth'(here_id), PortWidth'(port)};
    bit recovered = 1'b0;
    send_control((port + 1) % NumTorusPorts, notice(1, distant_origin(), 0));
    send_control((port + 2) % NumTorusPorts, notice(2, distant_origin(), 1));
    settle();
    send_control(port, flit);
    settle();
    check_window("with a notice three ahead");
    check_link(port, 1'b0);
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == port) continue;
      if (!sent_key(p, agr_tb_notice_key(flit))) fail($sformatf("port %0d never sent the epoch-3 notice", p));
      if (!sent_key(p, own)) fail($sformatf("port %0d never sent the far-end declaration", p));
    end
    foreach (far_log[i]) if (far_log[i].port == port && far_log[i].seq == 8'h21) recovered = 1'b1;
    if (!recovered) fail($sformatf("no far notice with sequence 0x21 on port %0d", port));

    // a local fault would now be four ahead and joins epoch 3
    declare((port + 3) % NumTorusPorts);
    settle();
    check_window("after a merged declaration");
  endtask

  task automatic check_busy(string when);
    logic [31:0] value;
    host.apb.read(RegWindow, value);
    if (value[1] !== reference.flood_busy())
      fail($sformatf("%s: WINDOW reads 0x%08h, expected FLOOD_BUSY %0b", when, value,
                     reference.flood_busy()));
  endtask

  // The held neighbour stops draining its buffer. Ten long adaptive packets from another port
  // take the adaptive part of its shared slots, and two escape packets the rest, so channel 0
  // keeps only its two reserved credits.
  task automatic fill_held_neighbour(int unsigned held, int unsigned data_port);
    agr_tb_packet packet;
    agr_flit_t data[$];
    agr_route_word_t word;
    int unsigned escape_dst = here_id;
    int unsigned decision;
    int unsigned escape_lengths[2] = '{MaxPacketFlits, Cfg.BufReserved};
    bfm[held].hold_buffer = 1'b1;
    for (int i = 0; i < 10; i++) begin
      int unsigned vc = VcAdaptive0 + i % (NumVcs - VcAdaptive0);
      packet = agr_tb_packet::create(random, NodeWidth'(neighbour(data_port)),
                                     NodeWidth'(neighbour(held)), MaxPacketFlits);
      packet_flits(packet, vc, data);
      bfm[data_port].push_packet(data);
    end
    // escape flits sent any earlier would take shared slots before the adaptive fill ends
    cycles(300);

    // a destination whose escape route leaves on the held port
    for (int d = 0; d < 4096 && escape_dst == here_id; d++) begin
      if (d[3:0] >= SizeX || d[7:4] >= SizeY || d[11:8] >= SizeZ || d == here_id) continue;
      decision = agr_model_escape_route(int'(here_id), d, 0, 0, -1);
      if (decision[7:6] == 0 && decision[2:0] == held) escape_dst = d;
    end
    if (escape_dst == here_id) $fatal(1, "no escape route uses port %0d", held);
    foreach (escape_lengths[i]) begin
      packet = agr_tb_packet::create(random, NodeWidth'(neighbour(data_port)),
                                     NodeWidth'(escape_dst), escape_lengths[i]);
      word = packet.beats[0][RouteWordWidth-1:0];
      word.escape = 1'b1;
      packet.beats[0][RouteWordWidth-1:0] = word;
      packet_flits(packet, VcEscape, data);
      bfm[data_port].push_packet(data);
    end
    cycles(300);
  endtask

  task automatic test_credit_hold();
    int unsigned held = random.range(0, NumTorusPorts - 1);
    int unsigned in_port = (held + random.range(1, NumTorusPorts - 1)) % NumTorusPorts;
    int unsigned data_port = in_port;
    agr_control_flit_t burst[4];
    agr_control_flit_t flood[3];
    agr_control_flit_t from_held[2];
    agr_control_flit_t expected[$];
    agr_control_flit_t answer;
    longint unsigned arrival;
    longint unsigned departure;
    longint unsigned released;
    int unsigned held_sent;
    while (data_port == in_port || data_port == held) data_port = random.range(0, NumTorusPorts - 1);
    $display("held port %0d, notices on port %0d, data from port %0d", held, in_port, data_port);

    fill_held_neighbour(held, data_port);
    $display("held neighbour buffers %0d flits, %0d of them shared, %0d on channel 0",
             bfm[held].buffered(), bfm[held].buffer_shared(), bfm[held].rx_buffer[VcControl].size());
    if (bfm[held].buffer_shared() != Cfg.BufDepth - NumVcs * Cfg.BufReserved ||
        bfm[held].rx_buffer[VcControl].size() != 0)
      fail("the held neighbour's shared slots are not all in use");

    // a burst while the held port still has its two credits, the third notice is chosen in the
    // cycle the second takes the last one
    for (int i = 0; i < 4; i++) begin
      burst[i] = notice(1, distant_origin(), i % NumTorusPorts);
      send_control(in_port, burst[i]);
    end
    cycles(60);
    for (int i = 0; i < 4; i++) begin
      arrival = rx_cycle(in_port, burst[i]);
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (p == in_port || p == held) continue;
        departure = tx_cycle(p, burst[i]);
        $display("MEASURED ctrl burst forward beside a held port, notice %0d port %0d to %0d: %0d cycles (target %0d, %0d behind a lost credit)",
                 i, in_port, p, departure - arrival, ForwardTarget, ForwardTarget + 1);
        if (arrival == 0 || departure == 0 || departure - arrival > ForwardTarget + 1 ||
            (i < 2 && departure - arrival != ForwardTarget))
          fail($sformatf("burst notice %0d from port %0d left port %0d after %0d cycles", i,
                         in_port, p, longint'(departure) - longint'(arrival)));
      end
    end

    // spaced notices from one neighbour, then two from the held one
    for (int i = 0; i < 3; i++) begin
      flood[i] = notice(1, distant_origin(), i % NumTorusPorts);
      send_control(in_port, flood[i]);
      cycles(12);
    end
    for (int i = 0; i < 2; i++) begin
      from_held[i] = notice(1, distant_origin(), i);
      send_control(held, from_held[i]);
      cycles(12);
    end
    cycles(60);
    for (int i = 0; i < 3; i++) begin
      arrival = rx_cycle(in_port, flood[i]);
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (p == in_port || p == held) continue;
        departure = tx_cycle(p, flood[i]);
        $display("MEASURED ctrl forward beside a held port, notice %0d port %0d to %0d: %0d cycles (target %0d)",
                 i, in_port, p, departure - arrival, ForwardTarget);
        if (arrival == 0 || departure == 0 || departure - arrival != ForwardTarget)
          fail($sformatf("notice %0d from port %0d left port %0d after %0d cycles", i, in_port, p,
                         longint'(departure) - longint'(arrival)));
      end
    end
    for (int i = 0; i < 2; i++) begin
      arrival = rx_cycle(held, from_held[i]);
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (p == held) continue;
        departure = tx_cycle(p, from_held[i]);
        if (arrival == 0 || departure == 0 || departure - arrival != ForwardTarget)
          fail($sformatf("notice %0d from the held port left port %0d after %0d cycles", i, p,
                         longint'(departure) - longint'(arrival)));
      end
    end
    held_sent = control_log[held].size();
    if (held_sent != 2 || agr_tb_notice_key(control_log[held][0].flit) != agr_tb_notice_key(burst[0]) ||
        agr_tb_notice_key(control_log[held][1].flit) != agr_tb_notice_key(burst[1]))
      fail($sformatf("the held port sent %0d control flits on its two credits", held_sent));
    check_busy("while notices wait for the held port");

    // credit returns, queued notices go first and oldest first, then the owed acknowledgments
    released = current_cycle;
    bfm[held].hold_buffer = 1'b0;
    settle();
    for (int i = 0; i < 4; i++) expected.push_back(burst[i]);
    for (int i = 0; i < 3; i++) expected.push_back(flood[i]);
    for (int i = 0; i < 2; i++) begin
      answer = from_held[i];
      answer.kind = ControlAck;
      expected.push_back(answer);
    end
    if (control_log[held].size() != expected.size())
      fail($sformatf("the held port sent %0d control flits, expected %0d", control_log[held].size(),
                     expected.size()));
    foreach (expected[i]) begin
      if (i >= control_log[held].size()) break;
      if (control_log[held][i].flit.kind != expected[i].kind ||
          agr_tb_notice_key(control_log[held][i].flit) != agr_tb_notice_key(expected[i]))
        fail($sformatf("held port flit %0d: kind %0d %s, expected kind %0d %s", i,
                       control_log[held][i].flit.kind,
                       agr_tb_key_text(agr_tb_notice_key(control_log[held][i].flit)),
                       expected[i].kind, agr_tb_key_text(agr_tb_notice_key(expected[i]))));
    end
    if (control_log[held].size() > 2)
      $display("MEASURED ctrl held port, credit released to first queued notice received: %0d cycles",
               control_log[held][2].cycle - released);
    check_busy("after the held port caught up");
    check_window("after the held port caught up");
  endtask

  // FLOOD_BUSY follows the record, and a commit while it is set is accepted
  task automatic test_flood_busy();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned silent = (in_port + 3) % NumTorusPorts;
    agr_control_flit_t first = notice(1, distant_origin(), 1);
    agr_control_flit_t second = notice(1, distant_origin(), 2);
    agr_control_flit_t answer;
    host.apb.write(RegResendTimeout, 32'd0);
    check_busy("before any notice");
    auto_ack[silent] = 1'b0;
    send_control(in_port, first);
    settle();
    check_busy("with one neighbour not acknowledging");
    if (!reference.flood_busy()) fail("reference not busy with an unacknowledged notice");
    answer = first;
    answer.kind = ControlAck;
    send_control(silent, answer);
    settle();
    check_busy("after the last acknowledgment");

    send_control(in_port, second);
    settle();
    check_busy("with the second notice unacknowledged");
    commit_epoch(1);
    settle();
    check_busy("after a commit while busy");
    check_window("after a commit while busy");
    if (reference.flood_busy()) fail("reference still busy after the commit");

    // the late acknowledgment matches nothing, and nothing is sent again
    answer = second;
    answer.kind = ControlAck;
    send_control(silent, answer);
    settle();
    check_busy("after a late acknowledgment");
    if (count_sent(silent, ControlNotice, agr_tb_notice_key(second)) != 1)
      fail("the committed notice was sent again");
    auto_ack[silent] = 1'b1;
  endtask

  // the live bit of one port held at 0, a forced net needs a constant select
  task automatic hold_not_live(int unsigned port, bit hold);
    case (port)
      0: if (hold) force node.dut.live_ports[0] = 1'b0;
         else release node.dut.live_ports[0];
      1: if (hold) force node.dut.live_ports[1] = 1'b0;
         else release node.dut.live_ports[1];
      2: if (hold) force node.dut.live_ports[2] = 1'b0;
         else release node.dut.live_ports[2];
      3: if (hold) force node.dut.live_ports[3] = 1'b0;
         else release node.dut.live_ports[3];
      4: if (hold) force node.dut.live_ports[4] = 1'b0;
         else release node.dut.live_ports[4];
      5: if (hold) force node.dut.live_ports[5] = 1'b0;
         else release node.dut.live_ports[5];
      default: fail($sformatf("no port %0d", port));
    endcase
  endtask

  // A port stops being live while its link stays up, in the cycle a notice is in allocation for
  // it. The live bit is forced, as a cleared LINK_ENABLE bit would clear it, because the link
  // itself then goes down and declares the port a cycle later. The notice goes back to the record
  // for that port and is sent there once the port is live again.
  task automatic test_live_leave();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned gone = (in_port + random.range(1, NumTorusPorts - 1)) % NumTorusPorts;
    agr_control_flit_t flit = notice(1, distant_origin(), 0);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    bit caught = 1'b0;
    $display("notice on port %0d, port %0d leaves", in_port, gone);

    send_control(in_port, flit);
    // the live bit changes just after a clock edge, as the register behind it would
    for (int i = 0; i < 200 && !caught; i++) begin
      @(posedge clock_if.clk);
      #0.1;
      if (node.dut.u_reconfig.alloc_req_o.valid && node.dut.u_reconfig.alloc_req_o.route.min_ports[gone]) begin
        hold_not_live(gone, 1'b1);
        caught = 1'b1;
      end
    end
    if (!caught) fail($sformatf("the notice was never in allocation for port %0d", gone));
    cycles(20);
    if (count_sent(gone, ControlNotice, key) != 0)
      fail($sformatf("port %0d sent the notice while it was not live", gone));
    @(posedge clock_if.clk);
    #0.1;
    hold_not_live(gone, 1'b0);
    settle();

    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == in_port) continue;
      if (count_sent(p, ControlNotice, key) != 1)
        fail($sformatf("port %0d sent %s %0d times, expected once", p, agr_tb_key_text(key),
                       count_sent(p, ControlNotice, key)));
    end
    check_busy("after the port came back");
  endtask

  // A commit takes effect in the cycle a notice is refused for a port without credit and waits
  // for its other ports. The active epoch is forced in that cycle and the commit is then written
  // with the same epoch. The notice is sent on no port after the commit, and FLOOD_BUSY clears.
  task automatic test_commit_refused();
    int unsigned held = random.range(0, NumTorusPorts - 1);
    int unsigned in_port = (held + random.range(1, NumTorusPorts - 1)) % NumTorusPorts;
    int unsigned data_port = in_port;
    agr_control_flit_t burst[4];
    bit caught = 1'b0;
    bit accepted;
    while (data_port == in_port || data_port == held) data_port = random.range(0, NumTorusPorts - 1);
    $display("held port %0d, notices on port %0d, data from port %0d", held, in_port, data_port);
    host.apb.write(RegResendTimeout, 32'd0);
    void'(agr_model_build(1));
    host.tables.load(1);
    reference.begin_table(1);

    // the held neighbour keeps its shared slots full, so channel 0 has its two reserved credits
    fill_held_neighbour(held, data_port);

    // the third notice of a burst is chosen in the cycle the second takes the last credit
    for (int i = 0; i < 4; i++) begin
      burst[i] = notice(1, distant_origin(), i % NumTorusPorts);
      send_control(in_port, burst[i]);
    end
    for (int i = 0; i < 400 && !caught; i++) begin
      @(posedge clock_if.clk);
      #0.1;
      if (node.dut.u_reconfig.alloc_req_o.valid && node.dut.u_reconfig.alloc_req_o.route.min_ports[held] &&
          !node.dut.u_reconfig.control_avail_i[held]) begin
        force node.dut.active_epoch = agr_epoch_t'(1);
        caught = 1'b1;
      end
    end
    if (!caught) fail($sformatf("no notice was refused for port %0d", held));
    host.tables.commit(1, accepted);
    if (!accepted) fail("commit of epoch 1 refused");
    @(posedge clock_if.clk);
    #0.1;
    release node.dut.active_epoch;
    cycles(20);
    reference.commit(1);
    cycles(60);
    bfm[held].hold_buffer = 1'b0;
    settle();

    // the first two notices went out before the commit, the third was refused for the held port
    // in the commit cycle, and the fourth waited behind it
    for (int i = 0; i < 4; i++) begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (p == in_port) continue;
        if (count_sent(p, ControlNotice, agr_tb_notice_key(burst[i])) != (i < 2 ? 1 : 0))
          fail($sformatf("port %0d sent %s %0d times, expected %0d", p,
                         agr_tb_key_text(agr_tb_notice_key(burst[i])),
                         count_sent(p, ControlNotice, agr_tb_notice_key(burst[i])), i < 2 ? 1 : 0));
      end
    end
    check_busy("after the commit and the held port's release");
    if (reference.flood_busy()) fail("reference still busy after the commit");
  endtask

  function automatic agr_control_flit_t resend_of(agr_control_flit_t flit);
    agr_control_flit_t copy = flit;
    copy.resend = 1'b1;
    return copy;
  endfunction

  function automatic int unsigned count_notice_events(const ref ctrl_event_t events[$],
                                                      input int unsigned info, input int port = -1);
    int unsigned count = 0;
    foreach (events[i])
    if (events[i].source == EventSrcControl && events[i].kind == EventNotice &&
        events[i].info == info && (port < 0 || events[i].port == port))
      count++;
    return count;
  endfunction

  // every other live port sent the notice once, as a first copy, and its arrival port
  // acknowledged it once
  task automatic check_flooded_once(agr_control_flit_t flit, int unsigned in_port, string what);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (!reference.live[p]) continue;
      if (count_sent(p, ControlNotice, key) != (p == in_port ? 0 : 1))
        fail($sformatf("%s: port %0d sent %s %0d times", what, p, agr_tb_key_text(key),
                       count_sent(p, ControlNotice, key)));
      else if (p != in_port && logged_notice(p, key).resend)
        fail($sformatf("%s: port %0d sent %s with the resend bit", what, p, agr_tb_key_text(key)));
    end
    if (count_sent(in_port, ControlAck, key) != 1)
      fail($sformatf("%s: %0d acknowledgments of %s on port %0d", what,
                     count_sent(in_port, ControlAck, key), agr_tb_key_text(key), in_port));
  endtask

  // link map registers
  function automatic agr_tb_map_field_t link_field(bit down, bit pending, bit origin,
                                                   agr_epoch_t epoch);
    agr_tb_map_field_t field = '0;
    field.down = down;
    field.pending = pending;
    field.origin = origin;
    field.epoch = epoch;
    return field;
  endfunction

  task automatic map_select(agr_node_t row, int unsigned port);
    host.apb.write(RegMapAddr, 32'(row) | (32'(port) << 16));
  endtask

  task automatic map_read(agr_node_t row, int unsigned port, output agr_tb_map_field_t field);
    logic [31:0] value;
    map_select(row, port);
    host.apb.read(RegMapData, value);
    if (host.apb.last_wait_states > MapAccessLimit - 1)
      fail($sformatf("MAP_DATA read took %0d cycles from its access phase", host.apb.last_wait_states + 1));
    if (value[31:TbMapFieldWidth] != 0)
      fail($sformatf("MAP_DATA of row %03h port %0d reads 0x%08h, reserved bits set", row, port,
                     value));
    field = value[TbMapFieldWidth-1:0];
  endtask

  task automatic map_expect(agr_node_t row, int unsigned port, string when);
    agr_tb_map_field_t field;
    agr_tb_map_field_t expected = reference.map_field(row, port);
    map_read(row, port, field);
    if (field !== expected)
      fail($sformatf("%s: map row %03h port %0d reads %s, expected %s", when, row, port,
                     agr_tb_field_text(field), agr_tb_field_text(expected)));
  endtask

  // every field of the programmed torus and a few rows outside it
  task automatic check_map(string when);
    agr_node_t row;
    int unsigned outside[4] = '{12'h004, 12'h0f0, 12'h400, 12'hfff};
    for (int id = 0; id < 4096; id++) begin
      row = NodeWidth'(id);
      if (!reference.in_torus(row)) continue;
      for (int p = 0; p < NumTorusPorts; p++) map_expect(row, p, when);
    end
    foreach (outside[i]) for (int p = 0; p < NumTorusPorts; p++) map_expect(NodeWidth'(outside[i]), p, when);
  endtask

  task automatic wait_sweep(int unsigned limit = 2000);
    logic [31:0] status;
    longint unsigned start = current_cycle;
    do begin
      host.apb.read(RegMapStatus, status);
      if (current_cycle - start > limit) begin
        fail($sformatf("MAP_STATUS reads 0x%08h %0d cycles on", status, limit));
        return;
      end
    end while (status[0]);
    if (status != 0) fail($sformatf("MAP_STATUS reads 0x%08h after the sweep", status));
  endtask

  // Commit with MAP_STATUS polled from the next transfer on. SWEEP must read 1 from that
  // transfer and 0 for every access phase more than 2N + 3 cycles after the commit's, N rows.
  task automatic commit_timing_sweep(agr_epoch_t epoch);
    int unsigned rows = (dim_last.x + 1) * (dim_last.y + 1) * (dim_last.z + 1);
    int unsigned apb_idle = host.apb.max_idle;
    longint unsigned commit_access;
    longint unsigned last_busy = 0;
    logic [31:0] status;
    int unsigned reads = 0;
    void'(agr_model_build(int'(epoch)));
    host.tables.load(int'(epoch));
    reference.begin_table(epoch);
    if (agr_model_node_commit(int'(here_id), int'(epoch)) != 0)
      fail($sformatf("the model refuses the commit of epoch %0d", epoch));
    host.apb.max_idle = 0;
    host.apb.write(RegCommit, 32'(epoch));
    commit_access = current_cycle;
    reference.commit(epoch);
    do begin
      host.apb.read(RegMapStatus, status);
      reads++;
      if (status[0]) last_busy = current_cycle;
      if (reads == 1 && !status[0]) fail("MAP_STATUS reads no sweep in the transfer after COMMIT");
    end while (status[0] && current_cycle - commit_access < 4 * rows);
    host.apb.max_idle = apb_idle;
    $display("MEASURED map commit sweep of %0d rows: SWEEP last read 1 %0d cycles after the commit's access phase (bound %0d)",
             rows, last_busy - commit_access, 2 * rows + 3);
    if (last_busy - commit_access > 2 * rows + 3)
      fail($sformatf("SWEEP read 1 %0d cycles after the commit, bound %0d for %0d rows",
                     last_busy - commit_access, 2 * rows + 3, rows));
    if (status[0]) fail("the commit sweep did not end");
  endtask

  // acknowledgments to one neighbour are lost in a full queue, the other neighbours
  // acknowledge, and the neighbour's resend is found in the map
  task automatic test_resend_freed();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned other = (in_port + random.range(1, NumTorusPorts - 1)) % NumTorusPorts;
    agr_control_flit_t burst[6];
    agr_control_flit_t again;
    agr_tb_key_t key;
    ctrl_event_t events[$];
    int unsigned acks = 0;
    int dropped = -1;
    host.apb.write(RegResendTimeout, 32'd0);
    wait_sweep();
    read_events(events);
    for (int i = 0; i < 6; i++) begin
      burst[i] = notice(1, distant_origin(), PortYPlus + i % 4);
      send_control(in_port, burst[i]);
    end
    settle();
    for (int i = 0; i < 6; i++) begin
      key = agr_tb_notice_key(burst[i]);
      acks += count_sent(in_port, ControlAck, key);
      if (dropped < 0 && count_sent(in_port, ControlAck, key) == 0) dropped = i;
      for (int p = 0; p < NumTorusPorts; p++)
      if (p != in_port && count_sent(p, ControlNotice, key) != 1)
        fail($sformatf("port %0d sent burst notice %0d %0d times", p, i,
                       count_sent(p, ControlNotice, key)));
    end
    $display("%0d of 6 notices acknowledged on port %0d, arrivals in cycles %0d to %0d", acks,
             in_port, rx_cycle(in_port, burst[0]), rx_cycle(in_port, burst[5]));
    if (acks != 4)
      fail($sformatf("%0d acknowledgments for six notices received in cycles %0d to %0d, the queue holds 4",
                     acks, rx_cycle(in_port, burst[0]), rx_cycle(in_port, burst[5])));
    if (dropped < 0) return;
    check_busy("after the other neighbours acknowledged");
    events.delete();
    read_events(events);

    // the resend finds no entry and is seen in the map
    again = resend_of(burst[dropped]);
    key = agr_tb_notice_key(again);
    send_control(in_port, again);
    settle();
    send_control(other, again);
    settle();
    if (count_sent(in_port, ControlAck, key) != 1)
      fail($sformatf("resend of a freed notice acknowledged %0d times", count_sent(in_port, ControlAck, key)));
    if (count_sent(other, ControlAck, key) != 1)
      fail($sformatf("resend on port %0d acknowledged %0d times", other, count_sent(other, ControlAck, key)));
    for (int p = 0; p < NumTorusPorts; p++)
    if (p != in_port && count_sent(p, ControlNotice, key) != 1)
      fail($sformatf("port %0d sent a freed notice %0d times after its resend", p,
                     count_sent(p, ControlNotice, key)));
    if (reference.looked_up_seen != 2) fail("reference did not find the resends in the map");
    events.delete();
    read_events(events);
    if (count_notice_events(events, 1) != 0 || count_notice_events(events, 4) != 0)
      fail("a resend found in the map was logged as a new or refused notice");
    check_busy("after the resends");
    check_window("after the resends");
  endtask

  // A resend of a notice never seen is new, and so are one whose field lacks the origin bit and
  // one whose epoch differs from the notice epoch of its field, older or newer. A resend of the
  // notice its field holds has been seen.
  task automatic test_resend_new();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    agr_control_flit_t first = resend_of(notice(2, distant_origin(), PortYPlus));
    agr_control_flit_t far_end;
    agr_control_flit_t older;
    agr_control_flit_t newer;
    ctrl_event_t events[$];
    wait_sweep();
    read_events(events);
    events.delete();
    send_control(in_port, first);
    settle();
    check_flooded_once(first, in_port, "unseen resend");
    read_events(events);
    if (count_notice_events(events, 1, in_port) != 1)
      fail("an unseen resend was not logged as a new notice");
    check_window("after an unseen resend");

    far_end = resend_of(notice(2, agr_tb_across(first.origin, PortYPlus, dim_last), PortYMinus));
    send_control((in_port + 1) % NumTorusPorts, far_end);
    settle();
    check_flooded_once(far_end, (in_port + 1) % NumTorusPorts, "resend of the far end");
    older = resend_of(notice(1, first.origin, PortYPlus));
    send_control((in_port + 2) % NumTorusPorts, older);
    settle();
    check_flooded_once(older, (in_port + 2) % NumTorusPorts, "resend of an older epoch");
    events.delete();
    read_events(events);
    if (count_notice_events(events, 1) != 2) fail("the two later resends were not logged as new");
    map_expect(first.origin, PortYPlus, "after the resends");
    map_expect(far_end.origin, PortYMinus, "after the resends");

    newer = resend_of(notice(3, first.origin, PortYPlus));
    send_control((in_port + 3) % NumTorusPorts, newer);
    settle();
    check_flooded_once(newer, (in_port + 3) % NumTorusPorts, "resend of a newer epoch");
    map_expect(first.origin, PortYPlus, "after the newer resend");
    events.delete();
    read_events(events);
    if (count_notice_events(events, 1) != 1) fail("the newer resend was not logged as new");

    send_control((in_port + 4) % NumTorusPorts, newer);
    settle();
    check_flooded_once(newer, (in_port + 3) % NumTorusPorts, "resend of the notice its field holds");
    if (count_sent((in_port + 4) % NumTorusPorts, ControlAck, agr_tb_notice_key(newer)) != 1)
      fail("a resend of the notice its field holds was not acknowledged");
    if (reference.looked_up_seen != 1) fail("reference took the resend of the held notice as new");
    events.delete();
    read_events(events);
    if (count_notice_events(events, 1) != 0) fail("a seen resend was logged as new");
    check_window("after the resends");
    check_busy("after the resends");
  endtask

  // Two resends reach one port while the commit sweep holds the map. The first waits in the
  // port's lookup slot and is taken after the sweep, the second finds the slot occupied.
  task automatic test_resend_slot();
    int unsigned port = random.range(0, NumTorusPorts - 1);
    agr_control_flit_t waiting = resend_of(notice(2, distant_origin(), PortZPlus));
    agr_control_flit_t refused = resend_of(notice(2, distant_origin(), PortZMinus));
    int unsigned fresh_port = (port + 1) % NumTorusPorts;
    agr_control_flit_t fresh = notice(2, distant_origin(), PortYPlus);
    ctrl_event_t events[$];
    logic [31:0] status;
    bit accepted;
    wait_sweep();
    read_events(events);
    events.delete();
    void'(agr_model_build(1));
    host.tables.load(1);
    reference.begin_table(1);
    host.tables.commit(1, accepted);
    if (!accepted) fail("commit of epoch 1 refused");
    reference.commit(1);
    send_control(port, waiting);
    reference.slot_taken[port] = 1'b1;
    send_control(port, refused);
    reference.slot_taken[port] = 1'b0;
    send_control(fresh_port, fresh);
    for (int i = 0; i < 100 && (rx_cycle(port, refused) == 0 || rx_cycle(fresh_port, fresh) == 0); i++)
      cycles(1);
    host.apb.read(RegMapStatus, status);
    if (!status[0])
      fail($sformatf("the commit sweep was over before the notices arrived, MAP_STATUS 0x%08h",
                     status));
    wait_sweep();
    settle();
    check_flooded_once(waiting, port, "resend that waited for the sweep");

    // a new notice during the sweep is forwarded at once and reaches the map after it
    check_flooded_once(fresh, fresh_port, "new notice during the sweep");
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == fresh_port) continue;
      $display("MEASURED ctrl forward during a commit sweep port %0d to %0d: %0d cycles (target %0d)",
               fresh_port, p, tx_cycle(p, fresh) - rx_cycle(fresh_port, fresh), ForwardTarget);
      if (tx_cycle(p, fresh) - rx_cycle(fresh_port, fresh) != ForwardTarget)
        fail($sformatf("notice left port %0d %0d cycles after it arrived during the sweep", p,
                       longint'(tx_cycle(p, fresh)) - longint'(rx_cycle(fresh_port, fresh))));
    end
    map_expect(fresh.origin, PortYPlus, "after a notice during the sweep");
    map_expect(agr_tb_across(fresh.origin, PortYPlus, dim_last), PortYMinus,
               "after a notice during the sweep");
    map_expect(waiting.origin, PortZPlus, "after a resend during the sweep");
    for (int p = 0; p < NumTorusPorts; p++)
    if (count_sent(p, ControlNotice, agr_tb_notice_key(refused)) != 0 ||
        count_sent(p, ControlAck, agr_tb_notice_key(refused)) != 0)
      fail($sformatf("port %0d answered a resend refused for an occupied slot", p));
    read_events(events);
    if (count_notice_events(events, 4, port) != 1)
      fail($sformatf("%0d refusals for an occupied slot logged on port %0d",
                     count_notice_events(events, 4, port), port));
    if (count_notice_events(events, 1, port) != 1 || count_notice_events(events, 1, fresh_port) != 1)
      fail("the resend that waited, or the notice beside it, was not logged as new");

    // sent again, the refused resend is taken
    send_control(port, refused);
    settle();
    check_flooded_once(refused, port, "refused resend sent again");
    check_window("after the refused resend was taken");
    check_busy("after the refused resend was taken");
  endtask

  // controller NOTICE entries of the log with the key from their header, the log read empty
  typedef struct {
    int unsigned info;
    agr_tb_key_t key;
  } notice_entry_t;

  task automatic read_notice_log(ref notice_entry_t entries[$]);
    logic [31:0] count;
    logic [31:0] word;
    agr_control_flit_t header;
    host.apb.read(RegEventCount, count);
    for (int i = 0; i < int'(count[6:0]); i++) begin
      header = '0;
      host.apb.read(RegEventData, word);
      host.apb.read(RegEventData + 16'd4, header[31:0]);
      if (word[28:24] == EventSrcControl && word[3:0] == EventNotice)
        entries.push_back('{word[22:16], agr_tb_notice_key(header)});
      host.apb.write(RegEventPop, 32'h0);
    end
  endtask

  function automatic int unsigned count_logged(const ref notice_entry_t entries[$],
                                               input agr_tb_key_t key, input int unsigned info);
    int unsigned count = 0;
    foreach (entries[i]) if (entries[i].info == info && entries[i].key == key) count++;
    return count;
  endfunction

  // A field left by the far end's notice of epoch 1 takes the origin bit from the origin's own
  // notice of epoch 2 and keeps epoch 1. That notice's acknowledgment is lost in a full queue,
  // and its resend after the entry was freed is found in the map.
  task automatic test_origin_kept();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned other_port = (in_port + random.range(1, NumTorusPorts - 1)) % NumTorusPorts;
    int unsigned side = random.range(PortYPlus, PortYMinus);
    agr_node_t origin = distant_origin();
    agr_control_flit_t other_end = notice(1, agr_tb_across(origin, side, dim_last), side ^ 1);
    agr_control_flit_t own = notice(2, origin, side);
    agr_tb_key_t key = agr_tb_notice_key(own);
    agr_control_flit_t burst[$];
    agr_tb_map_field_t field;
    agr_tb_map_field_t expected;
    notice_entry_t entries[$];
    logic [31:0] lost;
    host.apb.write(RegResendTimeout, 32'd0);
    wait_sweep();
    read_notice_log(entries);
    entries.delete();
    host.apb.write(RegEventLost, 32'h0);

    // the origin's field as the far end's notice leaves it, then that notice
    expected = link_field(1'b1, 1'b1, 1'b0, 8'd1);
    map_select(origin, side);
    host.apb.write(RegMapData, 32'(expected));
    reference.map_replace(origin, side, expected);
    send_control(other_port, other_end);
    settle();
    check_window("after the far end's notice");
    map_read(origin, side, field);
    if (field !== expected)
      fail($sformatf("origin field after the far end's notice: %s", agr_tb_field_text(field)));

    // four notices ahead of the origin's own fill the acknowledgment queue of the port
    for (int i = 0; i < 4; i++) burst.push_back(notice(1, distant_origin(), PortZPlus + i % 2));
    burst.push_back(own);
    burst.push_back(notice(1, distant_origin(), PortZPlus));
    foreach (burst[i]) send_control(in_port, burst[i]);
    settle();
    check_flooded_once(other_end, other_port, "far end's notice");
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == in_port) continue;
      if (count_sent(p, ControlNotice, key) != 1 || logged_notice(p, key).resend)
        fail($sformatf("port %0d sent the origin's notice %0d times, resend bit %0b", p,
                       count_sent(p, ControlNotice, key), logged_notice(p, key).resend));
    end
    if (count_sent(in_port, ControlAck, key) != 0)
      fail($sformatf("the origin's notice was acknowledged on port %0d, so no resend can miss the record",
                     in_port));
    expected.origin = 1'b1;
    expected.notice_epoch = own.epoch;
    expected.fault = own.fault;
    expected.last_seq = own.last_seq;
    map_read(origin, side, field);
    if (field !== expected)
      fail($sformatf("origin field after its own notice of epoch 2: %s, expected %s",
                     agr_tb_field_text(field), agr_tb_field_text(expected)));
    map_expect(origin, side, "after the origin's notice");
    map_expect(other_end.origin, other_end.origin_port, "after the origin's notice");
    check_busy("after the other neighbours acknowledged");

    // the neighbour resends the notice it never saw acknowledged
    send_control(in_port, resend_of(own));
    settle();
    if (count_sent(in_port, ControlAck, key) != 1)
      fail($sformatf("resend of the origin's notice acknowledged %0d times",
                     count_sent(in_port, ControlAck, key)));
    for (int p = 0; p < NumTorusPorts; p++)
    if (p != in_port && count_sent(p, ControlNotice, key) != 1)
      fail($sformatf("port %0d sent the origin's notice %0d times after its resend", p,
                     count_sent(p, ControlNotice, key)));
    if (reference.looked_up_seen != 1) fail("reference did not find the resend in the map");
    read_notice_log(entries);
    if (count_logged(entries, key, 1) != 1)
      fail($sformatf("origin's notice logged as new %0d times", count_logged(entries, key, 1)));
    foreach (entries[i])
    if (entries[i].info inside {3, 4})
      fail($sformatf("NOTICE with INFO %0d logged for %s", entries[i].info,
                     agr_tb_key_text(entries[i].key)));
    host.apb.read(RegEventLost, lost);
    if (lost != 0) fail($sformatf("EVENT_LOST reads %0d", lost));
    map_expect(origin, side, "after the resend");
    check_window("after the resend");
    check_busy("after the resend");
  endtask

  // A neighbour that never acknowledged a notice sends its own first copy of it around the
  // declaration of its port, in the FAULT_DECLARE access phase or up to four cycles after it, one
  // offset per port. The copy finds the entry whether or not the link still takes it.
  task automatic test_declared_copy();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned apb_idle = host.apb.max_idle;
    int unsigned port;
    int offset;
    int lead;
    int after_access;
    longint unsigned pushed;
    longint unsigned delay;
    longint unsigned arrival;
    agr_control_flit_t flit;
    agr_control_flit_t declared;
    agr_tb_key_t key;
    agr_tb_key_t declared_key;
    agr_flit_t copy[$];
    logic [SeqWidth-1:0] copy_seq;
    notice_entry_t entries[$];
    bit reached[int];
    logic [31:0] lost;
    host.apb.write(RegResendTimeout, 32'd0);
    wait_sweep();

    // every neighbour sends a flit first, so that the last sequence number in a notice is plain
    send_control(in_port, notice(1, distant_origin(), PortZPlus));
    settle();
    read_notice_log(entries);
    entries.delete();
    host.apb.write(RegEventLost, 32'h0);
    host.apb.max_idle = 0;

    for (int round = 0; round < NumTorusPorts - 1; round++) begin
      port = (in_port + 1 + round) % NumTorusPorts;
      offset = round;
      flit = notice(1, distant_origin(), PortYPlus + round % 4);
      key = agr_tb_notice_key(flit);
      auto_ack[port] = 1'b0;
      @(negedge clock_if.clk);
      pushed = current_cycle;
      send_control(in_port, flit);
      settle();
      delay = rx_cycle(in_port, flit) - pushed;
      check_busy($sformatf("with port %0d not acknowledging", port));

      // A write called at a falling edge has its access phase two cycles later, so the copy is
      // pushed offset + 2 - delay cycles after the write starts.
      copy.delete();
      copy.push_back(control_flit(flit));
      reference.receive(port, flit, NumTorusPorts);
      declared_key = reference.declare_software(port, accepted_seq(port));
      lead = offset + 2 - int'(delay);
      @(negedge clock_if.clk);
      fork
        begin
          repeat (lead < 0 ? -lead : 0) @(negedge clock_if.clk);
          host.apb.write(RegFaultDeclare, 32'(1 << port));
        end
        begin
          repeat (lead > 0 ? lead : 0) @(negedge clock_if.clk);
          copy_seq = bfm[port].next_seq;
          bfm[port].push_packet(copy);
        end
      join
      settle();

      // the strobe is in the cycle after the access phase
      arrival = rx_cycle(port, flit);
      after_access = int'(longint'(arrival) - longint'(declare_cycle[port]) + 1);
      declared = logged_notice(in_port, declared_key);
      if (arrival == 0) fail($sformatf("the copy on port %0d never reached the receive interface", port));
      else reached[after_access] = 1'b1;
      if (!sent_key(in_port, declared_key)) begin
        fail($sformatf("port %0d never sent the declaration of port %0d", in_port, port));
      end else begin
        $display("port %0d: copy (seq %0d) on the receive interface %0d cycles after the FAULT_DECLARE access phase, %0s by the link",
                 port, copy_seq, after_access,
                 declared.last_seq == copy_seq ? "accepted" : "not accepted");
        if (declared.last_seq != copy_seq && declared.last_seq != copy_seq - 1'b1)
          fail($sformatf("declaration of port %0d carries sequence %0d, the copy had %0d", port,
                         declared.last_seq, copy_seq));
      end

      for (int p = 0; p < NumTorusPorts; p++) begin
        int unsigned want = p != in_port && (reference.live[p] || p == port) ? 1 : 0;
        if (count_sent(p, ControlNotice, key) != want)
          fail($sformatf("port %0d sent %s %0d times, copy on port %0d %0d cycles after the access phase",
                         p, agr_tb_key_text(key), count_sent(p, ControlNotice, key), port,
                         after_access));
      end
      read_notice_log(entries);
      if (count_logged(entries, key, 1) != 1)
        fail($sformatf("%s logged as new %0d times, copy on port %0d %0d cycles after the access phase",
                       agr_tb_key_text(key), count_logged(entries, key, 1), port, after_access));
      entries.delete();
      check_busy($sformatf("after the declaration of port %0d", port));
      auto_ack[port] = 1'b1;
    end
    host.apb.max_idle = apb_idle;

    for (int k = 1; k <= 3; k++)
    if (!reached.exists(k))
      fail($sformatf("no copy reached the receive interface %0d cycles after the access phase", k));
    host.apb.read(RegEventLost, lost);
    if (lost != 0) fail($sformatf("EVENT_LOST reads %0d", lost));
    check_window("after the declarations");
  endtask

  // the map after notices, the merge of two epochs in both orders, both ends of one link,
  // this node's own declaration, and the commit sweeps
  task automatic test_map_notices();
    agr_node_t origins[6];
    agr_control_flit_t single;
    agr_control_flit_t late;
    int unsigned declared = random.range(0, NumTorusPorts - 1);
    wait_sweep();
    check_map("after reset");
    foreach (origins[i]) origins[i] = distant_origin();

    single = notice(1, origins[0], PortZPlus);
    send_control(random.range(0, NumTorusPorts - 1), single);
    settle();
    check_map("after one notice");

    send_control(PortXPlus, notice(2, origins[1], PortYPlus));
    settle();
    send_control(PortYMinus, notice(1, origins[1], PortYPlus));
    settle();
    send_control(PortZPlus, notice(1, origins[2], PortYMinus));
    settle();
    send_control(PortXMinus, notice(2, origins[2], PortYMinus));
    settle();
    send_control(PortYPlus, notice(1, origins[3], PortZMinus));
    send_control(PortZMinus, notice(1, agr_tb_across(origins[3], PortZMinus, dim_last), PortZPlus));
    settle();

    // the two ends of one link with different epochs, in both orders
    send_control(PortXPlus, notice(2, origins[4], PortZPlus));
    settle();
    send_control(PortXPlus, notice(1, agr_tb_across(origins[4], PortZPlus, dim_last), PortZMinus));
    settle();
    send_control(PortYMinus, notice(1, agr_tb_across(origins[5], PortZPlus, dim_last), PortZMinus));
    settle();
    send_control(PortYMinus, notice(2, origins[5], PortZPlus));
    settle();
    declare(declared);
    settle();
    check_map("after the merges and a declaration");
    check_window("after the merges and a declaration");

    commit_epoch(1);
    wait_sweep();
    check_map("after the commit of epoch 1");
    commit_timing_sweep(2);
    check_map("after the commit of epoch 2");

    late = notice(3, origins[1], PortYPlus);
    send_control((declared + 1) % NumTorusPorts, late);
    settle();
    check_flooded_once(late, (declared + 1) % NumTorusPorts, "notice of a committed link");
    check_map("after a notice of a committed link");
  endtask

  // MAP_ADDR and MAP_DATA over APB, the refused accesses, and the sweep of the programmed torus
  task automatic test_map_apb();
    agr_node_t rows[$];
    int unsigned ports[$];
    agr_tb_map_field_t field;
    agr_tb_map_field_t written;
    agr_control_flit_t flit;
    agr_control_flit_t flits[NumTorusPorts];
    agr_epoch_t edge_epochs[7] = '{8'd0, 8'd1, 8'd2, 8'd129, 8'd130, 8'd200, 8'd255};
    agr_node_t row;
    logic [31:0] status;
    bit accepted;
    wait_sweep();
    host.apb.read_expect(RegMapStatus, 32'h0);
    host.apb.write(RegMapAddr, 32'hffff_ffff);
    host.apb.read_expect(RegMapAddr, 32'h0007_0fff);

    // fields written over APB read back, the address stays
    for (int i = 0; i < 16; i++) begin
      if (i < 8) row = NodeWidth'(random.range(0, 4095));
      else row = '{z: CoordWidth'(random.range(0, 3)), y: CoordWidth'(random.range(0, 3)),
                   x: CoordWidth'(random.range(0, 3))};
      ports.push_back(random.range(0, NumTorusPorts - 1));
      rows.push_back(row);
      written = TbMapFieldWidth'(random.word());
      map_select(row, ports[i]);
      host.apb.write(RegMapData, 32'(written) | ~32'({TbMapFieldWidth{1'b1}}));
      reference.map_replace(row, ports[i], written);
      host.apb.read_expect(RegMapAddr, 32'(row) | (32'(ports[i]) << 16));
    end
    foreach (rows[i]) map_expect(rows[i], ports[i], "after APB writes");

    // pending fields around the edge of what a commit of epoch 1 sweeps, and one outside the torus
    foreach (edge_epochs[i]) begin
      row = '{z: CoordWidth'(i / 4), y: CoordWidth'(i % 4), x: CoordWidth'((HereX + 1) % SizeX)};
      written = link_field(1'b1, 1'b1, i[0], edge_epochs[i]);
      rows.push_back(row);
      ports.push_back(PortXPlus);
      map_select(row, PortXPlus);
      host.apb.write(RegMapData, 32'(written));
      reference.map_replace(row, PortXPlus, written);
    end
    row = '{z: CoordWidth'(0), y: CoordWidth'(SizeY), x: CoordWidth'(0)};
    written = link_field(1'b1, 1'b1, 1'b0, 8'd1);
    rows.push_back(row);
    ports.push_back(PortXPlus);
    map_select(row, PortXPlus);
    host.apb.write(RegMapData, 32'(written));
    reference.map_replace(row, PortXPlus, written);

    // ports 6 and 7 are refused and change nothing
    for (int port = NumTorusPorts; port < 8; port++) begin
      map_select(rows[0], port);
      host.apb.read_expect_error(RegMapData);
      host.apb.write_expect_error(RegMapData, 32'h7ff);
      host.apb.read_expect(RegMapAddr, 32'(rows[0]) | (32'(port) << 16));
    end
    for (int p = 0; p < NumTorusPorts; p++) map_expect(rows[0], p, "after refused ports");

    // refused while the commit sweep runs, which clears pending only inside the torus
    void'(agr_model_build(1));
    host.tables.load(1);
    reference.begin_table(1);
    map_select(rows[8], ports[8]);
    host.tables.commit(1, accepted);
    if (!accepted) fail("commit of epoch 1 refused");
    reference.commit(1);
    host.apb.read_expect(RegMapStatus, 32'h1);
    host.apb.read_expect_error(RegMapData);
    host.apb.write_expect_error(RegMapData, ~32'(reference.map_field(rows[8], ports[8])));
    host.apb.read_expect(RegMapStatus, 32'h1);
    wait_sweep();
    foreach (rows[i]) map_expect(rows[i], ports[i], "after the commit sweep");

    // reads beside the controller's writes of six notices at once
    for (int p = 0; p < NumTorusPorts; p++) begin
      flits[p] = notice(2, distant_origin(), PortYPlus + p % 4);
      send_control(p, flits[p]);
    end
    for (int i = 0; i < 24; i++) map_read(flits[i % NumTorusPorts].origin, PortYPlus + i % 4, field);
    settle();
    foreach (flits[p]) begin
      map_expect(flits[p].origin, flits[p].origin_port, "after reads beside notices");
      map_expect(agr_tb_across(flits[p].origin, flits[p].origin_port, dim_last),
                 flits[p].origin_port ^ 1, "after reads beside notices");
    end

    // a notice on a field written down and committed leaves it unchanged
    row = '{z: CoordWidth'(random.range(0, 3)), y: CoordWidth'(random.range(0, 3)),
            x: CoordWidth'((HereX + 2) % SizeX)};
    written = '0;
    written.down = 1'b1;
    map_select(row, PortZPlus);
    host.apb.write(RegMapData, 32'(written));
    reference.map_replace(row, PortZPlus, written);
    flit = notice(2, row, PortZPlus);
    send_control(PortXMinus, flit);
    settle();
    check_flooded_once(flit, PortXMinus, "notice of a link written down");
    map_expect(row, PortZPlus, "after a notice of a link written down");
    map_expect(agr_tb_across(row, PortZPlus, dim_last), PortZMinus,
               "after a notice of a link written down");

    // fields are written and read in an open window as well
    if (!reference.open) fail("reference window closed after a notice of epoch 2");
    check_window("before writes in an open window");
    foreach (rows[i]) begin
      written = TbMapFieldWidth'(random.word());
      map_select(rows[i], ports[i]);
      host.apb.write(RegMapData, 32'(written));
      reference.map_replace(rows[i], ports[i], written);
    end
    foreach (rows[i]) map_expect(rows[i], ports[i], "after writes in an open window");
    check_window("after writes in an open window");
  endtask

  // an accepted BEGIN raises the pending epoch without a window, and a fault then takes the
  // epoch after it
  task automatic test_begin_raise();
    int unsigned port = random.range(0, NumTorusPorts - 1);
    agr_tb_key_t key;
    bit accepted;
    check_window("before BEGIN");
    void'(agr_model_build(1));
    host.tables.start(1, accepted);
    if (accepted) reference.begin_table(1);
    check_window("after BEGIN of epoch 1");
    check_busy("after BEGIN of epoch 1");
    host.tables.start(3, accepted);
    if (accepted) reference.begin_table(3);
    check_window("after a refused BEGIN");

    key = reference.declare_software(port, accepted_seq(port));
    host.apb.write(RegFaultDeclare, 32'(1 << port));
    settle();
    if (agr_tb_key_epoch(key) != 2) fail("reference epoch of the declaration");
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == port) continue;
      if (!sent_key(p, key))
        fail($sformatf("port %0d never sent the declaration with epoch 2", p));
    end
    check_window("after a declaration");
    commit_epoch(1);
    settle();
    check_window("after the commit of epoch 1");
    commit_epoch(2);
    settle();
    check_window("after the commit of epoch 2");

    // a notice of a raised epoch opens the window at that epoch
    void'(agr_model_build(3));
    host.tables.start(3, accepted);
    if (accepted) reference.begin_table(3);
    check_window("after BEGIN of epoch 3");
    send_control((port + 1) % NumTorusPorts, notice(3, distant_origin(), PortYPlus));
    settle();
    check_window("after a notice of epoch 3");
  endtask

  // more notices of one epoch than the record holds, acknowledged as they are forwarded
  task automatic test_record_free();
    localparam int unsigned Notices = 40;
    agr_control_flit_t flits[Notices];
    int unsigned ports[Notices];
    ctrl_event_t events[$];
    agr_node_t origin;
    wait_sweep();
    read_events(events);
    events.delete();
    for (int i = 0; i < Notices; i++) begin
      origin = '{z: CoordWidth'(i % 4), y: CoordWidth'(i / 4 % 4), x: CoordWidth'((HereX + 2) % SizeX)};
      flits[i] = notice(1, origin, PortYPlus + i / 16);
      ports[i] = i % NumTorusPorts;
      send_control(ports[i], flits[i]);
      cycles(3);
    end
    settle();
    for (int i = 0; i < Notices; i++) check_flooded_once(flits[i], ports[i], $sformatf("notice %0d", i));
    read_events(events);
    if (count_notice_events(events, 1) != Notices || count_notice_events(events, 3) != 0)
      fail($sformatf("%0d notices logged as new and %0d refused, expected %0d and 0",
                     count_notice_events(events, 1), count_notice_events(events, 3), Notices));
    if (reference.taken != Notices) fail("reference refused a notice");
    check_busy("after the last acknowledgment");
    check_window("after the last acknowledgment");
    check_map("after the notices");
    commit_epoch(1);
    settle();
    check_window("after the commit");
  endtask

  // deferral
  localparam logic [ApbAddrWidth-1:0] RegDeferredCount = 'h012C;
  localparam int unsigned InfoNew = 1;
  localparam int unsigned InfoRefused = 3;
  localparam int unsigned InfoSlot = 4;
  localparam int unsigned InfoDeferred = 6;
  // deferrals this far apart find the deferral queue empty
  localparam int unsigned DeferGap = 60;

  task automatic check_deferred(string when);
    logic [31:0] value;
    host.apb.read(RegDeferredCount, value);
    if (value !== 32'(reference.deferred))
      fail($sformatf("%s: DEFERRED reads %0d, expected %0d", when, value, reference.deferred));
    else if (value != 0) seen_deferral = 1'b1;
  endtask

  // The record is filled with 32 notices of epoch 1 from nodes two hops away in x, naming their
  // x ports, while one neighbour holds back its acknowledgments. They are paced, so that the
  // four owed acknowledgments of the port never overflow.
  task automatic fill_record(int unsigned in_port, int unsigned silent,
                             ref agr_control_flit_t flits[$]);
    agr_node_t origin;
    auto_ack[silent] = 1'b0;
    for (int i = 0; i < Cfg.RecordDepth; i++) begin
      origin = '{z: CoordWidth'(i / 4 % 4), y: CoordWidth'(i % 4), x: CoordWidth'((HereX + 2) % SizeX)};
      flits.push_back(notice(1, origin, i < 16 ? PortXPlus : PortXMinus));
      send_control(in_port, flits[i]);
      cycles(8);
    end
    settle(200);
    if (reference.record.size() != Cfg.RecordDepth) fail("the reference record is not full");
  endtask

  task automatic release_record(int unsigned silent, const ref agr_control_flit_t flits[$]);
    agr_control_flit_t answer;
    foreach (flits[i]) begin
      answer = flits[i];
      answer.kind = ControlAck;
      answer.resend = 1'b0;
      send_control(silent, answer);
    end
    auto_ack[silent] = 1'b1;
    settle(300);
  endtask

  // the held acknowledgments of the notices the owed path recorded while the port was silent
  task automatic answer_held(int unsigned silent);
    agr_control_flit_t answer;
    agr_tb_key_t keys[$];
    foreach (reference.sent_cycle[silent][key]) keys.push_back(key);
    foreach (keys[i]) begin
      answer = reference.notices[keys[i]];
      answer.kind = ControlAck;
      answer.resend = 1'b0;
      send_control(silent, answer);
    end
    settle(300);
  endtask

  // a notice from the owed path goes once to every live port, its arrival port included, as a
  // resend with the fields of the deferred notice
  task automatic check_forwarded(agr_control_flit_t flit, string what);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    agr_control_flit_t sent;
    int unsigned earlier_failures = failures;
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (!reference.live[p]) continue;
      if (count_sent(p, ControlNotice, key) != 1) begin
        fail($sformatf("%s: port %0d sent %s %0d times", what, p, agr_tb_key_text(key),
                       count_sent(p, ControlNotice, key)));
        continue;
      end
      sent = logged_notice(p, key);
      if (!sent.resend)
        fail($sformatf("%s: port %0d sent %s without the resend bit", what, p, agr_tb_key_text(key)));
      if (sent.fault != flit.fault || sent.last_seq != flit.last_seq)
        fail($sformatf("%s: port %0d sent %s with fault %0d sequence %0d, expected %0d and %0d", what,
                       p, agr_tb_key_text(key), sent.fault, sent.last_seq, flit.fault,
                       flit.last_seq));
    end
    if (failures == earlier_failures) seen_owed_recorded = 1'b1;
  endtask

  task automatic check_not_sent(agr_control_flit_t flit, string what);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    for (int p = 0; p < NumTorusPorts; p++)
    if (count_sent(p, ControlNotice, key) != 0)
      fail($sformatf("%s: port %0d sent %s %0d times", what, p, agr_tb_key_text(key),
                     count_sent(p, ControlNotice, key)));
  endtask

  // a row of nodes two hops away in x that no fill notice names on its y and z ports
  function automatic agr_node_t defer_row(int unsigned index);
    return '{z: CoordWidth'(index / 4 % 4), y: CoordWidth'(index % 4),
             x: CoordWidth'((HereX + 2) % SizeX)};
  endfunction

  function automatic void pick_ports(output int unsigned ports[$], input int unsigned count);
    int unsigned port;
    ports.delete();
    while (ports.size() < count) begin
      bit used = 1'b0;
      port = random.range(0, NumTorusPorts - 1);
      foreach (ports[i]) if (ports[i] == port) used = 1'b1;
      if (!used) ports.push_back(port);
    end
  endfunction

  function automatic void peer_record_key(agr_tb_key_t key, bit to_router, bit resend);
    peer_record.push_back(key);
    peer_queued[key] = to_router;
    peer_expected[key] = 1'b0;
    peer_resend[key] = resend;
    peer_seen[key] = 1'b1;
    if (!peer_recorded.exists(key)) peer_recorded[key] = 0;
    peer_recorded[key]++;
    if (peer_recorded[key] > 1)
      fail($sformatf("peer on port %0d recorded %s %0d times", peer_port, agr_tb_key_text(key),
                     peer_recorded[key]));
  endfunction

  function automatic void peer_free();
    agr_tb_key_t kept[$];
    foreach (peer_record[i]) begin
      agr_tb_key_t key = peer_record[i];
      if (peer_released && !peer_queued[key] && !peer_expected[key]) continue;
      kept.push_back(key);
    end
    peer_record = kept;
    while (peer_owed.size() != 0 && peer_record.size() < Cfg.RecordDepth)
      peer_record_key(peer_owed.pop_front(), 1'b1, 1'b1);
  endfunction

  function automatic bit peer_holds(agr_tb_key_t key);
    foreach (peer_record[i]) if (peer_record[i] == key) return 1'b1;
    foreach (peer_owed[i]) if (peer_owed[i] == key) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void peer_take(agr_control_flit_t flit);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    if (flit.kind == ControlAck) begin
      if (peer_expected.exists(key)) peer_expected[key] = 1'b0;
      peer_free();
      return;
    end
    if (peer_holds(key)) begin
      peer_acks.push_back(key);
      return;
    end
    if (peer_seen.exists(key)) begin
      // seen before and freed, only a resend may come now
      if (!flit.resend)
        fail($sformatf("peer on port %0d got a first copy of %s after it had freed it", peer_port,
                       agr_tb_key_text(key)));
      peer_acks.push_back(key);
      return;
    end
    peer_notices[key] = flit;
    peer_notices[key].resend = 1'b0;
    peer_seen[key] = 1'b1;
    if (peer_record.size() < Cfg.RecordDepth) peer_record_key(key, 1'b0, 1'b0);
    else peer_owed.push_back(key);
    peer_acks.push_back(key);
  endfunction

  // one control flit a cycle, its own notices no closer than peer_gap cycles
  function automatic void peer_step();
    agr_control_flit_t flit;
    if (bfm[peer_port].queued() != 0) return;
    foreach (peer_record[i]) begin
      agr_tb_key_t key = peer_record[i];
      if (peer_expected[key] && current_cycle - peer_sent_cycle[key] > 4 * ResendTimeout) begin
        peer_queued[key] = 1'b1;
        peer_resend[key] = 1'b1;
      end
    end
    if (current_cycle - peer_last_notice >= peer_gap)
      foreach (peer_record[i]) begin
        agr_tb_key_t key = peer_record[i];
        if (!peer_queued[key]) continue;
        flit = peer_notices[key];
        flit.resend = peer_resend[key];
        peer_queued[key] = 1'b0;
        peer_expected[key] = 1'b1;
        peer_sent_cycle[key] = current_cycle;
        peer_last_notice = current_cycle;
        send_control(peer_port, flit);
        return;
      end
    if (peer_acks.size() != 0) begin
      flit = peer_notices.exists(peer_acks[0]) ? peer_notices[peer_acks[0]] :
             reference.notices[peer_acks[0]];
      flit.kind = ControlAck;
      flit.resend = 1'b0;
      void'(peer_acks.pop_front());
      send_control(peer_port, flit);
    end
  endfunction

  always @(posedge clock_if.clk) begin
    if (bfm_running && peer_active) peer_step();
  end

  function automatic bit peer_idle();
    foreach (peer_record[i]) if (peer_queued[peer_record[i]] || peer_expected[peer_record[i]]) return 1'b0;
    return peer_owed.size() == 0 && peer_acks.size() == 0;
  endfunction

  // Two full records, each holding notices the other lacks. The router's 32 entries wait for a
  // silent neighbour and the peer's 32 for its other ports. Each defers the other's notices and
  // acknowledges them, and both floods complete once the entries free.
  task automatic test_defer_two_full();
    int unsigned ports[$];
    int unsigned in_port;
    int unsigned silent;
    agr_control_flit_t fill[$];
    agr_control_flit_t own[$];
    agr_tb_key_t key;
    ctrl_event_t events[$];
    agr_node_t origin;
    pick_ports(ports, 3);
    in_port = ports[0];
    silent = ports[1];
    peer_port = ports[2];
    $display("notices on port %0d, port %0d silent, peer on port %0d", in_port, silent, peer_port);
    host.apb.write(RegResendTimeout, 32'd0);
    read_events(events);
    events.delete();

    // the peer's record is full of notices of nodes two hops away in y
    for (int i = 0; i < Cfg.RecordDepth; i++) begin
      origin = '{z: CoordWidth'(i % 4), y: CoordWidth'((HereY + 2) % SizeY),
                 x: CoordWidth'(i / 4 % 4)};
      own.push_back(notice(1, origin, PortZPlus + i / 16));
      key = agr_tb_notice_key(own[i]);
      peer_notices[key] = own[i];
      peer_record_key(key, 1'b0, 1'b0);
    end
    peer_gap = DeferGap;
    peer_last_notice = current_cycle;
    peer_active = 1'b1;
    auto_ack[peer_port] = 1'b0;

    // the event log holds 64 entries, fewer than the two floods log, so it is read between them
    fill_record(in_port, silent, fill);
    read_events(events);
    check_busy("with the router's record full");
    foreach (own[i]) peer_queued[agr_tb_notice_key(own[i])] = 1'b1;
    cycles(Cfg.RecordDepth * DeferGap + 400);
    foreach (own[i]) begin
      if (rx_cycle(peer_port, own[i]) == 0) fail($sformatf("peer notice %0d never reached the router", i));
      check_not_sent(own[i], "peer notice at a full record");
    end
    if (reference.deferred != Cfg.RecordDepth) fail("the reference did not defer every peer notice");
    check_deferred("with both records full");
    check_busy("with both records full");
    read_events(events);
    if (peer_owed.size() != Cfg.RecordDepth)
      fail($sformatf("the peer deferred %0d of the router's notices, expected %0d", peer_owed.size(),
                     Cfg.RecordDepth));

    // the silent neighbour answers, then the peer's other ports
    release_record(silent, fill);
    cycles(400);
    peer_released = 1'b1;
    peer_gap = 10;
    peer_free();
    for (int i = 0; i < 40 && !(peer_idle() && bfm[peer_port].queued() == 0); i++) settle(100);
    settle(400);

    if (!peer_idle()) fail("the peer still has notices to send or to see acknowledged");
    foreach (own[i]) check_forwarded(own[i], $sformatf("peer notice %0d", i));
    foreach (fill[i]) begin
      key = agr_tb_notice_key(fill[i]);
      for (int p = 0; p < NumTorusPorts; p++)
      if (count_sent(p, ControlNotice, key) != (p == in_port ? 0 : 1))
        fail($sformatf("port %0d sent %s %0d times", p, agr_tb_key_text(key), count_sent(p, ControlNotice, key)));
      if (peer_recorded[key] != 1) fail($sformatf("the peer recorded %s %0d times", agr_tb_key_text(key),
                                                  peer_recorded[key]));
      if (count_sent(peer_port, ControlAck, key) == 0)
        fail($sformatf("the peer's resend of %s was not acknowledged", agr_tb_key_text(key)));
    end
    read_events(events);
    if (count_notice_events(events, InfoNew) != Cfg.RecordDepth ||
        count_notice_events(events, InfoDeferred) != Cfg.RecordDepth ||
        count_notice_events(events, InfoRefused) != 0)
      fail($sformatf("%0d notices logged as new, %0d as deferred and %0d as refused, expected %0d, %0d and 0",
                     count_notice_events(events, InfoNew), count_notice_events(events, InfoDeferred),
                     count_notice_events(events, InfoRefused), Cfg.RecordDepth, Cfg.RecordDepth));
    check_deferred("after both floods");
    check_busy("after both floods");
    check_window("after both floods");
    peer_active = 1'b0;
    auto_ack[peer_port] = 1'b1;
  endtask

  // The same new notice comes from two ports some cycles apart at a full record. The first copy
  // is deferred, the second is looked up and only acknowledged, and the owed path floods the
  // notice once.
  task automatic test_defer_two_ports();
    int unsigned gaps[8] = '{0, 1, 2, 3, 5, 8, 13, 40};
    int unsigned ports[$];
    int unsigned in_port;
    int unsigned silent;
    int unsigned first_port[8];
    int unsigned second_port[8];
    agr_control_flit_t fill[$];
    agr_control_flit_t flits[8];
    ctrl_event_t events[$];
    agr_flit_t copy[$];
    host.apb.write(RegResendTimeout, 32'd0);
    pick_ports(ports, 2);
    in_port = ports[0];
    silent = ports[1];
    read_events(events);
    events.delete();
    fill_record(in_port, silent, fill);

    foreach (gaps[g]) begin
      pick_ports(ports, 2);
      first_port[g] = ports[0];
      second_port[g] = ports[1];
      flits[g] = notice(1, defer_row(g), PortYPlus + g % 4);
      copy.delete();
      copy.push_back(control_flit(flits[g]));
      @(negedge clock_if.clk);
      bfm[first_port[g]].push_packet(copy);
      reference.receive(first_port[g], flits[g], NumTorusPorts);
      repeat (gaps[g]) @(negedge clock_if.clk);
      bfm[second_port[g]].push_packet(copy);
      reference.receive(second_port[g], flits[g], NumTorusPorts);
      settle(DeferGap);
      $display("gap %0d: copies on ports %0d and %0d in cycles %0d and %0d", gaps[g], first_port[g],
               second_port[g], rx_cycle(first_port[g], flits[g]), rx_cycle(second_port[g], flits[g]));
      check_not_sent(flits[g], $sformatf("copies %0d cycles apart at a full record", gaps[g]));
      if (count_sent(first_port[g], ControlAck, agr_tb_notice_key(flits[g])) != 1 ||
          count_sent(second_port[g], ControlAck, agr_tb_notice_key(flits[g])) != 1)
        fail($sformatf("copies %0d cycles apart acknowledged %0d and %0d times", gaps[g],
                       count_sent(first_port[g], ControlAck, agr_tb_notice_key(flits[g])),
                       count_sent(second_port[g], ControlAck, agr_tb_notice_key(flits[g]))));
      else if (gaps[g] != 0) seen_first_looked_up = 1'b1;
    end
    check_deferred("after the copies");
    check_busy("after the copies");
    check_window("after the copies");

    release_record(silent, fill);
    foreach (flits[g]) check_forwarded(flits[g], $sformatf("notice of copies %0d cycles apart", gaps[g]));
    foreach (flits[g])
    if (count_sent(first_port[g], ControlAck, agr_tb_notice_key(flits[g])) != 1 ||
        count_sent(second_port[g], ControlAck, agr_tb_notice_key(flits[g])) != 1)
      fail($sformatf("copies %0d cycles apart acknowledged again after the forward", gaps[g]));
    read_events(events);
    if (count_notice_events(events, InfoDeferred) != $size(gaps) ||
        count_notice_events(events, InfoNew) != Cfg.RecordDepth ||
        count_notice_events(events, InfoRefused) != 0 || count_notice_events(events, InfoSlot) != 0)
      fail($sformatf("%0d notices logged as deferred, %0d as new, %0d refused and %0d slot refusals, expected %0d, %0d, 0 and 0",
                     count_notice_events(events, InfoDeferred), count_notice_events(events, InfoNew),
                     count_notice_events(events, InfoRefused), count_notice_events(events, InfoSlot),
                     $size(gaps), Cfg.RecordDepth));
    check_deferred("after the forwards");
    check_busy("after the forwards");
  endtask

  // Six new notices reach a full record in one cycle. Ports 0 to 3 fill the deferral queue and
  // ports 4 and 5 are refused. Their resends are looked up, not found, and deferred.
  task automatic test_defer_queue_full();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned silent = (in_port + random.range(1, NumTorusPorts - 1)) % NumTorusPorts;
    agr_control_flit_t fill[$];
    agr_control_flit_t flits[NumTorusPorts];
    ctrl_event_t events[$];
    agr_flit_t copy[$];
    longint unsigned arrival;
    host.apb.write(RegResendTimeout, 32'd0);
    read_events(events);
    events.delete();
    fill_record(in_port, silent, fill);
    cycles(DeferGap);

    @(negedge clock_if.clk);
    for (int p = 0; p < NumTorusPorts; p++) begin
      flits[p] = notice(2, defer_row(p), PortYPlus + p % 4);
      copy.delete();
      copy.push_back(control_flit(flits[p]));
      bfm[p].push_packet(copy);
    end
    for (int p = 0; p < NumTorusPorts; p++) reference.receive(p, flits[p], NumTorusPorts);
    settle(DeferGap);
    arrival = rx_cycle(0, flits[0]);
    for (int p = 1; p < NumTorusPorts; p++)
    if (rx_cycle(p, flits[p]) != arrival)
      fail($sformatf("notice on port %0d arrived in cycle %0d, on port 0 in %0d", p,
                     rx_cycle(p, flits[p]), arrival));
    if (reference.refused != 2) fail("the reference did not refuse two notices");
    for (int p = 0; p < NumTorusPorts; p++) begin
      check_not_sent(flits[p], $sformatf("notice of port %0d at a full record", p));
      if (count_sent(p, ControlAck, agr_tb_notice_key(flits[p])) != (p < 4 ? 1 : 0))
        fail($sformatf("notice on port %0d acknowledged %0d times, expected %0d", p,
                       count_sent(p, ControlAck, agr_tb_notice_key(flits[p])), p < 4 ? 1 : 0));
    end
    read_events(events);
    for (int p = 0; p < NumTorusPorts; p++)
    if (count_notice_events(events, p < 4 ? InfoDeferred : InfoRefused, p) != 1)
      fail($sformatf("notice on port %0d not logged with INFO %0d", p, p < 4 ? InfoDeferred : InfoRefused));
    if (count_notice_events(events, InfoRefused, 4) == 1 && count_notice_events(events, InfoRefused, 5) == 1)
      seen_queue_full = 1'b1;
    check_deferred("after six notices in one cycle");
    check_window("after six notices in one cycle");

    // the refused neighbours send again
    events.delete();
    for (int p = 4; p < NumTorusPorts; p++) send_control(p, resend_of(flits[p]));
    settle(DeferGap);
    for (int p = 4; p < NumTorusPorts; p++)
    if (count_sent(p, ControlAck, agr_tb_notice_key(flits[p])) != 1)
      fail($sformatf("resend on port %0d acknowledged %0d times", p,
                     count_sent(p, ControlAck, agr_tb_notice_key(flits[p]))));
    read_events(events);
    if (count_notice_events(events, InfoDeferred) != 2 || count_notice_events(events, InfoRefused) != 0)
      fail($sformatf("the resends logged %0d deferrals and %0d refusals, expected 2 and 0",
                     count_notice_events(events, InfoDeferred), count_notice_events(events, InfoRefused)));
    check_deferred("after the resends");
    check_busy("after the resends");

    release_record(silent, fill);
    foreach (flits[p]) check_forwarded(flits[p], $sformatf("notice of port %0d", p));
    for (int p = 0; p < NumTorusPorts; p++) begin
      map_expect(flits[p].origin, flits[p].origin_port, "after the forwards");
      map_expect(agr_tb_across(flits[p].origin, flits[p].origin_port, dim_last),
                 flits[p].origin_port ^ 1, "after the forwards");
    end
    check_busy("after the forwards");
    check_window("after the forwards");
  endtask

  // A row owes two notices. One entry frees and the owed path forwards the lower one, then reads
  // the row again and waits for an entry for the other. A third notice is deferred into the row
  // around the acknowledgment that frees that entry, a different lead each round, so its write
  // lands while the owed path works on the row or next to its owed clear. Its owed bit survives
  // and it is forwarded in a later turn.
  task automatic test_defer_owed_row();
    localparam int unsigned Rounds = 7;
    // Leads of 2 to 4 cycles are left out. The third notice's decision would then fall in the
    // cycles in which it and the owed path compete for the freed entry, which this bench does not
    // model to the cycle.
    int leads[Rounds] = '{12, 8, 6, 5, 1, 0, -2};
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned silent = (in_port + random.range(1, NumTorusPorts - 1)) % NumTorusPorts;
    agr_control_flit_t fill[$];
    agr_control_flit_t lower[Rounds];
    agr_control_flit_t upper[Rounds];
    agr_control_flit_t middle[Rounds];
    agr_control_flit_t answer;
    int unsigned freed = 0;
    int unsigned during_turn = 0;
    longint write_cycle;
    longint read_cycle;
    longint clear_cycle;
    host.apb.write(RegResendTimeout, 32'd0);
    fill_record(in_port, silent, fill);

    for (int round = 0; round < Rounds; round++) begin
      agr_node_t row = defer_row(round);
      lower[round] = notice(1, row, PortYPlus, FaultTimeout, 8'h10 + round);
      middle[round] = notice(1, row, PortYMinus, FaultReplayLimit, 8'h20 + round);
      upper[round] = notice(1, row, PortZPlus, FaultLossOfSignal, 8'h30 + round);
      send_control((in_port + 1 + round) % NumTorusPorts, lower[round]);
      cycles(DeferGap);
      send_control((in_port + 2 + round) % NumTorusPorts, upper[round]);
      cycles(DeferGap);
      map_expect(row, PortYPlus, $sformatf("round %0d, row owed", round));
      map_expect(row, PortZPlus, $sformatf("round %0d, row owed", round));

      answer = fill[freed++];
      answer.kind = ControlAck;
      send_control(silent, answer);
      settle(DeferGap);
      check_forwarded(lower[round], $sformatf("round %0d, lower notice on the first entry", round));
      check_not_sent(upper[round], $sformatf("round %0d, upper notice with no entry", round));
      check_busy($sformatf("round %0d, with a notice owed", round));

      // the middle notice comes leads[round] cycles before the acknowledgment that frees the entry
      // the upper notice takes
      answer = fill[freed++];
      answer.kind = ControlAck;
      if (leads[round] > 0) begin
        send_control((in_port + 3 + round) % NumTorusPorts, middle[round]);
        repeat (leads[round]) @(posedge clock_if.clk);
        send_control(silent, answer);
      end else begin
        send_control(silent, answer);
        repeat (-leads[round]) @(posedge clock_if.clk);
        send_control((in_port + 3 + round) % NumTorusPorts, middle[round]);
      end
      settle(DeferGap);
      check_forwarded(upper[round], $sformatf("round %0d, upper notice", round));
      check_not_sent(middle[round], $sformatf("round %0d, notice deferred into the row", round));
      map_expect(row, PortYMinus, $sformatf("round %0d, deferred into the row", round));
      map_expect(row, PortZPlus, $sformatf("round %0d, deferred into the row", round));
      check_busy($sformatf("round %0d, with the middle notice owed", round));

      // where the middle notice's origin write fell against the owed path's turn on the row
      write_cycle = -1;
      read_cycle = -1;
      clear_cycle = -1;
      foreach (map_ops[i])
      if (write_cycle < 0 && map_ops[i].kind == OpWrite && map_ops[i].row == row &&
          map_ops[i].port == PortYMinus && map_ops[i].origin)
        write_cycle = longint'(map_ops[i].cycle);
      foreach (map_ops[i])
      if (map_ops[i].row == row && map_ops[i].kind == OpRowRead &&
          longint'(map_ops[i].cycle) < write_cycle)
        read_cycle = longint'(map_ops[i].cycle);
      foreach (map_ops[i])
      if (map_ops[i].row == row && map_ops[i].kind == OpOwedClear && clear_cycle < 0 &&
          read_cycle >= 0 && longint'(map_ops[i].cycle) > read_cycle)
        clear_cycle = longint'(map_ops[i].cycle);
      $display("round %0d, lead %0d: row read in cycle %0d, deferral write in %0d, owed clear in %0d",
               round, leads[round], read_cycle, write_cycle, clear_cycle);
      if (write_cycle < 0)
        fail($sformatf("round %0d: no origin write of the middle notice was taken by the map", round));
      if (read_cycle >= 0 && write_cycle > read_cycle && (clear_cycle < 0 || write_cycle < clear_cycle))
        during_turn++;
      if (clear_cycle >= 0 && (write_cycle - clear_cycle == 1 || clear_cycle - write_cycle == 1))
        seen_row_race = 1'b1;

      answer = fill[freed++];
      answer.kind = ControlAck;
      send_control(silent, answer);
      settle(DeferGap);
      check_forwarded(middle[round], $sformatf("round %0d, notice deferred into the row", round));
      for (int p = PortYPlus; p < NumTorusPorts; p++) map_expect(row, p, $sformatf("round %0d, forwarded", round));
      if (reference.owed_rows.size() != 0) fail($sformatf("round %0d: the reference still owes a row", round));
    end

    if (during_turn == 0)
      fail("no middle notice was written while the owed path worked on its row");
    release_record(silent, fill);
    answer_held(silent);
    check_deferred("after every round");
    check_busy("after every round");
    check_window("after every round");
  endtask

  // The two ends of one link announce it with epochs 1 and 2 at a full record, in both orders.
  // Each end's origin part keeps its own notice, the link parts keep epoch 1, and each notice is
  // forwarded with its own epoch, fault kind and sequence number.
  task automatic test_defer_two_epochs();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned silent = (in_port + random.range(1, NumTorusPorts - 1)) % NumTorusPorts;
    agr_control_flit_t fill[$];
    agr_control_flit_t near_end[2];
    agr_control_flit_t far_end[2];
    agr_node_t row;
    host.apb.write(RegResendTimeout, 32'd0);
    fill_record(in_port, silent, fill);

    for (int order = 0; order < 2; order++) begin
      row = defer_row(order * 5);
      near_end[order] = notice(1, row, PortZPlus, FaultTimeout, 8'h40 + order);
      far_end[order] = notice(2, agr_tb_across(row, PortZPlus, dim_last), PortZMinus,
                              FaultLossOfSignal, 8'hc0 + order);
      send_control((silent + 1) % NumTorusPorts, order == 0 ? near_end[order] : far_end[order]);
      cycles(DeferGap);
      send_control((silent + 2) % NumTorusPorts, order == 0 ? far_end[order] : near_end[order]);
      cycles(DeferGap);
      check_not_sent(near_end[order], "near end at a full record");
      check_not_sent(far_end[order], "far end at a full record");
      map_expect(row, PortZPlus, $sformatf("order %0d, both ends deferred", order));
      map_expect(far_end[order].origin, PortZMinus, $sformatf("order %0d, both ends deferred", order));
    end
    if (reference.deferred != 4) fail("the reference did not defer the four notices");
    check_deferred("with both ends deferred");
    check_window("with both ends deferred");

    release_record(silent, fill);
    for (int order = 0; order < 2; order++) begin
      check_forwarded(near_end[order], $sformatf("order %0d, near end", order));
      check_forwarded(far_end[order], $sformatf("order %0d, far end", order));
      map_expect(near_end[order].origin, PortZPlus, $sformatf("order %0d, after the forwards", order));
      map_expect(far_end[order].origin, PortZMinus, $sformatf("order %0d, after the forwards", order));
    end
    check_busy("after the forwards");
    check_window("after the forwards");
  endtask

  function automatic int unsigned count_far(int unsigned port, logic [SeqWidth-1:0] seq);
    int unsigned count = 0;
    foreach (far_log[i]) if (far_log[i].port == port && far_log[i].seq == seq) count++;
    return count;
  endfunction

  function automatic int unsigned count_far_any(int unsigned port);
    int unsigned count = 0;
    foreach (far_log[i]) if (far_log[i].port == port) count++;
    return count;
  endfunction

  // The neighbour across a port announces their link, and this router hears it only from a
  // deferred forward of another node, first with an open record, which takes it as new after a
  // lookup, then at a full record, which defers it and still declares the port at once.
  task automatic test_defer_far_end();
    int unsigned ports[$];
    int unsigned first_link;
    int unsigned second_link;
    int unsigned in_port;
    int unsigned silent;
    int unsigned arrival_port;
    agr_control_flit_t fill[$];
    agr_control_flit_t first;
    agr_control_flit_t second;
    agr_tb_key_t own;
    agr_control_flit_t declared;
    int unsigned seq;
    host.apb.write(RegResendTimeout, 32'd0);
    pick_ports(ports, 5);
    first_link = ports[0];
    second_link = ports[1];
    in_port = ports[2];
    silent = ports[3];
    arrival_port = ports[4];
    $display("links %0d and %0d, notices on %0d, port %0d silent, forwards on %0d", first_link,
             second_link, in_port, silent, arrival_port);

    // a forward as a resend, with the record open
    first = resend_of(notice(1, neighbour(first_link), first_link ^ 1, FaultLossOfSignal, 8'h5a));
    seq = accepted_seq(first_link);
    send_control(arrival_port, first);
    settle();
    own = {8'd1, NodeWidth'(here_id), PortWidth'(first_link)};
    check_link(first_link, 1'b0);
    if (count_far(first_link, 8'h5a) != 1 || count_far_any(first_link) != 1)
      fail($sformatf("port %0d: %0d far notices, %0d of them with sequence 0x5a", first_link,
                     count_far_any(first_link), count_far(first_link, 8'h5a)));
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (p == first_link) continue;
      if (!sent_key(p, own)) begin
        fail($sformatf("port %0d never sent the declaration of port %0d", p, first_link));
        continue;
      end
      declared = logged_notice(p, own);
      if (declared.last_seq != SeqWidth'(seq))
        fail($sformatf("declaration of port %0d carries sequence %0d, the link accepted %0d",
                       first_link, declared.last_seq, seq));
      if (p != arrival_port && count_sent(p, ControlNotice, agr_tb_notice_key(first)) != 1)
        fail($sformatf("port %0d sent the far end's notice %0d times", p,
                       count_sent(p, ControlNotice, agr_tb_notice_key(first))));
    end
    check_window("after a far end heard from a forward");

    // the same at a full record
    fill_record(in_port, silent, fill);
    second = notice(1, neighbour(second_link), second_link ^ 1, FaultTimeout, 8'ha7);
    seq = accepted_seq(second_link);
    send_control(arrival_port, second);
    settle(DeferGap);
    own = {8'd1, NodeWidth'(here_id), PortWidth'(second_link)};
    check_link(second_link, 1'b0);
    if (count_far(second_link, 8'ha7) != 1 || count_far_any(second_link) != 1)
      fail($sformatf("port %0d at a full record: %0d far notices, %0d of them with sequence 0xa7",
                     second_link, count_far_any(second_link), count_far(second_link, 8'ha7)));
    check_not_sent(second, "far end's notice at a full record");
    for (int p = 0; p < NumTorusPorts; p++)
    if (sent_key(p, own)) fail($sformatf("port %0d sent a declaration that has no entry", p));
    check_busy("with a declaration waiting");

    release_record(silent, fill);
    check_forwarded(second, "far end's notice from the owed path");
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (!reference.live[p]) continue;
      if (count_sent(p, ControlNotice, own) != 1) begin
        fail($sformatf("port %0d sent the waiting declaration %0d times", p, count_sent(p, ControlNotice, own)));
        continue;
      end
      declared = logged_notice(p, own);
      if (declared.last_seq != SeqWidth'(seq))
        fail($sformatf("declaration of port %0d carries sequence %0d, the link accepted %0d",
                       second_link, declared.last_seq, seq));
    end
    if (count_far_any(second_link) != 1)
      fail($sformatf("port %0d: %0d far notices after the owed forward", second_link,
                     count_far_any(second_link)));
    check_busy("after the forwards");
    check_window("after the forwards");
  endtask

  // A commit of epoch 1 while notices of epochs 1 and 2 are owed. The owed fields of epoch 1
  // are passed over, those of epoch 2 survive the sweep and are forwarded.
  task automatic test_defer_commit();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned silent = (in_port + random.range(1, NumTorusPorts - 1)) % NumTorusPorts;
    agr_control_flit_t fill[$];
    agr_control_flit_t current[4];
    agr_control_flit_t next[3];
    bit accepted;
    host.apb.write(RegResendTimeout, 32'd0);
    void'(agr_model_build(1));
    host.tables.load(1);
    reference.begin_table(1);
    fill_record(in_port, silent, fill);

    for (int i = 0; i < 3; i++) begin
      current[i] = notice(1, defer_row(i), PortYPlus + i, FaultTimeout, 8'h50 + i);
      next[i] = notice(2, defer_row(i), PortYMinus + i, FaultTimeout, 8'h60 + i);
      send_control((in_port + 1 + i) % NumTorusPorts, current[i]);
      cycles(DeferGap);
      send_control((in_port + 2 + i) % NumTorusPorts, next[i]);
      cycles(DeferGap);
    end
    for (int i = 0; i < 3; i++) map_expect(defer_row(i), PortYPlus + i, "with notices owed");
    check_busy("with notices owed");

    // the last one of epoch 1 is still in the deferral queue at the commit
    current[3] = notice(1, defer_row(3), PortZMinus, FaultTimeout, 8'h5f);
    send_control((in_port + 1) % NumTorusPorts, current[3]);
    host.tables.commit(1, accepted);
    if (!accepted) fail("commit of epoch 1 refused");
    reference.commit(1);
    wait_sweep();
    settle(300);
    answer_held(silent);
    auto_ack[silent] = 1'b1;
    for (int i = 0; i < 3; i++) begin
      check_not_sent(current[i], $sformatf("owed notice %0d of the committed epoch", i));
      check_forwarded(next[i], $sformatf("owed notice %0d of the next epoch", i));
      map_expect(current[i].origin, current[i].origin_port, "after the commit");
      map_expect(next[i].origin, next[i].origin_port, "after the commit");
    end
    check_not_sent(current[3], "notice deferred beside the commit");
    check_busy("after the commit");
    check_window("after the commit");
  endtask

  // A reset while rows are owed. The reset sweep clears the map, and nothing deferred before the
  // reset is forwarded after it.
  task automatic test_defer_reset();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned silent = (in_port + random.range(1, NumTorusPorts - 1)) % NumTorusPorts;
    agr_control_flit_t fill[$];
    agr_control_flit_t owed_notices[4];
    int unsigned logged[NumTorusPorts];
    logic [31:0] value;
    host.apb.write(RegResendTimeout, 32'd0);
    fill_record(in_port, silent, fill);
    for (int i = 0; i < 4; i++) begin
      owed_notices[i] = notice(1, defer_row(i * 3), PortZPlus, FaultTimeout, 8'h70 + i);
      send_control((in_port + 1 + i) % NumTorusPorts, owed_notices[i]);
      cycles(DeferGap);
    end
    check_busy("with rows owed");

    // the neighbours drop what they hold, as the links go down with the reset
    for (int p = 0; p < NumTorusPorts; p++) begin
      bfm[p].far_heartbeat = 0;
      bfm[p].abandon();
      for (int v = 0; v < NumVcs; v++) bfm[p].tx_queue[v].delete();
      monitor[p].resync();
      logged[p] = control_log[p].size();
    end
    watchdog.forget_all();
    reset.apply(8);
    reference.reset();
    foreach (auto_ack[p]) auto_ack[p] = 1'b1;
    configure();
    wait_links_up();
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].far_heartbeat = 32;
    settle(400);

    for (int p = 0; p < NumTorusPorts; p++)
    if (control_log[p].size() != logged[p])
      fail($sformatf("port %0d sent %0d control flits after the reset", p,
                     control_log[p].size() - logged[p]));
    host.apb.read(RegDeferredCount, value);
    if (value != 0) fail($sformatf("DEFERRED reads %0d after the reset", value));
    foreach (owed_notices[i]) map_expect(owed_notices[i].origin, PortZPlus, "after the reset");
    foreach (fill[i]) map_expect(fill[i].origin, fill[i].origin_port, "after the reset");
    check_busy("after the reset");
    check_window("after the reset");
  endtask

  // At a full record with nothing deferred or owed, a resend of a notice waits in its lookup slot
  // while a first copy of it from another port is deferred two cycles later. The lookup then
  // finds the notice held. In the second round an entry frees one cycle after the first copy, so
  // it is free at the lookup's decision, and the notice still goes out from the owed path alone.
  task automatic test_defer_lookup_order();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned silent = (in_port + random.range(1, NumTorusPorts - 1)) % NumTorusPorts;
    int unsigned ports[$];
    agr_control_flit_t fill[$];
    agr_control_flit_t flits[2];
    agr_control_flit_t answer;
    agr_flit_t copy[$];
    ctrl_event_t events[$];
    int unsigned resend_port[2];
    int unsigned first_port[2];
    host.apb.write(RegResendTimeout, 32'd0);
    fill_record(in_port, silent, fill);
    read_events(events);
    events.delete();

    for (int round = 0; round < 2; round++) begin
      pick_ports(ports, 2);
      resend_port[round] = ports[0];
      first_port[round] = ports[1];
      flits[round] = notice(1, defer_row(round), PortZMinus, FaultTimeout, 8'h90 + round);
      @(negedge clock_if.clk);
      copy.delete();
      copy.push_back(control_flit(resend_of(flits[round])));
      bfm[resend_port[round]].push_packet(copy);
      reference.receive(resend_port[round], resend_of(flits[round]), NumTorusPorts);
      repeat (2) @(negedge clock_if.clk);
      copy.delete();
      copy.push_back(control_flit(flits[round]));
      bfm[first_port[round]].push_packet(copy);
      reference.receive(first_port[round], flits[round], NumTorusPorts);
      if (round == 1) begin
        @(negedge clock_if.clk);
        answer = fill[1];
        answer.kind = ControlAck;
        send_control(silent, answer);
      end
      settle(DeferGap);
      $display("round %0d: resend on port %0d in cycle %0d, first copy on port %0d in cycle %0d", round,
               resend_port[round], rx_cycle(resend_port[round], resend_of(flits[round])),
               first_port[round], rx_cycle(first_port[round], flits[round]));
      if (count_sent(resend_port[round], ControlAck, agr_tb_notice_key(flits[round])) != 1 ||
          count_sent(first_port[round], ControlAck, agr_tb_notice_key(flits[round])) != 1)
        fail($sformatf("round %0d: the two copies acknowledged %0d and %0d times", round,
                       count_sent(resend_port[round], ControlAck, agr_tb_notice_key(flits[round])),
                       count_sent(first_port[round], ControlAck, agr_tb_notice_key(flits[round]))));
      if (round == 1) begin
        check_forwarded(flits[round], "notice deferred beside its own lookup, entry freed");
        continue;
      end

      // the owed path forwards it on the next free entry, so that nothing is owed again
      check_not_sent(flits[round], "notice deferred beside its own lookup");
      answer = fill[0];
      answer.kind = ControlAck;
      send_control(silent, answer);
      settle(DeferGap);
      check_forwarded(flits[round], "notice deferred beside its own lookup");
    end
    read_events(events);
    if (count_notice_events(events, InfoDeferred) != 2 || count_notice_events(events, InfoNew) != 0)
      fail($sformatf("%0d deferrals and %0d new notices logged, expected 2 and 0",
                     count_notice_events(events, InfoDeferred), count_notice_events(events, InfoNew)));
    check_deferred("after both rounds");

    release_record(silent, fill);
    foreach (flits[round]) check_forwarded(flits[round], $sformatf("round %0d", round));
    check_busy("after the forwards");
    check_window("after the forwards");
  endtask

  // Every torus port is declared while a deferred notice is owed and the record is full. The
  // entries lose their ports and free, the six declarations take entries first, then the owed
  // path records the notice. No port is live, so each entry frees at once and FLOOD_BUSY falls.
  task automatic test_defer_all_declared();
    int unsigned in_port = random.range(0, NumTorusPorts - 1);
    int unsigned silent = (in_port + random.range(1, NumTorusPorts - 1)) % NumTorusPorts;
    agr_control_flit_t fill[$];
    agr_control_flit_t flit;
    int unsigned logged[NumTorusPorts];
    host.apb.write(RegResendTimeout, 32'd0);
    fill_record(in_port, silent, fill);
    flit = notice(1, defer_row(6), PortYPlus, FaultSoftware, 8'h77);
    send_control((in_port + 1) % NumTorusPorts, flit);
    settle(DeferGap);
    check_not_sent(flit, "notice deferred before the declarations");
    check_deferred("with the notice owed");

    // one write declares every port at once, and the declarations are then recorded one a cycle
    foreach (auto_ack[p]) auto_ack[p] = 1'b0;
    for (int p = 0; p < NumTorusPorts; p++) reference.drop_port(p);
    for (int p = 0; p < NumTorusPorts; p++) void'(reference.declare_software(p, accepted_seq(p)));
    host.apb.write(RegFaultDeclare, 32'h3f);
    for (int p = 0; p < NumTorusPorts; p++) logged[p] = control_log[p].size();
    cycles(400);
    for (int p = 0; p < NumTorusPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) bfm[p].tx_queue[v].delete();
      check_link(p, 1'b0);
    end
    for (int p = 0; p < NumTorusPorts; p++)
    if (control_log[p].size() != logged[p])
      fail($sformatf("port %0d sent %0d control flits after its declaration", p,
                     control_log[p].size() - logged[p]));
    if (reference.flood_busy()) fail("the reference is still busy with every port declared");
    check_busy("with every port declared");
    check_window("with every port declared");
    map_expect(flit.origin, flit.origin_port, "with every port declared");
    for (int p = 0; p < NumTorusPorts; p++) map_expect(here, p, "with every port declared");
  endtask

  task automatic run_test();
    case (test_name)
      "forward": test_forward();
      "duplicate": test_duplicate();
      "same_cycle": test_same_cycle();
      "two_origins": test_two_origins();
      "old_epoch": test_old_epoch();
      "record_full": test_record_full();
      "resend": test_resend();
      "ack_declare": test_ack_declare();
      "declare": test_declare();
      "link_down": test_link_down();
      "merge": test_merge();
      "far_end": test_far_end();
      "window": test_window();
      "channel_zero": test_channel_zero();
      "epoch_alias": test_epoch_alias();
      "credit_hold": test_credit_hold();
      "flood_busy": test_flood_busy();
      "live_leave": test_live_leave();
      "commit_refused": test_commit_refused();
      "resend_freed": test_resend_freed();
      "resend_new": test_resend_new();
      "resend_slot": test_resend_slot();
      "origin_kept": test_origin_kept();
      "declared_copy": test_declared_copy();
      "map_notices": test_map_notices();
      "map_apb": test_map_apb();
      "begin_raise": test_begin_raise();
      "record_free": test_record_free();
      "defer_two_full": test_defer_two_full();
      "defer_two_ports": test_defer_two_ports();
      "defer_queue_full": test_defer_queue_full();
      "defer_owed_row": test_defer_owed_row();
      "defer_two_epochs": test_defer_two_epochs();
      "defer_far_end": test_defer_far_end();
      "defer_commit": test_defer_commit();
      "defer_reset": test_defer_reset();
      "defer_lookup_order": test_defer_lookup_order();
      "defer_all_declared": test_defer_all_declared();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  task automatic configure();
    bit accepted;
    void'(agr_model_reset(SizeX, SizeY, SizeZ));
    void'(agr_model_build(0));
    host.configure(2);
    host.apb.write(RegHeartbeat, 32'd32);
    host.apb.write(RegResendTimeout, 32'd256);
    host.tables.load(0);
    host.tables.commit(0, accepted);
    if (!accepted) $fatal(1, "first commit refused");
    // the reference takes map writes as done at once, so no test starts inside the commit sweep
    wait_sweep();
  endtask

  task automatic wait_links_up(int unsigned limit = 5000);
    int unsigned waited = 0;
    bit all_up;
    do begin
      all_up = 1'b1;
      for (int p = 0; p < NumTorusPorts; p++) if (bfm[p].state != BfmUp) all_up = 1'b0;
      if (!all_up) cycles(1);
      if (++waited > limit) $fatal(1, "links not up after %0d cycles", limit);
    end while (!all_up);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "forward";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    agr_tb_random::base_seed = seed;
    random = new("ctrl");
    next_origin = 0;

    here = '{z: CoordWidth'(HereZ), y: CoordWidth'(HereY), x: CoordWidth'(HereX)};
    dim_last = '{z: CoordWidth'(SizeZ - 1), y: CoordWidth'(SizeY - 1), x: CoordWidth'(SizeX - 1)};
    here_id = int'(here);
    void'(agr_model_reset(SizeX, SizeY, SizeZ));
    reference = new(here_id, Cfg.RecordDepth, dim_last);
    reference.resend_timeout = ResendTimeout;
    foreach (auto_ack[p]) auto_ack[p] = 1'b1;

    clock = new(clock_if);
    watchdog = new("ctrl", 400_000);
    scoreboard = new("ctrl", watchdog);
    env = new("ctrl", "host", "", here, dim_last, node.reset_if, node.apb_if, node.inject_if,
              node.eject_if, node.ring_if, scoreboard);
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
      monitor[p] = env.monitor[p];
    end

    clock.start();
    fork
      reset.apply(8);
      watchdog.run(clock_if);
    join_none
    env.run_channels();
    reset.wait_released();

    // transmit words are unknown until the reset reaches the links
    env.run_monitors('1);
    host.start();
    for (int p = 0; p < NumTorusPorts; p++) bfm[p].power_up();
    bfm_running = 1'b1;
    configure();
    wait_links_up();

    run_test();

    settle();
    reference.final_check();
    for (int p = 0; p < NumTorusPorts; p++)
    $display("port %0d: %0d control flits out", p, control_log[p].size());
    if (agr_tb_pkg::failures != 0) $fatal(1, "%0d failures", agr_tb_pkg::failures);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  cover_deferral : cover property (@(posedge clock_if.clk) seen_deferral);
  cover_deferral_queue_full : cover property (@(posedge clock_if.clk) seen_queue_full);
  cover_owed_recorded : cover property (@(posedge clock_if.clk) seen_owed_recorded);
  cover_first_copy_looked_up : cover property (@(posedge clock_if.clk) seen_first_looked_up);
  cover_deferral_beside_owed_clear : cover property (@(posedge clock_if.clk) seen_row_race);

endmodule
