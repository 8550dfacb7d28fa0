module agr_route_compute
  import agr_pkg::*;
(
    // only the coordinates, torus size and misroute limit are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  agr_csr_cfg_t                         cfg_i,
    input  logic             [    PortWidth-1:0] in_port_i,
    input  logic             [NumTorusPorts-1:0] live_ports_i,
    input  agr_route_word_t                      word_i,
    input  agr_table_entry_t [              1:0] entry_i,
    input  agr_table_state_t                     table_state_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output agr_route_t                           route_o,
    output logic                                 unreachable_o,
    output logic                                 stale_o
);

  localparam int unsigned NumDims = 3;

  // minimal directions of one ring, bit 0 plus and bit 1 minus
  function automatic logic [1:0] ring_minimal(
      logic [CoordWidth-1:0] here, logic [CoordWidth-1:0] there, logic [CoordWidth-1:0] last);
    logic                  ahead;
    logic [CoordWidth-1:0] gap;
    logic [CoordWidth-1:0] half_floor;
    logic [CoordWidth-1:0] half_ceil;
    logic                  direct;
    logic                  wrap;

    // floor and ceiling of half the ring size (last + 1), kept to 4 bits
    half_floor = last[0] ? (last >> 1) + CoordWidth'(1) : last >> 1;
    half_ceil = (last >> 1) + CoordWidth'(1);

    ahead = there > here;
    gap = ahead ? there - here : here - there;
    direct = gap <= half_floor;
    wrap = gap >= half_ceil;

    if (gap == '0) begin
      return 2'b00;
    end
    return ahead ? {wrap, direct} : {direct, wrap};
  endfunction

  logic                                 eject;
  logic             [NumTorusPorts-1:0] minimal_raw;
  logic             [NumTorusPorts-1:0] arrival_mask;
  logic                                 misroute_allowed;

  logic                                 active_bank;
  logic                                 table_valid;
  logic             [   EpochWidth-1:0] active_epoch;
  logic             [              1:0] bank_holds;
  logic                                 own_epoch;
  logic                                 own_bank;
  logic                                 older_epoch;

  agr_table_entry_t                     entry;
  logic                                 entry_bank;
  logic                                 bad_parity;
  logic                                 reachable;
  logic                                 use_down;
  logic             [    PortWidth-1:0] escape_port;
  logic                                 escape_down;
  logic                                 escape_port_live;
  logic             [     NumPorts-1:0] up_dirs;
  logic             [     NumPorts-1:0] live_wide;

  // eject and minimal ports
  assign eject = word_i.dst == cfg_i.node;

  for (genvar dim = 0; dim < NumDims; dim++) begin : g_dim
    assign minimal_raw[2*dim+:2] = ring_minimal(
        cfg_i.node[CoordWidth*dim+:CoordWidth],
        word_i.dst[CoordWidth*dim+:CoordWidth],
        cfg_i.dim_last[CoordWidth*dim+:CoordWidth]
    );
  end

  assign arrival_mask = (in_port_i < PortWidth'(NumTorusPorts)) ?
      NumTorusPorts'(1) << in_port_i : '0;
  assign misroute_allowed = word_i.misroute < cfg_i.misroute_limit;

  // table selection by epoch
  assign active_bank = table_state_i.active_bank;
  assign table_valid = table_state_i.bank[active_bank].state == BankActive;
  assign active_epoch = table_state_i.bank[active_bank].epoch[EpochWidth-1:0];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_holds[bank] = table_state_i.bank[bank].epoch[EpochWidth-1:0] == word_i.epoch &&
        (table_state_i.bank[bank].state == BankActive ||
         table_state_i.bank[bank].state == BankReady);
  end

  assign own_epoch = table_valid && |bank_holds;
  assign own_bank = bank_holds[active_bank] ? active_bank : !active_bank;
  assign older_epoch = table_valid && !own_epoch && word_i.epoch == active_epoch - EpochWidth'(1);

  // adaptive packets always take the active table
  assign entry_bank = (word_i.escape && own_epoch) ? own_bank : active_bank;
  assign entry = entry_i[entry_bank];

  // an entry with bad parity counts as unreachable, so the packet is discarded and logged
  assign bad_parity = table_valid && !eject && (!word_i.escape || own_epoch || older_epoch) &&
      entry.parity != entry_parity(
      entry
  );
  assign reachable = entry.reachable && !bad_parity;

  assign use_down = word_i.escape && word_i.phase_down;
  assign escape_port = use_down ? entry.down_port : entry.up_port;
  // ports 6 and 7 never come from a good table, they read as down and are drained
  assign up_dirs = {2'b00, table_state_i.bank[entry_bank].up_dirs};
  assign live_wide = {2'b00, live_ports_i};
  assign escape_down = use_down || !up_dirs[escape_port];
  assign escape_port_live = live_wide[escape_port];

  always_comb begin
    route_o = '0;
    route_o.escape = word_i.escape;
    route_o.epoch = word_i.epoch;
    route_o.bank = entry_bank;
    unreachable_o = 1'b0;
    stale_o = 1'b0;

    if (eject) begin
      route_o.eject = 1'b1;
    end else if (!word_i.escape) begin
      route_o.min_ports = minimal_raw & live_ports_i;
      route_o.nonmin_ports = misroute_allowed ? live_ports_i & ~minimal_raw & ~arrival_mask : '0;
      if (table_valid) begin
        route_o.epoch = active_epoch;
        route_o.esc_port = entry.up_port;
        route_o.esc_down = escape_down;
        if (reachable) begin
          route_o.esc_valid = 1'b1;
        end else begin
          route_o.min_ports = '0;
          route_o.nonmin_ports = '0;
          route_o.discard = 1'b1;
          unreachable_o = 1'b1;
        end
      end
    end else if (own_epoch) begin
      if (!reachable) begin
        route_o.discard = 1'b1;
        unreachable_o   = 1'b1;
      end else if (use_down && !entry.down_valid) begin
        route_o.drain = 1'b1;
        stale_o = 1'b1;
      end else if (!escape_port_live) begin
        route_o.drain = 1'b1;
      end else begin
        route_o.esc_valid = 1'b1;
        route_o.esc_port  = escape_port;
        route_o.esc_down  = escape_down;
      end
    end else if (older_epoch) begin
      // the packet is drained before it adopts the active table, then checked under it
      if (!bad_parity && (entry.drain || (use_down && !entry.down_valid))) begin
        route_o.drain = 1'b1;
        stale_o = 1'b1;
      end else if (!reachable) begin
        route_o.discard = 1'b1;
        unreachable_o   = 1'b1;
      end else if (!escape_port_live) begin
        route_o.drain = 1'b1;
      end else begin
        route_o.epoch = active_epoch;
        route_o.esc_valid = 1'b1;
        route_o.esc_port = escape_port;
        route_o.esc_down = escape_down;
      end
    end else begin
      route_o.drain = 1'b1;
      stale_o = 1'b1;
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(route_o)) begin
      assert ($onehot0({route_o.eject, route_o.drain, route_o.discard}))
      else $error("agr_route_compute: more than one terminal outcome");
      assert ((route_o.min_ports & route_o.nonmin_ports) == '0)
      else $error("agr_route_compute: a port is both minimal and non-minimal");
      assert (((route_o.min_ports | route_o.nonmin_ports) & ~live_ports_i) == '0)
      else $error("agr_route_compute: a candidate port is not live");
      assert (!(route_o.escape && (|route_o.min_ports || |route_o.nonmin_ports)))
      else $error("agr_route_compute: escape packet offered an adaptive port");
      assert (!(route_o.escape && route_o.esc_valid) || escape_port_live)
      else $error("agr_route_compute: escape route to a port that is down");
    end
  end
`endif

endmodule
