// the bench side of one router: its reset, its host, a monitor on the router's side of every
// torus link that the bench attaches, and the PHY channels or ties of its ports
class agr_tb_node_env;

  int unsigned node;
  string monitor_prefix;
  agr_tb_reset reset;
  agr_tb_host host;
  agr_tb_phy_monitor monitor[NumTorusPorts];
  local agr_tb_flit_listener listeners[$];

  // the channel from each port, and the channel back from an emulated neighbour
  agr_tb_phy_channel outbound[NumTorusPorts];
  agr_tb_phy_channel inbound[NumTorusPorts];

  function new(string reset_name, string host_name, string monitor_prefix, agr_node_t coord,
               agr_node_t dim_last, virtual agr_tb_reset_if reset_vif,
               virtual agr_tb_apb_if apb_vif, virtual agr_tb_axis_if inject_vif,
               virtual agr_tb_axis_if eject_vif, virtual agr_tb_axi_if ring_vif,
               agr_tb_scoreboard scoreboard);
    this.node = int'(coord);
    this.monitor_prefix = monitor_prefix;
    reset = new(reset_vif, reset_name);
    host = new(host_name, coord, dim_last, apb_vif, inject_vif, eject_vif, ring_vif, scoreboard);
    host.reset = reset;
  endfunction

  function void add_listener(agr_tb_flit_listener listener);
    listeners.push_back(listener);
    foreach (monitor[p]) if (monitor[p] != null) monitor[p].add_listener(listener);
  endfunction

  function void attach_port(int unsigned port, virtual agr_tb_phy_if vif);
    monitor[port] = new(vif, $sformatf("%sport%0d", monitor_prefix, port), node, port);
    foreach (listeners[i]) monitor[port].add_listener(listeners[i]);
  endfunction

  function void link_port(int unsigned port, virtual agr_tb_phy_if vif,
                         virtual agr_tb_phy_if far_vif, string name, int unsigned latency);
    vif.rx = '0;
    outbound[port] = new(vif, far_vif, name, latency);
  endfunction

  function void tie_port(virtual agr_tb_phy_if vif);
    agr_tb_phy_tie::loss_of_signal(vif);
  endfunction

  // both directions of a port whose far end is a model in the bench, and the port's monitor
  function void attach_neighbour(int unsigned port, virtual agr_tb_phy_if vif,
                                 virtual agr_tb_phy_if neighbour_vif, int unsigned latency);
    inbound[port] = new(neighbour_vif, vif, $sformatf("%sphy%0d_in", monitor_prefix, port),
                        latency);
    outbound[port] = new(vif, neighbour_vif, $sformatf("%sphy%0d_out", monitor_prefix, port),
                         latency);
    attach_port(port, vif);
  endfunction

  task run_channels();
    for (int p = 0; p < NumTorusPorts; p++) begin
      automatic int unsigned port = p;
      if (inbound[port] != null)
        fork
          inbound[port].run();
        join_none
      if (outbound[port] != null)
        fork
          outbound[port].run();
        join_none
    end
  endtask

  task run_monitors(logic [NumTorusPorts-1:0] ports);
    for (int p = 0; p < NumTorusPorts; p++) begin
      automatic int unsigned port = p;
      if (ports[port] && monitor[port] != null)
        fork
          monitor[port].run();
        join_none
    end
  endtask

  // cut entries of the log tied to their packets, after the rest of the log is read
  task resolve_cuts(agr_tb_cut_tracker tracker);
    agr_tb_event_t rest[$];
    host.read_events(rest);
    while (host.cuts.size() != 0) begin
      agr_tb_event_t entry = host.cuts.pop_front();
      longint unsigned reset_release = host.cut_release.pop_front();
      if (entry.port < NumTorusPorts && monitor[entry.port] != null)
        tracker.cut_event(node, entry, monitor[entry.port], reset_release);
      else fail_at_cycle($sformatf("%s: cut entry on port %0d", host.name, entry.port));
    end
  endtask

endclass
