module agr_input_unit
  import agr_pkg::*;
#(
    parameter agr_cfg_t    Cfg  = AgrDefaultCfg,
    parameter int unsigned Port = 0
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  agr_csr_cfg_t                           cfg_i,
    input  logic             [  NumTorusPorts-1:0] live_ports_i,
    input  logic                                   rx_valid_i,
    input  agr_flit_t                              rx_flit_i,
    input  agr_table_read_t                        lookahead_i,
    output logic             [         NumVcs-1:0] rx_freed_o,
    output logic                                   empty_o,
    output logic             [         NumVcs-1:0] poison_o,
    input  logic                                   link_down_i,
    output agr_table_read_t                        table_read_o,
    input  agr_table_entry_t [                1:0] table_entry_i,
    input  agr_table_state_t                       table_state_i,
    input  agr_window_t                            window_i,
    output agr_alloc_req_t   [         NumVcs-1:0] alloc_req_o,
    input  agr_grant_t                             grant_i,
    output agr_xbar_in_t                           xbar_o,
    output logic                                   control_valid_o,
    output agr_flit_t                              control_flit_o,
    input  logic                                   control_keep_i,
    input  logic             [  NumTorusPorts-1:0] control_ports_i,
    output agr_event_t                             event_o,
    input  logic                                   event_ready_i,
    output logic             [                2:0] event_lost_o,
    output logic             [  NumEventKinds-1:0] event_due_o,
    output logic             [NumNodeCounters-1:0] count_o
);

  localparam int unsigned Depth = Cfg.BufDepth;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [1:0] {
    ChanIdle    = 2'd0,
    ChanRouted  = 2'd1,
    ChanReroute = 2'd2,
    ChanActive  = 2'd3
  } chan_state_e;

  // route record kept beside every head, with what a reroute needs
  typedef struct packed {
    agr_route_t               route;
    logic                     stale;
    logic                     window_drain;
    logic                     unrouted;
    logic                     phase_down;
    logic [MisrouteWidth-1:0] misroute;
    logic [NodeWidth-1:0]     dst;
  } head_route_t;

  typedef struct packed {
    logic                 poison;
    agr_flit_type_e       ftype;
    logic [FlitWidth-1:0] data;
  } slot_t;

  typedef struct packed {
    logic valid;
    logic head;
    logic tail;
    logic held;
    logic esc_entry;
    logic swap_reread;
  } request_flags_t;

  // next state of one channel
  typedef struct packed {
    count_t               count;
    addr_t                front;
    addr_t                second;
    head_route_t          next_head;
    logic                 next_reroute;
    logic                 front_tail;
    chan_state_e          state;
    head_route_t          head;
    logic                 old_table;
    logic                 entering;
    logic [PortWidth-1:0] out_port;
    logic [VcWidth-1:0]   out_vc;
    logic                 poison;
    logic                 nonempty;
    logic                 holds_one;
    logic                 holds_two;
    logic                 holds_three;
    request_flags_t       request;
  } channel_t;

  // each reads some fields of the route
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic escape_hop(agr_route_t route);
    return route.escape && route.esc_valid;
  endfunction

  function automatic logic adaptive_hop(agr_route_t route);
    return !(route.escape || route.eject || route.drain || route.discard);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // shared buffer
  addr_t           [  NumVcs-1:0]                         second_addr;
  addr_t           [  NumVcs-1:0]                         second_next;
  logic            [  NumVcs-1:0][       1:0]             second_ftype;
  logic            [  NumVcs-1:0]                         nonempty;
  count_t                                                 free_count;
  logic                                                   releasing;

  // channel state
  logic            [  NumVcs-1:0]                         open_q;
  logic            [  NumVcs-1:0]                         open_d;
  logic            [  NumVcs-1:0]                         cut_start;

  channel_t        [  NumVcs-1:0]                         channel_q;
  logic                                                   poisoned;
  channel_t        [         1:0][       1:0][NumVcs-1:0] next_case;
  logic            [  NumVcs-1:0]                         push;
  channel_t        [  NumVcs-1:0]                         channel_d;
  logic            [         1:0][NumVcs-1:0]             fetch_case;

  // second-entry route fetch, one channel per cycle
  logic                                                   fetch_q;
  logic            [ VcWidth-1:0]                         fetch_vc_q;
  logic                                                   fetch_d;
  logic            [ VcWidth-1:0]                         fetch_vc_d;
  head_route_t                                            fetched;
  logic                                                   fetched_reroute;

  // table reads of heads already in the buffer
  logic                                                   reread_q;
  logic            [ VcWidth-1:0]                         reread_vc_q;
  logic                                                   swap;
  logic            [NumPorts-1:0]                         live_wide;

  // blocked timers and the window
  logic            [  NumVcs-1:0]                         blocked;
  logic            [  NumVcs-1:0]                         enter_escape;
  logic            [  NumVcs-1:0]                         timeout_drain;
  logic                                                   table_active;
  logic                                                   static_window;

  // write side, cycle 1
  logic                                                   rx_control;
  logic                                                   write_valid;
  logic            [ VcWidth-1:0]                         write_vc;
  logic                                                   write_head;
  logic                                                   write_tail;
  addr_t                                                  write_addr;
  logic                                                   consumed;

  // route compute
  agr_route_word_t                                        arrival_word;
  head_route_t                                            computed_info;
  head_route_t                                            arrival_info;

  // grant side, cycle 2
  logic            [  NumVcs-1:0]                         grant_onehot;
  logic                                                   read_valid;
  addr_t                                                  read_addr;

  // departure side, cycle 3
  slot_t                                                  read_slot;
  slot_t                                                  write_slot;

  assign swap = table_state_i.swap;
  assign live_wide = {2'b00, live_ports_i};

  // control hand-off
  assign rx_control = rx_valid_i && rx_flit_i.vc == VcControl;
  assign control_valid_o = rx_control;
  assign control_flit_o = rx_flit_i;
  assign consumed = rx_control && !control_keep_i;

  assign write_valid = rx_valid_i && (!rx_control || control_keep_i);
  assign write_vc = rx_flit_i.vc;
  assign write_head = is_head(rx_flit_i.ftype);
  assign write_tail = is_tail(rx_flit_i.ftype);
  assign arrival_word = rx_flit_i.data[RouteWordWidth-1:0];

  // route compute and the table port
  logic [NumVcs-1:0] reroute_waiting;
  head_route_t [NumVcs-1:0] front_heads;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      reroute_waiting[v] = channel_q[v].state == ChanReroute;
      front_heads[v] = channel_q[v].head;
    end
  end

  agr_input_route #(
      .Port  (Port),
      .head_t(head_route_t)
  ) u_route (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .live_ports_i   (live_ports_i),
      .lookahead_i    (lookahead_i),
      .table_read_o   (table_read_o),
      .table_entry_i  (table_entry_i),
      .table_state_i  (table_state_i),
      .data_head_i    (rx_valid_i && write_head && !rx_control),
      .control_i      (rx_control),
      .arrival_word_i (arrival_word),
      .control_ports_i(control_ports_i),
      .waiting_i      (reroute_waiting),
      .heads_i        (front_heads),
      .arrival_o      (arrival_info),
      .computed_o     (computed_info),
      .reread_o       (reread_q),
      .reread_vc_o    (reread_vc_q)
  );

  // blocked timers
  assign table_active = table_state_i.bank[table_state_i.active_bank].state == BankActive;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      blocked[v] = channel_q[v].state == ChanRouted && !channel_q[v].entering &&
          adaptive_hop(channel_q[v].head.route);
    end
  end

  agr_deadlock_detector u_deadlock_detector (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .timeout_i     (cfg_i.blocked_timeout),
      .window_i      (window_i),
      .table_active_i(table_active),
      .blocked_i     (blocked),
      .granted_i     (grant_onehot),
      .enter_o       (enter_escape),
      .drain_o       (timeout_drain)
  );

  // in a static window every packet older than the pending epoch is drained where its head is
  assign static_window = window_i.open && window_i.protocol == ProtocolStatic;

  // grant decode
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      grant_onehot[v] = grant_i.valid && grant_i.vc == VcWidth'(v);
    end
  end

  // the read port takes the granted channel straight from the grant, away from the wide
  // one-hot selects of the channel state
  logic  [2**VcWidth-1:0] nonempty_padded;
  addr_t [2**VcWidth-1:0] front_padded;

  always_comb begin
    nonempty_padded = '0;
    front_padded = '0;
    for (int v = 0; v < NumVcs; v++) begin
      nonempty_padded[v] = channel_q[v].nonempty;
      front_padded[v] = channel_q[v].front;
    end
    read_valid = grant_i.valid && nonempty_padded[grant_i.vc];
    read_addr  = front_padded[grant_i.vc];
  end

  // entries behind the front
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      nonempty[v] = channel_q[v].nonempty;
      second_addr[v] = channel_q[v].second;
    end
  end

  // write side per channel
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      push[v] = write_valid && write_vc == VcWidth'(v);
      open_d[v] = push[v] ? !write_tail : open_q[v];
      cut_start[v] = link_down_i && open_d[v];
      if (cut_start[v]) begin
        open_d[v] = 1'b0;
      end
    end
  end

  // channel queues and wormhole state
  // the next state is built for both grant and both write outcomes, so the late grant and the
  // channel decode of the arriving flit only select between them
  always_comb begin
    fetch_case = '0;
    next_case  = '0;

    for (int g = 0; g < 2; g++) begin
      for (int w = 0; w < 2; w++) begin
        for (int v = 0; v < NumVcs; v++) begin
          channel_t    outcome;
          logic        granted;
          logic        pop_case;
          logic        synthetic_case;
          logic        push_case;
          logic        open_case;
          logic        front_from_write;
          logic        front_from_second;
          logic        second_from_write;
          logic        second_from_list;
          logic        packet_done;
          head_route_t second_route;
          logic        second_reroute;
          head_route_t front_route;
          logic        front_reroute;
          logic        front_head;

          granted = g != 0;
          pop_case = granted && channel_q[v].nonempty;
          synthetic_case = granted && !channel_q[v].nonempty;
          push_case = w != 0;
          front_from_write = 1'b0;
          front_from_second = 1'b0;
          second_from_write = 1'b0;
          second_from_list = 1'b0;

          if (fetch_q && fetch_vc_q == VcWidth'(v)) begin
            second_route   = fetched;
            second_reroute = fetched_reroute;
          end else begin
            second_route   = channel_q[v].next_head;
            second_reroute = channel_q[v].next_reroute;
          end

          // queue pointers
          if (pop_case) begin
            if (channel_q[v].holds_one) begin
              front_from_write = push_case;
            end else begin
              front_from_second = 1'b1;
              if (channel_q[v].holds_two) begin
                second_from_write = push_case;
              end else begin
                second_from_list = 1'b1;
              end
            end
          end else if (push_case) begin
            if (!channel_q[v].nonempty) begin
              front_from_write = 1'b1;
            end else if (channel_q[v].holds_one) begin
              second_from_write = 1'b1;
            end
          end

          outcome.count = channel_q[v].count + count_t'(push_case) - count_t'(pop_case);
          outcome.front = front_from_write ? write_addr :
            front_from_second ? channel_q[v].second : channel_q[v].front;
          outcome.second = second_from_write ? write_addr :
          second_from_list ? second_next[v] : channel_q[v].second;

          // An entry written behind a popped front is fetched from the store in the next cycle,
          // like one taken from the list, so the route behind the front never waits for the grant.
          fetch_case[w][v] = second_from_list || (pop_case && second_from_write);

          // route of the entry behind the front
          if (push_case && channel_q[v].holds_one) begin
            outcome.next_head = arrival_info;
            outcome.next_reroute = swap;
          end else begin
            outcome.next_head = second_route;
            outcome.next_reroute = second_reroute || swap;
          end

          // new front
          if (front_from_write) begin
            front_head = write_head;
            outcome.front_tail = write_tail;
            front_route = arrival_info;
            front_reroute = swap;
          end else if (front_from_second) begin
            front_head = second_ftype[v][0];
            outcome.front_tail = second_ftype[v][1];
            front_route = second_route;
            front_reroute = second_reroute || swap;
          end else begin
            front_head = 1'b0;
            outcome.front_tail = channel_q[v].front_tail;
            front_route = channel_q[v].head;
            front_reroute = 1'b0;
          end

          // wormhole state
          outcome.state = channel_q[v].state;
          outcome.head = channel_q[v].head;
          outcome.out_port = channel_q[v].out_port;
          outcome.out_vc = channel_q[v].out_vc;
          outcome.old_table = channel_q[v].old_table;
          outcome.entering = channel_q[v].entering;
          packet_done = 1'b0;

          unique case (channel_q[v].state)
            ChanIdle: begin
              packet_done = 1'b1;
            end
            ChanRouted: begin
              if (granted) begin
                if (channel_q[v].front_tail) begin
                  packet_done = 1'b1;
                end else begin
                  outcome.state = ChanActive;
                end
              end else if (swap && channel_q[v].entering) begin
                // an entry is read again as an adaptive head, so the new table's drain flag
                // never applies to it
                outcome.state = ChanReroute;
                outcome.head.route.escape = 1'b0;
              end else if (swap && escape_hop(channel_q[v].head.route)) begin
                outcome.state = ChanReroute;
              end else if (escape_hop(
                      channel_q[v].head.route
                  ) && !live_wide[channel_q[v].head.route.esc_port]) begin
                // a waiting escape head whose port went down is drained
                outcome.head.route.drain = 1'b1;
                outcome.head.route.esc_valid = 1'b0;
                outcome.head.stale = 1'b0;
              end else if (enter_escape[v]) begin
                // a route read before the last swap has an old escape port, so it is read again
                outcome.entering = 1'b1;
                if (channel_q[v].old_table || swap) begin
                  outcome.state = ChanReroute;
                end else begin
                  outcome.head.route.escape = 1'b1;
                end
              end else if (timeout_drain[v]) begin
                outcome.head.route.drain = 1'b1;
                outcome.head.route.esc_valid = 1'b0;
                outcome.head.window_drain = 1'b1;
              end else if (swap) begin
                outcome.old_table = 1'b1;
              end
            end
            ChanReroute: begin
              if (reread_q && reread_vc_q == VcWidth'(v)) begin
                outcome.head = computed_info;
                // a discarded entry keeps the flag harmlessly, which keeps discard off this path
                if (channel_q[v].entering) begin
                  outcome.head.route.escape = 1'b1;
                end
                outcome.old_table = swap;
                outcome.state = (swap && escape_hop(outcome.head.route)) ? ChanReroute : ChanRouted;
              end
            end
            ChanActive: begin
              if (granted && (synthetic_case || channel_q[v].front_tail)) begin
                packet_done = 1'b1;
              end
            end
            default: ;
          endcase

          // the next packet's head reaches the front
          if (packet_done) begin
            outcome.entering  = 1'b0;
            outcome.old_table = front_reroute && !front_route.unrouted;
            if (front_head) begin
              outcome.head = front_route;
              outcome.state = (front_route.unrouted ||
                               (front_reroute && escape_hop(front_route.route))) ? ChanReroute :
                  ChanRouted;
            end else begin
              outcome.state = ChanIdle;
            end
          end

          // static window, marked whatever the state because only a routed head bids with its
          // route; a discard may be marked drained too, as the allocator takes discard first
          if (v != int'(VcControl) && static_window && !outcome.head.route.eject &&
              outcome.head.route.epoch != window_i.pending[EpochWidth-1:0]) begin
            outcome.head.route.drain = 1'b1;
            outcome.head.route.esc_valid = 1'b0;
            outcome.head.window_drain = 1'b1;
          end

          // worms still open when the link goes down get a poisoned tail
          open_case = push_case ? !write_tail : open_q[v];
          outcome.poison = (channel_q[v].poison && !synthetic_case) || (link_down_i && open_case);

          // occupancy flags follow the count
          outcome.nonempty = channel_q[v].nonempty;
          outcome.holds_one = channel_q[v].holds_one;
          outcome.holds_two = channel_q[v].holds_two;
          outcome.holds_three = channel_q[v].holds_three;
          if (push_case && !pop_case) begin
            outcome.nonempty = 1'b1;
            outcome.holds_one = !channel_q[v].nonempty;
            outcome.holds_two = channel_q[v].holds_one;
            outcome.holds_three = channel_q[v].holds_two;
          end else if (pop_case && !push_case) begin
            outcome.nonempty = !channel_q[v].holds_one;
            outcome.holds_one = channel_q[v].holds_two;
            outcome.holds_two = channel_q[v].holds_three;
            outcome.holds_three = channel_q[v].count == count_t'(4);
          end

          // request flags are kept in flops to leave the allocator the whole cycle
          outcome.request.valid = outcome.state == ChanRouted ||
          (outcome.state == ChanActive && (outcome.nonempty || outcome.poison));
          outcome.request.head = outcome.state == ChanRouted;
          outcome.request.tail = !outcome.nonempty || outcome.front_tail;
          outcome.request.held = outcome.state == ChanActive;
          outcome.request.esc_entry = outcome.state == ChanRouted && outcome.entering;
          outcome.request.swap_reread = outcome.state == ChanRouted &&
              (outcome.entering || escape_hop(outcome.head.route));
          next_case[g][w][v] = outcome;
        end
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      channel_t written_idle, written_granted;
      written_idle = next_case[0][push[v]][v];
      written_granted = next_case[1][push[v]][v];
      channel_d[v] = grant_onehot[v] ? written_granted : written_idle;
      // A routed head takes the output of its grant without waiting for the valid flag. Only
      // an active channel reads it, and a channel becomes active only with that grant.
      if (channel_q[v].state == ChanRouted && grant_i.vc == VcWidth'(v)) begin
        channel_d[v].out_port = grant_i.out_port;
        channel_d[v].out_vc   = grant_i.out_vc;
      end
    end
    fetch_d = 1'b0;
    for (int v = 0; v < NumVcs; v++) begin
      fetch_d |= grant_onehot[v] && fetch_case[push[v]][v];
    end
    fetch_vc_d = grant_i.vc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_q <= '0;
      open_q <= '0;
      fetch_q <= 1'b0;
      fetch_vc_q <= '0;
    end else begin
      channel_q <= channel_d;
      open_q <= open_d;
      fetch_q <= fetch_d;
      fetch_vc_q <= fetch_vc_d;
    end
  end

  // shared buffer and free list
  assign write_slot = '{poison: rx_flit_i.poison, ftype: rx_flit_i.ftype, data: rx_flit_i.data};

  agr_input_buffer #(
      .Cfg    (Cfg),
      .addr_t (addr_t),
      .count_t(count_t),
      .route_t(head_route_t),
      .slot_t (slot_t)
  ) u_input_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .swap_i         (swap),
      .write_valid_i  (write_valid),
      .write_vc_i     (write_vc),
      .write_head_i   (write_head),
      .write_ftype_i  (rx_flit_i.ftype),
      .write_slot_i   (write_slot),
      .write_route_i  (arrival_info),
      .nonempty_i     (nonempty),
      .write_addr_o   (write_addr),
      .second_i       (second_addr),
      .second_next_o  (second_next),
      .second_ftype_o (second_ftype),
      .fetch_addr_i   (second_addr[fetch_vc_q]),
      .fetch_route_o  (fetched),
      .fetch_reroute_o(fetched_reroute),
      .read_valid_i   (read_valid),
      .read_addr_i    (read_addr),
      .read_slot_o    (read_slot),
      .free_count_o   (free_count),
      .release_o      (releasing)
  );

  // departure, header rewrite, credit return and the event log
  logic [NumVcs-1:0] routed;
  agr_route_t [NumVcs-1:0] head_routes;
  logic [NumVcs-1:0] head_stale;
  logic [NumVcs-1:0] head_window_drain;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      routed[v] = channel_q[v].state == ChanRouted;
      head_routes[v] = channel_q[v].head.route;
      head_stale[v] = channel_q[v].head.stale;
      head_window_drain[v] = channel_q[v].head.window_drain;
    end
  end

  agr_input_depart #(
      .Port      (Port),
      .CountWidth(CountWidth)
  ) u_depart (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grant_i       (grant_i),
      .routed_i      (routed),
      .nonempty_i    (nonempty),
      .route_i       (head_routes),
      .stale_i       (head_stale),
      .window_drain_i(head_window_drain),
      .read_poison_i (read_slot.poison),
      .read_ftype_i  (read_slot.ftype),
      .read_data_i   (read_slot.data),
      .head_write_i  (write_valid && write_head),
      .write_vc_i    (write_vc),
      .arrival_word_i(arrival_word),
      .cut_start_i   (cut_start),
      .consumed_i    (consumed),
      .xbar_o        (xbar_o),
      .rx_freed_o    (rx_freed_o),
      .event_o       (event_o),
      .event_ready_i (event_ready_i),
      .event_lost_o  (event_lost_o),
      .event_due_o   (event_due_o),
      .count_o       (count_o)
  );

  always_comb begin
    poisoned = 1'b0;
    for (int v = 0; v < NumVcs; v++) begin
      poison_o[v] = channel_q[v].poison;
      poisoned |= channel_q[v].poison;
    end
  end

  assign empty_o = free_count == count_t'(Depth) && !poisoned;

  // requests from registered state
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      alloc_req_o[v] = '0;
      // An entry or an escape head still holds the route of the old bank in the cycle of a swap.
      // It does not bid then, because it is read again under the new bank first.
      alloc_req_o[v].valid = channel_q[v].request.valid &&
          !(swap && channel_q[v].request.swap_reread);
      alloc_req_o[v].head = channel_q[v].request.head;
      alloc_req_o[v].tail = channel_q[v].request.tail;
      alloc_req_o[v].held = channel_q[v].request.held;
      alloc_req_o[v].esc_entry = channel_q[v].request.esc_entry && !swap;
      alloc_req_o[v].route = channel_q[v].head.route;
      alloc_req_o[v].out_port = channel_q[v].out_port;
      alloc_req_o[v].out_vc = channel_q[v].out_vc;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  assert property (grant_i.valid |-> grant_i.vc < VcWidth'(NumVcs) && alloc_req_o[grant_i.vc].valid)
  else $error("agr_input_unit: grant to a channel that did not request");

  assert property (grant_i.valid |->
                   grant_i.new_channel == (channel_q[grant_i.vc].state == ChanRouted))
  else $error("agr_input_unit: new_channel does not match the channel state");

  assert property (grant_i.valid && channel_q[grant_i.vc].state == ChanRouted &&
                   !channel_q[grant_i.vc].front_tail |=>
                   channel_q[$past(
      grant_i.vc
  )].out_port == $past(
      grant_i.out_port
  ) && channel_q[$past(
      grant_i.vc
  )].out_vc == $past(
      grant_i.out_vc
  ))
  else $error("agr_input_unit: active channel without the output of its grant");


  assert property (write_valid && write_vc != VcControl |-> write_head == !open_q[write_vc])
  else $error("agr_input_unit: head inside a worm or body outside one");

  assert property (rx_control |-> rx_flit_i.ftype == FlitHeadTail)
  else $error("agr_input_unit: control flit is not a single-flit packet");

  count_t buffered;
  always_comb begin
    buffered = free_count + count_t'(releasing);
    for (int v = 0; v < NumVcs; v++) begin
      buffered += channel_q[v].count;
    end
  end

  assert property (buffered == count_t'(Depth))
  else $error("agr_input_unit: slots lost or duplicated");

  for (genvar v = 0; v < NumVcs; v++) begin : g_channel_assertions
    // the checks read only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    channel_t channel;
    /* verilator lint_on UNUSEDSIGNAL */
    assign channel = channel_q[v];

    assert property (channel.state inside {ChanRouted, ChanReroute} |-> channel.count != '0)
    else $error("agr_input_unit: routed channel without a head");

    assert property (channel.poison && channel.count == '0 |-> channel.state == ChanActive)
    else $error("agr_input_unit: pending poisoned tail without an open worm");

    assert property (channel.state == ChanIdle |-> channel.count == '0)
    else $error("agr_input_unit: idle channel holds flits");

    assert property (channel.request.valid == (channel.state == ChanRouted ||
                     (channel.state == ChanActive && (channel.count != '0 || channel.poison))))
    else $error("agr_input_unit: registered request disagrees with the channel state");

    assert property (channel.nonempty == (channel.count != '0) &&
                     channel.holds_one == (channel.count == 1) &&
                     channel.holds_two == (channel.count == 2) &&
                     channel.holds_three == (channel.count == 3))
    else $error("agr_input_unit: occupancy flags disagree with the count");

    assert property (channel.request.valid |->
                     channel.request.tail == (channel.count == '0 || channel.front_tail))
    else $error("agr_input_unit: registered tail flag disagrees with the queue");

    assert property (channel.request.esc_entry |-> channel.head.route.escape ||
                     channel.head.route.drain || channel.head.route.discard)
    else $error("agr_input_unit: escape entry without the escape route");

    assert property (alloc_req_o[v].esc_entry |-> channel.head.route.epoch ==
                     table_state_i.bank[table_state_i.active_bank].epoch[EpochWidth-1:0])
    else $error("agr_input_unit: escape entry under a table that is not active");

    assert property (swap && channel.state == ChanRouted && escape_hop(
        channel.head.route
    ) |-> !alloc_req_o[v].valid)
    else $error("agr_input_unit: escape head bids on the old bank's route in a swap cycle");

    assert property (reread_q && reread_vc_q == VcWidth'(v) |-> channel.state == ChanReroute)
    else $error("agr_input_unit: table read for a channel that did not wait for one");

    assert property (channel.state == ChanRouted |-> !channel.head.unrouted)
    else $error("agr_input_unit: unrouted head offered to the allocator");

    assert property (!table_active |-> !alloc_req_o[v].valid && channel.state != ChanRouted)
    else $error("agr_input_unit: user flit routed before the first commit");
  end

  // cover points
  logic [NumVcs-1:0] waiting_head;
  logic [NumVcs-1:0] queued_head;
  logic [NumVcs-1:0] port_lost;
  logic [NumVcs-1:0] escape_port_lost;
  logic [NumVcs-1:0] entry_at_swap;
  logic [NumVcs-1:0] entry_reread;
  logic [NumVcs-1:0] escape_at_swap;
  logic [NumVcs-1:0] eject_waiting;
  logic [NumVcs-1:0] static_drained;
  logic [NumVcs-1:0][TimeoutWidth:0] eject_wait_q;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      waiting_head[v] = channel_q[v].state == ChanRouted && !grant_onehot[v];
      queued_head[v] = channel_q[v].state == ChanActive && channel_q[v].front_tail &&
          !channel_q[v].holds_one && grant_onehot[v];
      port_lost[v] = waiting_head[v] && adaptive_hop(channel_q[v].head.route) &&
          |((channel_q[v].head.route.min_ports |
             channel_q[v].head.route.nonmin_ports) & ~live_ports_i);
      // the allocator drains such a head in the same cycle when output 7 is free
      escape_port_lost[v] = channel_q[v].state == ChanRouted && escape_hop(channel_q[v].head.route)
          && !channel_q[v].entering && !live_wide[channel_q[v].head.route.esc_port];
      entry_at_swap[v] = waiting_head[v] && channel_q[v].entering && swap;
      entry_reread[v] = waiting_head[v] && enter_escape[v] && channel_q[v].old_table && !swap;
      escape_at_swap[v] = waiting_head[v] && !channel_q[v].entering &&
          escape_hop(channel_q[v].head.route) && swap;
      eject_waiting[v] = waiting_head[v] && channel_q[v].head.route.eject;
      static_drained[v] = channel_q[v].state == ChanRouted && channel_q[v].head.window_drain &&
          !adaptive_hop(channel_q[v].head.route) && !channel_q[v].head.route.eject;
    end
  end

  // cycles a head routed to eject has waited for its grant, to see it outlast the time-out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eject_wait_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (!eject_waiting[v]) begin
          eject_wait_q[v] <= '0;
        end else if (!eject_wait_q[v][TimeoutWidth]) begin
          eject_wait_q[v] <= eject_wait_q[v] + 1'b1;
        end
      end
    end
  end

  cover_swap_on_expiry :
  cover property (swap && |(enter_escape & ~grant_onehot));
  cover_entry_reread :
  cover property (|entry_reread);
  cover_commit_busy_escape :
  cover property (|entry_at_swap);
  cover_escape_reroute :
  cover property (|escape_at_swap);
  cover_queued_head :
  cover property (|queued_head);
  cover_candidate_down :
  cover property (|port_lost);
  cover_escape_port_down :
  cover property (|escape_port_lost);
  cover_window_drain :
  cover property (|(timeout_drain & ~grant_onehot));
  cover_static_drain :
  cover property (static_window && |static_drained);
  cover_worm_cut :
  cover property (|cut_start);
  cover_escape_fault_window :
  cover property (window_i.open && (|escape_port_lost || write_valid && write_head &&
                  !rx_control && arrival_info.route.escape && arrival_info.route.drain &&
                  !arrival_info.stale));

  for (genvar v = 0; v < NumVcs; v++) begin : g_eject_wait
    cover_eject_wait :
    cover property (eject_wait_q[v] > (TimeoutWidth + 1)'(cfg_i.blocked_timeout));
  end
`endif

endmodule
