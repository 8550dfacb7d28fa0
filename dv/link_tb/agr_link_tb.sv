module agr_link_tb;
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;
  import agr_link_bfm_pkg::*;

  localparam agr_cfg_t Cfg = AgrDefaultCfg;
  localparam int unsigned Latency = 3;
  localparam int unsigned GrantDelay = 2;
  localparam longint unsigned CycleLimit = 400_000;

  logic clk;
  logic rst_n;

  // dut ports
  agr_phy_req_t phy_tx;
  agr_phy_rsp_t phy_rx;
  agr_csr_cfg_t cfg;
  logic enable;
  logic retrain;
  logic declare;
  logic far_notice;
  logic [SeqWidth-1:0] far_seq;
  logic rx_valid;
  agr_flit_t rx_flit;
  agr_table_read_t lookahead;
  logic [NumVcs-1:0] rx_freed;
  logic rx_empty;
  logic tx_valid;
  agr_flit_t tx_flit;
  logic tx_ready;
  logic [NumVcs-1:0] tx_store_ok;
  logic [NumVcs-1:0][FreedWidth-1:0] credit_return;
  logic credit_reset;
  agr_link_status_t status;
  logic down;
  logic [SeqWidth-1:0] last_rx_seq;
  logic [NumPortCounters-1:0] count;
  agr_event_t link_event;

  agr_link #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .phy_tx_o       (phy_tx),
      .phy_rx_i       (phy_rx),
      .cfg_i          (cfg),
      .enable_i       (enable),
      .retrain_i      (retrain),
      .declare_i      (declare),
      .far_notice_i   (far_notice),
      .far_seq_i      (far_seq),
      .rx_valid_o     (rx_valid),
      .rx_flit_o      (rx_flit),
      .lookahead_o    (lookahead),
      .rx_freed_i     (rx_freed),
      .rx_empty_i     (rx_empty),
      .rx_poison_i    ('0),
      .tx_valid_i     (tx_valid),
      .tx_flit_i      (tx_flit),
      .tx_ready_o     (tx_ready),
      .tx_store_ok_o  (tx_store_ok),
      .credit_return_o(credit_return),
      .credit_reset_o (credit_reset),
      .status_o       (status),
      .down_o         (down),
      .last_rx_seq_o  (last_rx_seq),
      .count_o        (count),
      .event_o        (link_event)
  );

  // clock
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // lookahead of the word on the receive interface, seen at the end of its cycle
  agr_table_read_t lookahead_seen;
  always_ff @(posedge clk) lookahead_seen <= lookahead;

  // bench state
  agr_link_channel to_bfm;
  agr_link_channel to_dut;
  agr_link_bfm bfm;
  agr_link_rng rng;
  string test_name;
  int unsigned seed;
  longint unsigned cycle;
  bit running;

  // switch side of the dut: flits to transmit and downstream occupancy
  agr_flit_t out_queue[NumVcs][$];
  agr_flit_t grant_pipe[$];
  bit grant_pipe_valid[$];
  int unsigned out_occupancy[NumVcs];
  bit out_open[NumVcs];
  bit out_hold;
  int unsigned out_sent;
  int unsigned credit_resets;

  // input unit side of the dut
  agr_flit_t in_buffer[NumVcs][$];
  int unsigned in_free_one_in;
  bit in_hold;
  int unsigned in_received;
  int unsigned in_freed_total[NumVcs];

  // observations
  int unsigned down_pulses;
  longint unsigned down_cycle;
  int unsigned count_total[NumPortCounters];
  longint unsigned tx_word_cycles[$];
  longint unsigned tx_resend_cycles[$];
  logic [SeqWidth-1:0] tx_max_seq;
  bit tx_any_data;
  int unsigned dut_replay_reqs;

  // recovery model: every flit given to the link since it last came up, so index = sequence number
  agr_flit_t given_log[$];
  int unsigned sent_count;
  bit loop_mode;
  agr_flit_t loop_expect[NumVcs][$];
  int unsigned loop_sequence[$];
  agr_event_t cut_expect[$];
  int unsigned loop_received;
  int unsigned cut_events;
  longint unsigned first_cut_cycle;

  int unsigned failures;

  function automatic void fail(string text);
    failures++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic int unsigned shared_in_use(const ref int unsigned occupancy[NumVcs]);
    int unsigned total = 0;
    for (int v = 0; v < NumVcs; v++)
    if (occupancy[v] > Cfg.BufReserved) total += occupancy[v] - Cfg.BufReserved;
    return total;
  endfunction

  function automatic int unsigned shared_limit(int unsigned vc);
    if (vc >= VcAdaptive0) return Cfg.BufDepth - NumVcs * Cfg.BufReserved - Cfg.BufEscapeShare;
    return Cfg.BufDepth - NumVcs * Cfg.BufReserved;
  endfunction

  function automatic bit out_may_send(int unsigned vc);
    if (out_occupancy[vc] < Cfg.BufReserved) return 1'b1;
    return shared_in_use(out_occupancy) < shared_limit(vc);
  endfunction

  // packets
  function automatic void make_packet(int unsigned vc, int unsigned length,
                                      ref agr_flit_t flits[$]);
    agr_flit_t flit;
    agr_route_word_t route;
    flits.delete();
    for (int i = 0; i < length; i++) begin
      flit.poison = 1'b0;
      flit.vc = vc;
      flit.data = rng.wide();
      if (i == 0) begin
        route = flit.data[RouteWordWidth-1:0];
        route.length = length;
        flit.data[RouteWordWidth-1:0] = route;
      end
      if (length == 1) flit.ftype = FlitHeadTail;
      else if (i == 0) flit.ftype = FlitHead;
      else if (i == length - 1) flit.ftype = FlitTail;
      else flit.ftype = FlitBody;
      if (is_tail(flit.ftype) && rng.one_in(8)) flit.poison = 1'b1;
      flits.push_back(flit);
    end
  endfunction

  function automatic int unsigned random_length(int unsigned vc);
    if (vc == VcControl) return 1;
    return rng.range(1, MaxPacketFlits);
  endfunction

  function automatic void queue_to_dut(int unsigned vc, int unsigned length);
    agr_flit_t flits[$];
    make_packet(vc, length, flits);
    bfm.push_packet(flits);
  endfunction

  function automatic void queue_from_dut(int unsigned vc, int unsigned length);
    agr_flit_t flits[$];
    make_packet(vc, length, flits);
    foreach (flits[i]) out_queue[vc].push_back(flits[i]);
  endfunction

  function automatic void queue_random(int unsigned packets_in, int unsigned packets_out);
    int unsigned vc;
    repeat (packets_in) begin
      vc = rng.below(NumVcs);
      queue_to_dut(vc, random_length(vc));
    end
    repeat (packets_out) begin
      vc = rng.below(NumVcs);
      queue_from_dut(vc, random_length(vc));
    end
  endfunction

  // switch model: grant in cycle t, flit on tx_flit_i in cycle t + GrantDelay
  function automatic void switch_step(output logic valid, output agr_flit_t flit);
    agr_flit_t granted;
    bit grant;
    int unsigned start;
    int unsigned vc;

    if (credit_reset && !status.up) fail("credit_reset_o outside the first cycle of the up state");
    if (!status.up && !was_up && credit_return != '0)
      fail("credit returned later than the first cycle after leaving the up state");
    was_up = status.up;
    if (credit_reset) begin
      given_log.delete();
      sent_count = 0;
      credit_resets++;
      for (int v = 0; v < NumVcs; v++) out_occupancy[v] = 0;
    end
    for (int v = 0; v < NumVcs; v++) begin
      if (credit_return[v] > out_occupancy[v]) begin
        fail($sformatf(
             "credit_return vc%0d = %0d with %0d flits outstanding",
             v,
             credit_return[v],
             out_occupancy[v]
             ));
        out_occupancy[v] = 0;
      end else begin
        out_occupancy[v] -= credit_return[v];
      end
    end

    grant   = 1'b0;
    granted = '0;
    if (tx_ready && !out_hold) begin
      start = rng.below(NumVcs);
      for (int i = 0; i < NumVcs && !grant; i++) begin
        vc = (start + i) % NumVcs;
        if (out_queue[vc].size() == 0 || !out_may_send(vc)) continue;
        if (!out_open[vc] && !tx_store_ok[vc]) continue;
        granted = out_queue[vc].pop_front();
        out_open[vc] = !is_tail(granted.ftype);
        out_occupancy[vc]++;
        grant = 1'b1;
      end
    end
    grant_pipe.push_back(granted);
    grant_pipe_valid.push_back(grant);
    valid = grant_pipe_valid.pop_front();
    flit  = grant_pipe.pop_front();
    if (valid) begin
      bfm.expect_flit(flit);
      out_sent++;
      given_cycle.push_back(cycle);
      given_data.push_back(flit.data);
      given_log.push_back(flit);
    end
  endfunction

  // input unit model: takes rx flits, frees slots
  function automatic void input_step(output logic [NumVcs-1:0] freed, output logic empty);
    int unsigned vc;
    int unsigned shared;
    agr_flit_t want;
    agr_route_word_t route;
    freed = '0;
    if (rx_valid && loop_mode) begin
      vc = rx_flit.vc;
      in_received++;
      loop_received++;
      if (loop_sequence.size() != 0 && loop_sequence.pop_front() != vc)
        fail($sformatf("looped-back flit %s out of sequence order", agr_flit_text(rx_flit)));
      if (vc >= NumVcs || loop_expect[vc].size() == 0) begin
        fail($sformatf("looped-back flit %s not expected", agr_flit_text(rx_flit)));
      end else begin
        want = loop_expect[vc].pop_front();
        if (rx_flit !== want)
          fail($sformatf(
               "looped-back flit %s, expected %s", agr_flit_text(rx_flit), agr_flit_text(want)));
      end
    end else if (rx_valid) begin
      vc = rx_flit.vc;
      in_received++;
      if (!previous_word_at_dut.valid || !agr_link_crc_good(
              previous_word_at_dut
          ) || !previous_word_at_dut.ctrl.is_data || previous_word_at_dut.data != rx_flit.data)
        fail("rx flit not from the good data word of the cycle before");
      else if (last_rx_seq != previous_word_at_dut.ctrl.seq)
        fail($sformatf(
             "last_rx_seq_o %0d, accepted seq %0d", last_rx_seq, previous_word_at_dut.ctrl.seq));
      if (bfm.sent.size() == 0) begin
        fail($sformatf("rx flit %s that was never sent", agr_flit_text(rx_flit)));
      end else begin
        want = bfm.sent.pop_front();
        if (rx_flit !== want)
          fail($sformatf("rx flit %s, expected %s", agr_flit_text(rx_flit), agr_flit_text(want)));
      end
    end
    if (rx_valid) begin
      vc = rx_flit.vc;
      if (vc < NumVcs) begin
        shared = 0;
        for (int v = 0; v < NumVcs; v++)
        if (in_buffer[v].size() > Cfg.BufReserved) shared += in_buffer[v].size() - Cfg.BufReserved;
        if (in_buffer[vc].size() >= Cfg.BufReserved &&
            shared >= Cfg.BufDepth - NumVcs * Cfg.BufReserved)
          fail($sformatf("vc%0d flit overflows the input buffer", vc));
        in_buffer[vc].push_back(rx_flit);
      end
      if (is_head(rx_flit.ftype) && vc != VcControl) begin
        route = rx_flit.data[RouteWordWidth-1:0];
        if (!lookahead_seen.valid || lookahead_seen.index != route.dst)
          fail($sformatf(
               "lookahead %0d/%h for a head to %h",
               lookahead_seen.valid,
               lookahead_seen.index,
               route.dst
               ));
      end
    end
    if (!in_hold) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (in_buffer[v].size() != 0 && rng.one_in(in_free_one_in)) begin
          void'(in_buffer[v].pop_front());
          freed[v] = 1'b1;
          in_freed_total[v]++;
        end
      end
    end
    empty = 1'b1;
    for (int v = 0; v < NumVcs; v++) if (in_buffer[v].size() != 0) empty = 1'b0;
  endfunction

  // acknowledgment of the last good word that reached the dut
  logic [SeqWidth-1:0] dut_known_ack;
  agr_phy_word_t previous_word_at_dut;
  int unsigned tx_data_words;
  int unsigned dut_bad_words;
  bit replay_pending;
  longint unsigned replay_request;
  longint unsigned replay_slot;
  logic [SeqWidth-1:0] replay_seq;
  longint unsigned given_cycle[$];
  logic [FlitWidth-1:0] given_data[$];
  int unsigned tx_latency_min;
  bit was_reset;
  bit was_up;
  logic [SeqWidth-1:0] tx_last_seq;
  logic [SeqWidth-1:0] ack_history[$];
  longint unsigned dut_last_good;
  longint unsigned dut_ack_progress;
  int unsigned max_window;
  int unsigned link_down_events;
  int unsigned link_up_events;
  logic [6:0] link_down_info;

  function automatic void observe();
    int unsigned window;
    if ($test$plusargs(
            "verbose"
        ) && count[PortCountFlitOut] && !(phy_tx.word.valid && phy_tx.word.ctrl.is_data))
      $display("dut: cycle %0d: flit-out pulse without a data word", cycle);
    if (phy_tx.word.valid && phy_tx.word.ctrl.is_data && phy_tx.word.ctrl.train == TrainUp &&
        phy_tx.word.ctrl.seq == SeqWidth'(sent_count))
      sent_count++;
    if (phy_tx.word.valid && phy_tx.word.ctrl.is_data) begin
      tx_data_words++;
      if ($test$plusargs("verbose"))
        $display(
            "dut: cycle %0d: sends seq %0d train %0d, flit-out pulse %0d",
            cycle,
            phy_tx.word.ctrl.seq,
            phy_tx.word.ctrl.train,
            count[PortCountFlitOut]
        );
      while (given_data.size() != 0 && given_data[0] != phy_tx.word.data && given_cycle[0] < cycle - 8) begin
        void'(given_data.pop_front());
        void'(given_cycle.pop_front());
      end
      if (given_data.size() != 0 && given_data[0] == phy_tx.word.data) begin
        if (cycle - given_cycle[0] < tx_latency_min) tx_latency_min = cycle - given_cycle[0];
        void'(given_data.pop_front());
        void'(given_cycle.pop_front());
      end
    end

    // a replay request on phy_rx_i in cycle r puts its first resent flit on phy_tx_o in cycle
    // r + 4, and a flit acknowledged on phy_rx_i by cycle t - 3 leaves its slot t empty
    if (replay_pending && cycle >= replay_slot) begin
      if (!status.up || (tx_resend_cycles.size() != 0 &&
                         tx_resend_cycles[$] > replay_request && tx_resend_cycles[$] < replay_slot)) begin
        replay_pending = 1'b0;
      end else if (ack_history.size() == 4 &&
                   SeqWidth'(replay_seq - ack_history[1] - 1'b1) >= 128) begin
        if (phy_tx.word.valid && phy_tx.word.ctrl.is_data)
          fail($sformatf(
               "data word seq %0d in the slot of acknowledged seq %0d",
               phy_tx.word.ctrl.seq,
               replay_seq
               ));
        replay_seq++;
        replay_slot = cycle + 1;
        if (replay_seq == tx_max_seq + 1'b1) replay_pending = 1'b0;
      end else begin
        if (!phy_tx.word.valid || !phy_tx.word.ctrl.is_data || phy_tx.word.ctrl.seq != replay_seq)
          fail($sformatf(
               "resend of seq %0d expected in cycle %0d after the request of cycle %0d",
               replay_seq,
               cycle,
               replay_request
               ));
        replay_pending = 1'b0;
      end
    end
    if (link_event.valid) begin
      if (link_event.kind == EventLinkDown) begin
        link_down_events++;
        link_down_info = link_event.info;
      end else if (link_event.kind == EventLinkUp) begin
        link_up_events++;
      end else if (link_event.kind == EventCut) begin
        cut_events++;
        if (cut_events == 1) first_cut_cycle = cycle;
        if (cut_expect.size() == 0) begin
          fail($sformatf("recovery entry info %h header %h not expected", link_event.info,
                         link_event.header));
        end else if (link_event !== cut_expect[0]) begin
          fail($sformatf(
               "recovery entry port %0d epoch %0d info %h header %h, expected info %h header %h",
               link_event.port, link_event.epoch, link_event.info, link_event.header,
               cut_expect[0].info, cut_expect[0].header));
          void'(cut_expect.pop_front());
        end else begin
          void'(cut_expect.pop_front());
        end
      end else begin
        fail($sformatf("link event of kind %0d", link_event.kind));
      end
      // the link layer knows no table, so its own events carry epoch 0
      if (link_event.kind != EventCut &&
          (link_event.port != 3'd0 || link_event.header != '0 || link_event.epoch != '0))
        fail($sformatf(
             "link event kind %0d with port %0d, epoch %0d, header %h",
             link_event.kind,
             link_event.port,
             link_event.epoch,
             link_event.header
             ));
    end
    if (phy_tx.word.valid && phy_tx.word.ctrl.is_data && phy_tx.word.ctrl.train == TrainUp &&
        (!tx_any_data || phy_tx.word.ctrl.seq == tx_max_seq + 1'b1)) begin
      window = (phy_tx.word.ctrl.seq - dut_known_ack) % 256;
      if (window > max_window) max_window = window;
      if (window > Cfg.RetryDepth)
        fail($sformatf(
             "seq %0d sent with ack %0d, more than %0d flits unacknowledged",
             phy_tx.word.ctrl.seq,
             dut_known_ack,
             Cfg.RetryDepth
             ));
    end
    if (down) begin
      down_pulses++;
      down_cycle = cycle;
    end
    for (int i = 0; i < NumPortCounters; i++) if (count[i]) count_total[i]++;
    if (phy_tx.word.valid) begin
      tx_word_cycles.push_back(cycle);
      if (tx_word_cycles.size() > 64) void'(tx_word_cycles.pop_front());
      if (phy_tx.word.ctrl.replay_req) dut_replay_reqs++;
      if (phy_tx.word.ctrl.is_data && phy_tx.word.ctrl.train == TrainUp) begin
        if (tx_any_data && phy_tx.word.ctrl.seq != tx_last_seq + 1'b1) begin
          tx_resend_cycles.push_back(cycle);
          if ($test$plusargs("verbose"))
            $display(
                "dut: cycle %0d: resend from seq %0d, last seq %0d, ack known %0d",
                cycle,
                phy_tx.word.ctrl.seq,
                tx_last_seq,
                dut_known_ack
            );
          // a forward jump may only skip acknowledged flits
          if (SeqWidth'(phy_tx.word.ctrl.seq - tx_last_seq - 1'b1) < 128 &&
              SeqWidth'(phy_tx.word.ctrl.seq - dut_known_ack - 1'b1) < 128 &&
              phy_tx.word.ctrl.seq != dut_known_ack + 1'b1)
            fail($sformatf(
                 "seq %0d follows seq %0d with ack %0d, unacknowledged flits skipped",
                 phy_tx.word.ctrl.seq,
                 tx_last_seq,
                 dut_known_ack
                 ));
          if (ack_history.size() == 4 &&
              SeqWidth'(phy_tx.word.ctrl.seq - ack_history[1] - 1'b1) >= 128)
            fail($sformatf(
                 "resend from seq %0d, already acknowledged with %0d",
                 phy_tx.word.ctrl.seq,
                 ack_history[1]
                 ));
        end
        if (ack_history.size() == 4 &&
            SeqWidth'(phy_tx.word.ctrl.seq - ack_history[1] - 1'b1) >= 128)
          fail($sformatf(
               "seq %0d sent again after ack %0d reached the dut",
               phy_tx.word.ctrl.seq,
               ack_history[1]
               ));
        tx_last_seq = phy_tx.word.ctrl.seq;
        if (!tx_any_data || signed'(8'(phy_tx.word.ctrl.seq - tx_max_seq)) > 0)
          tx_max_seq = phy_tx.word.ctrl.seq;
        tx_any_data = 1'b1;
      end
    end
  endfunction

  // one cycle of every model, all at the falling edge
  task automatic tick();
    agr_phy_word_t word_at_bfm;
    agr_phy_word_t word_from_bfm;
    agr_phy_word_t word_at_dut;
    bit damaged_at_bfm;
    bit damaged_at_dut;
    logic valid;
    agr_flit_t flit;
    logic [NumVcs-1:0] freed;
    logic empty;

    cycle++;
    observe();
    to_bfm.step(phy_tx.word, word_at_bfm, damaged_at_bfm);
    bfm.step(word_at_bfm, damaged_at_bfm, to_bfm.los, word_from_bfm);
    to_dut.step(word_from_bfm, word_at_dut, damaged_at_dut);
    previous_word_at_dut = phy_rx.word;
    phy_rx.word = word_at_dut;
    if (word_at_dut.valid && !to_dut.los && !agr_link_crc_good(word_at_dut)) dut_bad_words++;
    if (status.up && word_at_dut.valid && agr_link_crc_good(
            word_at_dut
        ) && word_at_dut.ctrl.train == TrainUp && word_at_dut.ctrl.replay_req && tx_any_data &&
            word_at_dut.ctrl.ack != tx_max_seq) begin
      replay_pending = 1'b1;
      replay_request = cycle;
      replay_slot = cycle + 4;
      replay_seq = word_at_dut.ctrl.ack + 1'b1;
    end
    if (word_at_dut.valid && agr_link_crc_good(word_at_dut)) dut_last_good = cycle;
    if ($test$plusargs(
            "verbose"
        ) && word_at_dut.valid && agr_link_crc_good(
            word_at_dut
        ) && (word_at_dut.ctrl.replay_req || word_at_dut.ctrl.ack != dut_known_ack))
      $display(
          "dut: cycle %0d: receives ack %0d%s",
          cycle,
          word_at_dut.ctrl.ack,
          word_at_dut.ctrl.replay_req ? " with a replay request" : ""
      );
    if (word_at_dut.valid && word_at_dut.ctrl.train == TrainUp && agr_link_crc_good(
            word_at_dut
        )) begin
      if (word_at_dut.ctrl.ack != dut_known_ack) dut_ack_progress = cycle;
      dut_known_ack = word_at_dut.ctrl.ack;
    end
    if (word_at_dut.valid && word_at_dut.ctrl.train != TrainUp && agr_link_crc_good(
            word_at_dut
        )) begin
      dut_known_ack = '1;
      tx_any_data   = 1'b0;
      ack_history.delete();
    end
    ack_history.push_back(dut_known_ack);
    while (ack_history.size() > 4) void'(ack_history.pop_front());
    phy_rx.los = to_dut.los;
    switch_step(valid, flit);
    tx_valid = valid;
    tx_flit  = flit;
    input_step(freed, empty);
    rx_freed = freed;
    rx_empty = empty;
    retrain  = 1'b0;
    declare = 1'b0;
    far_notice = 1'b0;
  endtask

  event ticked;

  always @(negedge clk) begin
    if (running) tick();
    ->ticked;
    if (cycle > CycleLimit)
      $fatal(1, "watchdog: %0d cycles, test %s did not finish", cycle, test_name);
  end

  // helpers for tests
  // test code runs after the models of the same cycle
  task automatic cycles(int unsigned n);
    repeat (n) @(ticked);
  endtask

  function automatic bit link_up();
    return status.up && bfm.state == BfmUp;
  endfunction

  task automatic wait_up(int unsigned limit = 2000);
    longint unsigned start = cycle;
    while (!link_up()) begin
      if (cycle - start > limit)
        $fatal(
            1,
            "link not up after %0d cycles: dut up %0d training %0d, bfm %s",
            limit,
            status.up,
            status.training,
            bfm.state.name()
        );
      cycles(1);
    end
  endtask

  function automatic int unsigned out_pending();
    int unsigned total = 0;
    for (int v = 0; v < NumVcs; v++) total += out_queue[v].size();
    foreach (grant_pipe_valid[i]) total += grant_pipe_valid[i];
    return total;
  endfunction

  function automatic int unsigned in_held();
    int unsigned total = 0;
    for (int v = 0; v < NumVcs; v++) total += in_buffer[v].size();
    return total;
  endfunction

  function automatic int unsigned out_in_use();
    int unsigned total = 0;
    for (int v = 0; v < NumVcs; v++) total += out_occupancy[v];
    return total;
  endfunction

  // every flit delivered and every credit back at both ends
  function automatic bit settled();
    return out_pending() == 0 && bfm.quiet() && bfm.sent.size() == 0 && in_held() == 0 &&
        bfm.buffered() == 0 && out_in_use() == 0 && bfm.far_in_use() == 0;
  endfunction

  task automatic wait_settled(int unsigned limit = 50_000);
    longint unsigned start = cycle;
    while (!settled()) begin
      if (cycle - start > limit) begin
        $display("%s", bfm.summary());
        $display("dut up %0d training %0d cause %s, %0d link-down pulses, last at cycle %0d",
                 status.up, status.training, status.cause.name(), down_pulses, down_cycle);
        $fatal(
            1,
            "not settled after %0d cycles: to send %0d/%0d, unacked %0d, expected %0d, in flight to dut %0d, held %0d/%0d, credits out %0d/%0d",
            limit, out_pending(), bfm.queued(), bfm.retry_flit.size(), bfm.expected.size(),
            bfm.sent.size(), in_held(), bfm.buffered(), out_in_use(), bfm.far_in_use());
      end
      cycles(1);
    end
  endtask

  task automatic finish_test();
    $display("counters: flit in %0d, flit out %0d, crc error %0d, replay %0d, link down %0d",
             count_total[PortCountFlitIn], count_total[PortCountFlitOut],
             count_total[PortCountCrcError], count_total[PortCountReplay],
             count_total[PortCountLinkDown]);
    if (count_total[PortCountFlitIn] != in_received)
      fail($sformatf(
           "flit-in counter %0d, %0d flits delivered", count_total[PortCountFlitIn], in_received));
    if (count_total[PortCountFlitOut] != tx_data_words)
      fail($sformatf(
           "flit-out counter %0d, %0d data words sent", count_total[PortCountFlitOut], tx_data_words
           ));
    if (down_pulses == 0 && !was_reset && count_total[PortCountCrcError] != dut_bad_words)
      fail($sformatf(
           "crc-error counter %0d, %0d damaged words arrived",
           count_total[PortCountCrcError],
           dut_bad_words
           ));
    if (tx_latency_min != 1 && out_sent != 0)
      fail($sformatf("a flit takes at least %0d cycles from tx_valid_i to phy_tx_o", tx_latency_min
           ));
    $display("%s", bfm.summary());
    $display(
        "to_bfm %0d words %0d corrupted, to_dut %0d words %0d corrupted, dut replay requests %0d",
        to_bfm.words, to_bfm.corrupted, to_dut.words, to_dut.corrupted, dut_replay_reqs);
    if (bfm.errors != 0 || failures != 0)
      $fatal(1, "%0d errors in the link model, %0d in the bench", bfm.errors, failures);
    $display("TEST PASSED %s", test_name);
    $finish;
  endtask

  // tests
  task automatic test_in_order();
    queue_random(400, 400);
    wait_settled();
    if (bfm.replays_done != 0 || dut_replay_reqs != 0 || tx_resend_cycles.size() != 0)
      fail($sformatf(
           "replays on a clean channel: bfm %0d, dut requests %0d, dut resends %0d",
           bfm.replays_done,
           dut_replay_reqs,
           tx_resend_cycles.size()
           ));
    if (count_total[PortCountCrcError] != 0)
      fail($sformatf("crc errors counted on a clean channel"));
  endtask

  task automatic test_replay_data();
    int unsigned requests_before;

    // one damaged data word towards the dut, recovered by its replay request
    bfm.ack_timeout = 0;
    requests_before = bfm.far_replay_reqs;
    to_dut.corrupt_data_skip = 3;
    to_dut.corrupt_data_next = 1;
    queue_to_dut(VcAdaptive0, 9);
    wait_settled(2000);
    if (bfm.far_replay_reqs != requests_before + 1)
      fail($sformatf(
           "one damaged word gave %0d replay requests", bfm.far_replay_reqs - requests_before));

    // one damaged data word towards the bfm, resent by the dut
    requests_before = tx_resend_cycles.size();
    to_bfm.corrupt_data_skip = 4;
    to_bfm.corrupt_data_next = 1;
    queue_from_dut(VcAdaptive1, 9);
    wait_settled(2000);
    if (tx_resend_cycles.size() == requests_before)
      fail($sformatf("dut did not resend after a damaged word"));

    // the last flit of a burst, so that no later flit shows the gap
    to_dut.corrupt_data_skip = 8;
    to_dut.corrupt_data_next = 1;
    queue_to_dut(VcEscape, 9);
    to_bfm.corrupt_data_skip = 8;
    to_bfm.corrupt_data_next = 1;
    queue_from_dut(VcEscape, 9);
    bfm.ack_timeout = 48;
    wait_settled(4000);

    // a burst of five damaged words is one episode and one replay request each way
    bfm.ack_timeout = 0;
    requests_before = dut_replay_reqs;
    to_dut.corrupt_data_skip = 2;
    to_dut.corrupt_data_next = 5;
    queue_to_dut(VcAdaptive2, 9);
    queue_to_dut(VcAdaptive0, 9);
    wait_settled(2000);
    if (dut_replay_reqs != requests_before + 1)
      fail($sformatf(
           "a burst of damaged words gave %0d replay requests", dut_replay_reqs - requests_before));
    requests_before = tx_resend_cycles.size();
    to_bfm.corrupt_data_skip = 2;
    to_bfm.corrupt_data_next = 5;
    queue_from_dut(VcAdaptive2, 9);
    queue_from_dut(VcAdaptive0, 9);
    wait_settled(2000);
    if (tx_resend_cycles.size() != requests_before + 1)
      fail($sformatf(
           "a burst of damaged words gave %0d resends", tx_resend_cycles.size() - requests_before));

    // the replay request itself is damaged, the time-out recovers
    requests_before = tx_resend_cycles.size();
    to_bfm.corrupt_data_skip = 3;
    to_bfm.corrupt_data_next = 1;
    to_dut.corrupt_replay_next = 1;
    queue_from_dut(VcEscape, 9);
    wait_settled(2000);
    if (to_dut.corrupt_replay_next != 0) fail("no replay request was sent");
    if (tx_resend_cycles.size() != requests_before + 1) fail("no resend after the time-out");
    bfm.ack_timeout = 48;

    // random damage on data words, both directions, all channels
    for (int round = 0; round < 20; round++) begin
      to_dut.corrupt_data_skip = rng.below(30);
      to_dut.corrupt_data_next = rng.range(1, 3);
      to_bfm.corrupt_data_skip = rng.below(30);
      to_bfm.corrupt_data_next = rng.range(1, 3);
      queue_random(12, 12);
      wait_settled();
    end
  endtask

  task automatic test_replay_idle();
    // traffic one way, so acknowledgments and credits ride idle words the other way
    for (int round = 0; round < 10; round++) begin
      to_bfm.corrupt_idle_next = rng.range(1, 4);
      queue_random(30, 0);
      cycles(rng.range(5, 40));
      to_bfm.corrupt_idle_next = rng.range(1, 4);
      wait_settled();
      to_dut.corrupt_idle_next = rng.range(1, 4);
      queue_random(0, 30);
      cycles(rng.range(5, 40));
      to_dut.corrupt_idle_next = rng.range(1, 4);
      wait_settled();
    end

    // and every kind of word at random both ways
    to_bfm.error_one_in = 12;
    to_dut.error_one_in = 12;
    queue_random(200, 200);
    cycles(2000);
    to_bfm.error_one_in = 0;
    to_dut.error_one_in = 0;
    wait_settled();
  endtask

  task automatic test_credits();
    // full buffers both ways, released in bursts, with damaged words throughout
    to_bfm.error_one_in = 15;
    to_dut.error_one_in = 15;
    for (int round = 0; round < 6; round++) begin
      bfm.hold_buffer = 1'b1;
      in_hold = 1'b1;
      queue_random(80, 80);
      cycles(600);
      if (bfm.buffered() > Cfg.BufDepth || in_held() > Cfg.BufDepth)
        fail($sformatf("buffers hold %0d and %0d flits", bfm.buffered(), in_held()));
      bfm.hold_buffer = 1'b0;
      in_hold = 1'b0;
      bfm.free_one_in = rng.range(1, 6);
      in_free_one_in = rng.range(1, 6);
      cycles(rng.range(50, 400));
    end
    to_bfm.error_one_in = 0;
    to_dut.error_one_in = 0;
    wait_settled();
    for (int v = 0; v < NumVcs; v++)
      if (bfm.far_freed[v] != FreedWidth'(in_freed_total[v]))
        fail($sformatf(
             "vc%0d: dut reports %0d freed, input unit freed %0d",
             v,
             bfm.far_freed[v],
             in_freed_total[v]
             ));
  endtask

  task automatic test_ack_timeout();
    longint unsigned damaged_cycle;
    longint unsigned replay_cycle;
    int unsigned resends;

    // the far end never asks for a replay, so only the time-out recovers
    bfm.request_replays = 1'b0;
    queue_from_dut(VcAdaptive2, 4);
    wait_settled();
    cycles(50);
    resends = tx_resend_cycles.size();
    to_bfm.corrupt_data_next = 1;
    queue_from_dut(VcAdaptive2, 1);
    while (to_bfm.corrupt_data_next != 0) cycles(1);
    damaged_cycle = cycle;
    while (tx_resend_cycles.size() == resends) begin
      if (cycle - damaged_cycle > 10 * cfg.ack_timeout) $fatal(1, "no resend after the time-out");
      cycles(1);
    end
    replay_cycle = tx_resend_cycles[resends];
    $display("MEASURED ack_timeout_resend=%0d ack_timeout=%0d", replay_cycle - damaged_cycle,
             cfg.ack_timeout);
    if (replay_cycle - damaged_cycle != cfg.ack_timeout + 3)
      fail($sformatf(
           "resend %0d cycles after the flit was first sent, time-out %0d",
           replay_cycle - damaged_cycle,
           cfg.ack_timeout
           ));
    if (dut_replay_reqs != 0) fail($sformatf("dut sent replay requests"));
    wait_settled();

    // the time-out counts from the last acknowledgment progress, not from the last flit sent
    resends = tx_resend_cycles.size();
    queue_from_dut(VcAdaptive0, 9);
    queue_from_dut(VcAdaptive1, 9);
    queue_from_dut(VcAdaptive2, 9);
    cycles(14);
    to_dut.corrupt_all = 1'b1;
    while (tx_resend_cycles.size() == resends) begin
      if (cycle - dut_ack_progress > 4 * cfg.ack_timeout) $fatal(1, "no resend after the time-out");
      cycles(1);
    end
    to_dut.corrupt_all = 1'b0;
    replay_cycle = tx_resend_cycles[resends];
    $display("MEASURED ack_timeout_from_progress=%0d ack_timeout=%0d",
             replay_cycle - dut_ack_progress, cfg.ack_timeout);
    if (replay_cycle - dut_ack_progress != cfg.ack_timeout + 5)
      fail($sformatf(
           "resend %0d cycles after the last acknowledgment progress, time-out %0d",
           replay_cycle - dut_ack_progress,
           cfg.ack_timeout
           ));
    wait_settled();

    // several time-outs in a row with traffic, below the replay limit
    to_bfm.corrupt_data_next = 2;
    queue_random(0, 20);
    wait_settled();
    if (status.up != 1'b1) fail($sformatf("link went down"));
  endtask

  task automatic expect_down(agr_fault_kind_e cause, longint unsigned start_cycle,
                             longint unsigned earliest, longint unsigned latest);
    while (down_pulses == 0) begin
      if (cycle > latest) $fatal(1, "no link-down pulse by cycle %0d", latest);
      cycles(1);
    end
    cycles(2);
    $display("MEASURED link_down_%s=%0d", cause.name(), down_cycle - start_cycle);
    if (down_cycle < earliest)
      fail($sformatf("link down at cycle %0d, requests_before %0d", down_cycle, earliest));
    if (down_pulses != 1) fail($sformatf("%0d link-down pulses", down_pulses));
    if (status.up) fail($sformatf("status still up"));
    if (status.cause != cause)
      fail($sformatf("cause %s, expected %s", status.cause.name(), cause.name()));
    if (count_total[PortCountLinkDown] != 1)
      fail($sformatf("link-down counter pulsed %0d times", count_total[PortCountLinkDown]));
    if (link_down_events != 1) fail($sformatf("%0d link-down events", link_down_events));
  endtask

  task automatic check_stays_down(int unsigned span);
    int unsigned received = in_received;
    int unsigned silent = 0;
    cycles(2);
    repeat (span) begin
      cycles(1);
      if (status.up) fail($sformatf("link came up without a retrain"));
      if (phy_tx.word.valid && phy_tx.word.ctrl.is_data)
        fail($sformatf("data word seq %0d sent while down", phy_tx.word.ctrl.seq));
      if (phy_tx.word.valid && phy_tx.word.ctrl.train != TrainDown)
        fail($sformatf("word with train %0d sent while down", phy_tx.word.ctrl.train));
      silent = phy_tx.word.valid ? 0 : silent + 1;
      if (silent > cfg.heartbeat) fail($sformatf("no idle word for %0d cycles while down", silent));
    end
    if (in_received != received) fail($sformatf("flits delivered while down"));
  endtask

  task automatic test_down_los();
    longint unsigned start;
    queue_random(40, 40);
    cycles(100);
    start = cycle;
    to_dut.los = 1'b1;
    expect_down(FaultLossOfSignal, start, start, start + 8);
    to_dut.los = 1'b0;
    check_stays_down(3 * cfg.link_down_timeout);
  endtask

  // no good word arrives, with nothing unacknowledged so that no replay runs: either nothing
  // arrives at all, or words keep arriving damaged
  task automatic down_without_good_words(bit damaged);
    longint unsigned last_good;

    queue_random(40, 40);
    wait_settled();
    cycles(rng.below(cfg.heartbeat));
    if (damaged) begin
      to_dut.corrupt_all = 1'b1;
    end else begin
      to_dut.cut = 1'b1;
    end
    cycles(Latency + 1);
    last_good = dut_last_good;
    expect_down(FaultTimeout, last_good, last_good + cfg.link_down_timeout - 1,
                last_good + cfg.link_down_timeout + 4);
    check_stays_down(100);
  endtask

  task automatic test_down_timeout();
    down_without_good_words(1'b0);
  endtask

  task automatic test_down_damaged();
    down_without_good_words(1'b1);
  endtask

  task automatic test_down_replay();
    longint unsigned start;

    // every data word to the bfm is damaged, idle words still arrive good both ways
    bfm.link_down_timeout = 0;
    bfm.replay_limit = 0;
    to_bfm.corrupt_all_data = 1'b1;
    start = cycle;
    queue_from_dut(VcAdaptive0, 3);
    expect_down(FaultReplayLimit, start, start + (cfg.replay_limit - 1) * cfg.ack_timeout,
                start + (cfg.replay_limit + 2) * (cfg.ack_timeout + 20));
    if (dut_replay_reqs != 0) fail($sformatf("dut asked for replays"));
    check_stays_down(100);
  endtask

  // retrain with flits still held at the far end: it must not complete before they leave
  task automatic test_retrain_busy();
    longint unsigned start;

    bfm.hold_buffer = 1'b1;
    queue_random(0, 4);
    while (out_pending() != 0 || bfm.expected.size() != 0) cycles(1);
    cycles(40);
    if (bfm.buffered() == 0) $fatal(1, "nothing held at the far end");

    to_dut.los = 1'b1;
    to_bfm.los = 1'b1;
    cycles(10);
    to_dut.los = 1'b0;
    to_bfm.los = 1'b0;
    if (status.up || bfm.state != BfmDown) $fatal(1, "link not down after loss of signal");
    cycles(20);

    down_pulses = 0;
    start = cycle;
    cycles(1);
    retrain = 1'b1;
    cycles(1000);
    if (status.up)
      fail($sformatf("retrain completed with %0d flits held at the far end", bfm.buffered()));
    if (bfm.state == BfmUp) fail($sformatf("bfm came up while holding flits"));

    bfm.hold_buffer = 1'b0;
    wait_up();
    $display("MEASURED retrain_after_release=%0d", cycle - start - 1000);
    if (credit_resets == 0) fail($sformatf("no credit reset during the retrain"));

    // the far input is held here now, the dut must not come up before it is empty
    in_hold = 1'b1;
    queue_random(3, 0);
    while (bfm.queued() != 0 || bfm.retry_flit.size() != 0) cycles(1);
    to_dut.los = 1'b1;
    to_bfm.los = 1'b1;
    cycles(10);
    to_dut.los = 1'b0;
    to_bfm.los = 1'b0;
    cycles(20);
    cycles(1);
    retrain = 1'b1;
    bfm.retrain();
    for (int i = 0; i < 1000; i++) begin
      cycles(1);
      if (bfm.far_train == TrainReady || bfm.far_train == TrainUp || status.up)
        $fatal(1, "dut reported ready with %0d flits in its input unit", in_held());
    end
    in_hold = 1'b0;
    wait_up();

    // traffic starts again from sequence zero
    queue_random(50, 50);
    wait_settled();
  endtask

  task automatic test_heartbeat();
    longint unsigned gaps[$];
    cycles(3 * cfg.heartbeat);
    tx_word_cycles.delete();
    cycles(200);
    for (int i = 1; i < tx_word_cycles.size(); i++)
      gaps.push_back(tx_word_cycles[i] - tx_word_cycles[i-1]);
    if (gaps.size() < 3) $fatal(1, "only %0d idle words in 200 cycles", gaps.size() + 1);
    foreach (gaps[i])
      if (gaps[i] != cfg.heartbeat)
        fail($sformatf("idle words %0d cycles apart, heartbeat %0d", gaps[i], cfg.heartbeat));
    $display("MEASURED heartbeat_interval=%0d heartbeat=%0d", gaps[gaps.size()-1], cfg.heartbeat);

    // changes go out at once
    queue_random(20, 0);
    wait_settled();
    cycles(3 * cfg.heartbeat);
    $display("MEASURED max_word_gap=%0d", bfm.max_word_gap);
    if (bfm.max_word_gap > cfg.heartbeat) fail($sformatf("a gap of %0d cycles", bfm.max_word_gap));
  endtask

  // the far end stops acknowledging: the retry store fills, and every channel can still finish
  // the packet it has started
  task automatic test_store_full();
    int unsigned stalled;
    cfg.ack_timeout = 4000;
    cfg.link_down_timeout = 8000;
    bfm.link_down_timeout = 8000;
    bfm.freeze_ack = 1'b1;
    queue_random(0, 60);
    stalled = 0;
    while (stalled < 200) begin
      cycles(1);
      if (tx_valid) stalled = 0;
      else stalled++;
    end
    $display("MEASURED store_unacked=%0d", max_window);
    if (max_window > Cfg.RetryDepth || max_window < Cfg.RetryDepth - NumVcs * MaxPacketFlits)
      fail($sformatf(
           "%0d flits unacknowledged at the stall, store of %0d", max_window, Cfg.RetryDepth));
    for (int v = 0; v < NumVcs; v++)
      if (out_open[v]) fail($sformatf("channel %0d stalled inside a packet", v));
    bfm.freeze_ack = 1'b0;
    wait_settled();
  endtask

  // a reset of the link in mid-traffic, then traffic again
  task automatic test_reset_traffic();
    queue_random(100, 100);
    cycles(rng.range(100, 400));
    bfm.far_heartbeat = 0;
    bfm.abandon_on_reset = 1'b1;

    // the input and output units are reset with the link, and every packet they cut is gone
    for (int v = 0; v < NumVcs; v++) begin
      in_buffer[v].delete();
      out_occupancy[v] = 0;
      while (out_open[v] && out_queue[v].size() != 0)
      out_open[v] = !is_tail(out_queue[v].pop_front().ftype);
      out_open[v] = 1'b0;
    end
    foreach (grant_pipe_valid[i]) grant_pipe_valid[i] = 1'b0;
    rx_freed = '0;
    tx_valid = 1'b0;
    rst_n = 1'b0;
    for (int i = 0; i < 6; i++) begin
      cycles(1);
      if (phy_tx.word.valid || tx_ready || rx_valid || credit_return != '0 || status.up)
        fail("outputs active in reset");
    end

    // the far end loses what was in flight, with the rest of every packet it had started
    bfm.abandon();
    for (int v = 0; v < NumVcs; v++)
      while (bfm.tx_queue[v].size() != 0 && !is_head(
          bfm.tx_queue[v][0].ftype
      ))
        void'(bfm.tx_queue[v].pop_front());
    rst_n = 1'b1;
    was_reset = 1'b1;
    cycles(1);
    if (tx_ready || status.up) fail("ready in the first cycle after reset");
    if (!phy_tx.word.valid || phy_tx.word.ctrl.train != TrainReset || phy_tx.word.ctrl.ack != '1 ||
        phy_tx.word.ctrl.crc != 32'hF67C_D76A)
      fail($sformatf(
           "first word after reset: valid %0d, control %h, data %h",
           phy_tx.word.valid,
           phy_tx.word.ctrl,
           phy_tx.word.data
           ));
    wait_up();
    cycles(2 * cfg.heartbeat);
    bfm.far_heartbeat = cfg.heartbeat;
    queue_random(80, 80);
    wait_settled();
  endtask

  // replay requests alone, each resend checked against its request
  task automatic test_replay_timing();
    bfm.ack_timeout = 0;
    for (int round = 0; round < 8; round++) begin
      to_bfm.corrupt_data_skip = rng.below(8);
      to_bfm.corrupt_data_next = 1;
      queue_from_dut(VcAdaptive0 + round % 3, 9);
      queue_from_dut(VcEscape, rng.range(1, 9));
      wait_settled(2000);
    end
  endtask

  // the far end leaves the up state, which this end reports as a loss of signal from afar
  task automatic test_down_far();
    queue_random(30, 30);
    wait_settled();
    bfm.retrain();
    expect_down(FaultLossOfSignal, cycle, cycle, cycle + 2 * Latency + 6);
    if (link_down_info[1:0] != FaultLossOfSignal || !link_down_info[2])
      fail($sformatf(
           "link-down event info %b, expected a loss of signal reported by the far end",
           link_down_info
           ));
    cycles(20);
    if (status.up || status.training) fail("link trains without a retrain");
    retrain = 1'b1;
    wait_up();
    queue_random(30, 30);
    wait_settled();
  endtask

  // software retrains a live link with nothing in flight, and traffic resumes from sequence zero
  task automatic test_retrain_live();
    int unsigned ups;
    queue_random(40, 40);
    wait_settled();
    cycles(2 * cfg.heartbeat);
    ups = link_up_events;
    bfm.far_heartbeat = 0;
    retrain = 1'b1;
    expect_down(FaultSoftware, cycle, cycle, cycle + 3);
    if (link_down_info[2]) fail("retrain reported as a fault of the far end");
    cycles(1);
    if (!status.training) fail("not training after the retrain");
    wait_up();
    cycles(2 * cfg.heartbeat);
    bfm.far_heartbeat = cfg.heartbeat;
    if (link_up_events != ups + 1) fail($sformatf("%0d link-up events", link_up_events - ups));
    queue_random(40, 40);
    wait_settled();
  endtask

  // a retrain with flits still unacknowledged here waits for the far end's acknowledgments, which
  // arrive in its train = down words
  task automatic test_retrain_unacked();
    queue_from_dut(VcAdaptive0, 9);
    queue_from_dut(VcAdaptive1, 9);
    while (out_pending() != 0) cycles(1);
    cycles(3);
    bfm.far_heartbeat = 0;
    retrain = 1'b1;
    expect_down(FaultSoftware, cycle, cycle, cycle + 3);
    wait_up();
    if (bfm.expected.size() != 0)
      fail($sformatf("%0d flits lost in the retrain", bfm.expected.size()));
    cycles(2 * cfg.heartbeat);
    bfm.far_heartbeat = cfg.heartbeat;
    queue_random(40, 40);
    wait_settled();
  endtask

  // a disabled link is down and silent, and ignores retrain until it is enabled again
  task automatic test_disable();
    queue_random(30, 30);
    wait_settled();
    bfm.far_heartbeat = 0;
    enable = 1'b0;
    expect_down(FaultSoftware, cycle, cycle, cycle + 4);
    for (int i = 0; i < 100; i++) begin
      if (i == 20) retrain = 1'b1;
      cycles(1);
      if (phy_tx.word.valid) fail("word sent while disabled");
      if (status.up || status.training) fail("link trains while disabled");
    end
    enable = 1'b1;
    cycles(20);
    if (status.up || status.training) fail("link trains after enable without a retrain");
    retrain = 1'b1;
    wait_up(3 * cfg.link_down_timeout);
    cycles(2 * cfg.heartbeat);
    bfm.far_heartbeat = cfg.heartbeat;
    queue_random(30, 30);
    wait_settled();
  endtask

  // the replay model's counterexample: a time-out resend is overtaken by the acknowledgment of
  // the flits it is about to resend, and must skip them rather than resend freed entries
  task automatic test_model_timeout_ack();
    int unsigned resends;
    for (int round = 0; round < 6; round++) begin
      resends = tx_resend_cycles.size();
      queue_from_dut(VcAdaptive0, 9);
      queue_from_dut(VcAdaptive1, 9);
      queue_from_dut(VcAdaptive2, 9);
      queue_from_dut(VcEscape, 9);
      cycles(5 + round);
      to_dut.corrupt_all = 1'b1;
      cycles(2 * cfg.ack_timeout + 2 * round);
      to_dut.corrupt_all = 1'b0;
      wait_settled();
      if (tx_resend_cycles.size() == resends) fail("no resend after the acknowledgments were lost");
    end
    if (status.up != 1'b1) fail("link went down");
  endtask

  // the other interleavings the link-replay model explores, one directed case each
  task automatic test_model_cases();
    int unsigned requests_before;
    int unsigned received_before;

    // the far end times out before its acks can return, so the dut sees duplicates only
    requests_before = dut_replay_reqs;
    bfm.ack_timeout = 6;
    queue_to_dut(VcAdaptive0, 9);
    queue_to_dut(VcAdaptive1, 9);
    queue_to_dut(VcEscape, 9);
    wait_settled();
    bfm.ack_timeout = 48;
    $display("duplicates seen at the dut side: %0d resent words", bfm.resent_words);
    if (bfm.resent_words == 0) fail("the far end resent nothing");
    if (dut_replay_reqs != requests_before) fail("duplicates started an error episode at the dut");


    // a replay request and an ack advance in one word, then a second request while resending
    received_before = bfm.received_total;
    to_bfm.corrupt_data_skip = 2;
    to_bfm.corrupt_data_next = 1;
    queue_from_dut(VcAdaptive2, 9);
    queue_from_dut(VcAdaptive1, 9);
    cycles(12);
    to_bfm.corrupt_data_skip = 1;
    to_bfm.corrupt_data_next = 1;
    wait_settled();

    // the request is lost and the resend after the time-out is damaged too
    to_bfm.corrupt_data_skip   = 1;
    to_bfm.corrupt_data_next   = 1;
    to_dut.corrupt_replay_next = 1;
    queue_from_dut(VcControl, 1);
    queue_from_dut(VcAdaptive0, 5);
    cycles(cfg.ack_timeout);
    to_bfm.corrupt_data_next = 1;
    wait_settled();
    if (status.up != 1'b1) fail("link went down");
  endtask

  // recovery

  // index of the last flit of given_log that a sequence number names, counted back from last
  function automatic int index_of(logic [SeqWidth-1:0] seq, int last);
    return last - int'(SeqWidth'(SeqWidth'(last) - seq));
  endfunction

  // expected loop-back and log entries: packets whose tail is covered by an acknowledgment are
  // gone, with a far notice every other one comes back whole, without one only those whose head
  // never left; control packets are never looped back or logged
  function automatic void model_recovery(bit far, int far_index, int ack_index);
    int heads[$];
    int tails[$];
    int open_packet[NumVcs];
    agr_flit_t flit;
    agr_route_word_t route;
    agr_event_t entry;
    bit loop;
    bit looped[int];
    int open_head[NumVcs];
    for (int v = 0; v < NumVcs; v++) begin
      loop_expect[v].delete();
      open_packet[v] = -1;
    end
    cut_expect.delete();
    foreach (given_log[i]) begin
      flit = given_log[i];
      if (is_head(flit.ftype)) begin
        open_packet[flit.vc] = heads.size();
        heads.push_back(i);
        tails.push_back(-1);
      end
      if (is_tail(flit.ftype)) tails[open_packet[flit.vc]] = i;
    end
    foreach (heads[p]) begin
      flit = given_log[heads[p]];
      if (flit.vc == VcControl) continue;
      if (tails[p] < 0) $fatal(1, "model: packet at %0d still open", heads[p]);
      if (tails[p] <= ack_index) continue;
      if (far) begin
        if (tails[p] <= far_index) continue;
        loop = 1'b1;
      end else begin
        loop = heads[p] >= int'(sent_count);
      end
      route = flit.data[RouteWordWidth-1:0];
      entry = '0;
      entry.valid = 1'b1;
      entry.kind = EventCut;
      entry.epoch = agr_epoch_t'(route.epoch);
      entry.info = {3'b000, loop, flit.vc};
      entry.header = route;
      cut_expect.push_back(entry);
      if (loop) begin
        for (int i = heads[p]; i <= tails[p]; i++)
        if (given_log[i].vc == flit.vc) loop_expect[flit.vc].push_back(given_log[i]);
        looped[heads[p]] = 1'b1;
      end
    end

    // flits come back in sequence order across channels
    loop_sequence.delete();
    foreach (given_log[i]) begin
      flit = given_log[i];
      if (is_head(flit.ftype)) open_head[flit.vc] = i;
      if (looped.exists(open_head[flit.vc])) loop_sequence.push_back(flit.vc);
    end
  endfunction

  function automatic int unsigned loop_left();
    int unsigned total = 0;
    for (int v = 0; v < NumVcs; v++) total += loop_expect[v].size();
    return total;
  endfunction

  // the link is declared down, and both wires cut in the same cycle, so that no acknowledgment
  // arrives afterwards; with before_head the next flit the switch gives is a head, which is
  // parked and never sent
  typedef enum int {
    DeclareAnyTime,
    DeclareBeforeHead,
    DeclareWithHead
  } declare_moment_e;

  task automatic declare_and_cut(declare_moment_e moment, output int ack_index);
    logic [SeqWidth-1:0] ack_at_cut;
    int unsigned waited = 0;
    // before a head, it is parked unsent; with a head, it is sent in the last cycle up
    while (moment == DeclareBeforeHead && !(grant_pipe_valid[0] &&
           is_head(grant_pipe[0].ftype) && grant_pipe[0].vc != VcControl) ||
           moment == DeclareWithHead && !(tx_valid && is_head(tx_flit.ftype) &&
           tx_flit.vc != VcControl)) begin
      if (waited++ >= 5000) $fatal(1, "no head granted to declare at");
      cycles(1);
    end
    declare = 1'b1;
    to_dut.los = 1'b1;
    to_bfm.los = 1'b1;
    ack_at_cut = dut_known_ack;
    cycles(1);
    while (out_open[0] || out_open[1] || out_open[2] || out_open[3] || out_open[4] ||
           grant_pipe_valid[0] || grant_pipe_valid[1])
      cycles(1);
    cycles(4);
    ack_index = index_of(ack_at_cut, int'(sent_count) - 1);
    if (status.up) fail("link still up after its declaration");
  endtask

  task automatic wait_recovered(int unsigned limit = 20000);
    longint unsigned start = cycle;
    while (loop_left() != 0 || cut_expect.size() != 0) begin
      if (cycle - start > limit)
        $fatal(1, "recovery incomplete after %0d cycles: %0d flits and %0d entries missing", limit,
               loop_left(), cut_expect.size());
      cycles(1);
    end
    cycles(40);
  endtask

  // the far end forgets what it was sent, and both ends train again
  task automatic restart_link();
    loop_mode = 1'b0;
    bfm.abandon();
    to_dut.los = 1'b0;
    to_bfm.los = 1'b0;
    cycles(1);
    retrain = 1'b1;
    wait_up(5000);
  endtask

  task automatic traffic_for_recovery(int unsigned packets);
    queue_random(packets / 4, packets);
    repeat (4) queue_from_dut(VcControl, 1);
    cycles(rng.range(20, 100));
  endtask

  // far notices naming none, some, all or part of the stored packets
  task automatic test_recover_notice();
    int ack_index;
    int far_index;
    int last_sent;
    for (int round = 0; round < 8; round++) begin
      traffic_for_recovery(80);
      declare_and_cut(rng.one_in(2) ? DeclareBeforeHead : DeclareAnyTime, ack_index);
      last_sent = int'(sent_count) - 1;
      unique case (round % 4)
        0: far_index = ack_index;
        1: far_index = index_of(bfm.rx_expected - 1'b1, last_sent);
        2: far_index = last_sent;
        default: begin
          // inside an unacknowledged packet, whose front the far end accepted
          far_index = ack_index;
          for (int i = ack_index + 1; i <= last_sent; i++) begin
            if (!is_tail(given_log[i].ftype)) begin
              far_index = i;
              break;
            end
          end
        end
      endcase
      if (far_index < ack_index) far_index = ack_index;
      model_recovery(1'b1, far_index, ack_index);
      $display("round %0d: acknowledged %0d, far end %0d, last sent %0d, given %0d, %0d packets back",
               round, ack_index, far_index, last_sent, given_log.size(), cut_expect.size());
      loop_mode = 1'b1;
      cycles(rng.range(1, 30));
      far_notice = 1'b1;
      far_seq = SeqWidth'(far_index);
      wait_recovered();
      restart_link();
    end
    queue_random(40, 40);
    wait_settled();
  endtask

  // no far notice: packets whose head left are discarded, the others come back
  task automatic test_recover_timeout();
    int ack_index;
    longint unsigned down_at;
    cfg.recovery_timeout = 400;
    for (int round = 0; round < 4; round++) begin
      traffic_for_recovery(60);
      declare_and_cut(round % 2 ? DeclareWithHead : DeclareBeforeHead, ack_index);
      down_at = down_cycle;
      model_recovery(1'b0, -1, ack_index);
      $display("round %0d: acknowledged %0d, sent %0d, given %0d, %0d packets logged", round,
               ack_index, sent_count, given_log.size(), cut_expect.size());
      loop_mode = 1'b1;
      cut_events = 0;
      loop_received = 0;
      while (cycle < down_at + cfg.recovery_timeout - 2) begin
        if (loop_received != 0 || cut_events != 0) fail("recovery before the time-out");
        cycles(1);
      end
      wait_recovered();
      if (cut_events != 0 && first_cut_cycle < down_at + cfg.recovery_timeout)
        fail($sformatf("first entry %0d cycles after the link went down",
                       first_cut_cycle - down_at));
      restart_link();
    end
    queue_random(40, 40);
    wait_settled();
  endtask

  // the input holds flits of the far end, cut worms among them, and frees nothing for a while
  task automatic test_recover_full_input();
    int ack_index;
    int unsigned looped;
    cfg.ack_timeout = 4000;
    for (int round = 0; round < 3; round++) begin
      while (in_held() != 0 || bfm.queued() != 0) cycles(1);
      in_hold = 1'b1;
      bfm.frozen_ack = bfm.rx_expected - 1'b1;
      bfm.freeze_ack = 1'b1;
      queue_random(round == 0 ? 60 : 6 * round, 0);
      repeat (6) queue_from_dut(VcAdaptive0 + rng.below(3), MaxPacketFlits);
      queue_random(0, 10);
      cycles(rng.range(200, 400));
      bfm.freeze_ack = 1'b0;
      declare_and_cut(DeclareAnyTime, ack_index);
      model_recovery(1'b1, ack_index, ack_index);
      $display("round %0d: %0d flits held in the input, %0d flits to loop back", round, in_held(),
               loop_left());
      loop_mode = 1'b1;
      loop_received = 0;
      far_notice = 1'b1;
      far_seq = SeqWidth'(ack_index);
      cycles(300);
      looped = loop_received;
      $display("%0d flits looped back into the held input, %0d held", looped, in_held());
      if (loop_left() == 0) fail("loop-back not held back by the full input");
      // the loop-back stops only where the send rule stops its next flit
      begin
        int unsigned occupancy[NumVcs];
        int unsigned v = loop_sequence[0];
        for (int w = 0; w < NumVcs; w++) occupancy[w] = in_buffer[w].size();
        if (occupancy[v] < Cfg.BufReserved || shared_in_use(occupancy) < shared_limit(v))
          fail($sformatf("loop-back on channel %0d stopped with space in the input", v));
      end
      in_hold = 1'b0;
      wait_recovered();
      restart_link();
    end
    queue_random(40, 40);
    wait_settled();
  endtask

  // a retrain during recovery waits in the reset phase until the store is empty
  task automatic test_recover_retrain();
    int ack_index;
    traffic_for_recovery(80);
    declare_and_cut(DeclareAnyTime, ack_index);
    model_recovery(1'b1, ack_index, ack_index);
    loop_mode = 1'b1;
    cycles(1);
    retrain = 1'b1;
    for (int i = 0; i < 600; i++) begin
      cycles(1);
      if (status.up || bfm.far_train == TrainReady) fail("training completed during recovery");
      if (i > 4 && !status.training) fail("retrain not taken during recovery");
    end
    if (loop_received != 0) fail("loop-back without a far notice");
    far_notice = 1'b1;
    far_seq = SeqWidth'(ack_index);
    wait_recovered();
    loop_mode = 1'b0;
    bfm.abandon();
    to_dut.los = 1'b0;
    to_bfm.los = 1'b0;
    wait_up(5000);
    queue_random(40, 40);
    wait_settled();
  endtask

  // a reset in mid-recovery, then a declaration and a far notice in the first cycle after reset
  task automatic test_recover_reset();
    int ack_index;
    int unsigned downs;
    bit came_up;
    traffic_for_recovery(100);
    declare_and_cut(DeclareAnyTime, ack_index);
    model_recovery(1'b1, ack_index, ack_index);
    loop_mode = 1'b1;
    far_notice = 1'b1;
    far_seq = SeqWidth'(ack_index);
    while (loop_received == 0) cycles(1);
    cycles(rng.range(0, 6));

    for (int v = 0; v < NumVcs; v++) begin
      in_buffer[v].delete();
      loop_expect[v].delete();
      out_occupancy[v] = 0;
      out_queue[v].delete();
      out_open[v] = 1'b0;
    end
    cut_expect.delete();
    foreach (grant_pipe_valid[i]) grant_pipe_valid[i] = 1'b0;
    rx_freed = '0;
    tx_valid = 1'b0;
    rst_n = 1'b0;
    for (int i = 0; i < 4; i++) begin
      cycles(1);
      if (phy_tx.word.valid || tx_ready || rx_valid || status.up || link_event.valid)
        fail("outputs active in reset");
    end
    bfm.abandon();
    loop_mode = 1'b0;
    to_dut.los = 1'b0;
    to_bfm.los = 1'b0;
    rst_n = 1'b1;
    was_reset = 1'b1;
    downs = down_pulses;
    declare = 1'b1;
    far_notice = 1'b1;
    far_seq = '0;
    cycles(1);
    // the far end may retrain within these cycles and then send packets it still holds
    came_up = 1'b0;
    for (int i = 0; i < 20; i++) begin
      cycles(1);
      if (rx_valid && !came_up) fail("flit delivered after reset before the link came up");
      if (down_pulses != downs) fail("declaration taken in training");
      came_up |= status.up;
    end
    wait_up(5000);
    if (link_down_events != 0 && down_pulses != downs) fail("link went down after reset");
    queue_random(40, 40);
    wait_settled();
  endtask

  task automatic run_test();
    case (test_name)
      "in_order": test_in_order();
      "replay_data": test_replay_data();
      "replay_idle": test_replay_idle();
      "credits": test_credits();
      "ack_timeout": test_ack_timeout();
      "down_los": test_down_los();
      "down_timeout": test_down_timeout();
      "down_damaged": test_down_damaged();
      "down_replay": test_down_replay();
      "retrain_busy": test_retrain_busy();
      "heartbeat": test_heartbeat();
      "store_full": test_store_full();
      "reset_traffic": test_reset_traffic();
      "model_cases": test_model_cases();
      "model_timeout_ack": test_model_timeout_ack();
      "disable": test_disable();
      "down_far": test_down_far();
      "retrain_live": test_retrain_live();
      "retrain_unacked": test_retrain_unacked();
      "replay_timing": test_replay_timing();
      "recover_notice": test_recover_notice();
      "recover_timeout": test_recover_timeout();
      "recover_full_input": test_recover_full_input();
      "recover_retrain": test_recover_retrain();
      "recover_reset": test_recover_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  initial begin
    int unsigned setting;
    if (!$value$plusargs("test=%s", test_name)) test_name = "in_order";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    $display("test %s, seed %0d", test_name, seed);
    if (!agr_link_crc_selftest()) $fatal(1, "crc reference check failed");

    rng = new(seed);
    to_bfm = new("to_bfm", seed + 1, Latency);
    to_dut = new("to_dut", seed + 2, Latency);
    to_bfm.clear_faults();
    to_dut.clear_faults();
    bfm = new("bfm", seed + 3);

    cfg = '0;
    cfg.heartbeat = 24;
    cfg.link_down_timeout = 300;
    cfg.ack_timeout = 40;
    cfg.replay_limit = 4;
    cfg.link_enable = '1;
    if ($value$plusargs("heartbeat=%d", setting)) cfg.heartbeat = TimeoutWidth'(setting);
    bfm.far_heartbeat = cfg.heartbeat;
    bfm.heartbeat = cfg.heartbeat;
    bfm.link_down_timeout = cfg.link_down_timeout;

    in_free_one_in = 2;
    tx_latency_min = 1000;
    bfm.free_one_in = 2;
    enable = 1'b1;
    retrain = 1'b0;
    declare = 1'b0;
    far_notice = 1'b0;
    far_seq = '0;
    phy_rx = '0;
    tx_valid = 1'b0;
    tx_flit = '0;
    rx_freed = '0;
    rx_empty = 1'b1;
    for (int i = 0; i < GrantDelay; i++) begin
      grant_pipe.push_back('0);
      grant_pipe_valid.push_back(1'b0);
    end

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    bfm.power_up();
    running = 1'b1;
    wait_up();
    run_test();
    finish_test();
  end

endmodule
