// ties every poisoned fragment that leaves a router and every logged cut to the packet it
// belongs to, and hands both to the model, which matches them by packet at the end
class agr_tb_cut_tracker extends agr_tb_flit_listener;

  string name;
  int unsigned poisoned_tails;
  int unsigned input_cuts;
  int unsigned discarded_cuts;
  local longint open_id[int unsigned];
  // by node and packet
  local int unsigned fragments[longint];
  local int unsigned cut_ids[longint];
  local int unsigned discarded_ids[longint];

  function new(string name);
    this.name = name;
  endfunction

  local function longint packet_key(int unsigned node, longint id);
    return (id << NodeWidth) | longint'(node);
  endfunction

  local function int unsigned key(int unsigned node, int unsigned port, int unsigned vc);
    return (node * NumPorts + port) * NumVcs + vc;
  endfunction

  // a flit leaving on any output of a router, torus ports through the phy monitors and
  // outputs 6 and 7 through the bench
  function void output_flit(int unsigned node, int unsigned port, int unsigned vc,
                            agr_flit_type_e ftype, logic poison, logic [FlitWidth-1:0] data);
    int unsigned index = key(node, port, vc);
    if (is_head(ftype)) begin
      open_id[index] = is_tail(ftype) ? -1 : longint'(agr_tb_packet::id_of(data));
      return;
    end
    if (poison && is_tail(ftype)) begin
      poisoned_tails++;
      if (!open_id.exists(index) || open_id[index] < 0) begin
        fail_at_cycle($sformatf("%s: poisoned tail on node %03h port %0d channel %0d with no open packet",
                                name, node, port, vc));
      end else begin
        fragments[packet_key(node, open_id[index])]++;
        if (agr_model_sb_poison_packet(open_id[index], int'(node)) != 0)
          fail_at_cycle($sformatf("%s: poisoned fragment of packet %0d refused by the model", name,
                                  open_id[index]));
      end
    end
    if (is_tail(ftype)) open_id[index] = -1;
  endfunction

  virtual function void flit_sent(agr_tb_flit_record_t flit);
    if (flit.vc != VcControl) output_flit(flit.node, flit.port, flit.vc, flit.ftype, flit.poison,
                                          flit.data);
  endfunction

  virtual function void link_restarted(int unsigned node, int unsigned port);
    for (int v = 0; v < NumVcs; v++) open_id[key(node, port, v)] = -1;
  endfunction

  // The newest head on the channel with the logged routing word, seen before the event. Once a
  // link is down no head crosses it until it is trained again, long after the entry, so a few
  // cycles of slack on the event's time cannot take a later packet.
  local function longint find_head(agr_tb_phy_monitor port_monitor, bit received, int unsigned vc,
                                   agr_route_word_t word, longint unsigned latest);
    agr_tb_flit_record_t heads[$];
    heads = received ? port_monitor.rx_heads : port_monitor.tx_heads;
    for (int i = heads.size() - 1; i >= 0; i--)
      if (heads[i].cycle <= latest && heads[i].vc == vc &&
          heads[i].data[RouteWordWidth-1:0] == word)
        return longint'(agr_tb_packet::id_of(heads[i].data));
    return -1;
  endfunction

  // An input's cut names a worm received on its port, found among the heads its monitor saw
  // arrive. A link's cut names a stored packet sent on its port. A looped-back packet is routed
  // again whole and leaves no fragment. The entry's time counts from the router's reset.
  function void cut_event(int unsigned node, agr_tb_event_t entry, agr_tb_phy_monitor port_monitor,
                          longint unsigned reset_release);
    longint id;
    bit from_input;
    longint unsigned latest = reset_release + longint'(entry.time_stamp) + 8;
    if (entry.kind != EventCut) return;
    from_input = entry.source >= EventSrcInput && entry.source < EventSrcInput + NumTorusPorts;
    if (!from_input && entry.info[3]) return;
    id = find_head(port_monitor, from_input, entry.info[2:0], entry.header, latest);
    if (id < 0) begin
      fail_at_cycle($sformatf("%s: cut on node %03h port %0d channel %0d (source %0d, header %016h) matches no packet on the link",
                              name, node, entry.port, entry.info[2:0], entry.source, entry.header));
      return;
    end
    if (from_input) begin
      input_cuts++;
      cut_ids[packet_key(node, id)]++;
    end else begin
      discarded_cuts++;
      discarded_ids[packet_key(node, id)]++;
    end
    if (agr_model_sb_cut_packet(id, int'(node), int'(entry.port)) != 0)
      fail_at_cycle($sformatf("%s: cut of packet %0d refused by the model", name, id));
  endfunction

  // Every worm an input closed leaves its router as exactly one poisoned fragment. A worm whose
  // output link was down too ends in that link's retry store, and is discarded there instead.
  function int final_check();
    int errors = 0;
    bit fragment_seen;
    foreach (cut_ids[packet]) begin
      fragment_seen = fragments.exists(packet) || discarded_ids.exists(packet);
`ifdef AGR_GATE_LEVEL
      // a netlist hides outputs 6 and 7, so a fragment that leaves there is not counted
      fragment_seen = 1'b1;
`endif
      if (cut_ids[packet] != 1 || !fragment_seen ||
          (fragments.exists(packet) && fragments[packet] != 1)) begin
        errors++;
        fail_at_cycle($sformatf("%s: packet %0d cut %0d times at the inputs of node %03h, %0d poisoned fragments left it",
                                name, packet >> NodeWidth, cut_ids[packet], packet[NodeWidth-1:0],
                                fragments.exists(packet) ? fragments[packet] : 0));
      end
    end
    $display("%s: %0d poisoned tails, %0d input cuts, %0d discarded stored packets", name,
             poisoned_tails, input_cuts, discarded_cuts);
    return errors;
  endfunction

endclass
