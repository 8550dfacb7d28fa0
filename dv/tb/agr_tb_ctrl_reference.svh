// notice key, {epoch, origin, origin port}
typedef logic [EpochNumWidth+NodeWidth+PortWidth-1:0] agr_tb_key_t;

function automatic agr_tb_key_t agr_tb_notice_key(agr_control_flit_t flit);
  return {flit.epoch, flit.origin, flit.origin_port};
endfunction

function automatic string agr_tb_key_text(agr_tb_key_t key);
  return $sformatf("notice e%0d o%03h p%0d", key[EpochNumWidth+NodeWidth+PortWidth-1-:EpochNumWidth],
                   key[NodeWidth+PortWidth-1-:NodeWidth], key[PortWidth-1:0]);
endfunction

function automatic int unsigned agr_tb_epoch_ahead(agr_epoch_t epoch, agr_epoch_t base);
  agr_epoch_t distance = epoch - base;
  return int'(distance);
endfunction

// controller decisions as the reconfiguration chapter states them
class agr_tb_ctrl_reference;
  int unsigned here;
  int unsigned record_depth;
  int unsigned resend_timeout;
  agr_epoch_t active;
  agr_epoch_t pending;
  agr_protocol_e protocol_register;
  agr_protocol_e protocol;
  bit open;
  bit live[NumTorusPorts];
  agr_tb_key_t record[$];
  agr_tb_key_t owed[NumTorusPorts][$];
  agr_tb_key_t queued[NumTorusPorts][$];
  longint unsigned sent_cycle[NumTorusPorts][agr_tb_key_t];
  int unsigned merges;
  int unsigned refused;
  int unsigned far_declares[$];

  function new(int unsigned here, int unsigned record_depth);
    this.here = here;
    this.record_depth = record_depth;
    resend_timeout = 256;
    active = '0;
    pending = '0;
    open = 1'b0;
    protocol_register = ProtocolUdSel;
    protocol = ProtocolUdSel;
    foreach (live[p]) live[p] = 1'b1;
  endfunction

  function bit recorded(agr_tb_key_t key);
    foreach (record[i]) if (record[i] == key) return 1'b1;
    return 1'b0;
  endfunction

  function void raise(agr_epoch_t epoch);
    if (agr_tb_epoch_ahead(epoch, active) > agr_tb_epoch_ahead(pending, active)) pending = epoch;
    if (!open && pending != active) protocol = protocol_register;
    open = pending != active;
  endfunction

  function void queue_others(agr_tb_key_t key, int unsigned except);
    for (int p = 0; p < NumTorusPorts; p++) if (live[p] && p != except) queued[p].push_back(key);
  endfunction

  function void drop_port(int unsigned port);
    live[port] = 1'b0;
    owed[port].delete();
    queued[port].delete();
    sent_cycle[port].delete();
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
    if (!recorded(key)) record.push_back(key);
    raise(epoch);
    queue_others(key, NumTorusPorts);
    return key;
  endfunction

  function agr_tb_key_t declare_software(int unsigned port);
    return declare(port, next_epoch());
  endfunction

  function void receive(int unsigned port, agr_control_flit_t flit, int unsigned far_port);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    int unsigned distance = agr_tb_epoch_ahead(flit.epoch, active);
    if (flit.kind == ControlAck) begin
      if (live[port]) sent_cycle[port].delete(key);
      return;
    end
    if (recorded(key) || distance == 0 || distance >= 128) begin
      if (live[port]) owed[port].push_back(key);
      return;
    end
    if (record.size() >= record_depth) begin
      refused++;
      return;
    end
    record.push_back(key);
    raise(flit.epoch);
    if (live[port]) owed[port].push_back(key);
    if (far_port < NumTorusPorts && live[far_port]) begin
      far_declares.push_back(far_port);
      void'(declare(far_port, flit.epoch));
    end
    queue_others(key, port);
  endfunction

  function bit key_ahead(agr_tb_key_t key);
    int unsigned distance = agr_tb_epoch_ahead(key[EpochNumWidth+NodeWidth+PortWidth-1-:EpochNumWidth],
                                               active);
    return distance != 0 && distance < 128;
  endfunction

  // entries no longer ahead leave the record with their queued and expected ports
  function void commit(agr_epoch_t epoch);
    agr_tb_key_t kept[$];
    agr_tb_key_t ports_kept[$];
    agr_tb_key_t gone[$];
    active = epoch;
    foreach (record[i]) if (key_ahead(record[i])) kept.push_back(record[i]);
    record = kept;
    for (int p = 0; p < NumTorusPorts; p++) begin
      ports_kept.delete();
      foreach (queued[p][i]) if (key_ahead(queued[p][i])) ports_kept.push_back(queued[p][i]);
      queued[p] = ports_kept;
      gone.delete();
      foreach (sent_cycle[p][key]) if (!key_ahead(key)) gone.push_back(key);
      foreach (gone[i]) sent_cycle[p].delete(gone[i]);
    end
    if (agr_tb_epoch_ahead(pending, active) == 0 || agr_tb_epoch_ahead(pending, active) >= 128) pending = active;
    open = pending != active;
  endfunction

  // FLOOD_BUSY, a notice still queued or sent and not acknowledged on a live port
  function bit flood_busy();
    for (int p = 0; p < NumTorusPorts; p++)
    if (live[p] && (queued[p].size() != 0 || sent_cycle[p].size() != 0)) return 1'b1;
    return 1'b0;
  endfunction

  // a control flit the router sent on a port
  function void sent(int unsigned port, agr_control_flit_t flit, longint unsigned cycle);
    agr_tb_key_t key = agr_tb_notice_key(flit);
    int found = -1;
    if (!live[port]) return;
    if (flit.kind == ControlAck) begin
      for (int i = 0; i < owed[port].size(); i++) if (found < 0 && owed[port][i] == key) found = i;
      if (found < 0) fail_at_cycle($sformatf("port %0d: acknowledgment of %s owed nowhere", port,
                                    agr_tb_key_text(key)));
      else if (found != 0)
        fail_at_cycle($sformatf("port %0d: acknowledgment of %s sent before that of %s, owed earlier",
                                port, agr_tb_key_text(key), agr_tb_key_text(owed[port][0])));
      if (found >= 0) owed[port].delete(found);
      return;
    end
    if (flit.kind != ControlNotice) begin
      fail_at_cycle($sformatf("port %0d: control flit of kind %0d", port, flit.kind));
      return;
    end
    for (int i = 0; i < queued[port].size(); i++) if (found < 0 && queued[port][i] == key) found = i;
    if (found >= 0) begin
      queued[port].delete(found);
      sent_cycle[port][key] = cycle;
    end else if (sent_cycle[port].exists(key)) begin
      if (cycle - sent_cycle[port][key] < resend_timeout)
        fail_at_cycle($sformatf("port %0d: %s resent after %0d cycles, time-out %0d", port,
                       agr_tb_key_text(key), cycle - sent_cycle[port][key], resend_timeout));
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
