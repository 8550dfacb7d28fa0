module agr_input_buffer_formal
  import agr_pkg::*;
(
    input logic               clk_i,
    input logic               write_valid_i,
    input logic [VcWidth-1:0] write_vc_i,
    input logic               write_head_i,
    input agr_flit_type_e     write_ftype_i,
    input logic               read_valid_i,
    input logic [VcWidth-1:0] read_vc_i,
    input logic [        2:0] read_any_i
);

  // six slots for ownership, four for order, where the solver carries every queue
  function automatic agr_cfg_t small_cfg();
    agr_cfg_t cfg;
    cfg = AgrDefaultCfg;
`ifdef CHECK_ORDER
    cfg.BufDepth = 4;
`else
    cfg.BufDepth = 6;
`endif
    return cfg;
  endfunction

  localparam agr_cfg_t Cfg = small_cfg();
  localparam int unsigned Depth = Cfg.BufDepth;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned TagWidth = 4;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [1:0] route_t;
  typedef struct packed {
    logic [VcWidth-1:0]  vc;
    logic [TagWidth-1:0] tag;
  } slot_t;

  // reset for the first cycle only
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // channel queues kept by the harness
  logic   [NumVcs-1:0][CountWidth-1:0] count_q;
  addr_t  [NumVcs-1:0][Depth-1:0]      queue_q;
  addr_t  [NumVcs-1:0]                 front;
  logic   [NumVcs-1:0][TagWidth-1:0]   write_tag_q;
  logic   [NumVcs-1:0][TagWidth-1:0]   read_tag_q;
  logic   [ Depth-1:0]                 owned_q;
  logic                                check_q;
  slot_t                               expected_q;

  logic   [NumVcs-1:0]                 nonempty;
  addr_t                               write_addr;
  addr_t  [NumVcs-1:0]                 second_next;
  logic   [NumVcs-1:0][1:0]            second_ftype;
  route_t                              fetch_route;
  logic                                fetch_reroute;
  addr_t                               read_addr;
  slot_t                               read_slot;
  count_t                              free_count;
  logic                                release_valid;
  logic                                write;
  logic                                read;

  assign write = rst_ni && write_valid_i;
  assign read  = rst_ni && read_valid_i;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      nonempty[v] = count_q[v] != '0;
      front[v] = queue_q[v][0];
    end
  end

  // the order proof reads channel fronts, the ownership proof any owned slot
`ifdef CHECK_ORDER
  assign read_addr = front[read_vc_i];
`else
  assign read_addr = addr_t'(read_any_i);
`endif

  agr_input_buffer #(
      .Cfg    (Cfg),
      .addr_t (addr_t),
      .count_t(count_t),
      .route_t(route_t),
      .slot_t (slot_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .swap_i         (1'b0),
      .write_valid_i  (write),
      .write_vc_i     (write_vc_i),
      .write_head_i   (write_head_i),
      .write_ftype_i  (write_ftype_i),
      .write_slot_i   ('{vc: write_vc_i, tag: write_tag_q[write_vc_i]}),
      .write_route_i  (route_t'(write_vc_i)),
      .nonempty_i     (nonempty),
      .write_addr_o   (write_addr),
      .second_i       (front),
      .second_next_o  (second_next),
      .second_ftype_o (second_ftype),
      .fetch_addr_i   (front[0]),
      .fetch_route_o  (fetch_route),
      .fetch_reroute_o(fetch_reroute),
      .read_valid_i   (read),
      .read_addr_i    (read_addr),
      .read_slot_o    (read_slot),
      .free_count_o   (free_count),
      .release_o      (release_valid)
  );

  // harness queues of slot addresses, in arrival order
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
      queue_q <= '0;
      write_tag_q <= '0;
      read_tag_q <= '0;
      owned_q <= '0;
      check_q <= 1'b0;
      expected_q <= '0;
    end else begin
      check_q <= read;
      expected_q <= '{vc: read_vc_i, tag: read_tag_q[read_vc_i]};
      for (int v = 0; v < NumVcs; v++) begin
        logic pushed;
        logic popped;
        pushed = write && write_vc_i == VcWidth'(v);
        popped = read && read_vc_i == VcWidth'(v);
        count_q[v] <= count_q[v] + CountWidth'(pushed) - CountWidth'(popped);
        if (pushed) begin
          write_tag_q[v] <= write_tag_q[v] + 1'b1;
        end
        if (popped) begin
          read_tag_q[v] <= read_tag_q[v] + 1'b1;
        end
        for (int k = 0; k < Depth; k++) begin
          logic [CountWidth-1:0] slot;
          slot = CountWidth'(k) + CountWidth'(popped);
          if (pushed && slot == count_q[v]) begin
            queue_q[v][k] <= write_addr;
          end else if (popped && k + 1 < Depth) begin
            queue_q[v][k] <= queue_q[v][k+1];
          end
        end
      end
      if (read) begin
        owned_q[read_addr] <= 1'b0;
      end
      if (write) begin
        owned_q[write_addr] <= 1'b1;
      end
    end
  end

  // environment: the credit loop keeps writes to free slots, reads only from queued channels
  always_comb begin
    if (rst_ni) begin
      assume (write_vc_i < VcWidth'(NumVcs));
      assume (read_vc_i < VcWidth'(NumVcs));
      assume (!write_valid_i || free_count != '0);
      assume (!read_valid_i || count_q[read_vc_i] != '0);
`ifndef CHECK_ORDER
      assume (!read_valid_i || (32'(read_addr) < Depth && owned_q[read_addr]));
`endif
    end
  end

  // slots are owned once, none is lost, and every channel reads back in order
  logic [CountWidth-1:0] owned_count;

  always_comb begin
    owned_count = '0;
    for (int i = 0; i < Depth; i++) begin
      owned_count = owned_count + CountWidth'(owned_q[i]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (!write || !owned_q[write_addr]);
`ifdef CHECK_ORDER
      assert (!read || owned_q[read_addr]);
`endif
      assert (32'(free_count) + 32'(owned_count) + 32'(release_valid) == Depth);
`ifdef CHECK_ORDER
      assert (!check_q || read_slot == expected_q);
      for (int v = 0; v < NumVcs; v++) begin
        if (count_q[v] >= CountWidth'(2)) begin
          assert (second_next[v] == queue_q[v][1]);
        end
      end
`endif
    end
  end

  // free list invariants, stated on the list itself so that induction closes
  addr_t pop_ptr;
  addr_t push_ptr;
  logic [CountWidth-1:0] free_listed;
  logic release_pending;
  addr_t release_addr;

  assign pop_ptr = u_dut.free_pop_ptr_q;
  assign push_ptr = u_dut.free_push_ptr_q;
  assign free_listed = u_dut.free_count_q;
  assign release_pending = u_dut.release_q;
  assign release_addr = u_dut.release_addr_q;

  function automatic int unsigned position(int unsigned offset);
    return (32'(pop_ptr) + offset) % Depth;
  endfunction

  always_comb begin
    if (rst_ni) begin
      assert (32'(pop_ptr) < Depth && 32'(push_ptr) < Depth && 32'(free_listed) <= Depth);
      assert (32'(push_ptr) == position(32'(free_listed)));
      assert (!release_pending || (32'(release_addr) < Depth && !owned_q[release_addr]));
      for (int k = 0; k < Depth; k++) begin
        if (k < 32'(free_listed)) begin
          assert (32'(u_dut.free_list_q[position(k)]) < Depth);
          assert (!owned_q[u_dut.free_list_q[position(k)]]);
          assert (!release_pending || u_dut.free_list_q[position(k)] != release_addr);
          for (int j = k + 1; j < Depth; j++) begin
            if (j < 32'(free_listed)) begin
              assert (u_dut.free_list_q[position(k)] != u_dut.free_list_q[position(j)]);
            end
          end
        end
      end
    end
  end

`ifdef CHECK_ORDER
  // queue links, tails and stored tags, stated for induction
  always_comb begin
    if (rst_ni) begin
      for (int v = 0; v < NumVcs; v++) begin
        assert (32'(count_q[v]) <= Depth);
        if (count_q[v] != '0) begin
          assert (u_dut.tail_q[v] == queue_q[v][count_q[v]-1'b1]);
        end
        for (int k = 0; k < Depth; k++) begin
          if (k < 32'(count_q[v])) begin
            assert (32'(queue_q[v][k]) < Depth);
            assert (owned_q[queue_q[v][k]]);
            assert (u_dut.u_buffer.g_flops.memory[queue_q[v][k]] ==
                    slot_t'{vc: VcWidth'(v), tag: read_tag_q[v] + TagWidth'(k)});
            if (k > 0) begin
              assert (u_dut.next_q[queue_q[v][k-1]] == queue_q[v][k]);
            end
            for (int w = 0; w < NumVcs; w++) begin
              for (int j = 0; j < Depth; j++) begin
                if (j < 32'(count_q[w]) && (w != v || j != k)) begin
                  assert (queue_q[v][k] != queue_q[w][j]);
                end
              end
            end
          end
        end
        assert (write_tag_q[v] == read_tag_q[v] + TagWidth'(count_q[v]));
      end
    end
  end
`endif

endmodule
