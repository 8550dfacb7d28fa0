module agr_inject
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type axis_req_t = agr_axis_req_t,
    parameter type axis_rsp_t = agr_axis_rsp_t
) (
    input  logic                                   clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input  logic                                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  agr_csr_cfg_t                           cfg_i,
    input  axis_req_t                              req_i,
    output axis_rsp_t                              rsp_o,
    input  logic                                   enable_i,
    // the pending epoch is the controller's own
    // verilator lint_off UNUSEDSIGNAL
    input  agr_window_t                            window_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                   reinject_valid_i,
    input  agr_flit_t                              reinject_flit_i,
    output logic                                   reinject_ready_o,
    input  logic             [  NumTorusPorts-1:0] live_ports_i,
    output agr_table_read_t                        table_read_o,
    input  agr_table_entry_t [                1:0] table_entry_i,
    input  agr_table_state_t                       table_state_i,
    output agr_alloc_req_t                         alloc_req_o,
    input  agr_grant_t                             grant_i,
    output agr_xbar_in_t                           xbar_o,
    output agr_event_t                             event_o,
    output logic             [NumNodeCounters-1:0] count_o
);

  localparam int unsigned Depth = Cfg.InjectDepth;
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned HeadDepth = 3;
  localparam int unsigned HeadCountWidth = $clog2(HeadDepth + 2);
  localparam logic [LengthWidth-1:0] LongestFrame = LengthWidth'(MaxPacketFlits);
  localparam logic [LengthWidth-1:0] OneFlit = 1;
  localparam int unsigned ReinjectDepth = 16;
  localparam logic [VcWidth-1:0] DiscardVc = 1;

  // reasons in the info field of a dropped frame's event
  localparam logic [6:0] DropOutOfRange = 7'd0;
  localparam logic [6:0] DropTooLong = 7'd1;

  typedef struct packed {
    agr_node_t              dst;
    agr_node_t              src;
    logic [LengthWidth-1:0] length;
    logic                   reinjected;
  } packet_t;

  // current is cleared by a commit, after which the route is not the active table's
  typedef struct packed {
    packet_t    packet;
    agr_route_t route;
    logic       current;
  } head_t;

  function automatic logic [AddrWidth-1:0] next_addr(logic [AddrWidth-1:0] addr);
    return (addr == AddrWidth'(Depth - 1)) ? '0 : addr + 1'b1;
  endfunction

  // ports open one cycle after reset
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // window gating of new frames, taken from a register so that tready stays registered
  logic window_open_q;
  agr_protocol_e window_protocol_q;
  logic stopped;
  logic limited;
  logic token;
  logic take_token;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_open_q <= 1'b0;
      window_protocol_q <= ProtocolStatic;
    end else begin
      window_open_q <= window_i.open;
      window_protocol_q <= window_i.protocol;
    end
  end

  assign stopped = window_open_q && window_protocol_q == ProtocolStatic;
  assign limited = window_open_q && window_protocol_q == ProtocolThrottle;

  agr_inject_throttle u_throttle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rate_i (cfg_i.throttle_rate),
      .burst_i(cfg_i.throttle_burst),
      .limit_i(limited),
      .take_i (take_token),
      .token_o(token)
  );

  // framing
  logic [AddrWidth-1:0] write_addr_q;
  logic [AddrWidth-1:0] frame_start_q;
  logic [LengthWidth-1:0] beats_q;
  logic in_frame_q;
  logic dropping_q;
  logic too_long_q;
  agr_node_t frame_dst_q;
  logic [CountWidth-1:0] used_q;
  logic drop_pending_q;

  logic beat;
  logic first;
  agr_node_t dst;
  logic out_of_range;
  logic drop_beat;
  logic too_long_now;
  logic write;
  logic rollback;
  logic commit;
  logic drop_frame;
  logic [LengthWidth-1:0] beats_now;
  logic grant;
  logic buffer_grant;

  // a frame in progress is always finished, a new one needs a committed table, a token and no
  // static window
  logic table_active;

  assign table_active = table_state_i.committed;
  assign rsp_o.tready = open_q && !drop_pending_q &&
      (used_q < CountWidth'(Depth) || dropping_q || beats_q == LongestFrame) &&
      (in_frame_q || (!stopped && token && table_active));
  assign beat = req_i.tvalid && rsp_o.tready;

  assign first = !in_frame_q;
  assign take_token = beat && first;
  assign dst = first ? agr_node_t'(req_i.tdest) : frame_dst_q;
  assign out_of_range = dst.x > cfg_i.dim_last.x || dst.y > cfg_i.dim_last.y ||
      dst.z > cfg_i.dim_last.z;
  assign drop_beat = first ? out_of_range : dropping_q;
  assign too_long_now = !drop_beat && beats_q == LongestFrame;

  assign write = beat && !drop_beat && !too_long_now;
  assign rollback = beat && too_long_now;
  assign commit = write && req_i.tlast;
  assign drop_frame = beat && req_i.tlast && (drop_beat || too_long_now);
  assign beats_now = (beats_q == '1) ? beats_q : beats_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      frame_start_q <= '0;
      beats_q <= '0;
      in_frame_q <= 1'b0;
      dropping_q <= 1'b0;
      too_long_q <= 1'b0;
      frame_dst_q <= '0;
    end else if (beat) begin
      in_frame_q <= !req_i.tlast;
      beats_q <= req_i.tlast ? '0 : beats_now;
      if (first) begin
        frame_dst_q <= dst;
      end
      if (req_i.tlast) begin
        dropping_q <= 1'b0;
        too_long_q <= 1'b0;
      end else if (drop_beat || too_long_now) begin
        dropping_q <= 1'b1;
        too_long_q <= too_long_q || too_long_now;
      end
      if (rollback) begin
        write_addr_q <= frame_start_q;
      end else if (write) begin
        write_addr_q <= next_addr(write_addr_q);
        if (req_i.tlast) begin
          frame_start_q <= next_addr(write_addr_q);
        end
      end
    end
  end

  // the grant comes late from the allocators, so it only selects
  logic [CountWidth-1:0] used_kept;

  assign used_kept = used_q + CountWidth'(write) - (rollback ? CountWidth'(beats_q) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= buffer_grant ? used_kept - CountWidth'(1) : used_kept;
    end
  end

  // whole packets waiting for a route
  packet_t framed;
  packet_t waiting;
  logic [CountWidth-1:0] packet_count_q;
  logic lookup;
  logic reinject_take;

  assign framed = '{dst: dst, src: cfg_i.node, length: beats_now, reinjected: 1'b0};

  agr_inject_packets #(
      .Depth   (Depth),
      .packet_t(packet_t)
  ) u_packets (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .push_i  (commit),
      .packet_i(framed),
      .pop_i   (lookup),
      .packet_o(waiting),
      .count_o (packet_count_q)
  );

  // drained packets waiting for reinjection
  logic reinject_read;
  logic reinject_reading;
  logic reinject_packet_valid;
  agr_node_t reinject_dst;
  agr_node_t reinject_src;
  logic [LengthWidth-1:0] reinject_length;
  logic [FlitWidth-1:0] reinject_data;
  packet_t reinjected;

  agr_inject_reinject #(
      .Depth(ReinjectDepth)
  ) u_reinject (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .window_open_i (window_i.open),
      .valid_i       (reinject_valid_i),
      .flit_i        (reinject_flit_i),
      .ready_o       (reinject_ready_o),
      .packet_valid_o(reinject_packet_valid),
      .dst_o         (reinject_dst),
      .src_o         (reinject_src),
      .length_o      (reinject_length),
      .take_i        (reinject_take),
      .read_enable_i (reinject_reading),
      .read_next_i   (reinject_read),
      .read_data_o   (reinject_data)
  );

  assign reinjected = '{
          dst: reinject_dst,
          src: reinject_src,
          length: reinject_length,
          reinjected: 1'b1
      };

  // table read, then route compute one cycle later
  head_t [HeadDepth-1:0] heads_q;
  head_t [HeadDepth-1:0] heads_kept;
  head_t [HeadDepth-1:0] heads_d;
  head_t arriving;
  logic [HeadCountWidth-1:0] head_count_q;
  logic routing_q;
  logic rerouting_q;
  packet_t routing_packet_q;
  agr_route_word_t stamp;
  agr_route_t route;
  logic unreachable;
  logic stale;
  logic room;
  logic reinject_waiting;
  logic new_turn_q;
  logic reread;
  head_t front;

  // new and drained packets take turns at packet boundaries, drained ones only between windows
  assign room = head_count_q + HeadCountWidth'(routing_q) < HeadCountWidth'(HeadDepth);
  assign reinject_waiting = reinject_packet_valid && !window_i.open;

  assign lookup = packet_count_q != '0 && enable_i &&
      room && !reread && (!reinject_waiting || new_turn_q);
  assign reinject_take = reinject_waiting && enable_i && room && !reread &&
      (packet_count_q == '0 || !new_turn_q);

  always_comb begin
    table_read_o = '0;
    table_read_o.valid = lookup || reinject_take || reread;
    if (reread) begin
      table_read_o.index = front.packet.dst;
    end else if (lookup) begin
      table_read_o.index = waiting.dst;
    end else if (reinject_take) begin
      table_read_o.index = reinjected.dst;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      routing_q <= 1'b0;
      rerouting_q <= 1'b0;
      routing_packet_q <= '0;
      new_turn_q <= 1'b1;
    end else begin
      routing_q   <= lookup || reinject_take;
      rerouting_q <= reread;
      if (reread) begin
        routing_packet_q <= front.packet;
      end else if (lookup) begin
        routing_packet_q <= waiting;
      end else if (reinject_take) begin
        routing_packet_q <= reinjected;
      end
      if (lookup) begin
        new_turn_q <= 1'b0;
      end else if (reinject_take) begin
        new_turn_q <= 1'b1;
      end
    end
  end

  // the epoch is stamped in the cycle the route is computed
  always_comb begin
    stamp = '0;
    stamp.dst = routing_packet_q.dst;
    stamp.src = routing_packet_q.src;
    stamp.length = routing_packet_q.length;
    stamp.epoch = table_state_i.bank[table_state_i.active_bank].epoch[EpochWidth-1:0];
  end

  agr_route_compute u_route (
      .cfg_i        (cfg_i),
      .in_port_i    (PortWidth'(PortNode)),
      .live_ports_i (live_ports_i),
      .word_i       (stamp),
      .entry_i      (table_entry_i),
      .table_state_i(table_state_i),
      .route_o      (route),
      .unreachable_o(unreachable),
      .stale_o      (stale)
  );

  // routed heads in order, the oldest in entry 0
  logic pop_head;

  assign arriving = '{packet: routing_packet_q, route: route, current: 1'b1};

  always_comb begin
    heads_kept = heads_q;
    for (int unsigned k = 0; k < HeadDepth; k++) begin
      if (table_state_i.swap) begin
        heads_kept[k].current = 1'b0;
      end
    end
    if (rerouting_q) begin
      heads_kept[0].route   = route;
      heads_kept[0].current = 1'b1;
    end

    heads_d = heads_kept;
    for (int unsigned k = 0; k < HeadDepth; k++) begin
      if (pop_head) begin
        if (routing_q && HeadCountWidth'(k) == head_count_q - 1'b1) begin
          heads_d[k] = arriving;
        end else if (k < HeadDepth - 1) begin
          heads_d[k] = heads_kept[k+1];
        end
      end else if (routing_q && HeadCountWidth'(k) == head_count_q) begin
        heads_d[k] = arriving;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heads_q <= '0;
      head_count_q <= '0;
    end else begin
      heads_q <= heads_d;
      head_count_q <= head_count_q + HeadCountWidth'(routing_q) - HeadCountWidth'(pop_head);
    end
  end

  // the channel towards the allocators
  logic [TimeoutWidth-1:0] blocked_q;
  logic [TimeoutWidth-1:0] blocked_d;
  logic [TimeoutWidth-1:0] blocked_kept;
  logic expired_kept;
  logic [NumPorts-1:0] live_wide;
  logic to_torus;
  logic expired_q;
  logic escape_ready;
  logic rerouting;
  logic front_current;
  logic active_q;
  logic active_reinjected_q;
  logic [LengthWidth-1:0] remaining_q;
  logic [PortWidth-1:0] out_port_q;
  logic [VcWidth-1:0] out_vc_q;
  agr_route_t active_route_q;
  logic [AddrWidth-1:0] read_addr_q;
  logic head_ready;
  logic from_reinject;

  assign front = heads_q[0];
  assign head_ready = head_count_q != '0;
  assign grant = grant_i.valid;
  assign pop_head = grant && !active_q;
  assign from_reinject = active_q ? active_reinjected_q : front.packet.reinjected;
  assign buffer_grant = grant && !from_reinject;
  assign reinject_read = grant && from_reinject;
  assign reinject_reading = (active_q || head_ready) && from_reinject;

  always_comb begin
    alloc_req_o = '0;
    alloc_req_o.valid = active_q || (head_ready && enable_i && !rerouting);
    alloc_req_o.head = !active_q;
    alloc_req_o.esc_entry = !active_q && escape_ready;
    alloc_req_o.tail = active_q ? remaining_q == OneFlit : front.packet.length == OneFlit;
    alloc_req_o.held = active_q;
    alloc_req_o.route = active_q ? active_route_q : front.route;
    alloc_req_o.out_port = out_port_q;
    alloc_req_o.out_vc = out_vc_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      active_reinjected_q <= 1'b0;
      remaining_q <= '0;
      out_port_q <= '0;
      out_vc_q <= '0;
      active_route_q <= '0;
      read_addr_q <= '0;
    end else if (grant) begin
      if (!from_reinject) begin
        read_addr_q <= next_addr(read_addr_q);
      end
      if (!active_q) begin
        active_q <= front.packet.length != OneFlit;
        active_reinjected_q <= front.packet.reinjected;
        remaining_q <= front.packet.length - 1'b1;
        out_port_q <= grant_i.out_port;
        out_vc_q <= grant_i.out_vc;
        active_route_q <= front.route;
      end else begin
        active_q <= remaining_q != OneFlit;
        remaining_q <= remaining_q - 1'b1;
      end
    end
  end

  // blocked timer of the front head
  assign live_wide = {2'b00, live_ports_i};
  assign to_torus = head_ready && !active_q && enable_i &&
      !(front.route.eject || front.route.discard || front.route.drain);
  assign blocked_kept = expired_q ? blocked_q : blocked_q + 1'b1;
  assign expired_kept = to_torus && blocked_kept >= cfg_i.blocked_timeout;
  assign blocked_d = (pop_head || !to_torus) ? '0 : blocked_kept;
  assign rerouting = reread || rerouting_q;

  // the table state shows the new bank in the cycle of the swap, before the flags are cleared
  assign front_current = front.current && !table_state_i.swap;

  // the compare is made a cycle early so that the request to the allocator starts from a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= '0;
      expired_q <= 1'b0;
    end else begin
      blocked_q <= blocked_d;
      expired_q <= expired_kept && !pop_head;
    end
  end

  // Escape entry waits for the end of a window, and a head whose escape port is down keeps
  // bidding for its adaptive ports. Neither is drained here, because a drained packet would
  // come back through this input, which a full drain buffer must never block.
  assign reread = expired_q && to_torus && !window_i.open && !front_current && !rerouting_q;
  assign escape_ready = expired_q && to_torus && !window_i.open && front_current &&
      front.route.esc_valid && live_wide[front.route.esc_port];

  // Buffer, read speculatively at the front flit so the grant only moves the pointer. The read
  // is held off while a drained packet is at the front, because the pointer then rests on the
  // slot the next new frame writes.
  logic [FlitWidth-1:0] read_data;
  logic buffer_reading;

  assign buffer_reading = (active_q || head_ready) && !from_reinject;

  agr_ram_1r1w #(
      .Depth(Depth),
      .Width(FlitWidth)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(write_addr_q),
      .wdata_i(req_i.tdata),
      .re_i   (buffer_reading),
      .raddr_i(read_addr_q),
      .rdata_o(read_data)
  );

  // crossbar stage with the routing word written into the head
  logic send_valid_q;
  logic send_head_q;
  logic send_discard_q;
  logic send_reinjected_q;
  logic discarding;
  logic [PortWidth-1:0] send_port_q;
  logic [VcWidth-1:0] send_vc_q;
  agr_flit_type_e send_type_q;
  agr_route_word_t send_word_q;
  agr_route_word_t head_word;
  logic send_tail;

  always_comb begin
    head_word = '0;
    head_word.dst = front.packet.dst;
    head_word.src = front.packet.src;
    head_word.length = front.packet.length;
    head_word.epoch = front.route.epoch;
    head_word.misroute = MisrouteWidth'(grant_i.nonminimal);
    head_word.escape = grant_i.out_port < PortWidth'(NumTorusPorts) && grant_i.out_vc == VcEscape;
    head_word.phase_down = grant_i.phase_down;
    head_word.reinjected = front.packet.reinjected;
  end

  assign send_tail  = active_q ? remaining_q == OneFlit : front.packet.length == OneFlit;
  assign discarding = active_q ? active_route_q.discard : front.route.discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q <= 1'b0;
      send_head_q <= 1'b0;
      send_discard_q <= 1'b0;
      send_reinjected_q <= 1'b0;
      send_port_q <= '0;
      send_vc_q <= '0;
      send_type_q <= FlitBody;
      send_word_q <= '0;
    end else begin
      send_valid_q <= grant;
      if (grant) begin
        send_head_q <= !active_q;
        send_discard_q <= front.route.discard;
        send_reinjected_q <= from_reinject;
        send_port_q <= active_q ? out_port_q : grant_i.out_port;
        send_vc_q <= discarding ? DiscardVc : grant_i.out_vc;
        send_type_q <= agr_flit_type_e'({send_tail, !active_q});
        send_word_q <= head_word;
      end
    end
  end

  always_comb begin
    xbar_o = '0;
    if (send_valid_q) begin
      xbar_o.valid = 1'b1;
      xbar_o.out_port = send_port_q;
      xbar_o.flit.ftype = send_type_q;
      xbar_o.flit.vc = send_vc_q;
      xbar_o.flit.data = send_reinjected_q ? reinject_data : read_data;
      if (send_head_q) begin
        xbar_o.flit.data[RouteWordWidth-1:0] = send_word_q;
      end
    end
  end

  // log and counters, a discard on the drain output before a dropped frame
  logic departure;
  agr_route_word_t drop_header_q;
  logic [6:0] drop_reason_q;

  assign departure = send_valid_q && send_head_q && send_discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_pending_q <= 1'b0;
      drop_header_q  <= '0;
      drop_reason_q  <= '0;
    end else if (drop_frame) begin
      drop_pending_q <= 1'b1;
      drop_header_q  <= '{dst: dst, src: cfg_i.node, length: beats_now, default: '0};
      drop_reason_q  <= (too_long_q || too_long_now) ? DropTooLong : DropOutOfRange;
    end else if (!departure) begin
      drop_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_o <= '0;
      count_o <= '0;
    end else begin
      event_o <= '0;
      if (departure) begin
        event_o.valid  <= 1'b1;
        event_o.kind   <= EventUnreachable;
        event_o.port   <= PortNode;
        event_o.epoch  <= agr_epoch_t'(send_word_q.epoch);
        event_o.header <= send_word_q;
      end else if (drop_pending_q) begin
        event_o.valid  <= 1'b1;
        event_o.kind   <= EventRangeDrop;
        event_o.port   <= PortNode;
        event_o.info   <= drop_reason_q;
        event_o.header <= drop_header_q;
      end
      count_o <= '0;
      count_o[NodeCountInjected] <= commit;
      count_o[NodeCountRangeDrop] <= drop_frame;
      count_o[NodeCountUnreachable] <= departure;
    end
  end

  // assertions
  initial begin
    assert (Depth >= MaxPacketFlits)
    else $fatal(1, "agr_inject: the buffer must hold a whole packet");
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (grant |-> alloc_req_o.valid && grant_i.vc == '0)
  else $error("agr_inject: grant without a request");

  assert property (grant |-> grant_i.new_channel == !active_q)
  else $error("agr_inject: new_channel does not match the channel state");

  assert property (grant && active_q |-> grant_i.out_port == out_port_q &&
                   grant_i.out_vc == out_vc_q)
  else $error("agr_inject: body flit granted a different output channel");

  assert property (routing_q || rerouting_q |-> unreachable == route.discard && !stale)
  else $error("agr_inject: a packet was drained at route compute");

  assert property (alloc_req_o.valid && alloc_req_o.head |-> !alloc_req_o.route.drain)
  else $error("agr_inject: head bids for the drain output");

  assert property (pop_head && grant_i.out_port == PortService |-> front.route.discard)
  else $error("agr_inject: packet sent to the drain output without being discarded");

  assert property (alloc_req_o.esc_entry |-> live_wide[alloc_req_o.route.esc_port] &&
                   alloc_req_o.route.esc_valid && !window_i.open)
  else $error("agr_inject: escape entry without a live escape port or inside a window");

  assert property (alloc_req_o.esc_entry |->
                   alloc_req_o.route.bank == table_state_i.active_bank && alloc_req_o.route.epoch ==
                   table_state_i.bank[table_state_i.active_bank].epoch[EpochWidth-1:0])
  else $error("agr_inject: escape entry under a table that is not active");

  assert property (rerouting_q |-> !pop_head && head_ready)
  else $error("agr_inject: front head left while its route was read again");

  assert property (take_token |-> token && !stopped)
  else $error("agr_inject: frame started while new injection was held");

  assert property (!table_active |-> !take_token && !alloc_req_o.valid)
  else $error("agr_inject: packet injected before the first commit");

  assert property (reinject_take |-> !lookup)
  else $error("agr_inject: two packets routed in one cycle");

  assert property ((routing_q || rerouting_q) && table_state_i.bank[table_state_i.active_bank].state == BankActive
                   |-> !$isunknown(
      table_entry_i[table_state_i.active_bank]
  ))
  else $error("agr_inject: table entry unknown at route compute");

  assert property (write |-> used_q < CountWidth'(Depth))
  else $error("agr_inject: buffer overflow");

  assert property (buffer_reading |-> used_q != '0)
  else $error("agr_inject: new-packet buffer read while empty");

  assert property (pop_head |-> head_count_q != '0);

  assert property (req_i.tvalid && !rsp_o.tready |=> req_i.tvalid)
  else $error("agr_inject: source withdrew a beat before it was taken");

  // cover points
  cover_inject_swap_on_expiry :
  cover property (table_state_i.swap && expired_q && !$past(expired_q) && to_torus);
  cover_inject_escape_entry :
  cover property (grant && alloc_req_o.esc_entry);
  cover_inject_discard :
  cover property (pop_head && grant_i.out_port == PortService);
  cover_static_stop :
  cover property (stopped && req_i.tvalid && first && open_q && !drop_pending_q);
  cover_reinject_alternate :
  cover property (reinject_take && packet_count_q != '0);
  cover_new_over_drained :
  cover property (lookup && reinject_waiting);
`endif

endmodule
