package agr_drain_tb_pkg;
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;
  import agr_tb_pkg::*;

  localparam int unsigned IdBit = 224;
  localparam int unsigned IndexBit = 216;

  typedef enum int {
    KindDrained,
    KindDiscarded,
    KindPoisoned
  } packet_kind_e;

  class agr_drain_packet;
    int unsigned id;
    packet_kind_e kind;
    agr_flit_t flits[$];

    function new(int unsigned id, packet_kind_e kind, int unsigned length, agr_tb_random random);
      agr_route_word_t word;
      this.id = id;
      this.kind = kind;
      word = '0;
      word.dst = agr_node_t'(random.range(0, 4095));
      word.src = agr_node_t'(random.range(0, 4095));
      word.length = LengthWidth'(length);
      word.epoch = EpochWidth'(random.range(0, 3));
      word.misroute = MisrouteWidth'(random.range(0, 7));
      word.escape = random.chance(1, 2);
      for (int unsigned i = 0; i < length; i++) begin
        agr_flit_t flit;
        flit.data = random.flit();
        flit.data[IdBit+:32] = id;
        flit.data[IndexBit+:8] = 8'(i);
        if (i == 0) flit.data[RouteWordWidth-1:0] = word;
        flit.ftype = agr_flit_type_e'({i == length - 1, i == 0});
        flit.vc = (kind == KindDiscarded) ? 3'd1 : 3'd0;
        flit.poison = 1'b0;
        flits.push_back(flit);
      end
      if (kind == KindPoisoned) flits[random.range(0, length - 1)].poison = 1'b1;
    endfunction

    function agr_route_word_t header();
      return flits[0].data[RouteWordWidth-1:0];
    endfunction
  endclass

  // expected behaviour of the drain unit, written from its specification
  class agr_drain_scoreboard;
    agr_drain_packet sent[int unsigned];
    bit delivered[int unsigned];
    bit lost[int unsigned];
    bit kept[int unsigned];
    int unsigned slot_id[int unsigned];
    int unsigned slot_ok[int unsigned];
    int unsigned slots;
    int unsigned next_write_slot;
    int unsigned next_read_slot;
    int unsigned ring_count;
    int unsigned poisoned;
    int unsigned write_errors;
    int unsigned read_errors;
    int unsigned ring_reads;
    int unsigned ring_writes;
    int unsigned ring_commits;
    int unsigned given_up;
    int unsigned issued[$];
    int unsigned issued_id[int unsigned];
    bit flushing;
    int unsigned reinjected;
    int unsigned flits_reinjected;
    agr_route_word_t poison_headers[$];
    agr_route_word_t write_error_headers[$];

    function new(int unsigned slots);
      this.slots = slots;
    endfunction

    // a reset loses whatever the unit holds, and the ring starts empty again
    function void reset();
      foreach (sent[id]) if (!delivered.exists(id)) void'(sent.delete(id));
      slot_id.delete();
      slot_ok.delete();
      next_write_slot = 0;
      next_read_slot = 0;
      issued.delete();
      issued_id.delete();
      flushing = 1'b0;
      ring_count = 0;
      poison_headers.delete();
      write_error_headers.delete();
      read_errors = 0;
    endfunction

    function void packet_sent(agr_drain_packet packet);
      sent[packet.id] = packet;
      if (packet.kind == KindPoisoned) begin
        poisoned++;
        poison_headers.push_back(packet.header());
      end
    endfunction

    function void reinjected_packet(agr_flit_t flits[$]);
      int unsigned id;
      agr_drain_packet packet;
      id = flits[0].data[IdBit+:32];
      if (!sent.exists(id)) begin
        fail_at_cycle($sformatf("reinjected packet %0d was never drained", id));
        return;
      end
      packet = sent[id];
      if (packet.kind != KindDrained) begin
        fail_at_cycle($sformatf("packet %0d of kind %s was reinjected", id, packet.kind.name()));
      end
      if (delivered.exists(id)) fail_at_cycle($sformatf("packet %0d reinjected twice", id));
      if (lost.exists(id)) fail_at_cycle($sformatf("packet %0d reinjected after its loss", id));
      if (flits.size() != packet.flits.size()) begin
        fail_at_cycle($sformatf("packet %0d reinjected with %0d flits, sent with %0d", id,
                                flits.size(), packet.flits.size()));
        return;
      end
      foreach (flits[i]) begin
        if (flits[i].data != packet.flits[i].data || flits[i].ftype != packet.flits[i].ftype ||
            flits[i].poison || flits[i].vc != '0) begin
          fail_at_cycle($sformatf("packet %0d flit %0d reinjected changed", id, i));
        end
      end
      delivered[id] = 1'b1;
      reinjected++;
      flits_reinjected += flits.size();
    endfunction

    // a write burst raises AWVALID, into the slot after the last good one and those in flight
    function void ring_issue(int unsigned slot);
      int unsigned expected = (next_write_slot + issued.size()) % slots;
      if (flushing) fail_at_cycle("ring write started while earlier bursts are being given up");
      if (slot != expected) fail_at_cycle($sformatf("ring write to slot %0d, expected %0d", slot, expected));
      if (ring_count + issued.size() >= slots) fail_at_cycle("ring write while every slot is taken");
      issued.push_back(slot);
      ring_writes++;
    endfunction

    // the data of a burst, a whole drained packet
    function void ring_data(int unsigned slot, agr_flit_t flits[$]);
      int unsigned id = flits[0].data[IdBit+:32];
      issued_id[slot] = id;
      if (!sent.exists(id) || sent[id].kind != KindDrained) begin
        fail_at_cycle($sformatf("packet %0d spilled though it is not a drained packet", id));
        return;
      end
      if (flits.size() != sent[id].flits.size()) begin
        fail_at_cycle($sformatf("packet %0d spilled with %0d beats", id, flits.size()));
      end
      foreach (flits[i]) begin
        if (i < sent[id].flits.size() && flits[i].data != sent[id].flits[i].data) begin
          fail_at_cycle($sformatf("packet %0d beat %0d spilled changed", id, i));
        end
      end
    endfunction

    // responses come in order, and after an error every burst still in flight is given up
    function void ring_response(bit error);
      int unsigned slot;
      int unsigned id;
      if (issued.size() == 0) begin
        fail_at_cycle("write response with no burst outstanding");
        return;
      end
      slot = issued.pop_front();
      id = issued_id[slot];
      if (error || flushing) begin
        kept[id] = 1'b1;
        if (flushing) given_up++;
        if (error && !flushing) begin
          write_errors++;
          if (sent.exists(id)) write_error_headers.push_back(sent[id].header());
        end
        flushing = issued.size() > 0;
      end else begin
        slot_id[slot] = id;
        slot_ok[slot] = 1;
        next_write_slot = (slot + 1) % slots;
        ring_count++;
        ring_commits++;
      end
    endfunction

    function void ring_read(int unsigned slot, bit error);
      ring_reads++;
      if (slot != next_read_slot) begin
        fail_at_cycle($sformatf("ring read of slot %0d, expected %0d", slot, next_read_slot));
      end
      if (ring_count == 0 || !slot_ok.exists(slot)) begin
        fail_at_cycle($sformatf("ring read of slot %0d before a good write to it", slot));
        return;
      end
      if (error) begin
        read_errors++;
        lost[slot_id[slot]] = 1'b1;
      end
      void'(slot_ok.delete(slot));
      next_read_slot = (slot + 1) % slots;
      ring_count--;
    endfunction

    function int unsigned outstanding();
      int unsigned count = 0;
      foreach (sent[id]) begin
        if (sent[id].kind == KindDrained && !delivered.exists(id) && !lost.exists(id)) count++;
      end
      return count;
    endfunction

    function void final_check();
      foreach (sent[id]) begin
        if (sent[id].kind == KindDrained && !delivered.exists(id) && !lost.exists(id)) begin
          fail($sformatf("drained packet %0d never reinjected", id));
        end
      end
    endfunction
  endclass

endpackage
