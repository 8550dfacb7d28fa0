class agr_tb_scoreboard extends agr_tb_flit_listener;

  string name;
  agr_tb_watchdog watchdog;
  int unsigned expected_count;
  int unsigned delivered_count;
  int unsigned error_count;
  local agr_tb_packet sent[int unsigned];
  local bit finished[int unsigned];

  function new(string name, agr_tb_watchdog watchdog = null);
    this.name = name;
    this.watchdog = watchdog;
  endfunction

  static function longint hash_beats(const ref logic [FlitWidth-1:0] beats[$]);
    longint hash = 0;
    foreach (beats[i]) hash = agr_model_hash(hash, beats[i], int'(i == 0));
    return hash;
  endfunction

  function void check_code(int code, string what);
    if (code != 0) begin
      error_count++;
      fail_at_cycle($sformatf("%s: model reports error %0d on %s", name, code, what));
    end
  endfunction

  // at the last accepted injection beat
  function void expect_packet(agr_tb_packet packet);
    sent[packet.id] = packet;
    expected_count++;
    check_code(agr_model_sb_expect(
               longint'(packet.id),
               int'(packet.src),
               int'(packet.dst),
               int'(packet.length),
               hash_beats(
                   packet.beats)
               ), packet.describe());
    if (watchdog != null) watchdog.packet_started(packet);
  endfunction

  function void deliver(agr_tb_packet frame, agr_node_t node);
    string problem = agr_tb_packet::check_frame(frame.beats, node);
    if (problem != "") begin
      error_count++;
      fail_at_cycle($sformatf("%s: frame at node %03h: %s", name, node, problem));
    end
    if (sent.exists(frame.id)) begin
      problem = sent[frame.id].compare(frame.beats);
      if (problem != "") begin
        error_count++;
        fail_at_cycle($sformatf(
                      "%s: %s at node %03h: %s", name, sent[frame.id].describe(), node, problem));
      end
      frame.first_accept_cycle = sent[frame.id].first_accept_cycle;
      frame.last_accept_cycle = sent[frame.id].last_accept_cycle;
      frame.dst = sent[frame.id].dst;
    end
    delivered_count++;
    finished[frame.id] = 1'b1;
    check_code(agr_model_sb_deliver(
               longint'(frame.id), int'(node), int'(frame.beats.size()), hash_beats(frame.beats)),
               $sformatf("delivery of packet %0d at node %03h", frame.id, node));
    if (watchdog != null) watchdog.packet_finished(frame.id);
  endfunction

  // a packet that the bench knows may be gone, for example inside a router that was reset
  function void excuse(agr_tb_packet packet, int unsigned node);
    finished[packet.id] = 1'b1;
    check_code(agr_model_sb_lost(int'(node), int'(packet.src), int'(packet.dst)), "lost record");
    if (watchdog != null) watchdog.packet_finished(packet.id);
  endfunction

  function void excuse_outstanding(int unsigned node);
    foreach (sent[id]) begin
      if (!finished.exists(id)) excuse(sent[id], node);
    end
  endfunction

  virtual function void flit_sent(agr_tb_flit_record_t flit);
    longint id = -1;
    if (!flit.poison && flit.vc != VcControl) begin
      id = is_head(flit.ftype) ? longint'(agr_tb_packet::id_of(flit.data)) :
          longint'(flit.data[31:0]);
    end
    check_code(agr_model_sb_flit(
               int'(flit.node), int'(flit.port), int'(flit.vc), int'(flit.ftype), id), $sformatf(
               "flit on node %03h port %0d channel %0d", flit.node, flit.port, flit.vc));
  endfunction

  virtual function void link_restarted(int unsigned node, int unsigned port);
    check_code(agr_model_sb_restart(int'(node), int'(port)), $sformatf(
               "restart of node %03h port %0d", node, port));
  endfunction

  function bit is_finished(int unsigned id);
    return finished.exists(id);
  endfunction

  function bit is_expected(int unsigned id);
    return sent.exists(id);
  endfunction

  function int unsigned outstanding();
    return sent.num() - finished.num();
  endfunction

  function void show_outstanding();
    foreach (sent[id]) if (!finished.exists(id)) $display("  outstanding: %s", sent[id].describe());
  endfunction

  function int final_check();
    int errors = agr_model_sb_final();
    if (errors != 0)
      fail_at_cycle($sformatf("%s: model scoreboard ends with %0d errors", name, errors));
    return errors + int'(error_count);
  endfunction

endclass
