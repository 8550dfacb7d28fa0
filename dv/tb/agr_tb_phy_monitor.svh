class agr_tb_phy_monitor;

  virtual agr_tb_phy_if vif;
  string name;
  int unsigned node;
  int unsigned port;
  agr_tb_flit_listener listeners[$];

  // transmit side
  agr_tb_flit_record_t tx_heads[$];
  int unsigned tx_new_flits;
  int unsigned tx_replayed_flits;
  int unsigned tx_idle_words;
  longint unsigned tx_last_new_cycle;
  local bit tx_synced;
  local logic [SeqWidth-1:0] tx_next_seq;
  local logic [FlitWidth-1:0] tx_sent_data[2**SeqWidth];
  local logic [VcWidth+2:0] tx_sent_kind[2**SeqWidth];
  local bit worm_open[NumVcs];

  // receive side
  agr_tb_flit_record_t rx_heads[$];
  int unsigned rx_good_flits;
  int unsigned rx_bad_words;
  local bit rx_synced;
  local logic [SeqWidth-1:0] rx_next_seq;

  // credit rule of the far input buffer, seen from this transmitter
  bit credit_check = 1'b1;
  int unsigned credit_violations;
  local int unsigned credit_sent[NumVcs];
  local logic [FreedWidth-1:0] credit_freed[NumVcs];

  bit record_heads = 1'b1;
  bit record_flits = 1'b0;
  agr_tb_flit_record_t tx_flits[$];

  function new(virtual agr_tb_phy_if vif, string name, int unsigned node, int unsigned port);
    this.vif  = vif;
    this.name = name;
    this.node = node;
    this.port = port;
  endfunction

  function void add_listener(agr_tb_flit_listener listener);
    listeners.push_back(listener);
  endfunction

  // after a retrain or a router reset the sequence numbers start again
  function void resync();
    tx_synced = 1'b0;
    rx_synced = 1'b0;
    foreach (worm_open[v]) worm_open[v] = 1'b0;
    credit_restart();
  endfunction

  function void credit_restart();
    foreach (credit_sent[v]) begin
      credit_sent[v]  = 0;
      credit_freed[v] = '0;
    end
  endfunction

  function int unsigned occupancy(int v);
    logic [FreedWidth-1:0] held = FreedWidth'(credit_sent[v]) - credit_freed[v];
    return int'(held);
  endfunction

  // a flit may go on channel v while v holds fewer than BufReserved flits or the shared part
  // still has room, which for an adaptive channel ends BufEscapeShare slots early; the far end's
  // counters reach this monitor no later than the sender
  function void check_credit(agr_tb_flit_record_t flit);
    int unsigned shared = 0;
    int unsigned limit = AgrDefaultCfg.BufDepth - NumVcs * AgrDefaultCfg.BufReserved;
    int unsigned own;
    foreach (credit_sent[v]) begin
      int unsigned held = occupancy(v);
      if (held > AgrDefaultCfg.BufReserved) shared += held - AgrDefaultCfg.BufReserved;
    end
    if (flit.vc >= VcAdaptive0) limit -= AgrDefaultCfg.BufEscapeShare;
    own = occupancy(int'(flit.vc));
    if (own >= AgrDefaultCfg.BufReserved && shared >= limit) begin
      credit_violations++;
      fail_at_cycle($sformatf(
                    "%s: flit sent on channel %0d holding %0d with %0d shared in use",

                    name,
                    flit.vc,
                    own,
                    shared
                    ));
    end
    credit_sent[flit.vc]++;
  endfunction

  function agr_tb_flit_record_t record(agr_phy_word_t word);
    agr_tb_flit_record_t flit;
    flit.cycle = current_cycle - 1;
    flit.node = node;
    flit.port = port;
    flit.vc = word.ctrl.vc;
    flit.ftype = word.ctrl.ftype;
    flit.poison = word.ctrl.poison;
    flit.seq = word.ctrl.seq;
    flit.data = word.data;
    return flit;
  endfunction

  function void check_order(agr_tb_flit_record_t flit);
    if (32'(flit.vc) >= NumVcs) begin
      fail_at_cycle($sformatf("%s: data flit on channel %0d", name, flit.vc));
      return;
    end
    if (is_head(flit.ftype)) begin
      if (worm_open[flit.vc]) begin
        fail_at_cycle($sformatf("%s: head on channel %0d inside an open packet", name, flit.vc));
      end
      worm_open[flit.vc] = !is_tail(flit.ftype);
    end else begin
      if (!worm_open[flit.vc]) begin
        fail_at_cycle($sformatf("%s: body flit on channel %0d outside a packet", name, flit.vc));
      end
      if (is_tail(flit.ftype)) worm_open[flit.vc] = 1'b0;
    end
  endfunction

  function void sample_tx(agr_phy_word_t word);
    agr_tb_flit_record_t flit;
    if (word.valid !== 1'b1) return;
    if (!link_word_good(word)) begin
      fail_at_cycle($sformatf("%s: transmitted word with bad crc or unknown bits", name));
      return;
    end
    if (word.ctrl.train != TrainUp) begin
      tx_synced = 1'b0;
      foreach (worm_open[v]) worm_open[v] = 1'b0;
      credit_restart();
      foreach (listeners[i]) listeners[i].link_restarted(node, port);
    end
    if (!word.ctrl.is_data) begin
      tx_idle_words++;
      return;
    end
    flit = record(word);
    if (tx_synced && word.ctrl.seq != tx_next_seq) begin
      // a replay resends an older flit unchanged
      tx_replayed_flits++;
      if (tx_sent_data[word.ctrl.seq] !== word.data ||
          tx_sent_kind[word.ctrl.seq] !== {word.ctrl.vc, word.ctrl.ftype, word.ctrl.poison}) begin
        fail_at_cycle($sformatf(
                      "%s: replayed flit seq %0d differs from the original", name, word.ctrl.seq));
      end
      return;
    end
    tx_synced = 1'b1;
    tx_next_seq = word.ctrl.seq + 1'b1;
    tx_sent_data[word.ctrl.seq] = word.data;
    tx_sent_kind[word.ctrl.seq] = {word.ctrl.vc, word.ctrl.ftype, word.ctrl.poison};
    tx_new_flits++;
    tx_last_new_cycle = flit.cycle;
    check_order(flit);
    if (credit_check) check_credit(flit);
    if (record_heads && is_head(flit.ftype)) tx_heads.push_back(flit);
    if (record_flits) tx_flits.push_back(flit);
    foreach (listeners[i]) listeners[i].flit_sent(flit);
  endfunction

  function void sample_rx(agr_phy_word_t word);
    if (word.valid !== 1'b1) return;
    if (!link_word_good(word)) begin
      rx_bad_words++;
      return;
    end
    // The occupancy restarts when this end goes up, which can be before the far end does, so
    // the far end's training words end neither the count of flits sent nor the freed counters.
    if (word.ctrl.train != TrainUp) begin
      rx_synced = 1'b0;
    end else begin
      foreach (credit_freed[v]) credit_freed[v] = word.ctrl.freed[v];
    end
    if (!word.ctrl.is_data) return;
    if (rx_synced && word.ctrl.seq != rx_next_seq) return;
    rx_synced   = 1'b1;
    rx_next_seq = word.ctrl.seq + 1'b1;
    rx_good_flits++;
    if (record_heads && is_head(word.ctrl.ftype)) rx_heads.push_back(record(word));
  endfunction

  // The first rising edge is not sampled. A router whose synchronized reset starts low from a
  // random start state sees no falling edge of it, so its registers take their reset values only
  // at that edge.
  task run();
    @(posedge vif.clk);
    forever begin
      @(posedge vif.clk);
      sample_tx(vif.tx.word);
      sample_rx(vif.rx.word);
    end
  endtask

endclass
