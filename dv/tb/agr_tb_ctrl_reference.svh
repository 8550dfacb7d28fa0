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

// A field after a notice write of (epoch, origin), so that the order of notices is free. A
// pending link part keeps the older epoch, and the origin's write sets the origin bit and its
// notice's epoch. The other bits of the origin part are not modelled here.
function automatic agr_map_field_t agr_tb_map_merge(agr_map_field_t field, agr_epoch_t epoch,
                                                    bit origin);
  agr_map_field_t merged = field;
  if (!field.down) begin
    merged.down = 1'b1;
    merged.pending = 1'b1;
    merged.epoch = epoch;
  end else if (field.pending) begin
    if (agr_tb_is_ahead(field.epoch, epoch)) merged.epoch = epoch;
  end
  if (origin) begin
    merged.origin = 1'b1;
    merged.notice_epoch = epoch;
  end
  return merged;
endfunction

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

// the bits the benches compare with their references: the link part and the origin bit
function automatic agr_map_field_t agr_tb_map_checked(agr_map_field_t field);
  return agr_tb_map_field(field.down, field.pending, field.origin, field.epoch);
endfunction

// controller decisions and link map contents as the reconfiguration chapter states them
class agr_tb_ctrl_reference;
  int unsigned here;
  agr_node_t dim_last;
  int unsigned record_depth;
  int unsigned ack_depth;
  int unsigned resend_timeout;
  agr_epoch_t active;
  agr_epoch_t pending;
  agr_epoch_t recorded_epoch;
  agr_epoch_t raised_epoch;
  agr_protocol_e protocol_register;
  agr_protocol_e protocol;
  bit open;
  bit live[NumTorusPorts];
  agr_tb_key_t record[$];
  bit resent[agr_tb_key_t];
  agr_tb_key_t owed[NumTorusPorts][$];
  // acknowledgments that found the queue full as this reference counts it, which lags the
  // router's, so each may or may not be sent
  agr_tb_key_t owed_maybe[NumTorusPorts][$];
  agr_tb_key_t queued[NumTorusPorts][$];
  longint unsigned sent_cycle[NumTorusPorts][agr_tb_key_t];
  longint unsigned now;
  int unsigned merges;
  int unsigned taken;
  int unsigned refused;
  int unsigned refused_slot;
  int unsigned looked_up_seen;
  int unsigned far_declares[$];
  // set by a test for a resend that it makes meet an occupied lookup slot
  bit slot_taken[NumTorusPorts];
  agr_map_field_t map[int unsigned];

  function new(int unsigned here, int unsigned record_depth, agr_node_t dim_last = '1);
    this.here = here;
    this.record_depth = record_depth;
    this.dim_last = dim_last;
    ack_depth = 4;
    resend_timeout = 256;
    active = '0;
    pending = '0;
    recorded_epoch = '0;
    raised_epoch = '0;
    open = 1'b0;
    protocol_register = ProtocolUdSel;
    protocol = ProtocolUdSel;
    foreach (live[p]) live[p] = 1'b1;
    foreach (slot_taken[p]) slot_taken[p] = 1'b0;
  endfunction

  // link map
  function int unsigned map_index(agr_node_t row, int unsigned port);
    return int'(row) * 8 + port;
  endfunction

  function agr_map_field_t map_field(agr_node_t row, int unsigned port);
    int unsigned index = map_index(row, port);
    return map.exists(index) ? map[index] : agr_map_field_t'('0);
  endfunction

  function void map_write(agr_node_t row, int unsigned port, agr_epoch_t epoch, bit origin);
    map[map_index(row, port)] = agr_tb_map_merge(map_field(row, port), epoch, origin);
  endfunction

  function void map_replace(agr_node_t row, int unsigned port, agr_map_field_t field);
    map[map_index(row, port)] = field;
  endfunction

  function bit in_torus(agr_node_t row);
    return row.x <= dim_last.x && row.y <= dim_last.y && row.z <= dim_last.z;
  endfunction

  function void map_notice(agr_tb_key_t key);
    agr_node_t origin = agr_tb_key_origin(key);
    int unsigned port = agr_tb_key_port(key);
    map_write(origin, port, agr_tb_key_epoch(key), 1'b1);
    map_write(agr_tb_across(origin, port, dim_last), port ^ 1, agr_tb_key_epoch(key), 1'b0);
  endfunction

  // commit sweep, rows of the programmed torus only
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

  // an entry leaves the record once no live port has it queued or expected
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
      else resent.delete(record[i]);
    end
    record = kept;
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

  function agr_tb_key_t declare(int unsigned port, agr_epoch_t epoch);
    agr_tb_key_t key;
    drop_port(port);
    key = {epoch, NodeWidth'(here), PortWidth'(port)};
    if (!recorded(key)) begin
      record.push_back(key);
      map_notice(key);
    end
    raise(epoch);
    queue_others(key, NumTorusPorts);
    free_entries();
    return key;
  endfunction

  function agr_tb_key_t declare_software(int unsigned port);
    return declare(port, next_epoch());
  endfunction

  function void receive(int unsigned port, agr_control_flit_t flit, int unsigned far_port);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    agr_map_field_t field;
    if (flit.kind == ControlAck) begin
      if (live[port]) sent_cycle[port].delete(key);
      free_entries();
      return;
    end
    if (!agr_tb_is_ahead(flit.epoch, active) || recorded(key)) begin
      owe(port, key);
      return;
    end

    // a resend that misses the record is looked up in the map
    if (flit.resend) begin
      if (slot_taken[port]) begin
        refused_slot++;
        return;
      end
      field = map_field(flit.origin, flit.origin_port);
      if (field.origin && (field.epoch == flit.epoch || agr_tb_is_ahead(flit.epoch, field.epoch))) begin
        looked_up_seen++;
        owe(port, key);
        return;
      end
    end

    if (record.size() >= record_depth) begin
      refused++;
      return;
    end
    taken++;
    record.push_back(key);
    map_notice(key);
    raise(flit.epoch);
    owe(port, key);
    if (far_port < NumTorusPorts && live[far_port]) begin
      far_declares.push_back(far_port);
      void'(declare(far_port, flit.epoch));
    end
    queue_others(key, port);
    free_entries();
  endfunction

  function bit key_ahead(agr_tb_key_t key);
    return agr_tb_is_ahead(agr_tb_key_epoch(key), active);
  endfunction

  // entries no longer ahead leave the record with their queued and expected ports, and the map
  // sweep clears pending up to the committed epoch
  function void commit(agr_epoch_t epoch);
    agr_tb_key_t kept[$];
    agr_tb_key_t ports_kept[$];
    agr_tb_key_t gone[$];
    active = epoch;
    foreach (record[i])
      if (key_ahead(record[i])) kept.push_back(record[i]);
      else resent.delete(record[i]);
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
  endfunction

  // FLOOD_BUSY, a notice still queued or sent and not acknowledged on a live port
  function bit flood_busy();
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
    for (int i = 0; i < queued[port].size(); i++) if (found < 0 && queued[port][i] == key) found = i;
    if (found >= 0) begin
      if (flit.resend && !resent.exists(key)) begin
        if (resend_possible(key, cycle)) resent[key] = 1'b1;
        else
          fail_at_cycle($sformatf("port %0d: first copy of %s with the resend bit before any time-out",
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
  endfunction
endclass
