// notice key, {epoch, origin, origin port}
typedef logic [EpochNumWidth+NodeWidth+PortWidth-1:0] agr_tb_key_t;

function automatic agr_tb_key_t agr_tb_notice_key(agr_control_flit_t flit);
  return {flit.epoch, flit.origin, flit.origin_port};
endfunction

function automatic string agr_tb_key_text(agr_tb_key_t key);
  return $sformatf("notice e%0d o%03h p%0d", key[EpochNumWidth+NodeWidth+PortWidth-1-:EpochNumWidth],
                   key[NodeWidth+PortWidth-1-:NodeWidth], key[PortWidth-1:0]);
endfunction

function automatic agr_epoch_t agr_tb_key_epoch(agr_tb_key_t key);
  return key[EpochNumWidth+NodeWidth+PortWidth-1-:EpochNumWidth];
endfunction

function automatic agr_node_t agr_tb_key_origin(agr_tb_key_t key);
  return key[NodeWidth+PortWidth-1-:NodeWidth];
endfunction

function automatic int unsigned agr_tb_key_port(agr_tb_key_t key);
  return int'(key[PortWidth-1:0]);
endfunction

function automatic int unsigned agr_tb_epoch_ahead(agr_epoch_t epoch, agr_epoch_t base);
  agr_epoch_t distance = epoch - base;
  return int'(distance);
endfunction

function automatic bit agr_tb_is_ahead(agr_epoch_t epoch, agr_epoch_t base);
  int unsigned distance = agr_tb_epoch_ahead(epoch, base);
  return distance != 0 && distance < 128;
endfunction

// the node across a port, with wraparound at the programmed size
function automatic agr_node_t agr_tb_across(agr_node_t node, int unsigned port, agr_node_t dim_last);
  agr_node_t next = node;
  case (port)
    0: next.x = node.x == dim_last.x ? '0 : node.x + 1'b1;
    1: next.x = node.x == '0 ? dim_last.x : node.x - 1'b1;
    2: next.y = node.y == dim_last.y ? '0 : node.y + 1'b1;
    3: next.y = node.y == '0 ? dim_last.y : node.y - 1'b1;
    4: next.z = node.z == dim_last.z ? '0 : node.z + 1'b1;
    default: next.z = node.z == '0 ? dim_last.z : node.z - 1'b1;
  endcase
  return next;
endfunction

// A map field as MAP_DATA shows it. The link part (down, pending, epoch) is merged by every
// notice naming the port, the origin part only by the notice whose origin the port is.
typedef struct packed {
  logic owed;
  logic [SeqWidth-1:0] last_seq;
  logic [1:0] fault;
  agr_epoch_t notice_epoch;
  logic down;
  logic pending;
  logic origin;
  agr_epoch_t epoch;
} agr_tb_map_field_t;

localparam int unsigned TbMapFieldWidth = $bits(agr_tb_map_field_t);

function automatic string agr_tb_field_text(agr_tb_map_field_t field);
  return $sformatf("down %0b pending %0b epoch %0d | origin %0b notice epoch %0d fault %0d seq %0d owed %0b",
                   field.down, field.pending, field.epoch, field.origin, field.notice_epoch,
                   field.fault, field.last_seq, field.owed);
endfunction

// the link part after a notice of epoch E, the same whatever order the notices come in
function automatic agr_tb_map_field_t agr_tb_map_merge(agr_tb_map_field_t field, agr_epoch_t epoch);
  agr_tb_map_field_t merged = field;
  if (!field.down) begin
    merged.down = 1'b1;
    merged.pending = 1'b1;
    merged.epoch = epoch;
  end else if (field.pending && agr_tb_is_ahead(field.epoch, epoch)) begin
    merged.epoch = epoch;
  end
  return merged;
endfunction

// controller decisions and link map contents as the reconfiguration chapter states them
class agr_tb_ctrl_reference;
  int unsigned here;
  agr_node_t dim_last;
  int unsigned record_depth;
  int unsigned deferral_depth;
  int unsigned ack_depth;
  int unsigned resend_timeout;
  // cycles within which the deferral queue is taken to be still holding a deferred notice
  int unsigned deferral_drain;
  agr_epoch_t active;
  agr_epoch_t pending;
  agr_epoch_t recorded_epoch;
  agr_epoch_t raised_epoch;
  agr_protocol_e protocol_register;
  agr_protocol_e protocol;
  bit open;
  bit live[NumTorusPorts];
  agr_tb_key_t record[$];
  agr_control_flit_t notices[agr_tb_key_t];
  bit resent[agr_tb_key_t];
  bit from_owed[agr_tb_key_t];
  agr_tb_key_t owed[NumTorusPorts][$];
  // acknowledgments that found the queue full as this reference counts it, which lags the
  // router's, so each may or may not be sent
  agr_tb_key_t owed_maybe[NumTorusPorts][$];
  agr_tb_key_t queued[NumTorusPorts][$];
  longint unsigned sent_cycle[NumTorusPorts][agr_tb_key_t];
  int unsigned merges;
  int unsigned taken;
  int unsigned refused;
  int unsigned refused_slot;
  int unsigned looked_up_seen;
  int unsigned deferred;
  int unsigned owed_recorded;
  int unsigned far_declares[$];
  // set by a test for a resend that it makes meet an occupied lookup slot
  bit slot_taken[NumTorusPorts];
  agr_tb_map_field_t map[int unsigned];

  // deferral queue, owed-row marks and declarations waiting for an entry
  agr_tb_key_t deferral_queue[$];
  longint unsigned deferral_cycle[$];
  bit owed_rows[int unsigned];
  bit turn_active;
  int unsigned turn_row;
  bit turn_ports[NumTorusPorts];
  bit turn_taken[NumTorusPorts];
  agr_tb_key_t waiting_declarations[$];

  function new(int unsigned here, int unsigned record_depth, agr_node_t dim_last = '1);
    this.here = here;
    this.record_depth = record_depth;
    this.dim_last = dim_last;
    deferral_depth = 4;
    deferral_drain = 40;
    ack_depth = 4;
    resend_timeout = 256;
    protocol_register = ProtocolUdSel;
    foreach (slot_taken[p]) slot_taken[p] = 1'b0;
    reset();
  endfunction

  // state after a reset of the router, the map included
  function void reset();
    active = '0;
    pending = '0;
    recorded_epoch = '0;
    raised_epoch = '0;
    open = 1'b0;
    protocol = protocol_register;
    foreach (live[p]) live[p] = 1'b1;
    record.delete();
    resent.delete();
    from_owed.delete();
    for (int p = 0; p < NumTorusPorts; p++) begin
      owed[p].delete();
      owed_maybe[p].delete();
      queued[p].delete();
      sent_cycle[p].delete();
    end
    map.delete();
    deferral_queue.delete();
    deferral_cycle.delete();
    owed_rows.delete();
    turn_active = 1'b0;
    waiting_declarations.delete();
  endfunction

  // link map
  function int unsigned map_index(agr_node_t row, int unsigned port);
    return int'(row) * 8 + port;
  endfunction

  function agr_tb_map_field_t map_field(agr_node_t row, int unsigned port);
    int unsigned index = map_index(row, port);
    return map.exists(index) ? map[index] : agr_tb_map_field_t'('0);
  endfunction

  function void map_replace(agr_node_t row, int unsigned port, agr_tb_map_field_t field);
    map[map_index(row, port)] = field;
  endfunction

  function bit in_torus(agr_node_t row);
    return row.x <= dim_last.x && row.y <= dim_last.y && row.z <= dim_last.z;
  endfunction

  // the origin write takes the whole origin part, the far-end write the link part alone
  function void map_notice(agr_tb_key_t key, bit owe_forward);
    agr_control_flit_t flit = notices[key];
    agr_node_t origin = agr_tb_key_origin(key);
    int unsigned port = agr_tb_key_port(key);
    agr_node_t far_row = agr_tb_across(origin, port, dim_last);
    agr_tb_map_field_t field = agr_tb_map_merge(map_field(origin, port), flit.epoch);
    field.origin = 1'b1;
    field.notice_epoch = flit.epoch;
    field.fault = flit.fault;
    field.last_seq = flit.last_seq;
    field.owed = owe_forward;
    map_replace(origin, port, field);
    map_replace(far_row, port ^ 1, agr_tb_map_merge(map_field(far_row, port ^ 1), flit.epoch));
  endfunction

  // commit sweep, rows of the programmed torus only, the origin part stays
  function void map_sweep(agr_epoch_t epoch);
    foreach (map[index]) begin
      agr_node_t row = NodeWidth'(index / 8);
      if (!in_torus(row) || !map[index].pending) continue;
      if (agr_tb_epoch_ahead(epoch, map[index].epoch) < 128) map[index].pending = 1'b0;
    end
  endfunction

  function bit recorded(agr_tb_key_t key);
    foreach (record[i]) if (record[i] == key) return 1'b1;
    return 1'b0;
  endfunction

  // deferred notices leave the queue by map writes alone, which this reference takes as done
  // once deferral_drain cycles have passed
  function void drain_deferrals();
    while (deferral_cycle.size() != 0 && current_cycle - deferral_cycle[0] >= deferral_drain) begin
      void'(deferral_queue.pop_front());
      void'(deferral_cycle.pop_front());
    end
  endfunction

  function bit in_deferral_queue(agr_tb_key_t key);
    foreach (deferral_queue[i]) if (deferral_queue[i] == key) return 1'b1;
    return 1'b0;
  endfunction

  function bit held(agr_tb_key_t key);
    return recorded(key) || in_deferral_queue(key);
  endfunction

  function bit defers();
    drain_deferrals();
    return deferral_queue.size() != 0 || owed_rows.size() != 0;
  endfunction

  // pending epoch and window from the newest recorded epoch and the raised one
  function void update_window();
    bit recorded_ahead = agr_tb_is_ahead(recorded_epoch, active);
    bit raised_ahead = agr_tb_is_ahead(raised_epoch, active);
    if (recorded_ahead && raised_ahead)
      pending = agr_tb_is_ahead(raised_epoch, recorded_epoch) ? raised_epoch : recorded_epoch;
    else if (recorded_ahead) pending = recorded_epoch;
    else if (raised_ahead) pending = raised_epoch;
    else pending = active;
    if (!open && recorded_ahead) protocol = protocol_register;
    open = recorded_ahead;
  endfunction

  function void raise(agr_epoch_t epoch);
    if (!agr_tb_is_ahead(recorded_epoch, active) || agr_tb_is_ahead(epoch, recorded_epoch))
      recorded_epoch = epoch;
    update_window();
  endfunction

  // an accepted BEGIN
  function void begin_table(agr_epoch_t epoch);
    if (agr_tb_is_ahead(epoch, pending)) raised_epoch = epoch;
    update_window();
  endfunction

  function void queue_others(agr_tb_key_t key, int unsigned except);
    for (int p = 0; p < NumTorusPorts; p++) if (live[p] && p != except) queued[p].push_back(key);
  endfunction

  // an entry leaves the record once no live port has it queued or expected, and the free
  // entries go to waiting declarations first, then to the owed path
  function void free_entries();
    agr_tb_key_t kept[$];
    foreach (record[i]) begin
      bit busy = 1'b0;
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (!live[p]) continue;
        if (sent_cycle[p].exists(record[i])) busy = 1'b1;
        for (int j = 0; j < queued[p].size(); j++) if (queued[p][j] == record[i]) busy = 1'b1;
      end
      if (busy) kept.push_back(record[i]);
      else begin
        resent.delete(record[i]);
        from_owed.delete(record[i]);
      end
    end
    record = kept;
    while (waiting_declarations.size() != 0 && record.size() < record_depth)
      record_declaration(waiting_declarations.pop_front());
    owed_path();
  endfunction

  // The owed path reads the lowest marked row and works on the fields owed in that read, lowest
  // port first, waiting at one that needs an entry while the record is full. At the end of the
  // turn it clears those fields alone, so a field deferred into the row meanwhile stays owed and
  // keeps the row marked.
  function void owed_path();
    agr_tb_map_field_t field;
    agr_tb_key_t key;
    agr_control_flit_t flit;
    bit left;
    forever begin
      if (!turn_active) begin
        if (owed_rows.size() == 0) return;
        void'(owed_rows.first(turn_row));
        for (int p = 0; p < NumTorusPorts; p++) begin
          turn_ports[p] = map_field(NodeWidth'(turn_row), p).owed;
          turn_taken[p] = 1'b0;
        end
        turn_active = 1'b1;
      end
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (!turn_ports[p] || turn_taken[p]) continue;
        field = map_field(NodeWidth'(turn_row), p);
        key = {field.notice_epoch, NodeWidth'(turn_row), PortWidth'(p)};
        // an owed notice still in the deferral queue waits for its map writes, which this
        // reference takes as done at once, so only the record can hold it here
        if (agr_tb_is_ahead(field.notice_epoch, active) && !recorded(key)) begin
          if (record.size() >= record_depth) return;
          flit = '0;
          flit.kind = ControlNotice;
          flit.epoch = field.notice_epoch;
          flit.origin = NodeWidth'(turn_row);
          flit.origin_port = PortWidth'(p);
          flit.fault = agr_fault_kind_e'(field.fault);
          flit.last_seq = field.last_seq;
          notices[key] = flit;
          record.push_back(key);
          resent[key] = 1'b1;
          from_owed[key] = 1'b1;
          owed_recorded++;
          queue_others(key, NumTorusPorts);
        end
        turn_taken[p] = 1'b1;
      end
      left = 1'b0;
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (turn_ports[p]) map[map_index(NodeWidth'(turn_row), p)].owed = 1'b0;
        if (map_field(NodeWidth'(turn_row), p).owed) left = 1'b1;
      end
      if (!left) owed_rows.delete(turn_row);
      turn_active = 1'b0;
    end
  endfunction

  function void drop_port(int unsigned port);
    live[port] = 1'b0;
    slot_taken[port] = 1'b0;
    owed[port].delete();
    owed_maybe[port].delete();
    queued[port].delete();
    sent_cycle[port].delete();
    free_entries();
  endfunction

  function void owe(int unsigned port, agr_tb_key_t key);
    if (!live[port]) return;
    if (owed[port].size() < ack_depth) owed[port].push_back(key);
    else owed_maybe[port].push_back(key);
  endfunction

  // the epoch a fault declared here takes, with the merge
  function agr_epoch_t next_epoch();
    if (agr_tb_epoch_ahead(pending, active) + 1 >= 3) begin
      merges++;
      return pending;
    end
    return pending + 1'b1;
  endfunction

  function void record_declaration(agr_tb_key_t key);
    if (recorded(key)) return;
    record.push_back(key);
    map_notice(key, 1'b0);
    queue_others(key, NumTorusPorts);
  endfunction

  // a declaration never defers, it waits for a free entry
  function agr_tb_key_t declare(int unsigned port, agr_epoch_t epoch,
                                agr_fault_kind_e fault = FaultSoftware, int unsigned last_seq = 0);
    agr_tb_key_t key;
    agr_control_flit_t flit = '0;
    drop_port(port);
    key = {epoch, NodeWidth'(here), PortWidth'(port)};
    flit.kind = ControlNotice;
    flit.epoch = epoch;
    flit.origin = NodeWidth'(here);
    flit.origin_port = PortWidth'(port);
    flit.fault = fault;
    flit.last_seq = SeqWidth'(last_seq);
    if (!notices.exists(key)) notices[key] = flit;
    raise(epoch);
    if (record.size() < record_depth) record_declaration(key);
    else waiting_declarations.push_back(key);
    free_entries();
    return key;
  endfunction

  function agr_tb_key_t declare_software(int unsigned port, int unsigned last_seq = 0);
    return declare(port, next_epoch(), FaultSoftware, last_seq);
  endfunction

  // the far-end rule and the window follow a new notice whether it is recorded or deferred
  function void take_new(int unsigned port, agr_control_flit_t flit, int unsigned far_port,
                         int unsigned far_seq);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    bit defer_it;
    drain_deferrals();
    if (record.size() < record_depth) defer_it = 1'b0;
    else if (deferral_queue.size() < deferral_depth) defer_it = 1'b1;
    else begin
      refused++;
      return;
    end
    notices[key] = flit;
    notices[key].resend = 1'b0;
    raise(flit.epoch);
    owe(port, key);
    if (defer_it) begin
      deferred++;
      deferral_queue.push_back(key);
      deferral_cycle.push_back(current_cycle);
      map_notice(key, agr_tb_is_ahead(flit.epoch, active));
      if (agr_tb_is_ahead(flit.epoch, active)) owed_rows[int'(flit.origin)] = 1'b1;
    end else begin
      taken++;
      record.push_back(key);
      map_notice(key, 1'b0);
      queue_others(key, port);
    end
    if (far_port < NumTorusPorts && live[far_port]) begin
      far_declares.push_back(far_port);
      void'(declare(far_port, flit.epoch, FaultSoftware, far_seq));
    end
    free_entries();
  endfunction

  function void receive(int unsigned port, agr_control_flit_t flit, int unsigned far_port,
                        int unsigned far_seq = 0);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    agr_tb_map_field_t field;
    if (flit.kind == ControlAck) begin
      if (live[port]) sent_cycle[port].delete(key);
      free_entries();
      return;
    end
    if (!agr_tb_is_ahead(flit.epoch, active) || held(key)) begin
      owe(port, key);
      return;
    end

    // a resend that misses, and any miss while the node defers, is looked up in the map
    if (flit.resend || defers()) begin
      if (slot_taken[port]) begin
        refused_slot++;
        return;
      end
      field = map_field(flit.origin, flit.origin_port);
      if (field.origin && field.notice_epoch == flit.epoch) begin
        looked_up_seen++;
        owe(port, key);
        return;
      end
    end
    take_new(port, flit, far_port, far_seq);
  endfunction

  function bit key_ahead(agr_tb_key_t key);
    return agr_tb_is_ahead(agr_tb_key_epoch(key), active);
  endfunction

  // entries no longer ahead leave the record with their queued and expected ports, the map
  // sweep clears pending up to the committed epoch, and the owed path passes over owed fields
  // of that epoch
  function void commit(agr_epoch_t epoch);
    agr_tb_key_t kept[$];
    agr_tb_key_t ports_kept[$];
    agr_tb_key_t gone[$];
    active = epoch;
    foreach (record[i])
      if (key_ahead(record[i])) kept.push_back(record[i]);
      else begin
        resent.delete(record[i]);
        from_owed.delete(record[i]);
      end
    record = kept;
    for (int p = 0; p < NumTorusPorts; p++) begin
      ports_kept.delete();
      foreach (queued[p][i]) if (key_ahead(queued[p][i])) ports_kept.push_back(queued[p][i]);
      queued[p] = ports_kept;
      gone.delete();
      foreach (sent_cycle[p][key]) if (!key_ahead(key)) gone.push_back(key);
      foreach (gone[i]) sent_cycle[p].delete(gone[i]);
    end
    map_sweep(epoch);
    update_window();
    free_entries();
  endfunction

  // FLOOD_BUSY
  function bit flood_busy();
    if (defers() || waiting_declarations.size() != 0) return 1'b1;
    for (int p = 0; p < NumTorusPorts; p++)
    if (live[p] && (queued[p].size() != 0 || sent_cycle[p].size() != 0)) return 1'b1;
    return 1'b0;
  endfunction

  // a first copy may carry the resend bit only once some port may have timed out on the entry
  function bit resend_possible(agr_tb_key_t key, longint unsigned cycle);
    if (resend_timeout == 0) return 1'b0;
    for (int p = 0; p < NumTorusPorts; p++)
    if (sent_cycle[p].exists(key) && cycle - sent_cycle[p][key] >= resend_timeout) return 1'b1;
    return 1'b0;
  endfunction

  function void sent_ack(int unsigned port, agr_control_flit_t flit);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    int found = -1;
    if (flit.resend)
      fail_at_cycle($sformatf("port %0d: acknowledgment of %s with the resend bit", port,
                              agr_tb_key_text(key)));
    for (int i = 0; i < owed[port].size(); i++) if (found < 0 && owed[port][i] == key) found = i;
    if (found >= 0) begin
      if (found != 0)
        fail_at_cycle($sformatf("port %0d: acknowledgment of %s sent before that of %s, owed earlier",
                                port, agr_tb_key_text(key), agr_tb_key_text(owed[port][0])));
      owed[port].delete(found);
      return;
    end
    for (int i = 0; i < owed_maybe[port].size(); i++)
    if (found < 0 && owed_maybe[port][i] == key) found = i;
    if (found >= 0) owed_maybe[port].delete(found);
    else
      fail_at_cycle($sformatf("port %0d: acknowledgment of %s owed nowhere", port,
                              agr_tb_key_text(key)));
  endfunction

  // a forwarded notice repeats the notice it was recorded from, the resend bit aside
  function void check_fields(int unsigned port, agr_control_flit_t flit);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    agr_control_flit_t expected;
    // the sequence number of a declaration here depends on the cycle the link stops
    if (!notices.exists(key) || agr_tb_key_origin(key) == NodeWidth'(here)) return;
    expected = notices[key];
    if (flit.fault != expected.fault || flit.last_seq != expected.last_seq)
      fail_at_cycle($sformatf("port %0d: %s sent with fault %0d and sequence %0d, recorded with %0d and %0d",
                              port, agr_tb_key_text(key), flit.fault, flit.last_seq,
                              expected.fault, expected.last_seq));
  endfunction

  // a control flit the router sent on a port
  function void sent(int unsigned port, agr_control_flit_t flit, longint unsigned cycle);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    int found = -1;
    if (!live[port]) return;
    if (flit.kind == ControlAck) begin
      sent_ack(port, flit);
      return;
    end
    if (flit.kind != ControlNotice) begin
      fail_at_cycle($sformatf("port %0d: control flit of kind %0d", port, flit.kind));
      return;
    end
    check_fields(port, flit);
    for (int i = 0; i < queued[port].size(); i++) if (found < 0 && queued[port][i] == key) found = i;
    if (found >= 0) begin
      if (flit.resend && !resent.exists(key)) begin
        if (resend_possible(key, cycle)) resent[key] = 1'b1;
        else
          fail_at_cycle($sformatf("port %0d: first copy of %s with the resend bit before any time-out",
                                  port, agr_tb_key_text(key)));
      end else if (!flit.resend && from_owed.exists(key)) begin
        fail_at_cycle($sformatf("port %0d: %s forwarded by the owed path without the resend bit",
                                port, agr_tb_key_text(key)));
      end else if (!flit.resend && resent.exists(key)) begin
        fail_at_cycle($sformatf("port %0d: %s without the resend bit after a resend", port,
                                agr_tb_key_text(key)));
      end
      queued[port].delete(found);
      sent_cycle[port][key] = cycle;
    end else if (sent_cycle[port].exists(key)) begin
      if (cycle - sent_cycle[port][key] < resend_timeout)
        fail_at_cycle($sformatf("port %0d: %s resent after %0d cycles, time-out %0d", port,
                       agr_tb_key_text(key), cycle - sent_cycle[port][key], resend_timeout));
      if (!flit.resend)
        fail_at_cycle($sformatf("port %0d: %s resent without the resend bit", port,
                                agr_tb_key_text(key)));
      resent[key] = 1'b1;
      sent_cycle[port][key] = cycle;
    end else begin
      fail_at_cycle($sformatf("port %0d: %s sent but not queued there", port, agr_tb_key_text(key)));
    end
  endfunction

  function void final_check();
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (!live[p]) continue;
      for (int i = 0; i < queued[p].size(); i++) fail_at_cycle($sformatf("port %0d: %s never sent", p, agr_tb_key_text(queued[p][i])));
      for (int i = 0; i < owed[p].size(); i++)
      fail_at_cycle($sformatf("port %0d: acknowledgment of %s never sent", p, agr_tb_key_text(owed[p][i])));
    end
    foreach (owed_rows[row])
      fail_at_cycle($sformatf("row %03h still owes a forward", row));
    foreach (waiting_declarations[i])
      fail_at_cycle($sformatf("%s never recorded", agr_tb_key_text(waiting_declarations[i])));
  endfunction
endclass
