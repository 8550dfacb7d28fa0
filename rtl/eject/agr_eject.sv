module agr_eject
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type axis_req_t = agr_axis_req_t,
    parameter type axis_rsp_t = agr_axis_rsp_t
) (
    input  logic                             clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                             valid_i,
    // the eject output has a single channel, so the channel number is not stored
    // verilator lint_off UNUSEDSIGNAL
    input  agr_flit_t                        flit_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             credit_o,
    output axis_req_t                        req_o,
    input  axis_rsp_t                        rsp_i,
    output agr_event_t                       event_o,
    // the log's holding register of this unit is free
    input  logic                             event_ready_i,
    output logic                             event_lost_o,
    output logic       [  NumEventKinds-1:0] event_due_o,
    output logic       [NumNodeCounters-1:0] count_o
);

  localparam int unsigned Depth = Cfg.EjectDepth;
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned FragmentWidth = $clog2(MaxPacketFlits + 1);
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 2);

  typedef struct packed {
    logic                 tail;
    logic [FlitWidth-1:0] data;
  } entry_t;

  typedef struct packed {
    logic                 last;
    agr_node_t            dest;
    logic [FlitWidth-1:0] data;
  } beat_t;

  function automatic logic [AddrWidth-1:0] next_addr(logic [AddrWidth-1:0] addr);
    return (addr == AddrWidth'(Depth - 1)) ? '0 : addr + 1'b1;
  endfunction

  // receive side
  logic [AddrWidth-1:0] write_addr_q;
  logic [AddrWidth-1:0] packet_start_q;
  logic [FragmentWidth-1:0] packet_flits_q;
  logic poisoned_q;
  agr_route_word_t header_q;
  logic in_packet_q;

  logic head_flit;
  logic tail_flit;
  agr_route_word_t header_now;
  logic poisoned_now;
  logic drop_packet;
  logic write;
  logic commit;

  assign head_flit = is_head(flit_i.ftype);
  assign tail_flit = is_tail(flit_i.ftype);
  assign header_now = head_flit ? flit_i.data[RouteWordWidth-1:0] : header_q;
  assign poisoned_now = flit_i.poison || (!head_flit && poisoned_q);
  assign drop_packet = valid_i && tail_flit && poisoned_now;
  assign write = valid_i && !drop_packet;
  assign commit = write && tail_flit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      packet_start_q <= '0;
      packet_flits_q <= '0;
      poisoned_q <= 1'b0;
      header_q <= '0;
      in_packet_q <= 1'b0;
    end else if (valid_i) begin
      header_q <= header_now;
      poisoned_q <= poisoned_now;
      in_packet_q <= !tail_flit;
      if (drop_packet) begin
        write_addr_q   <= packet_start_q;
        packet_flits_q <= '0;
      end else if (commit) begin
        write_addr_q   <= next_addr(write_addr_q);
        packet_start_q <= next_addr(write_addr_q);
        packet_flits_q <= '0;
      end else begin
        write_addr_q   <= next_addr(write_addr_q);
        packet_flits_q <= packet_flits_q + 1'b1;
      end
    end
  end

  // buffer
  logic read;
  logic [AddrWidth-1:0] read_addr_q;
  entry_t read_entry;

  agr_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(entry_t))
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(write_addr_q),
      .wdata_i({tail_flit, flit_i.data}),
      .re_i   (read),
      .raddr_i(read_addr_q),
      .rdata_o(read_entry)
  );

  // occupancy, whole packets and credits
  logic [CountWidth-1:0] used_q;
  logic [CountWidth-1:0] whole_q;
  logic [CountWidth-1:0] owed_q;
  logic [CountWidth-1:0] dropped_slots;
  logic pop;

  assign dropped_slots = drop_packet ? CountWidth'(packet_flits_q) + 1'b1 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q  <= '0;
      whole_q <= '0;
      owed_q  <= '0;
    end else begin
      used_q <= used_q + CountWidth'(write) - CountWidth'(read) -
          (drop_packet ? CountWidth'(packet_flits_q) : '0);
      whole_q <= whole_q + (commit ? CountWidth'(packet_flits_q) + 1'b1 : '0) - CountWidth'(read);
      owed_q <= owed_q + dropped_slots + CountWidth'(pop) - CountWidth'(credit_o);
    end
  end

  // a slot is freed when its beat is taken, so the output queue counts against the buffer's
  // credit. A discarded packet frees several slots at once, and their credits leave one per cycle
  assign credit_o = owed_q != '0;

  // output queue, sized so that reads issued from registered state keep one beat per cycle
  beat_t [OutDepth-1:0] out_q;
  logic [OutCountWidth-1:0] out_count_q;
  logic read_pending_q;
  logic at_head_q;
  agr_node_t source_q;
  // only the source field of the routing word is needed here
  // verilator lint_off UNUSEDSIGNAL
  agr_route_word_t read_word;
  // verilator lint_on UNUSEDSIGNAL
  agr_node_t read_source;
  logic push;
  beat_t push_beat;

  assign read = whole_q != '0 &&
      (out_count_q + OutCountWidth'(read_pending_q) < OutCountWidth'(OutDepth));
  assign pop = req_o.tvalid && rsp_i.tready;
  assign push = read_pending_q;

  assign read_word = read_entry.data[RouteWordWidth-1:0];
  assign read_source = at_head_q ? read_word.src : source_q;
  assign push_beat = '{last: read_entry.tail, dest: read_source, data: read_entry.data};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_addr_q <= '0;
      read_pending_q <= 1'b0;
      at_head_q <= 1'b1;
      source_q <= '0;
    end else begin
      read_pending_q <= read;
      if (read) begin
        read_addr_q <= next_addr(read_addr_q);
      end
      if (push) begin
        at_head_q <= read_entry.tail;
        source_q  <= read_source;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      out_count_q <= '0;
    end else begin
      for (int unsigned k = 0; k < OutDepth; k++) begin
        if (pop) begin
          if (push && OutCountWidth'(k) == out_count_q - 1'b1) begin
            out_q[k] <= push_beat;
          end else if (k < OutDepth - 1) begin
            out_q[k] <= out_q[k+1];
          end
        end else if (push && OutCountWidth'(k) == out_count_q) begin
          out_q[k] <= push_beat;
        end
      end
      out_count_q <= out_count_q + OutCountWidth'(push) - OutCountWidth'(pop);
    end
  end

  always_comb begin
    req_o = '0;
    req_o.tvalid = out_count_q != '0;
    req_o.tdata = out_q[0].data;
    req_o.tlast = out_q[0].last;
    req_o.tdest = out_q[0].dest;
  end

  // poison drops wait for the log
  agr_event_t drop_entry;
  logic drop_lost;
  // nothing ranks below a poison drop
  // verilator lint_off UNUSEDSIGNAL
  logic fill_take;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    drop_entry = '0;
    drop_entry.valid = 1'b1;
    drop_entry.kind = EventPoisonDrop;
    drop_entry.port = PortNode;
    drop_entry.epoch = agr_epoch_t'(header_now.epoch);
    drop_entry.info = 7'(packet_flits_q) + 7'd1;
    drop_entry.header = header_now;
  end

  agr_event_queue #(
      .Depth(4)
  ) u_events (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (drop_packet),
      .entry_i      (drop_entry),
      .fill_valid_i (1'b0),
      .fill_entry_i ('0),
      .fill_take_o  (fill_take),
      .event_o      (event_o),
      .event_ready_i(event_ready_i),
      .lost_o       (drop_lost)
  );

  // lost entries, kinds that fell due and counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_lost_o <= 1'b0;
      event_due_o <= '0;
      count_o <= '0;
    end else begin
      event_lost_o <= drop_lost;
      event_due_o <= '0;
      event_due_o[EventPoisonDrop] <= drop_packet;
      count_o <= '0;
      count_o[NodeCountEjected] <= pop && req_o.tlast;
      count_o[NodeCountPoisonDrop] <= drop_packet;
    end
  end

  // assertions
  initial begin
    assert (Depth >= MaxPacketFlits)
    else $fatal(1, "agr_eject: the buffer must hold a whole packet");
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (write |-> used_q < CountWidth'(Depth))
  else $error("agr_eject: flit arrived without credit");

  assert property (valid_i |-> head_flit == !in_packet_q)
  else $error("agr_eject: head and tail out of order");

  assert property (valid_i && !tail_flit |-> packet_flits_q < FragmentWidth'(MaxPacketFlits - 1))
  else $error("agr_eject: packet longer than the largest one");

  assert property (whole_q <= used_q);
  assert property (used_q + owed_q + CountWidth'(read_pending_q) + CountWidth'(out_count_q) <=
                   CountWidth'(Depth))
  else $error("agr_eject: more flits held than the buffer's credit");

  assert property (req_o.tvalid && !rsp_i.tready |=> req_o.tvalid && $stable(req_o))
  else $error("agr_eject: beat changed before it was taken");
`endif

endmodule
