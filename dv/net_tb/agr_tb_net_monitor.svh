typedef struct {
  int unsigned node_index;
  longint unsigned cycle;
  longint id;
  agr_route_word_t word;
} agr_tb_departure_t;

typedef struct {
  int unsigned node;
  int unsigned port;
  longint unsigned cycle;
  bit escape;
} agr_tb_head_step_t;

// transmit side of one link direction, whose receive side sees the same word latency cycles later
class agr_tb_net_monitor;

  localparam int unsigned HistoryDepth = 32;

  virtual agr_tb_phy_if vif;
  string name;
  int unsigned node_index;
  agr_node_t node;
  int unsigned far_index;
  int unsigned port;
  int unsigned latency;
  agr_tb_flood flood;
  agr_tb_scoreboard scoreboard;

  int unsigned new_flits;
  int unsigned control_flits;
  int unsigned escape_heads;
  int unsigned poisoned_tails;
  bit trace_heads;
  static agr_tb_head_step_t head_trace[int unsigned][$];
  static bit record_departures;
  static longint unsigned notice_first[int unsigned];
  static agr_control_flit_t notice_copy[int unsigned];
  static int unsigned resend_copies;
  static agr_tb_departure_t departures[$];
  static int unsigned reinjections[longint];
  // user flits leaving each node and the first arrival of every notice at each node
  static agr_tb_load_counter load;
  static longint unsigned delivered[int unsigned][int unsigned];

  local bit synced;
  local bit was_up;
  local logic [SeqWidth-1:0] next_seq;
  local longint open_id[NumVcs];
  local longint unsigned open_cycle[NumVcs];
  local longint history_id[NumVcs][$];
  local agr_route_word_t history_word[NumVcs][$];
  local longint down_id[NumVcs][$];
  local agr_route_word_t down_word[NumVcs][$];

  function new(virtual agr_tb_phy_if vif, string name, int unsigned node_index, agr_node_t node,
               int unsigned port, int unsigned far_index, int unsigned latency, agr_tb_flood flood,
               agr_tb_scoreboard scoreboard);
    this.vif = vif;
    this.name = name;
    this.node_index = node_index;
    this.node = node;
    this.port = port;
    this.far_index = far_index;
    this.latency = latency;
    this.flood = flood;
    this.scoreboard = scoreboard;
    foreach (open_id[v]) open_id[v] = -1;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      sample(vif.tx.word);
    end
  endtask

  // a notice's key, epoch above origin node above origin port
  static function int unsigned notice_key(int epoch, int origin, int port);
    return (int'(epoch & 255) << 16) | (int'(origin & 12'hfff) << 3) | int'(port & 7);
  endfunction

  // A worm left open by a link that went down belongs to no later packet. The heads sent before
  // the link went down are kept apart, because the log entries of their recovery discards and
  // cuts are matched only at the end of the test, when a retrained link may have sent many more.
  function void link_left_up();
    synced = 1'b0;
    foreach (open_id[v]) open_id[v] = -1;
    foreach (history_id[v]) begin
      foreach (history_id[v][i]) begin
        down_id[v].push_back(history_id[v][i]);
        down_word[v].push_back(history_word[v][i]);
      end
      history_id[v].delete();
      history_word[v].delete();
    end
    void'(agr_model_sb_restart(int'(node), int'(port)));
  endfunction

  function void sample(agr_phy_word_t word);
    agr_tb_flit_record_t flit;
    if (word.valid !== 1'b1) return;
    if (word.ctrl.train != TrainUp) begin
      if (was_up) link_left_up();
      was_up = 1'b0;
      return;
    end
    was_up = 1'b1;
    if (!word.ctrl.is_data) return;
    if (synced && word.ctrl.seq != next_seq) return;
    synced   = 1'b1;
    next_seq = word.ctrl.seq + 1'b1;
    new_flits++;
    if (load != null && word.ctrl.vc != VcControl) load.add(node_index, current_cycle - 1);

    flit.cycle = current_cycle - 1;
    flit.node = node;
    flit.port = port;
    flit.vc = word.ctrl.vc;
    flit.ftype = word.ctrl.ftype;
    flit.poison = word.ctrl.poison;
    flit.seq = word.ctrl.seq;
    flit.data = word.data;
    if (flit.vc == VcControl) control_flit(flit);
    else user_flit(flit);
    scoreboard.flit_sent(flit);
  endfunction

  function void control_flit(agr_tb_flit_record_t flit);
    agr_control_flit_t control = flit.data;
    control_flits++;
    if (control.kind == ControlNotice) begin
      int unsigned key = notice_key(int'(control.epoch), int'(control.origin),
                                    int'(control.origin_port));
      if (!notice_first.exists(key)) begin
        notice_first[key] = flit.cycle;
        notice_copy[key] = control;
      end else if (control.fault != notice_copy[key].fault ||
                   control.last_seq != notice_copy[key].last_seq) begin
        fail_at_cycle($sformatf("%s: notice of epoch %0d from %03h port %0d with fault %0d sequence %0d, first copy %0d and %0d",
                                name, control.epoch, control.origin, control.origin_port,
                                control.fault, control.last_seq, notice_copy[key].fault,
                                notice_copy[key].last_seq));
      end
      resend_copies += control.resend;
      if (!delivered[far_index].exists(key)) delivered[far_index][key] = flit.cycle + latency;
      flood.notice(far_index, flit.cycle + latency, int'(control.origin));
    end
    else if (control.kind == ControlAck) flood.acks_seen++;
  endfunction

  function void user_flit(agr_tb_flit_record_t flit);
    longint id;
    if (is_head(flit.ftype)) begin
      agr_route_word_t word = flit.data[RouteWordWidth-1:0];
      id = longint'(agr_tb_packet::id_of(flit.data));
      history_id[flit.vc].push_back(id);
      history_word[flit.vc].push_back(word);
      if (history_id[flit.vc].size() > HistoryDepth) begin
        void'(history_id[flit.vc].pop_front());
        void'(history_word[flit.vc].pop_front());
      end
      if (word.reinjected && !reinjections.exists(id)) begin
        fail_at_cycle($sformatf("%s: packet %0d carries the reinjected bit and was never reinjected",
                                name, id));
      end
      if (word.escape) begin
        int code;
        escape_heads++;
        code = agr_model_sb_hop(id, int'(node), int'(port), int'(word.epoch), int'(word.phase_down));
        if (code != 0) begin
          fail_at_cycle($sformatf("%s: escape hop of packet %0d%s refused by the model (%0d)",
                                  name, id, word.reinjected ? " (reinjected)" : "", code));
        end
      end
      if (record_departures) departures.push_back('{node_index, flit.cycle, id, word});
      if (trace_heads) head_trace[int'(id)].push_back('{node_index, port, flit.cycle, word.escape});
      open_id[flit.vc] = is_tail(flit.ftype) ? -1 : id;
      open_cycle[flit.vc] = flit.cycle;
    end else begin
      if (flit.poison && is_tail(flit.ftype)) begin
        poisoned_tails++;
        if (open_id[flit.vc] >= 0) begin
          void'(agr_model_sb_poison_packet(open_id[flit.vc], int'(node)));
        end else begin
          fail_at_cycle($sformatf("%s: poisoned tail on channel %0d with no open packet", name,
                                  flit.vc));
        end
      end
      if (is_tail(flit.ftype)) open_id[flit.vc] = -1;
    end
  endfunction

  // every reinjection starts a new escape path. It is taken from the drain unit's reinjection
  // channel, because the routing word shows only the first drain and the log is read too late
  static function void packet_reinjected(longint id);
    reinjections[id]++;
    if (agr_model_sb_restart_path(id) != 0)
      fail_at_cycle($sformatf("reinjection of packet %0d refused by the model", id));
  endfunction

  // worms whose head has reached the far input and whose tail has not been sent
  function int unsigned open_worms();
    int unsigned count = 0;
    for (int v = VcEscape; v < NumVcs; v++)
      count += (open_id[v] >= 0 && current_cycle > open_cycle[v] + latency + 1);
    return count;
  endfunction

  // the packet whose worm a cut on this link's far input closed, or that the link's recovery
  // discarded, found by its routing word among the heads sent before the link went down
  function longint cut_packet(int unsigned vc, agr_route_word_t word);
    if (vc >= NumVcs) return -1;
    for (int i = down_id[vc].size() - 1; i >= 0; i--) begin
      agr_route_word_t seen = down_word[vc][i];
      if (seen.src == word.src && seen.dst == word.dst && seen.length == word.length)
        return down_id[vc][i];
    end
    for (int i = history_id[vc].size() - 1; i >= 0; i--) begin
      agr_route_word_t seen = history_word[vc][i];
      if (seen.src == word.src && seen.dst == word.dst && seen.length == word.length)
        return history_id[vc][i];
    end
    return -1;
  endfunction

endclass
