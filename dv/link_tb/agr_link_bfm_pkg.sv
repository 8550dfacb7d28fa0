package agr_link_bfm_pkg;
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;

  localparam int unsigned SeqSpace = 1 << SeqWidth;
  localparam int unsigned CtrlWidth = $bits(agr_link_ctrl_t);

  // crc-32 over {ctrl without crc, data}, msb first, one bit per step
  function automatic logic [CrcWidth-1:0] agr_link_crc(agr_link_ctrl_t ctrl,
                                                       logic [FlitWidth-1:0] data);
    logic [CrcMessageWidth-1:0] message;
    logic [CrcWidth-1:0] crc;
    logic feedback;
    message = {ctrl[CtrlWidth-CrcWidth-1:0], data};
    crc = CrcInit;
    for (int i = CrcMessageWidth - 1; i >= 0; i--) begin
      feedback = crc[CrcWidth-1] ^ message[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ CrcPolynomial;
    end
    return crc;
  endfunction

  function automatic logic agr_link_crc_good(agr_phy_word_t word);
    return word.ctrl.crc == agr_link_crc(word.ctrl, word.data);
  endfunction

  // reference value of the standard check string "123456789"
  function automatic logic agr_link_crc_selftest();
    agr_phy_word_t word;
    logic [71:0] text;
    logic [CrcWidth-1:0] crc;
    logic feedback;
    text = "123456789";
    crc  = CrcInit;
    for (int i = 71; i >= 0; i--) begin
      feedback = crc[CrcWidth-1] ^ text[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ CrcPolynomial;
    end
    if (crc != 32'h0376_E6E7) return 1'b0;

    // an all-zero message, and the first idle word after reset
    word = '0;
    if (agr_link_crc(word.ctrl, word.data) != 32'hCDCE_3C17) return 1'b0;
    word.ctrl.train = TrainReset;
    word.ctrl.ack   = '1;
    return agr_link_crc(word.ctrl, word.data) == 32'hF67C_D76A;
  endfunction

  function automatic string agr_flit_text(agr_flit_t flit);
    return $sformatf(
        "vc%0d %s%s data %h",
        flit.vc,
        flit.ftype.name(),
        flit.poison ? " poison" : "",
        flit.data[63:0]
    );
  endfunction

  // seeded generator, the same sequence in every simulator
  class agr_link_rng;
    logic [63:0] state;

    function new(int unsigned seed);
      state = {32'h9E37_79B9, seed} ^ 64'hD1B5_4A32_D192_ED03;
      if (state == 0) state = 64'h1;
      void'(next());
    endfunction

    function logic [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    // true once in n draws on average, never when n is 0
    function bit one_in(int unsigned n);
      if (n == 0) return 1'b0;
      return below(n) == 0;
    endfunction

    function logic [FlitWidth-1:0] wide();
      logic [FlitWidth-1:0] value;
      for (int i = 0; i < FlitWidth / 32; i++) value[i*32+:32] = next();
      return value;
    endfunction
  endclass

  // one direction of the phy, latency in cycles, bit errors and cuts
  class agr_link_channel;
    string name;
    agr_link_rng rng;
    int unsigned latency;
    agr_phy_word_t pipe[$];
    bit pipe_bad[$];

    // fault controls
    int unsigned error_one_in;
    int unsigned corrupt_data_next;
    int unsigned corrupt_idle_next;
    int unsigned corrupt_any_next;
    int unsigned corrupt_data_skip;
    int unsigned corrupt_replay_next;
    bit corrupt_all_data;
    bit corrupt_all;
    bit cut;
    bit los;

    int unsigned words;
    int unsigned data_words;
    int unsigned corrupted;

    function new(string name, int unsigned seed, int unsigned latency = 3);
      this.name = name;
      this.rng = new(seed);
      this.latency = latency;
      flush();
    endfunction

    function void flush();
      agr_phy_word_t empty;
      empty = '0;
      pipe.delete();
      pipe_bad.delete();
      for (int i = 0; i < latency; i++) begin
        pipe.push_back(empty);
        pipe_bad.push_back(1'b0);
      end
    endfunction

    function void clear_faults();
      error_one_in = 0;
      corrupt_data_next = 0;
      corrupt_idle_next = 0;
      corrupt_any_next = 0;
      corrupt_data_skip = 0;
      corrupt_replay_next = 0;
      corrupt_all_data = 0;
      corrupt_all = 0;
      cut = 0;
      los = 0;
    endfunction

    // flip one to three bits of the crc-covered fields or the crc
    function void damage(ref agr_phy_word_t word);
      int unsigned flips;
      int unsigned position;
      logic [CtrlWidth+FlitWidth-1:0] bits;
      bits = {word.ctrl, word.data};
      flips = rng.range(1, 3);

      // distinct positions, so that the word always changes
      position = rng.below(CtrlWidth + FlitWidth);
      for (int i = 0; i < flips; i++) begin
        bits[position] = ~bits[position];
        position = (position + 1 + rng.below(64)) % (CtrlWidth + FlitWidth);
      end
      {word.ctrl, word.data} = bits;
    endfunction

    function bit pick(agr_phy_word_t word);
      if (corrupt_all) return 1'b1;
      if (word.ctrl.is_data && corrupt_all_data) return 1'b1;
      if (word.ctrl.replay_req && corrupt_replay_next > 0) begin
        corrupt_replay_next--;
        return 1'b1;
      end
      if (corrupt_any_next > 0) begin
        corrupt_any_next--;
        return 1'b1;
      end
      if (word.ctrl.is_data && corrupt_data_next > 0) begin
        if (corrupt_data_skip > 0) begin
          corrupt_data_skip--;
          return 1'b0;
        end
        corrupt_data_next--;
        return 1'b1;
      end
      if (!word.ctrl.is_data && corrupt_idle_next > 0) begin
        corrupt_idle_next--;
        return 1'b1;
      end
      return rng.one_in(error_one_in);
    endfunction

    function void step(input agr_phy_word_t in_word, output agr_phy_word_t out_word,
                       output bit out_bad);
      agr_phy_word_t word;
      bit bad;
      word = in_word;
      bad  = 1'b0;
      if (cut) word = '0;
      if (word.valid) begin
        words++;
        if (word.ctrl.is_data) data_words++;
        if (pick(word)) begin
          damage(word);
          bad = 1'b1;
          corrupted++;
        end
      end
      pipe.push_back(word);
      pipe_bad.push_back(bad);
      out_word = pipe.pop_front();
      out_bad  = pipe_bad.pop_front();
    endfunction
  endclass

  typedef enum int unsigned {
    BfmDown,
    BfmReset,
    BfmReady,
    BfmUp
  } agr_bfm_state_e;

  // emulated far end of one link, its link layer and its input buffer
  class agr_link_bfm;
    string name;
    agr_link_rng rng;
    longint unsigned cycle;
    int unsigned errors;

    // own settings
    int unsigned heartbeat;
    int unsigned ack_timeout;
    int unsigned link_down_timeout;
    int unsigned replay_limit;
    int unsigned buf_depth;
    int unsigned buf_reserved;
    int unsigned buf_escape_share;
    int unsigned retry_depth;
    bit request_replays;
    int unsigned send_one_in;
    int unsigned free_one_in;
    bit hold_buffer;
    bit auto_retrain;
    bit check_order;
    bit keep_sent;
    bit freeze_ack;
    bit abandon_on_reset;
    logic [SeqWidth-1:0] frozen_ack;

    // expectations on the far side
    int unsigned far_heartbeat;
    int unsigned far_heartbeat_slack;
    bit check_crc;

    agr_bfm_state_e state;
    agr_fault_kind_e down_cause;
    int unsigned downs;

    // transmit
    agr_flit_t tx_queue[NumVcs][$];
    agr_flit_t retry_flit[$];
    logic [SeqWidth-1:0] retry_seq[$];
    int unsigned resend_index;
    logic [SeqWidth-1:0] next_seq;
    int unsigned far_occupancy[NumVcs];
    logic [FreedWidth-1:0] far_freed[NumVcs];
    logic [SeqWidth-1:0] far_ack;
    int unsigned ack_timer;
    int unsigned replays_without_progress;
    agr_flit_t sent[$];
    int unsigned sent_total;
    int unsigned replays_done;
    int unsigned ack_timeouts;
    longint unsigned replay_cycles[$];
    int unsigned resent_words;

    // receive
    logic [SeqWidth-1:0] rx_expected;
    bit episode;
    bit replay_req_pending;
    agr_flit_t rx_buffer[NumVcs][$];
    logic [FreedWidth-1:0] freed[NumVcs];
    agr_flit_t expected[$];
    agr_flit_t history[$];
    agr_flit_t received[$];
    int unsigned received_total;
    int unsigned drops;
    int unsigned duplicates;
    int unsigned far_replay_reqs;
    longint unsigned far_replay_cycles[$];
    longint unsigned last_good_cycle;
    longint unsigned last_word_cycle;
    bit word_seen;
    int unsigned max_word_gap;
    agr_train_e far_train;
    bit seen_not_up;
    bit far_training;
    longint unsigned down_cycle;
    int unsigned retrain_delay;

    // what the last word sent carried
    logic [SeqWidth-1:0] sent_ack;
    logic [FreedWidth-1:0] sent_freed[NumVcs];
    longint unsigned last_sent_cycle;
    agr_train_e sent_train;

    function new(string name, int unsigned seed);
      this.name = name;
      this.rng = new(seed);
      heartbeat = 32;
      ack_timeout = 48;
      link_down_timeout = 512;
      replay_limit = 8;
      buf_depth = 48;
      buf_reserved = 2;
      buf_escape_share = 9;
      retry_depth = 128;
      request_replays = 1;
      send_one_in = 1;
      free_one_in = 1;
      hold_buffer = 0;
      auto_retrain = 1;
      retrain_delay = 40;
      check_order = 1;
      keep_sent = 1;
      freeze_ack = 0;
      abandon_on_reset = 0;
      far_heartbeat = 0;
      far_heartbeat_slack = 0;
      check_crc = 1;
      cycle = 0;
      errors = 0;
      downs = 0;
      state = BfmDown;
      down_cause = FaultSoftware;
      far_train = TrainDown;
      for (int v = 0; v < NumVcs; v++) begin
        tx_queue[v].delete();
        rx_buffer[v].delete();
      end
      restart_counters();
    endfunction

    function void error(string text);
      errors++;
      $error("%s: cycle %0d: %s", name, cycle, text);
    endfunction

    function void note(string text);
      if ($test$plusargs("verbose")) $display("%s: cycle %0d: %s", name, cycle, text);
    endfunction

    // transmit numbering starts again on entering the ready phase
    function void restart_transmit();
      next_seq = '0;
      far_ack = '1;
      resend_index = 0;
      ack_timer = 0;
      replays_without_progress = 0;
    endfunction

    // receive numbering and both freed counters start again on entering the up state
    function void restart_receive();
      rx_expected = '0;
      sent_ack = '1;
      episode = 0;
      replay_req_pending = 0;
      for (int v = 0; v < NumVcs; v++) begin
        far_occupancy[v] = 0;
        far_freed[v] = '0;
        freed[v] = '0;
        sent_freed[v] = '0;
      end
      history.delete();
    endfunction

    function void restart_counters();
      restart_transmit();
      restart_receive();
    endfunction

    // stimulus and expectations
    function void push_packet(agr_flit_t flits[$]);
      foreach (flits[i]) tx_queue[flits[i].vc].push_back(flits[i]);
    endfunction

    function void expect_flit(agr_flit_t flit);
      expected.push_back(flit);
    endfunction

    function int unsigned queued();
      int unsigned total = 0;
      for (int v = 0; v < NumVcs; v++) total += tx_queue[v].size();
      return total;
    endfunction

    function int unsigned buffered();
      int unsigned total = 0;
      for (int v = 0; v < NumVcs; v++) total += rx_buffer[v].size();
      return total;
    endfunction

    function int unsigned far_in_use();
      int unsigned total = 0;
      for (int v = 0; v < NumVcs; v++) total += far_occupancy[v];
      return total;
    endfunction

    // nothing left to send, nothing unacknowledged, nothing expected
    function bit quiet();
      return queued() == 0 && retry_flit.size() == 0 && expected.size() == 0;
    endfunction

    function int unsigned shared_in_use(const ref int unsigned occupancy[NumVcs]);
      int unsigned total = 0;
      for (int v = 0; v < NumVcs; v++)
      if (occupancy[v] > buf_reserved) total += occupancy[v] - buf_reserved;
      return total;
    endfunction

    function bit may_send(int unsigned vc);
      if (far_occupancy[vc] < buf_reserved) return 1'b1;
      return shared_in_use(far_occupancy) < buf_depth - NumVcs * buf_reserved;
    endfunction

    function void retrain();
      note("retrain requested");
      state = BfmReset;
      seen_not_up = 1'b0;
    endfunction

    // the far end was reset: what this end sent and holds is lost to both
    function void abandon();
      retry_flit.delete();
      retry_seq.delete();
      resend_index = 0;
      sent.delete();
      expected.delete();
    endfunction

    function void go_down(agr_fault_kind_e cause);
      if (state == BfmDown) return;
      note($sformatf("link down, %s", cause.name()));
      state = BfmDown;
      down_cause = cause;
      down_cycle = cycle;
      far_training = 1'b0;
      downs++;
    endfunction

    // the far end's software retrains this end some time after the far end started training
    function void software_retrain();
      if (state != BfmDown || !auto_retrain || !far_training) return;
      if (cycle - down_cycle < retrain_delay) return;
      if (abandon_on_reset) abandon();
      retrain();
    endfunction

    // receive path
    function void start_episode();
      drops++;
      if (!episode) begin
        episode = 1;
        if (request_replays) replay_req_pending = 1;
      end
    endfunction

    function void take_ack(logic [SeqWidth-1:0] ack);
      int unsigned distance;
      int unsigned window;
      window   = (next_seq - far_ack - 1) % SeqSpace;
      distance = (ack - far_ack) % SeqSpace;
      if (distance > window) begin
        error($sformatf(
              "ack %0d outside the window, last ack %0d, next seq %0d", ack, far_ack, next_seq));
        return;
      end
      if (distance == 0) return;
      far_ack = ack;
      ack_timer = 0;
      replays_without_progress = 0;
      for (int i = 0; i < distance; i++) begin
        void'(retry_flit.pop_front());
        void'(retry_seq.pop_front());
        if (resend_index > 0) resend_index--;
      end
    endfunction

    function void take_freed(logic [NumVcs-1:0][FreedWidth-1:0] counts);
      int unsigned delta;
      for (int v = 0; v < NumVcs; v++) begin
        delta = (counts[v] - far_freed[v]) % SeqSpace;
        if (delta > far_occupancy[v]) begin
          error($sformatf(
                "vc%0d freed count %0d returns %0d credits, only %0d in use",
                v,
                counts[v],
                delta,
                far_occupancy[v]
                ));
          delta = far_occupancy[v];
        end
        far_occupancy[v] -= delta;
        far_freed[v] = counts[v];
      end
    endfunction

    function void start_replay(bit timeout);
      if (retry_flit.size() == 0) return;
      resend_index = 0;
      ack_timer = 0;
      replays_done++;
      replay_cycles.push_back(cycle);
      if (timeout) ack_timeouts++;
      replays_without_progress++;
      note($sformatf(
           "replay from seq %0d, %0d flits, %s",
           retry_seq[0],
           retry_flit.size(),
           timeout ? "time-out" : "request"
           ));
      if (replay_limit != 0 && replays_without_progress >= replay_limit) go_down(FaultReplayLimit);
    endfunction

    function void check_flit(agr_flit_t flit, agr_flit_t want, string what);
      if (flit !== want)
        error($sformatf("%s: got %s, expected %s", what, agr_flit_text(flit), agr_flit_text(want)));
    endfunction

    function void accept(agr_phy_word_t word);
      agr_flit_t   flit;
      int unsigned vc;
      flit.poison = word.ctrl.poison;
      flit.ftype = word.ctrl.ftype;
      flit.vc = word.ctrl.vc;
      flit.data = word.data;
      vc = flit.vc;
      if (vc >= NumVcs) begin
        error($sformatf("flit on channel %0d", vc));
        return;
      end
      if (!check_order);
      else if (expected.size() == 0) error($sformatf("unexpected flit %s", agr_flit_text(flit)));
      else check_flit(flit, expected.pop_front(), $sformatf("seq %0d", word.ctrl.seq));
      if (rx_buffer[vc].size() >= buf_reserved && buffer_shared() >= shared_limit(vc))
        error($sformatf("vc%0d flit arrived with no credit, %0d in the buffer", vc, buffered()));
      rx_buffer[vc].push_back(flit);
      history.push_back(flit);
      if (history.size() > SeqSpace / 2) void'(history.pop_front());
      received.push_back(flit);
      received_total++;
      rx_expected++;
      episode = 0;
      replay_req_pending = 0;
    endfunction

    // the shared slots that a sender on channel vc may fill
    function int unsigned shared_limit(int unsigned vc);
      if (vc >= VcAdaptive0) return buf_depth - NumVcs * buf_reserved - buf_escape_share;
      return buf_depth - NumVcs * buf_reserved;
    endfunction

    function int unsigned buffer_shared();
      int unsigned total = 0;
      for (int v = 0; v < NumVcs; v++)
      if (rx_buffer[v].size() > buf_reserved) total += rx_buffer[v].size() - buf_reserved;
      return total;
    endfunction

    // a good data word that is not the expected one must still be a flit the sender was given
    function void check_resent(agr_phy_word_t word);
      int distance;
      agr_flit_t flit;
      flit.poison = word.ctrl.poison;
      flit.ftype = word.ctrl.ftype;
      flit.vc = word.ctrl.vc;
      flit.data = word.data;
      distance = int'(signed'({1'b0, word.ctrl.seq}) - signed'({1'b0, rx_expected}));
      if (distance >= int'(SeqSpace / 2)) distance -= SeqSpace;
      if (distance < -int'(SeqSpace / 2)) distance += SeqSpace;
      if (distance < 0) duplicates++;
      if (!check_order) begin
        if (distance >= 0) start_episode();
      end else if (distance < 0) begin
        if (-distance > history.size())
          error($sformatf(
                "seq %0d is %0d behind, older than any flit sent", word.ctrl.seq, -distance));
        else
          check_flit(flit, history[history.size()+distance], $sformatf(
                     "resent seq %0d", word.ctrl.seq));
      end else begin
        if (distance >= expected.size())
          error($sformatf("seq %0d is %0d ahead, beyond the flits given", word.ctrl.seq, distance));
        else check_flit(flit, expected[distance], $sformatf("seq %0d ahead", word.ctrl.seq));
        start_episode();
      end
    endfunction

    function void receive(agr_phy_word_t word, bit damaged);
      bit good;
      if (!word.valid) return;
      if (word_seen && far_heartbeat != 0 && state == BfmUp && far_train == TrainUp) begin
        if (cycle - last_word_cycle > far_heartbeat + far_heartbeat_slack)
          error($sformatf(
                "%0d cycles without a word, heartbeat %0d", cycle - last_word_cycle, far_heartbeat
                ));
      end
      if (word_seen && state == BfmUp && far_train == TrainUp &&
          cycle - last_word_cycle > max_word_gap)
        max_word_gap = cycle - last_word_cycle;
      word_seen = 1;
      last_word_cycle = cycle;

      good = agr_link_crc_good(word);
      if (!good) begin
        if (!damaged && check_crc)
          error($sformatf(
                "bad crc %h on an undamaged word, expected %h",
                word.ctrl.crc,
                agr_link_crc(
                    word.ctrl, word.data
                )
                ));
        if (state == BfmUp) start_episode();
        return;
      end
      if (damaged) note("damaged word passed the crc");
      last_good_cycle = cycle;
      far_train = word.ctrl.train;
      if (!word.ctrl.is_data && word.data != '0) error("idle word with nonzero data");

      train_step(word);
      if (state != BfmUp || word.ctrl.train != TrainUp) return;

      take_ack(word.ctrl.ack);
      take_freed(word.ctrl.freed);
      if (word.ctrl.replay_req) begin
        far_replay_reqs++;
        far_replay_cycles.push_back(cycle);
        start_replay(0);
      end
      if (word.ctrl.is_data) begin
        if (word.ctrl.seq == rx_expected) accept(word);
        else check_resent(word);
      end
    endfunction

    // training handshake
    function void train_step(agr_phy_word_t word);
      if (word.ctrl.train != TrainUp) seen_not_up = 1'b1;
      case (state)
        BfmDown: begin
          if (word.ctrl.train inside {TrainUp, TrainDown}) take_old_ack(word.ctrl.ack);
          if (word.ctrl.train == TrainReset) far_training = 1'b1;
        end
        BfmReset: begin
          if (word.ctrl.train inside {TrainUp, TrainDown}) take_old_ack(word.ctrl.ack);
          if (ready_to_train() && seen_not_up) begin
            restart_transmit();
            state = BfmReady;
            note("training ready");
          end
        end
        BfmReady: begin
          if (word.ctrl.train inside {TrainReady, TrainUp}) begin
            restart_receive();
            state = BfmUp;
            last_sent_cycle = cycle;
            note("link up");
          end
        end
        default: begin
          if (word.ctrl.train inside {TrainReset, TrainDown}) begin
            go_down(FaultLossOfSignal);
            if (word.ctrl.train == TrainReset) far_training = 1'b1;
          end
        end
      endcase
    endfunction

    // acknowledgments of the old numbering still free the store while not up
    function void take_old_ack(logic [SeqWidth-1:0] ack);
      int unsigned distance;
      distance = (ack - far_ack) % SeqSpace;
      if (distance == 0 || distance > (next_seq - far_ack - 1) % SeqSpace) return;
      far_ack = ack;
      for (int i = 0; i < distance && retry_flit.size() != 0; i++) begin
        void'(retry_flit.pop_front());
        void'(retry_seq.pop_front());
      end
      resend_index = 0;
    endfunction

    function bit ready_to_train();
      return buffered() == 0 && retry_flit.size() == 0;
    endfunction

    // buffer frees, one flit per channel and cycle at most
    function void free_buffer();
      if (hold_buffer) return;
      for (int v = 0; v < NumVcs; v++) begin
        if (rx_buffer[v].size() != 0 && (free_one_in <= 1 || rng.one_in(free_one_in))) begin
          void'(rx_buffer[v].pop_front());
          freed[v]++;
        end
      end
    endfunction

    function void drop_buffer();
      for (int v = 0; v < NumVcs; v++) rx_buffer[v].delete();
    endfunction

    // transmit path
    function bit pick_vc(output int unsigned vc);
      int unsigned start;
      start = rng.below(NumVcs);
      for (int i = 0; i < NumVcs; i++) begin
        vc = (start + i) % NumVcs;
        if (tx_queue[vc].size() != 0 && may_send(vc)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void fill(ref agr_phy_word_t word);
      word.valid = 1'b1;
      word.ctrl.ack = freeze_ack ? frozen_ack : rx_expected - 1'b1;
      if (!freeze_ack) frozen_ack = word.ctrl.ack;
      word.ctrl.replay_req = replay_req_pending;
      for (int v = 0; v < NumVcs; v++) word.ctrl.freed[v] = freed[v];
      case (state)
        BfmDown:  word.ctrl.train = TrainDown;
        BfmReset: word.ctrl.train = TrainReset;
        BfmReady: word.ctrl.train = TrainReady;
        default:  word.ctrl.train = TrainUp;
      endcase
      word.ctrl.crc = agr_link_crc(word.ctrl, word.data);
      replay_req_pending = 0;
      sent_ack = word.ctrl.ack;
      for (int v = 0; v < NumVcs; v++) sent_freed[v] = freed[v];
      sent_train = word.ctrl.train;
      last_sent_cycle = cycle;
    endfunction

    function bit idle_due();
      if (replay_req_pending) return 1'b1;
      if (state inside {BfmReset, BfmReady}) return 1'b1;
      if (state == BfmDown) return cycle - last_sent_cycle >= heartbeat || sent_train != TrainDown;
      if (rx_expected - 1'b1 != sent_ack) return 1'b1;
      for (int v = 0; v < NumVcs; v++) if (freed[v] != sent_freed[v]) return 1'b1;
      return cycle - last_sent_cycle >= heartbeat;
    endfunction

    function agr_train_e train_value();
      case (state)
        BfmDown:  return TrainDown;
        BfmReset: return TrainReset;
        BfmReady: return TrainReady;
        default:  return TrainUp;
      endcase
    endfunction

    function void transmit(output agr_phy_word_t word);
      int unsigned vc;
      agr_flit_t   flit;
      word = '0;
      if (state == BfmUp && resend_index < retry_flit.size()) begin
        flit = retry_flit[resend_index];
        word.ctrl.is_data = 1'b1;
        word.ctrl.seq = retry_seq[resend_index];
        resend_index++;
        resent_words++;
      end else if (state == BfmUp && retry_flit.size() < retry_depth &&
                   (send_one_in <= 1 || rng.one_in(
              send_one_in
          )) && pick_vc(
              vc
          )) begin
        flit = tx_queue[vc].pop_front();
        word.ctrl.is_data = 1'b1;
        word.ctrl.seq = next_seq;
        retry_flit.push_back(flit);
        retry_seq.push_back(next_seq);
        resend_index = retry_flit.size();
        next_seq++;
        far_occupancy[vc]++;
        if (keep_sent) sent.push_back(flit);
        sent_total++;
      end
      if (word.ctrl.is_data) begin
        word.ctrl.vc = flit.vc;
        word.ctrl.ftype = flit.ftype;
        word.ctrl.poison = flit.poison;
        word.data = flit.data;
        fill(word);
      end else if (idle_due()) begin
        fill(word);
      end
    endfunction

    function void timers();
      if (state != BfmUp) begin
        ack_timer = 0;
        return;
      end
      if (retry_flit.size() != 0 && resend_index >= retry_flit.size()) begin
        ack_timer++;
        if (ack_timeout != 0 && ack_timer >= ack_timeout) start_replay(1);
      end else if (retry_flit.size() == 0) begin
        ack_timer = 0;
      end
      if (link_down_timeout != 0 && cycle - last_good_cycle >= link_down_timeout)
        go_down(FaultTimeout);
    endfunction

    // one clock cycle: the word that arrived, then the word to send
    function void step(input agr_phy_word_t rx_word, input bit rx_damaged, input bit los,
                       output agr_phy_word_t tx_word);
      cycle++;
      if (los) go_down(FaultLossOfSignal);
      receive(rx_word, rx_damaged);
      software_retrain();
      free_buffer();
      timers();
      transmit(tx_word);
    endfunction

    // start of a test, both ends already reset
    function void power_up();
      last_good_cycle = cycle;
      last_sent_cycle = cycle;
      state = BfmReset;
      seen_not_up = 1'b0;
      restart_counters();
    endfunction

    function string summary();
      return $sformatf(
          "%s: sent %0d flits (%0d resent, %0d replays, %0d on time-out), received %0d (%0d dropped, %0d duplicates), %0d replay requests seen, max word gap %0d",
          name,
          sent_total,
          resent_words,
          replays_done,
          ack_timeouts,
          received_total,
          drops,
          duplicates,
          far_replay_reqs,
          max_word_gap
      );
    endfunction
  endclass

endpackage
