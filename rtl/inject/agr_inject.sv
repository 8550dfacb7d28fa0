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

  // reasons in the info field of a dropped frame's event
  localparam logic [6:0] DropOutOfRange = 7'd0;
  localparam logic [6:0] DropTooLong = 7'd1;

  typedef struct packed {
    agr_node_t              dst;
    logic [LengthWidth-1:0] length;
  } packet_t;

  typedef struct packed {
    packet_t    packet;
    agr_route_t route;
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

  assign rsp_o.tready = open_q && !drop_pending_q &&
      (used_q < CountWidth'(Depth) || dropping_q || beats_q == LongestFrame);
  assign beat = req_i.tvalid && rsp_o.tready;

  assign first = !in_frame_q;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_q + CountWidth'(write) - CountWidth'(grant) -
          (rollback ? CountWidth'(beats_q) : '0);
    end
  end

  // whole packets waiting for a route
  packet_t packets_q[Depth];
  logic [AddrWidth-1:0] packet_write_q;
  logic [AddrWidth-1:0] packet_read_q;
  logic [CountWidth-1:0] packet_count_q;
  packet_t waiting;
  logic lookup;

  assign waiting = packets_q[packet_read_q];

  always_ff @(posedge clk_i) begin
    if (commit) begin
      packets_q[packet_write_q] <= '{dst: dst, length: beats_now};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_write_q <= '0;
      packet_read_q  <= '0;
      packet_count_q <= '0;
    end else begin
      if (commit) begin
        packet_write_q <= next_addr(packet_write_q);
      end
      if (lookup) begin
        packet_read_q <= next_addr(packet_read_q);
      end
      packet_count_q <= packet_count_q + CountWidth'(commit) - CountWidth'(lookup);
    end
  end

  // table read, then route compute one cycle later
  head_t [HeadDepth-1:0] heads_q;
  logic [HeadCountWidth-1:0] head_count_q;
  logic routing_q;
  packet_t routing_packet_q;
  agr_route_word_t stamp;
  agr_route_t route;
  logic unreachable;
  logic stale;

  assign lookup = packet_count_q != '0 && enable_i &&
      (head_count_q + HeadCountWidth'(routing_q) < HeadCountWidth'(HeadDepth));
  assign table_read_o = '{valid: lookup, index: lookup ? waiting.dst : '0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      routing_q <= 1'b0;
      routing_packet_q <= '0;
    end else begin
      routing_q <= lookup;
      if (lookup) begin
        routing_packet_q <= waiting;
      end
    end
  end

  // the epoch is stamped in the cycle the route is computed
  always_comb begin
    stamp = '0;
    stamp.dst = routing_packet_q.dst;
    stamp.src = cfg_i.node;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heads_q <= '0;
      head_count_q <= '0;
    end else begin
      for (int unsigned k = 0; k < HeadDepth; k++) begin
        if (pop_head) begin
          if (routing_q && HeadCountWidth'(k) == head_count_q - 1'b1) begin
            heads_q[k] <= '{packet: routing_packet_q, route: route};
          end else if (k < HeadDepth - 1) begin
            heads_q[k] <= heads_q[k+1];
          end
        end else if (routing_q && HeadCountWidth'(k) == head_count_q) begin
          heads_q[k] <= '{packet: routing_packet_q, route: route};
        end
      end
      head_count_q <= head_count_q + HeadCountWidth'(routing_q) - HeadCountWidth'(pop_head);
    end
  end

  // the channel towards the allocators
  logic active_q;
  logic [LengthWidth-1:0] remaining_q;
  logic [PortWidth-1:0] out_port_q;
  logic [VcWidth-1:0] out_vc_q;
  agr_route_t active_route_q;
  logic [AddrWidth-1:0] read_addr_q;
  logic head_ready;
  head_t front;

  assign front = heads_q[0];
  assign head_ready = head_count_q != '0;
  assign grant = grant_i.valid;
  assign pop_head = grant && !active_q;

  always_comb begin
    alloc_req_o = '0;
    alloc_req_o.valid = active_q || (head_ready && enable_i);
    alloc_req_o.head = !active_q;
    alloc_req_o.tail = active_q ? remaining_q == OneFlit : front.packet.length == OneFlit;
    alloc_req_o.held = active_q;
    alloc_req_o.route = active_q ? active_route_q : front.route;
    alloc_req_o.out_port = out_port_q;
    alloc_req_o.out_vc = out_vc_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      remaining_q <= '0;
      out_port_q <= '0;
      out_vc_q <= '0;
      active_route_q <= '0;
      read_addr_q <= '0;
    end else if (grant) begin
      read_addr_q <= next_addr(read_addr_q);
      if (!active_q) begin
        active_q <= front.packet.length != OneFlit;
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

  // buffer, read speculatively at the front flit so the grant only moves the pointer
  logic [FlitWidth-1:0] read_data;

  agr_ram_1r1w #(
      .Depth(Depth),
      .Width(FlitWidth)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (write),
      .waddr_i(write_addr_q),
      .wdata_i(req_i.tdata),
      .re_i   (active_q || head_ready),
      .raddr_i(read_addr_q),
      .rdata_o(read_data)
  );

  // crossbar stage with the routing word written into the head
  logic send_valid_q;
  logic send_head_q;
  logic send_discard_q;
  logic send_drain_q;
  logic [PortWidth-1:0] send_port_q;
  logic [VcWidth-1:0] send_vc_q;
  agr_flit_type_e send_type_q;
  agr_route_word_t send_word_q;
  agr_route_word_t head_word;
  logic send_tail;

  always_comb begin
    head_word = '0;
    head_word.dst = front.packet.dst;
    head_word.src = cfg_i.node;
    head_word.length = front.packet.length;
    head_word.epoch = front.route.epoch;
    head_word.misroute = MisrouteWidth'(grant_i.nonminimal);
    head_word.escape = grant_i.out_port < PortWidth'(NumTorusPorts) && grant_i.out_vc == VcEscape;
    head_word.phase_down = grant_i.phase_down;
  end

  assign send_tail = active_q ? remaining_q == OneFlit : front.packet.length == OneFlit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q <= 1'b0;
      send_head_q <= 1'b0;
      send_discard_q <= 1'b0;
      send_drain_q <= 1'b0;
      send_port_q <= '0;
      send_vc_q <= '0;
      send_type_q <= FlitBody;
      send_word_q <= '0;
    end else begin
      send_valid_q <= grant;
      if (grant) begin
        send_head_q <= !active_q;
        send_discard_q <= front.route.discard;
        send_drain_q <= front.route.drain;
        send_port_q <= active_q ? out_port_q : grant_i.out_port;
        send_vc_q <= grant_i.out_vc;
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
      xbar_o.flit.data = read_data;
      if (send_head_q) begin
        xbar_o.flit.data[RouteWordWidth-1:0] = send_word_q;
      end
    end
  end

  // log and counters, a departure to the drain output before a dropped frame
  logic departure;
  agr_route_word_t drop_header_q;
  logic [6:0] drop_reason_q;

  assign departure = send_valid_q && send_head_q && (send_discard_q || send_drain_q);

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
        event_o.kind   <= send_discard_q ? EventUnreachable : EventDrain;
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
      count_o[NodeCountUnreachable] <= departure && send_discard_q;
      count_o[NodeCountDrained] <= departure && !send_discard_q;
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

  assert property (routing_q |-> unreachable == route.discard && !stale)
  else $error("agr_inject: a new packet was drained at route compute");

  assert property (routing_q && table_state_i.bank[table_state_i.active_bank].state == BankActive
                   |-> !$isunknown(
      table_entry_i[table_state_i.active_bank]
  ))
  else $error("agr_inject: table entry unknown at route compute");

  assert property (write |-> used_q < CountWidth'(Depth))
  else $error("agr_inject: buffer overflow");

  assert property (packet_count_q <= CountWidth'(Depth));
  assert property (pop_head |-> head_count_q != '0);

  assert property (req_i.tvalid && !rsp_o.tready |=> req_i.tvalid)
  else $error("agr_inject: source withdrew a beat before it was taken");
`endif

endmodule
