module agr_input_buffer
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg     = AgrDefaultCfg,
    parameter type      addr_t  = logic,
    parameter type      count_t = logic,
    parameter type      route_t = logic,
    parameter type      slot_t  = logic
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              swap_i,
    input  logic                              write_valid_i,
    input  logic           [VcWidth-1:0]      write_vc_i,
    input  logic                              write_head_i,
    input  agr_flit_type_e                    write_ftype_i,
    input  slot_t                             write_slot_i,
    input  route_t                            write_route_i,
    input  logic           [ NumVcs-1:0]      nonempty_i,
    output addr_t                             write_addr_o,
    input  addr_t          [ NumVcs-1:0]      second_i,
    output addr_t          [ NumVcs-1:0]      second_next_o,
    output logic           [ NumVcs-1:0][1:0] second_ftype_o,
    input  addr_t                             fetch_addr_i,
    output route_t                            fetch_route_o,
    output logic                              fetch_reroute_o,
    input  logic                              read_valid_i,
    input  addr_t                             read_addr_i,
    output slot_t                             read_slot_o,
    output count_t                            free_count_o,
    output logic                              release_o
);

  localparam int unsigned Depth = Cfg.BufDepth;

  // links, flit types and head routes
  addr_t               next_q          [Depth];
  logic   [       1:0] ftype_q         [Depth];
  route_t              store_q         [Depth];
  logic   [ Depth-1:0] store_reroute_q;
  addr_t  [NumVcs-1:0] tail_q;
  addr_t  [NumVcs-1:0] tail_d;

  // free list
  addr_t               free_list_q     [Depth];
  addr_t               free_pop_ptr_q;
  addr_t               free_push_ptr_q;
  count_t              free_count_q;
  logic                release_q;
  addr_t               release_addr_q;
  addr_t               write_addr;

  assign write_addr = free_list_q[free_pop_ptr_q];
  assign write_addr_o = write_addr;
  assign free_count_o = free_count_q;
  assign release_o = release_q;

  // reads behind the front of every channel
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      second_next_o[v]  = next_q[second_i[v]];
      second_ftype_o[v] = ftype_q[second_i[v]];
    end
  end

  assign fetch_route_o   = store_q[fetch_addr_i];
  assign fetch_reroute_o = store_reroute_q[fetch_addr_i];

  // channel tails
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      tail_d[v] = (write_valid_i && write_vc_i == VcWidth'(v)) ? write_addr : tail_q[v];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else begin
      tail_q <= tail_d;
    end
  end

  // links, flit types and head routes, written before they are read
  always_ff @(posedge clk_i) begin
    if (write_valid_i) begin
      ftype_q[write_addr] <= write_ftype_i;
      if (nonempty_i[write_vc_i]) begin
        next_q[tail_q[write_vc_i]] <= write_addr;
      end
      if (write_head_i) begin
        store_q[write_addr] <= write_route_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_reroute_q <= '0;
    end else if (swap_i) begin
      store_reroute_q <= '1;
    end else if (write_valid_i) begin
      store_reroute_q[write_addr] <= 1'b0;
    end
  end

  // free list
  // a read slot goes back on the list and into the count one cycle after its grant, to keep
  // the late grant off them; the credit loop keeps every new flit out of the slot for far
  // longer than that cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
      release_addr_q <= '0;
    end else begin
      release_q <= read_valid_i;
      release_addr_q <= read_addr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Depth; i++) begin
        free_list_q[i] <= addr_t'(i);
      end
      free_pop_ptr_q <= '0;
      free_push_ptr_q <= '0;
      free_count_q <= count_t'(Depth);
    end else begin
      if (release_q) begin
        free_list_q[free_push_ptr_q] <= release_addr_q;
        free_push_ptr_q <= (free_push_ptr_q == addr_t'(Depth - 1)) ? '0 : free_push_ptr_q + 1'b1;
      end
      if (write_valid_i) begin
        free_pop_ptr_q <= (free_pop_ptr_q == addr_t'(Depth - 1)) ? '0 : free_pop_ptr_q + 1'b1;
      end
      free_count_q <= free_count_q - count_t'(write_valid_i) + count_t'(release_q);
    end
  end

  // flit buffer
  agr_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(slot_t))
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_valid_i),
      .waddr_i(write_addr),
      .wdata_i(write_slot_i),
      .re_i   (read_valid_i),
      .raddr_i(read_addr_i),
      .rdata_o(read_slot_o)
  );

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  assert property (write_valid_i |-> free_count_q != '0)
  else $error("agr_input_buffer: flit arrived with the buffer full");

  // slot ownership, from the write to the release
  logic [Depth-1:0] in_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (write_valid_i && write_addr == addr_t'(i)) begin
          in_use_q[i] <= 1'b1;
        end else if (release_q && release_addr_q == addr_t'(i)) begin
          in_use_q[i] <= 1'b0;
        end
      end
    end
  end

  assert property (write_valid_i |-> !in_use_q[write_addr])
  else $error("agr_input_buffer: free list handed out a slot in use");

  assert property (read_valid_i |->
                   in_use_q[read_addr_i] && !(release_q && release_addr_q == read_addr_i))
  else $error("agr_input_buffer: read of a slot not in use");

  assert property ($countones(in_use_q) + int'(free_count_q) == int'(Depth))
  else $error("agr_input_buffer: slot lost from the free list");

  // control flits are taken by the controller on arrival, so channel 0's reserved slots stay free
  cover_buffer_full :
  cover property (free_count_q == count_t'(Cfg.BufReserved));
`endif

endmodule
