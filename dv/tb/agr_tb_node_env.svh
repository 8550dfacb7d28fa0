// the bench side of one router: its reset, its host, and a monitor on the router's side of
// every torus link that the bench attaches
class agr_tb_node_env;

  int unsigned node;
  string monitor_prefix;
  agr_tb_reset reset;
  agr_tb_host host;
  agr_tb_phy_monitor monitor[NumTorusPorts];
  local agr_tb_flit_listener listeners[$];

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
