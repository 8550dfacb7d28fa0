module agr_input_route
  import agr_pkg::*;
#(
    parameter int unsigned Port = 0,
    // head record of the input unit, with the route and the routing word fields a read needs
    parameter type head_t = logic
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  agr_csr_cfg_t                         cfg_i,
    input  logic             [NumTorusPorts-1:0] live_ports_i,
    input  agr_table_read_t                      lookahead_i,
    output agr_table_read_t                      table_read_o,
    input  agr_table_entry_t [              1:0] table_entry_i,
    input  agr_table_state_t                     table_state_i,
    // arriving flit, cycle 1
    input  logic                                 data_head_i,
    input  logic                                 control_i,
    input  agr_route_word_t                      arrival_word_i,
    input  logic             [NumTorusPorts-1:0] control_ports_i,
    // heads at the front of every channel
    input  logic             [       NumVcs-1:0] waiting_i,
    input  head_t            [       NumVcs-1:0] heads_i,
    output head_t                                arrival_o,
    output head_t                                computed_o,
    output logic                                 reread_o,
    output logic             [      VcWidth-1:0] reread_vc_o
);

  logic                          reread_q;
  logic            [VcWidth-1:0] reread_vc_q;
  agr_route_word_t               reread_word_q;
  agr_route_word_t               reread_word_d;
  logic                          reread_issue;
  logic            [VcWidth-1:0] reread_vc;
  logic                          compute_arrival;
  logic                          deferred;
  agr_route_word_t               compute_word;
  agr_route_t                    computed_route;
  logic                          computed_unreachable;
  logic                          computed_stale;

  // A read of a buffered head takes the table port from the lookahead. The head that lookahead
  // was for is stored unrouted and gets its own read when it reaches the front of its channel.
  // Before the first commit every head is stored unrouted and waits there for the first table.
  logic                          table_active;

  assign table_active = table_state_i.committed;
  assign compute_arrival = data_head_i && !reread_q && table_active;
  assign deferred = data_head_i && (reread_q || !table_active);

  // the routing word of a buffered head is registered with its read, to keep the channel select
  // off the route compute path
  always_comb begin
    reread_word_d = '0;
    reread_word_d.dst = heads_i[reread_vc].dst;
    reread_word_d.epoch = heads_i[reread_vc].route.epoch;
    reread_word_d.escape = heads_i[reread_vc].route.escape;
    reread_word_d.phase_down = heads_i[reread_vc].phase_down;
    reread_word_d.misroute = heads_i[reread_vc].misroute;
  end

  assign compute_word = reread_q ? reread_word_q : arrival_word_i;

  agr_route_compute u_route_compute (
      .cfg_i        (cfg_i),
      .in_port_i    (PortWidth'(Port)),
      .live_ports_i (live_ports_i),
      .word_i       (compute_word),
      .entry_i      (table_entry_i),
      .table_state_i(table_state_i),
      .route_o      (computed_route),
      .unreachable_o(computed_unreachable),
      .stale_o      (computed_stale)
  );

  always_comb begin
    computed_o = '0;
    computed_o.route = computed_route;
    computed_o.stale = computed_stale;
    computed_o.phase_down = compute_word.phase_down;
    computed_o.misroute = compute_word.misroute;
    computed_o.dst = compute_word.dst;

    arrival_o = computed_o;
    if (control_i) begin
      arrival_o = '0;
      arrival_o.route.min_ports = control_ports_i;
    end else if (deferred) begin
      arrival_o = '0;
      arrival_o.unrouted = 1'b1;
      arrival_o.route.epoch = arrival_word_i.epoch;
      arrival_o.route.escape = arrival_word_i.escape;
      arrival_o.phase_down = arrival_word_i.phase_down;
      arrival_o.misroute = arrival_word_i.misroute;
      arrival_o.dst = arrival_word_i.dst;
    end
  end

  // table port: heads that enter escape or were caught by a swap, then unrouted heads, then the
  // lookahead
  always_comb begin
    logic [NumVcs-1:0] waiting;
    reread_issue = 1'b0;
    reread_vc = '0;
    for (int v = 0; v < NumVcs; v++) begin
      waiting[v] = waiting_i[v] && table_active && !(reread_q && reread_vc_q == VcWidth'(v));
    end
    for (int v = NumVcs - 1; v >= 0; v--) begin
      if (waiting[v] && heads_i[v].unrouted) begin
        reread_issue = 1'b1;
        reread_vc = VcWidth'(v);
      end
    end
    for (int v = NumVcs - 1; v >= 0; v--) begin
      if (waiting[v] && !heads_i[v].unrouted) begin
        reread_issue = 1'b1;
        reread_vc = VcWidth'(v);
      end
    end

    table_read_o = lookahead_i;
    if (reread_issue) begin
      table_read_o.valid = 1'b1;
      table_read_o.index = heads_i[reread_vc].dst;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reread_q <= 1'b0;
      reread_vc_q <= '0;
      reread_word_q <= '0;
    end else begin
      reread_q <= reread_issue;
      reread_vc_q <= reread_vc;
      reread_word_q <= reread_word_d;
    end
  end

  assign reread_o = reread_q;
  assign reread_vc_o = reread_vc_q;

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  assert property (compute_arrival || deferred |-> $past(lookahead_i.valid))
  else $error("agr_input_route: head arrived without a lookahead read");

  assert property (reread_q |-> !compute_arrival)
  else $error("agr_input_route: table read result met an arriving head");

  assert property (computed_unreachable == computed_route.discard)
  else $error("agr_input_route: discard without an unreachable destination");

  assert property (reread_issue |-> waiting_i[reread_vc])
  else $error("agr_input_route: table read for a channel that does not wait for one");

  assert property (!table_active |-> !compute_arrival && !reread_issue)
  else $error("agr_input_route: head routed before the first commit");

  assert property (reread_q |-> reread_word_q.dst == heads_i[reread_vc_q].dst &&
                   reread_word_q.epoch == heads_i[reread_vc_q].route.epoch)
  else $error("agr_input_route: head changed while its table read was in flight");

  // cover points
  logic [EpochWidth-1:0] active_epoch;
  logic [NumTorusPorts-1:0] wrap_ports;

  assign active_epoch = table_state_i.bank[table_state_i.active_bank].epoch[EpochWidth-1:0];

  for (genvar p = 0; p < NumTorusPorts; p++) begin : g_wrap
    localparam int unsigned Dim = p / 2;
    if (p % 2 == 0) begin : g_plus
      assign wrap_ports[p] = cfg_i.node[CoordWidth*Dim+:CoordWidth] ==
          cfg_i.dim_last[CoordWidth*Dim+:CoordWidth];
    end else begin : g_minus
      assign wrap_ports[p] = cfg_i.node[CoordWidth*Dim+:CoordWidth] == '0;
    end
  end

  cover_old_epoch_arrival :
  cover property (compute_arrival && arrival_word_i.escape &&
                                            arrival_word_i.epoch == active_epoch - 1'b1 &&
                                            !computed_route.discard);
  cover_misroute_dateline :
  cover property (compute_arrival && !arrival_word_i.escape &&
                                            !computed_route.eject && cfg_i.misroute_limit != '0 &&
                                            arrival_word_i.misroute >= cfg_i.misroute_limit &&
                                            |(computed_route.min_ports & wrap_ports));
  cover_read_deferred :
  cover property (deferred);
`endif

endmodule
