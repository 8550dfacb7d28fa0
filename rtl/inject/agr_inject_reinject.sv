module agr_inject_reinject
  import agr_pkg::*;
#(
    parameter int unsigned Depth = 16
) (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                        window_open_i,
    input  logic                        valid_i,
    // drained flits come one packet after another, so their channel is not read
    // verilator lint_off UNUSEDSIGNAL
    input  agr_flit_t                   flit_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        ready_o,
    output logic                        packet_valid_o,
    output agr_node_t                   dst_o,
    output agr_node_t                   src_o,
    output logic      [LengthWidth-1:0] length_o,
    input  logic                        take_i,
    input  logic                        read_enable_i,
    input  logic                        read_next_i,
    output logic      [  FlitWidth-1:0] read_data_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef struct packed {
    agr_node_t              dst;
    agr_node_t              src;
    logic [LengthWidth-1:0] length;
  } packet_t;

  function automatic logic [AddrWidth-1:0] next_addr(logic [AddrWidth-1:0] addr);
    return (addr == AddrWidth'(Depth - 1)) ? '0 : addr + 1'b1;
  endfunction

  // flits arrive only between windows, while a slot is free, and never in reset
  logic                              open_q;
  logic                              write;
  logic                              head;
  logic                              tail;
  logic            [  AddrWidth-1:0] write_addr_q;
  logic            [  AddrWidth-1:0] read_addr_q;
  logic            [ CountWidth-1:0] used_q;
  logic            [ CountWidth-1:0] used_kept;
  logic                              in_packet_q;
  agr_node_t                         dst_q;
  agr_node_t                         src_q;
  logic            [LengthWidth-1:0] beats_q;
  // only the addresses of the routing word are kept, the rest is rewritten when it leaves
  // verilator lint_off UNUSEDSIGNAL
  agr_route_word_t                   word;
  // verilator lint_on UNUSEDSIGNAL
  agr_node_t                         dst;
  agr_node_t                         src;
  logic            [LengthWidth-1:0] length;

  assign ready_o = open_q && !window_open_i && used_q < CountWidth'(Depth);
  assign write = valid_i && ready_o;
  // the read comes late from the allocators, so it only selects
  assign used_kept = used_q + CountWidth'(write);
  assign head = is_head(flit_i.ftype);
  assign tail = is_tail(flit_i.ftype);
  assign word = flit_i.data[RouteWordWidth-1:0];
  assign dst = head ? word.dst : dst_q;
  assign src = head ? word.src : src_q;
  assign length = head ? LengthWidth'(1) : beats_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      write_addr_q <= '0;
      read_addr_q <= '0;
      used_q <= '0;
      in_packet_q <= 1'b0;
      dst_q <= '0;
      src_q <= '0;
      beats_q <= '0;
    end else begin
      open_q <= 1'b1;
      if (write) begin
        write_addr_q <= next_addr(write_addr_q);
        in_packet_q <= !tail;
        dst_q <= dst;
        src_q <= src;
        beats_q <= length;
      end
      if (read_next_i) begin
        read_addr_q <= next_addr(read_addr_q);
      end
      used_q <= read_next_i ? used_kept - CountWidth'(1) : used_kept;
    end
  end

  agr_ram_1r1w #(
      .Depth(Depth),
      .Width(FlitWidth)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(write_addr_q),
      .wdata_i(flit_i.data),
      .re_i   (read_enable_i),
      .raddr_i(read_addr_q),
      .rdata_o(read_data_o)
  );

  // whole packets, oldest first
  packet_t                  arrived;
  packet_t                  oldest;
  logic    [CountWidth-1:0] packet_count;
  logic                     push;

  assign push = write && tail;
  assign arrived = '{dst: dst, src: src, length: length};

  agr_inject_packets #(
      .Depth   (Depth),
      .packet_t(packet_t)
  ) u_packets (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .push_i  (push),
      .packet_i(arrived),
      .pop_i   (take_i),
      .packet_o(oldest),
      .count_o (packet_count)
  );

  assign packet_valid_o = packet_count != '0;
  assign dst_o = oldest.dst;
  assign src_o = oldest.src;
  assign length_o = oldest.length;

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= MaxPacketFlits)
    else $fatal(1, "agr_inject_reinject: the buffer must hold a whole packet");
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (write |-> head == !in_packet_q)
  else $error("agr_inject_reinject: head inside a packet or body outside one");

  assert property (write |-> !flit_i.poison)
  else $error("agr_inject_reinject: poisoned flit offered for reinjection");

  assert property (write && !head |-> beats_q < LengthWidth'(MaxPacketFlits))
  else $error("agr_inject_reinject: drained packet longer than nine flits");

  assert property (read_next_i |-> used_q != '0)
  else $error("agr_inject_reinject: flit read from an empty buffer");
`endif

endmodule
