module agr_inject_packets #(
    parameter int unsigned Depth = 16,
    parameter type packet_t = logic,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                     clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                     push_i,
    input  packet_t                  packet_i,
    input  logic                     pop_i,
    output packet_t                  packet_o,
    output logic    [CountWidth-1:0] count_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  function automatic logic [AddrWidth-1:0] next_addr(logic [AddrWidth-1:0] addr);
    return (addr == AddrWidth'(Depth - 1)) ? '0 : addr + 1'b1;
  endfunction

  // whole packets, oldest first
  packet_t                  packets_q      [Depth];
  logic    [ AddrWidth-1:0] packet_write_q;
  logic    [ AddrWidth-1:0] packet_read_q;
  logic    [CountWidth-1:0] packet_count_q;

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      packets_q[packet_write_q] <= packet_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_write_q <= '0;
      packet_read_q  <= '0;
      packet_count_q <= '0;
    end else begin
      if (push_i) begin
        packet_write_q <= next_addr(packet_write_q);
      end
      if (pop_i) begin
        packet_read_q <= next_addr(packet_read_q);
      end
      packet_count_q <= packet_count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  assign packet_o = packets_q[packet_read_q];
  assign count_o  = packet_count_q;

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (pop_i |-> packet_count_q != '0)
  else $error("agr_inject_packets: packet taken from an empty queue");

  assert property (push_i && !pop_i |-> packet_count_q < CountWidth'(Depth))
  else $error("agr_inject_packets: packet queue overflow");

  assert property (packet_count_q <= CountWidth'(Depth));
`endif

endmodule
