module agr_drain_tb;
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;
  import agr_tb_pkg::*;
  import agr_drain_tb_pkg::*;

  localparam agr_cfg_t Cfg = AgrDefaultCfg;
  localparam int unsigned Credits = Cfg.EjectDepth;
  localparam logic [AxiAddrWidth-1:0] RingBase = 48'h0000_8000_0000;
  localparam longint unsigned SlotBytes = 512;
  localparam int unsigned BeatBytes = AxiDataWidth / 8;

  logic clk;
  logic rst_n;

  // dut ports
  agr_csr_cfg_t cfg;
  logic drain_valid;
  agr_flit_t drain_flit;
  logic credit;
  logic [15:0] ring_slots;
  logic [15:0] ring_write_ptr;
  logic [15:0] ring_read_ptr;
  logic reinject_valid;
  agr_flit_t reinject_flit;
  logic reinject_ready;
  logic [ApbDataWidth-1:0] status;
  agr_event_t drain_event;
  logic [2:0] drain_event_lost;
  logic [NumNodeCounters-1:0] count;

  agr_tb_axi_if ring_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  agr_drain #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .valid_i         (drain_valid),
      .flit_i          (drain_flit),
      .credit_o        (credit),
      .ring_base_i     (RingBase),
      .ring_slots_i    (ring_slots),
      .ring_write_ptr_o(ring_write_ptr),
      .ring_read_ptr_o (ring_read_ptr),
      .reinject_valid_o(reinject_valid),
      .reinject_flit_o (reinject_flit),
      .reinject_ready_i(reinject_ready),
      .status_o        (status),
      .req_o           (ring_if.req),
      .rsp_i           (ring_if.rsp),
      .event_o         (drain_event),
      .event_ready_i   (1'b1),
      .event_lost_o    (drain_event_lost),
      .event_due_o     (),
      .count_o         (count)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  always @(posedge clk) current_cycle++;

  // bench state
  agr_tb_random random;
  agr_drain_scoreboard scoreboard;
  string test_name;
  int unsigned next_id;
  bit releasing;
  bit expect_first_flit;

  // drain channel source, with the credit of output 7
  agr_drain_packet send_queue[$];
  agr_drain_packet sending;
  int unsigned send_index;
  int unsigned credits;
  int unsigned send_gap_percent;
  longint unsigned flits_sent;
  longint unsigned credit_stall_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      credits = Credits;
      sending = null;
      drain_valid <= 1'b0;
      drain_flit <= '0;
      // the flit offered here is taken in the first cycle after reset
      if (releasing && send_queue.size() > 0) begin
        sending = send_queue.pop_front();
        send_index = 0;
        drive_flit();
      end
    end else begin
      if (credit) credits++;
      if (credits > Credits) fail_at_cycle("drain credit returned beyond the staging size");
      drain_valid <= 1'b0;
      if (sending == null && send_queue.size() > 0 && !random.chance(send_gap_percent, 100)) begin
        sending = send_queue.pop_front();
        send_index = 0;
      end
      if (sending != null) begin
        if (sending.flits[send_index].vc == 3'd0 && credits == 0) begin
          if (32'(status[11:0]) + 2 * Credits < Cfg.DrainFlits) credit_stall_cycles++;
        end else if (!random.chance(send_gap_percent, 100)) drive_flit();
      end
    end
  end

  task automatic drive_flit();
    agr_flit_t flit = sending.flits[send_index];
    drain_valid <= 1'b1;
    drain_flit <= flit;
    flits_sent++;
    if (flit.vc == 3'd0) credits--;
    send_index++;
    if (send_index == sending.flits.size()) begin
      scoreboard.packet_sent(sending);
      sending = null;
    end
  endtask

  // reinjection sink, a flit moves when valid and ready are both high
  int unsigned demand_percent;
  agr_flit_t receiving[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      receiving.delete();
      reinject_ready <= 1'b0;
    end else begin
      if (reinject_valid && reinject_ready) begin
        if (is_head(reinject_flit.ftype) != (receiving.size() == 0)) begin
          fail_at_cycle("reinjected packet does not start with its head");
        end
        receiving.push_back(reinject_flit);
        if (is_tail(reinject_flit.ftype)) begin
          scoreboard.reinjected_packet(receiving);
          receiving.delete();
        end
      end
      reinject_ready <= random.chance(demand_percent, 100);
    end
  end

  // node memory with the ring, random readiness on every channel and injected errors
  int unsigned ready_percent;
  int unsigned response_delay;
  bit stretch_mode;
  int unsigned stretch_left;
  bit stretch_low;
  int unsigned write_error_percent;
  int unsigned read_error_percent;
  int unsigned force_write_errors;
  int unsigned force_read_errors;
  agr_axi_addr_t aw_queue[$];
  agr_flit_t w_beats[$];
  int unsigned w_sizes[$];
  int unsigned w_taken;
  logic [AxiDataWidth-1:0] memory[int unsigned][int unsigned];
  logic [1:0] b_queue[$];
  longint unsigned b_due[$];
  agr_axi_addr_t read_burst;
  bit reading;
  int unsigned read_beat;
  int signed read_error_beat;
  longint unsigned read_due;
  int unsigned aw_count;
  longint unsigned w_beat_count;
  bit aw_announced;
  int unsigned ar_count;
  agr_axi_rsp_t rsp;

  function automatic int unsigned slot_of(agr_axi_addr_t burst);
    longint unsigned offset = longint'(burst.addr) - longint'(RingBase);
    if (burst.addr < RingBase || offset % SlotBytes != 0 || offset / SlotBytes >= ring_slots) begin
      fail_at_cycle($sformatf("ring access at %h is not the start of a slot", burst.addr));
    end
    if (burst.burst != 2'b01 || burst.size != 3'($clog2(BeatBytes))) begin
      fail_at_cycle("ring burst is not INCR of whole beats");
    end
    return int'(offset / SlotBytes);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_beats.delete();
      w_sizes.delete();
      w_taken = 0;
      memory.delete();
      b_queue.delete();
      b_due.delete();
      reading = 1'b0;
      aw_announced = 1'b0;
      rsp = '0;
      ring_if.rsp <= '0;
    end else begin
      // handshakes of the cycle that just ended, a new write address first
      if (ring_if.req.aw_valid && !aw_announced) begin
        scoreboard.ring_issue(slot_of(ring_if.req.aw));
        aw_announced = 1'b1;
      end
      if (ring_if.req.aw_valid && rsp.aw_ready) begin
        aw_queue.push_back(ring_if.req.aw);
        aw_announced = 1'b0;
        aw_count++;
      end
      if (ring_if.req.w_valid && rsp.w_ready) begin
        agr_flit_t beat;
        w_beat_count++;
        beat = '0;
        beat.data = ring_if.req.w.data;
        if (ring_if.req.w.strb != '1) fail_at_cycle("ring write with a partial strobe");
        w_beats.push_back(beat);
        if (ring_if.req.w.last) begin
          w_sizes.push_back(w_beats.size() - w_taken);
          w_taken = w_beats.size();
        end
      end
      // write data may come ahead of its address
      while (aw_queue.size() > 0 && w_sizes.size() > 0) begin
        agr_axi_addr_t burst;
        agr_flit_t beats[$];
        int unsigned slot;
        bit error;
        burst = aw_queue.pop_front();
        slot = slot_of(burst);
        beats.delete();
        for (int unsigned i = 0; i < w_sizes[0]; i++) beats.push_back(w_beats.pop_front());
        w_taken -= w_sizes[0];
        void'(w_sizes.pop_front());
        error = force_write_errors > 0 || random.chance(write_error_percent, 100);
        if (force_write_errors > 0) force_write_errors--;
        if (beats.size() != int'(burst.len) + 1) begin
          fail_at_cycle($sformatf("ring write of %0d beats with len %0d", beats.size(), burst.len));
        end
        foreach (beats[i]) memory[slot][i] = beats[i].data;
        scoreboard.ring_data(slot, beats);
        b_queue.push_back(error ? (random.chance(1, 2) ? 2'b10 : 2'b11) : 2'b00);
        b_due.push_back(current_cycle + 64'(random.range(0, response_delay)));
      end
      if (rsp.b_valid && ring_if.req.b_ready) begin
        scoreboard.ring_response(b_queue[0] != 2'b00);
        void'(b_queue.pop_front());
        void'(b_due.pop_front());
      end
      if (ring_if.req.ar_valid && rsp.ar_ready) begin
        int unsigned slot;
        bit error;
        read_burst = ring_if.req.ar;
        slot = slot_of(read_burst);
        if (reading) fail_at_cycle("second ring read while one is outstanding");
        if (read_burst.len != 8'(MaxPacketFlits - 1)) fail_at_cycle("ring read is not of a whole slot");
        error = force_read_errors > 0 || random.chance(read_error_percent, 100);
        if (force_read_errors > 0) force_read_errors--;
        read_error_beat = error ? int'(random.range(0, MaxPacketFlits - 1)) : -1;
        scoreboard.ring_read(slot, error);
        reading = 1'b1;
        read_beat = 0;
        read_due = current_cycle + 64'(random.range(1, response_delay));
        ar_count++;
      end
      if (rsp.r_valid && ring_if.req.r_ready) begin
        read_beat++;
        if (rsp.r.last) reading = 1'b0;
      end

      // next cycle
      if (stretch_mode) begin
        if (stretch_left == 0) begin
          stretch_low = !stretch_low;
          stretch_left = stretch_low ? random.range(50, 400) : random.range(5, 40);
        end
        stretch_left--;
        rsp.aw_ready = !stretch_low;
        rsp.w_ready = !stretch_low && random.chance(ready_percent, 100);
      end else begin
        rsp.aw_ready = random.chance(ready_percent, 100);
        rsp.w_ready = random.chance(ready_percent, 100);
      end
      rsp.ar_ready = random.chance(ready_percent, 100);
      if (!rsp.b_valid || ring_if.req.b_ready) begin
        rsp.b_valid = b_queue.size() > 0 && current_cycle >= b_due[0] &&
            random.chance(ready_percent, 100);
        rsp.b = '{id: '0, resp: rsp.b_valid ? b_queue[0] : 2'b00};
      end
      if (!rsp.r_valid || ring_if.req.r_ready) begin
        rsp.r_valid = reading && current_cycle >= read_due && random.chance(ready_percent, 100);
        if (rsp.r_valid) begin
          int unsigned slot;
          slot = slot_of(read_burst);
          rsp.r.id = '0;
          rsp.r.data = memory[slot].exists(read_beat) ? memory[slot][read_beat] : random.flit();
          rsp.r.resp = (int'(read_beat) == read_error_beat) ? (random.chance(1, 2) ? 2'b10 : 2'b11)
              : 2'b00;
          rsp.r.last = read_beat == MaxPacketFlits - 1;
        end
      end
      ring_if.rsp <= rsp;
    end
  end

  // response channels hold their payload until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_if.rsp.b_valid && !ring_if.req.b_ready |=> ring_if.rsp.b_valid && $stable(ring_if.rsp.b))
  else fail_at_cycle("memory model changed a write response before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      ring_if.rsp.r_valid && !ring_if.req.r_ready |=> ring_if.rsp.r_valid && $stable(ring_if.rsp.r))
  else fail_at_cycle("memory model changed read data before it was taken");

  // event log and counters
  agr_event_t events[$];
  int unsigned poison_count;
  int unsigned lost_count;

  always @(posedge clk) begin
    if (rst_n) begin
      if (drain_event.valid) events.push_back(drain_event);
      if (count[NodeCountPoisonDrop]) poison_count++;
      if (count[NodeCountRingLost]) lost_count++;
      if (count[NodeCountInjected] || count[NodeCountEjected] || count[NodeCountRangeDrop] ||
          count[NodeCountUnreachable] || count[NodeCountDrained]) begin
        fail_at_cycle("drain unit pulsed a counter of another unit");
      end
    end
  end

  function automatic int unsigned count_events(agr_event_kind_e kind, int info = -1);
    int unsigned total = 0;
    foreach (events[i]) if (events[i].kind == kind && (info < 0 || int'(events[i].info) == info)) total++;
    return total;
  endfunction

  // helpers
  function automatic agr_drain_packet make_packet(packet_kind_e kind, int unsigned length);
    agr_drain_packet packet = new(next_id, kind, length, random);
    next_id++;
    return packet;
  endfunction

  function automatic packet_kind_e random_kind(int unsigned discard_percent,
                                               int unsigned poison_percent);
    int unsigned pick = random.range(0, 99);
    if (pick < discard_percent) return KindDiscarded;
    if (pick < discard_percent + poison_percent) return KindPoisoned;
    return KindDrained;
  endfunction

  task automatic apply_reset(int unsigned cycles, bit first_access);
    @(negedge clk);
    rst_n = 1'b0;
    if (first_access) begin
      send_queue.delete();
      random_traffic(1, 0, 0);
    end
    scoreboard.reset();
    events.delete();
    poison_count = 0;
    lost_count = 0;
    repeat (cycles) @(negedge clk);
    releasing = first_access;
    @(negedge clk);
    rst_n = 1'b1;
    releasing = 1'b0;
    expect_first_flit = first_access;
  endtask

  // an access in the first cycle after reset
  logic reset_seen_q;

  always @(posedge clk) begin
    if (rst_n && !reset_seen_q && expect_first_flit) begin
      if (!drain_valid) fail_at_cycle("no drain flit offered in the first cycle after reset");
      expect_first_flit = 1'b0;
    end
    reset_seen_q <= rst_n;
  end

  task automatic set_ring(int unsigned slots);
    ring_slots = 16'(slots);
    scoreboard.slots = slots;
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_sent(longint unsigned limit);
    longint unsigned start = current_cycle;
    while ((send_queue.size() > 0 || sending != null) && current_cycle - start < limit) begin
      @(posedge clk);
    end
    if (send_queue.size() > 0 || sending != null) fail_at_cycle("drain channel stopped taking flits");
  endtask

  // every drained packet out, the buffer and the ring empty, all credit back
  task automatic wait_quiet(longint unsigned limit);
    longint unsigned start = current_cycle;
    demand_percent = 100;
    while ((scoreboard.outstanding() > 0 || status[21:0] != '0 || credits != Credits ||
            receiving.size() > 0 || reading || ring_write_ptr != ring_read_ptr) &&
           current_cycle - start < limit) begin
      @(posedge clk);
    end
    wait_cycles(20);
    if (scoreboard.outstanding() > 0) begin
      fail_at_cycle($sformatf("%0d drained packets still not reinjected", scoreboard.outstanding()));
    end
    if (status[21:0] != '0) fail_at_cycle($sformatf("drain status %h after the traffic", status));
    if (credits != Credits) fail_at_cycle($sformatf("%0d drain credits after the traffic", credits));
    if (ring_write_ptr != ring_read_ptr || ring_write_ptr != 16'(scoreboard.next_write_slot)) begin
      fail_at_cycle($sformatf("ring pointers %0d and %0d, model %0d", ring_write_ptr,
                              ring_read_ptr, scoreboard.next_write_slot));
    end
  endtask

  function automatic bit same_headers(const ref agr_route_word_t seen[$],
                                      const ref agr_route_word_t expected[$]);
    if (seen.size() != expected.size()) return 1'b0;
    foreach (seen[i]) if (seen[i] != expected[i]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_logs();
    agr_route_word_t poison_seen[$];
    agr_route_word_t write_error_seen[$];
    int unsigned read_error_seen = 0;
    foreach (events[i]) begin
      if (events[i].port != PortService) fail("drain event with a port other than 7");
      case (events[i].kind)
        EventPoisonDrop: begin
          agr_route_word_t header = events[i].header;
          poison_seen.push_back(header);
          if (events[i].info != 7'(header.length)) fail("poison drop logged with a wrong flit count");
          if (events[i].epoch != agr_epoch_t'(header.epoch)) fail("poison drop with a wrong epoch");
        end
        EventAxiError: begin
          if (events[i].info[2]) read_error_seen++;
          else write_error_seen.push_back(events[i].header);
          if (events[i].info[1:0] < 2'b10) fail("axi error logged with an okay response");
        end
        EventDrain: begin
          if (events[i].info != 7'd1 && events[i].info != 7'd2) fail("drain event info unknown");
        end
        default: fail($sformatf("drain unit logged event kind %0d", events[i].kind));
      endcase
    end
    if (!same_headers(poison_seen, scoreboard.poison_headers)) begin
      fail($sformatf("%0d poison drops logged, %0d poisoned packets drained", poison_seen.size(),
                     scoreboard.poison_headers.size()));
    end
    if (poison_count != scoreboard.poison_headers.size()) begin
      fail($sformatf("poison counter %0d, expected %0d", poison_count,
                     scoreboard.poison_headers.size()));
    end
    if (!same_headers(write_error_seen, scoreboard.write_error_headers)) begin
      fail("write errors logged with other headers than the packets that had them");
    end
    if (read_error_seen != scoreboard.read_errors || lost_count != scoreboard.read_errors) begin
      fail($sformatf("read errors: %0d logged, %0d counted, %0d injected", read_error_seen,
                     lost_count, scoreboard.read_errors));
    end
  endtask

  // tests
  task automatic random_traffic(int unsigned packets, int unsigned discard_percent,
                                int unsigned poison_percent);
    for (int unsigned i = 0; i < packets; i++) begin
      send_queue.push_back(make_packet(random_kind(discard_percent, poison_percent),
                                       random.range(1, MaxPacketFlits)));
    end
  endtask

  task automatic test_random(bit errors, bit resets);
    int unsigned rounds = resets ? 6 : 1;
    set_ring(random.range(2, 40));
    cfg.drain_high_water = TimeoutWidth'(random.range(0, 120));
    ready_percent = random.range(30, 95);
    response_delay = random.range(1, 30);
    if (errors) begin
      write_error_percent = 10;
      read_error_percent = 10;
    end
    for (int unsigned round = 0; round < rounds; round++) begin
      random_traffic(resets ? 150 : 900, 15, 10);
      if (resets && round + 1 < rounds) begin
        wait_cycles(random.range(50, 1500));
        demand_percent = random.range(0, 60);
        apply_reset(random.range(1, 5), 1'b1);
        continue;
      end
      while (send_queue.size() > 0) begin
        demand_percent = random.chance(1, 2) ? 0 : random.range(1, 40);
        wait_cycles(random.range(100, 800));
      end
      wait_sent(200_000);
    end
    wait_quiet(400_000);
    check_logs();
    $display("random: %0d reinjected, %0d ring writes, %0d ring reads, %0d write errors (%0d bursts given up), %0d read errors",
             scoreboard.reinjected, scoreboard.ring_writes, scoreboard.ring_reads,
             scoreboard.write_errors, scoreboard.given_up, scoreboard.read_errors);
  endtask

  // the whole buffer held with no spill, then the credit runs out, then a spill below the mark
  task automatic test_capacity();
    int unsigned full_packets = Cfg.DrainFlits / MaxPacketFlits;
    int unsigned rest = Cfg.DrainFlits - full_packets * MaxPacketFlits;
    set_ring(64);
    cfg.drain_high_water = 16'hFFFF;
    demand_percent = 0;
    send_gap_percent = 0;
    for (int unsigned i = 0; i < full_packets; i++) send_queue.push_back(make_packet(KindDrained, MaxPacketFlits));
    if (rest != 0) send_queue.push_back(make_packet(KindDrained, rest));
    wait_sent(20_000);
    wait_cycles(100);
    if (status[11:0] != 12'(Cfg.DrainFlits) || 32'(status[21:12]) != full_packets + (rest != 0)) begin
      fail_at_cycle($sformatf("buffer holds %0d flits in %0d packets after 96 KB", status[11:0],
                              status[21:12]));
    end
    if (aw_count != 0) fail_at_cycle("spill with the high-water mark at the top");
    $display("MEASURED drain_buffer_capacity_bytes=%0d", 32'(status[11:0]) * BeatBytes);

    // the staging fills to the last credit, and discarded packets still pass
    for (int unsigned i = 0; i < Credits / MaxPacketFlits; i++) begin
      send_queue.push_back(make_packet(KindDrained, MaxPacketFlits));
    end
    if (Credits % MaxPacketFlits != 0) begin
      send_queue.push_back(make_packet(KindDrained, Credits % MaxPacketFlits));
    end
    wait_sent(1_000);
    wait_cycles(50);
    if (credits != 0) fail_at_cycle($sformatf("%0d credits left with the buffer full", credits));
    if (count_events(EventDrain, 2) != 1) fail_at_cycle("running out of drain credit not logged once");
    for (int unsigned i = 0; i < 10; i++) send_queue.push_back(make_packet(KindDiscarded, random.range(1, 9)));
    wait_sent(1_000);
    if (credits != 0) fail_at_cycle("discarded packets changed the drain credit");

    // drained flits wait for credit and are never dropped
    for (int unsigned i = 0; i < 2; i++) send_queue.push_back(make_packet(KindDrained, MaxPacketFlits));
    wait_cycles(300);
    if (send_queue.size() == 0 && sending == null) fail_at_cycle("drained flit sent without credit");
    if (aw_count != 0) fail_at_cycle("spill with the high-water mark at the top");

    cfg.drain_high_water = 16'd2048;
    wait_sent(20_000);
    wait_cycles(200);
    if (aw_count == 0) fail_at_cycle("no spill below the high-water mark");
    if (count_events(EventDrain, 1) != 1) fail_at_cycle("spill not logged once");
    wait_quiet(400_000);
    check_logs();
  endtask

  // the write channels stall for long stretches while the drain channel keeps writing
  task automatic test_spill_backpressure();
    longint unsigned start;
    longint unsigned offered;
    set_ring(512);
    cfg.drain_high_water = 16'd64;
    ready_percent = 90;
    response_delay = 4;
    stretch_mode = 1'b1;
    send_gap_percent = 0;
    demand_percent = 0;
    random_traffic(500, 5, 5);
    start = current_cycle;
    offered = flits_sent;
    wait_sent(200_000);
    $display("MEASURED drain_rate_during_spill_stalls=%0.3f flits/cycle over %0d cycles, %0d spills",
             real'(flits_sent - offered) / real'(current_cycle - start), current_cycle - start,
             aw_count);
    if (credit_stall_cycles != 0) begin
      fail_at_cycle($sformatf("drain channel out of credit for %0d cycles with buffer room",
                              credit_stall_cycles));
    end
    if (aw_count == 0) fail_at_cycle("no spill above the high-water mark");
    stretch_mode = 1'b0;
    wait_quiet(400_000);
    check_logs();
  endtask

  // a drain write stream at one flit per cycle beside a spill stream, then beside reinjection
  task automatic test_rates();
    longint unsigned start;
    longint unsigned sent_before;
    longint unsigned spilled_before;
    longint unsigned reinjected_before;
    real drain_rate;
    real spill_rate;
    real reinject_rate;
    set_ring(1024);
    ready_percent = 100;
    response_delay = 8;
    send_gap_percent = 0;
    demand_percent = 0;

    cfg.drain_high_water = 16'd0;
    for (int unsigned i = 0; i < 300; i++) send_queue.push_back(make_packet(KindDrained, MaxPacketFlits));
    wait_cycles(200);
    start = current_cycle;
    sent_before = flits_sent;
    spilled_before = w_beat_count;
    wait_cycles(2000);
    drain_rate = real'(flits_sent - sent_before) / 2000.0;
    spill_rate = real'(w_beat_count - spilled_before) / 2000.0;
    $display("MEASURED drain_write_rate_with_spill=%0.3f spill_rate=%0.3f flits/cycle", drain_rate,
             spill_rate);
    // one flit per cycle each, less the edges of the window
    if (drain_rate < 0.95 || spill_rate < 0.95) fail("drain write and spill below one flit per cycle");
    wait_sent(20_000);
    wait_quiet(100_000);

    cfg.drain_high_water = 16'hFFFF;
    demand_percent = 0;
    for (int unsigned i = 0; i < 200; i++) send_queue.push_back(make_packet(KindDrained, MaxPacketFlits));
    wait_sent(20_000);
    for (int unsigned i = 0; i < 300; i++) send_queue.push_back(make_packet(KindDrained, MaxPacketFlits));
    demand_percent = 100;
    wait_cycles(200);
    sent_before = flits_sent;
    reinjected_before = scoreboard.flits_reinjected;
    wait_cycles(2000);
    drain_rate = real'(flits_sent - sent_before) / 2000.0;
    reinject_rate = real'(scoreboard.flits_reinjected - reinjected_before) / 2000.0;
    $display("MEASURED drain_write_rate_with_reinjection=%0.3f reinjection_rate=%0.3f flits/cycle",
             drain_rate, reinject_rate);
    if (drain_rate < 0.95 || reinject_rate < 0.95) begin
      fail("drain write and reinjection below one flit per cycle");
    end
    wait_sent(20_000);
    wait_quiet(100_000);
    check_logs();
  endtask

  // The buffer's read stream stops and starts, first as a spill held up by WREADY and then as
  // reinjection held up by its ready, while the drain channel writes at one flit per cycle.
  task automatic test_read_gaps();
    longint unsigned window = 2500;
    longint unsigned sent_before;
    longint unsigned stalls_before;
    longint unsigned spilled_before;
    longint unsigned reinjected_before;
    real drain_rate;
    real read_rate;
    set_ring(1024);
    response_delay = 2;
    send_gap_percent = 0;

    // spill with write data backpressure
    ready_percent = 100;
    demand_percent = 0;
    cfg.drain_high_water = 16'd0;
    for (int unsigned i = 0; i < 350; i++) send_queue.push_back(make_packet(KindDrained, MaxPacketFlits));
    wait_cycles(200);
    ready_percent = 70;
    sent_before = flits_sent;
    stalls_before = credit_stall_cycles;
    spilled_before = w_beat_count;
    wait_cycles(window);
    drain_rate = real'(flits_sent - sent_before) / real'(window);
    read_rate = real'(w_beat_count - spilled_before) / real'(window);
    $display("MEASURED drain_write_rate_with_gapped_spill=%0.3f spill_rate=%0.3f flits/cycle, %0d credit stalls",
             drain_rate, read_rate, credit_stall_cycles - stalls_before);
    if (read_rate > 0.9) fail("spill read stream without gaps");
    if (drain_rate < 0.995) fail("drain write below one flit per cycle beside a spill with gaps");
    ready_percent = 100;
    wait_sent(20_000);
    wait_quiet(100_000);

    // reinjection with backpressure, from a buffer holding packets already
    cfg.drain_high_water = 16'hFFFF;
    demand_percent = 0;
    for (int unsigned i = 0; i < 60; i++) send_queue.push_back(make_packet(KindDrained, MaxPacketFlits));
    wait_sent(20_000);
    wait_cycles(50);
    for (int unsigned i = 0; i < 350; i++) send_queue.push_back(make_packet(KindDrained, MaxPacketFlits));
    demand_percent = 60;
    wait_cycles(200);
    sent_before = flits_sent;
    stalls_before = credit_stall_cycles;
    reinjected_before = scoreboard.flits_reinjected;
    wait_cycles(window);
    drain_rate = real'(flits_sent - sent_before) / real'(window);
    read_rate = real'(scoreboard.flits_reinjected - reinjected_before) / real'(window);
    $display("MEASURED drain_write_rate_with_gapped_reinjection=%0.3f reinjection_rate=%0.3f flits/cycle, %0d credit stalls",
             drain_rate, read_rate, credit_stall_cycles - stalls_before);
    if (read_rate > 0.9) fail("reinjection read stream without gaps");
    if (drain_rate < 0.995) fail("drain write below one flit per cycle beside reinjection with gaps");
    wait_sent(20_000);
    wait_quiet(100_000);
    if (scoreboard.reinjected != 760) begin
      fail($sformatf("%0d packets reinjected, 760 drained", scoreboard.reinjected));
    end
    check_logs();
  endtask

  // single-flit packets fill the descriptor queue far below the mark, which spills
  task automatic test_short_packets();
    set_ring(128);
    cfg.drain_high_water = 16'd2048;
    demand_percent = 0;
    send_gap_percent = 0;
    for (int unsigned i = 0; i < Cfg.DrainDepth + 100; i++) send_queue.push_back(make_packet(KindDrained, 1));
    wait_sent(20_000);
    wait_cycles(500);
    if (aw_count < 100) fail_at_cycle($sformatf("%0d spills with the packet count at its limit", aw_count));
    if (32'(status[21:12]) > Cfg.DrainDepth) fail_at_cycle("more packets held than the buffer can describe");
    wait_quiet(100_000);
    check_logs();
  endtask

  // a spilled packet with a write error stays in the buffer and is reinjected from there
  task automatic test_write_error();
    set_ring(8);
    cfg.drain_high_water = 16'd0;
    ready_percent = 80;
    response_delay = 10;
    demand_percent = 0;
    force_write_errors = 1;
    for (int unsigned i = 0; i < 4; i++) send_queue.push_back(make_packet(KindDrained, random.range(1, 9)));
    wait_sent(10_000);
    wait_cycles(500);
    if (scoreboard.write_errors != 1 || scoreboard.ring_count + scoreboard.kept.size() != 4) begin
      fail_at_cycle($sformatf("%0d write errors, %0d packets in the ring and %0d kept",
                              scoreboard.write_errors, scoreboard.ring_count,
                              scoreboard.kept.size()));
    end
    if (status[11:0] == 0) fail_at_cycle("packet with a write error left the buffer");
    if (count_events(EventAxiError) != 1) fail_at_cycle("write error not logged");
    wait_quiet(100_000);
    if (ar_count != scoreboard.ring_commits) begin
      fail_at_cycle($sformatf("%0d ring reads for %0d good writes", ar_count, scoreboard.ring_commits));
    end
    check_logs();
  endtask

  // a read-back error loses exactly that packet, and the ring goes on
  task automatic test_read_error();
    set_ring(8);
    cfg.drain_high_water = 16'd0;
    ready_percent = 80;
    response_delay = 10;
    demand_percent = 0;
    for (int unsigned i = 0; i < 5; i++) send_queue.push_back(make_packet(KindDrained, random.range(1, 9)));
    wait_sent(10_000);
    wait_cycles(500);
    if (scoreboard.ring_count != 5) fail_at_cycle("packets not spilled before the read-back");
    force_read_errors = 1;
    wait_quiet(100_000);
    if (scoreboard.read_errors != 1 || scoreboard.reinjected != 4 || lost_count != 1) begin
      fail_at_cycle($sformatf("%0d read errors, %0d reinjected, %0d counted lost",
                              scoreboard.read_errors, scoreboard.reinjected, lost_count));
    end
    check_logs();
  endtask

  initial begin
    int unsigned seed;
    rst_n = 1'b0;
    releasing = 1'b0;
    cfg = '0;
    ring_slots = 16'd0;
    send_gap_percent = 30;
    demand_percent = 50;
    ready_percent = 70;
    response_delay = 8;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    agr_tb_random::base_seed = seed;
    random = new("drain");
    scoreboard = new(16);
    expect_first_flit = 1'b0;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;

    // reset value of the drain status with the spill disabled
    wait_cycles(2);
    if (status != '0) fail($sformatf("drain status %h after reset with no ring slots", status));
    ring_slots = 16'd16;

    fork
      begin
        case (test_name)
          "random": test_random(1'b0, 1'b0);
          "errors": test_random(1'b1, 1'b0);
          "reset": test_random(1'b1, 1'b1);
          "capacity": test_capacity();
          "spill_backpressure": test_spill_backpressure();
          "write_error": test_write_error();
          "short_packets": test_short_packets();
          "rates": test_rates();
          "read_gaps": test_read_gaps();
          "read_error": test_read_error();
          default: fail($sformatf("unknown test %s", test_name));
        endcase
      end
      begin
        wait_cycles(3_000_000);
        fail("test did not finish");
      end
    join_any
    scoreboard.final_check();
    if (failures == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s with %0d failures", test_name, failures);
    $finish;
  end

endmodule
