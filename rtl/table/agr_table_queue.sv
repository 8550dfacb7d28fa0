module agr_table_queue
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type state_t = logic [NodeWidth+PortWidth+1:0],
    parameter int unsigned NumPush = NumTorusPorts,
    parameter int unsigned TailDepth = 32,
    localparam int unsigned FreeWidth = $clog2(TailDepth) + 1,
    localparam int unsigned PushWidth = $clog2(NumPush + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    // pushes, in port order
    input  logic   [  NumPush-1:0] push_i,
    input  state_t [  NumPush-1:0] push_state_i,
    output logic   [FreeWidth-1:0] tail_free_o,
    // front
    input  logic                   pop_i,
    output logic                   front_valid_o,
    output state_t                 front_o,
    output logic                   empty_o
);

  localparam int unsigned Words = Cfg.TableDepth;
  localparam int unsigned WordAddrWidth = $clog2(Words);
  localparam int unsigned WordCountWidth = WordAddrWidth + 1;
  localparam int unsigned TailWidth = $clog2(TailDepth);
  localparam int unsigned HeadDepth = 8;
  localparam int unsigned HeadWidth = $clog2(HeadDepth);
  localparam int unsigned WordWidth = 2 * $bits(state_t);

  state_t tail_q[TailDepth];
  logic [TailWidth-1:0] tail_wptr_q;
  logic [TailWidth-1:0] tail_rptr_q;
  logic [TailWidth:0] tail_count_q;
  state_t head_q[HeadDepth];
  logic [HeadWidth-1:0] head_wptr_q;
  logic [HeadWidth-1:0] head_rptr_q;
  logic [HeadWidth:0] head_count_q;
  logic [WordCountWidth-1:0] word_wptr_q;
  logic [WordCountWidth-1:0] word_rptr_q;
  logic [WordCountWidth-1:0] word_count;
  logic read_pending_q;
  logic [WordWidth-1:0] ram_rdata;
  logic ram_read;
  logic ram_write;
  logic read_request;
  logic write_request;
  logic bypass;
  logic [1:0] bypass_count;
  logic [1:0] tail_pop_count;
  logic [1:0] head_push_count;
  state_t [1:0] head_push;
  state_t [1:0] tail_front;
  logic [PushWidth-1:0] push_count;
  logic [NumPush-1:0][TailWidth-1:0] push_slot;

  // tail buffer
  always_comb begin
    logic [TailWidth-1:0] offset;
    offset = '0;
    for (int p = 0; p < NumPush; p++) begin
      push_slot[p] = tail_wptr_q + offset;
      offset = offset + TailWidth'(push_i[p]);
    end
  end

  assign push_count = PushWidth'($countones(push_i));

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < TailDepth; j++) begin
      for (int p = 0; p < NumPush; p++) begin
        if (push_i[p] && push_slot[p] == TailWidth'(j)) begin
          tail_q[j] <= push_state_i[p];
        end
      end
    end
  end

  assign tail_front = {tail_q[tail_rptr_q+TailWidth'(1)], tail_q[tail_rptr_q]};

  // The one-port RAM takes a word of two states a cycle, so it is bypassed while it is empty to
  // keep a short queue from waiting for a pair.
  assign word_count = word_wptr_q - word_rptr_q;
  assign bypass = word_count == '0 && !read_pending_q && tail_count_q != '0 &&
      head_count_q <= (HeadWidth + 1)'(HeadDepth - 2);
  assign bypass_count = (tail_count_q >= (TailWidth + 1)'(2)) ? 2'd2 : 2'd1;
  assign read_request = word_count != '0 &&
      (HeadWidth + 2)'(head_count_q) + (read_pending_q ? (HeadWidth + 2)'(2) : '0) <=
      (HeadWidth + 2)'(HeadDepth - 2);
  assign write_request = !bypass && tail_count_q >= (TailWidth + 1)'(2);
  assign ram_write = write_request &&
      (!read_request || tail_count_q >= (TailWidth + 1)'(TailDepth / 2));
  assign ram_read = read_request && !ram_write;
  assign tail_pop_count = ram_write ? 2'd2 : bypass ? bypass_count : 2'd0;

  agr_ram_1p #(
      .Depth(Words),
      .Width(WordWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_read || ram_write),
      .we_i   (ram_write),
      .addr_i (ram_write ? word_wptr_q[WordAddrWidth-1:0] : word_rptr_q[WordAddrWidth-1:0]),
      .wdata_i(tail_front),
      .rdata_o(ram_rdata)
  );

  // head buffer
  always_comb begin
    if (read_pending_q) begin
      head_push_count = 2'd2;
      head_push = ram_rdata;
    end else if (bypass) begin
      head_push_count = bypass_count;
      head_push = tail_front;
    end else begin
      head_push_count = 2'd0;
      head_push = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_push_count != 2'd0) begin
      head_q[head_wptr_q] <= head_push[0];
    end
    if (head_push_count == 2'd2) begin
      head_q[head_wptr_q+HeadWidth'(1)] <= head_push[1];
    end
  end

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_wptr_q <= '0;
      tail_rptr_q <= '0;
      tail_count_q <= '0;
      head_wptr_q <= '0;
      head_rptr_q <= '0;
      head_count_q <= '0;
      word_wptr_q <= '0;
      word_rptr_q <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      tail_wptr_q <= '0;
      tail_rptr_q <= '0;
      tail_count_q <= '0;
      head_wptr_q <= '0;
      head_rptr_q <= '0;
      head_count_q <= '0;
      word_wptr_q <= '0;
      word_rptr_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      tail_wptr_q <= tail_wptr_q + TailWidth'(push_count);
      tail_rptr_q <= tail_rptr_q + TailWidth'(tail_pop_count);
      tail_count_q <= tail_count_q + (TailWidth + 1)'(push_count) -
          (TailWidth + 1)'(tail_pop_count);
      head_wptr_q <= head_wptr_q + HeadWidth'(head_push_count);
      head_rptr_q <= head_rptr_q + HeadWidth'(pop_i);
      head_count_q <= head_count_q + (HeadWidth + 1)'(head_push_count) - (HeadWidth + 1)'(pop_i);
      word_wptr_q <= word_wptr_q + WordCountWidth'(ram_write);
      word_rptr_q <= word_rptr_q + WordCountWidth'(ram_read);
      read_pending_q <= ram_read;
    end
  end

  assign tail_free_o = FreeWidth'(TailDepth) - tail_count_q;
  assign front_valid_o = head_count_q != '0;
  assign front_o = head_q[head_rptr_q];
  assign empty_o = head_count_q == '0 && tail_count_q == '0 && word_count == '0 && !read_pending_q;

  // assertions
`ifndef SYNTHESIS
  // order against a copy of every state pushed since the last flush
  localparam int unsigned OrderDepth = 2 * Words;
  localparam int unsigned OrderWidth = $clog2(OrderDepth) + 1;

  state_t order_q[OrderDepth];
  logic [OrderWidth-1:0] pushed_q;
  logic [OrderWidth-1:0] popped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else if (flush_i) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      pushed_q <= pushed_q + OrderWidth'(push_count);
      popped_q <= popped_q + OrderWidth'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPush; p++) begin
      logic [TailWidth-1:0] offset;
      offset = push_slot[p] - tail_wptr_q;
      if (push_i[p]) begin
        order_q[32'(pushed_q)+32'(offset)] <= push_state_i[p];
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  a_push_room :
  assert property (32'(push_count) <= 32'(tail_free_o));
  a_pop_valid :
  assert property (pop_i |-> front_valid_o);
  a_head_bound :
  assert property (32'(head_count_q) + 32'(head_push_count) <= HeadDepth);
  a_ram_bound :
  assert property (ram_write |-> 32'(word_wptr_q) < Words);
  a_ram_read :
  assert property (ram_read |-> word_count != '0);
  a_capacity :
  assert property (32'(pushed_q) + 32'(push_count) <= OrderDepth);
  a_order :
  assert property (pop_i |-> front_o == order_q[popped_q[OrderWidth-2:0]]);
  a_empty :
  assert property (empty_o |-> pushed_q == popped_q);
  a_count_known :
  assert property (!$isunknown({tail_count_q, head_count_q, word_count, read_pending_q}));

  cover_ram_used :
  cover property (ram_write);
`endif

endmodule
