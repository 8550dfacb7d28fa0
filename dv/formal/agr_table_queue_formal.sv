module agr_table_queue_formal
  import agr_pkg::*;
#(
    localparam int unsigned NumPush = 3,
    localparam int unsigned Bits = 2
) (
    input logic                         clk_i,
    input logic                         flush_i,
    input logic [NumPush-1:0]           push_i,
    input logic [NumPush-1:0][Bits-1:0] push_state_i,
    input logic                         pop_i
);

  // eight RAM words of two states behind a tail of four and a head of eight, so that every path
  // of the queue is used
  localparam int unsigned TailDepth = 4;
  localparam int unsigned Words = 8;
  localparam int unsigned Capacity = 2 * Words;
  localparam int unsigned CountWidth = $clog2(Capacity + 1) + 1;

  function automatic agr_cfg_t small_cfg();
    agr_cfg_t cfg;
    cfg = AgrDefaultCfg;
    cfg.TableDepth = Words;
    return cfg;
  endfunction

  localparam agr_cfg_t Cfg = small_cfg();

  typedef logic [Bits-1:0] state_t;

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  logic [$clog2(TailDepth):0] tail_free;
  logic front_valid;
  state_t front;
  logic empty;

  agr_table_queue #(
      .Cfg      (Cfg),
      .state_t  (state_t),
      .NumPush  (NumPush),
      .TailDepth(TailDepth)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .push_i       (push_i),
      .push_state_i (push_state_i),
      .tail_free_o  (tail_free),
      .pop_i        (pop_i),
      .front_valid_o(front_valid),
      .front_o      (front),
      .empty_o      (empty)
  );

  // reference queue of every state pushed since the last flush
  state_t [  Capacity-1:0] order_q;
  logic   [CountWidth-1:0] pushed_q;
  logic   [CountWidth-1:0] popped_q;
  logic   [CountWidth-1:0] pushed_d;

  always_comb begin
    pushed_d = pushed_q;
    for (int p = 0; p < NumPush; p++) begin
      pushed_d = pushed_d + CountWidth'(push_i[p]);
    end
  end

  // environment: pushes only into free tail slots, at most two states a RAM word since the last
  // flush, and pops only of a valid front, as the engine does
  (* keep *) logic env_ok;

  always_comb begin
    env_ok = 32'($countones(push_i)) <= 32'(tail_free);
    env_ok &= 32'(pushed_d) <= Capacity;
    env_ok &= !pop_i || front_valid;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      pushed_q <= pushed_d;
      popped_q <= popped_q + CountWidth'(pop_i);
      for (int p = 0; p < NumPush; p++) begin
        logic [CountWidth-1:0] position;
        position = pushed_q;
        for (int q = 0; q < p; q++) begin
          position = position + CountWidth'(push_i[q]);
        end
        if (push_i[p] && 32'(position) < Capacity) begin
          order_q[position] <= push_state_i[p];
        end
      end
    end
  end

  (* keep *) logic ok_bound;
  (* keep *) logic ok_order;
  (* keep *) logic ok_count;
  logic [CountWidth-1:0] held;

  always_comb begin
    // no buffer or RAM word is written past its end
    ok_bound = 32'(u_queue.head_count_q) + 32'(u_queue.head_push_count) <= 8;
    ok_bound &= 32'(u_queue.tail_count_q) <= TailDepth;
    ok_bound &= !u_queue.ram_write || 32'(u_queue.word_wptr_q) < Words;
    ok_bound &= !u_queue.ram_read || u_queue.word_count != '0;

    // states leave in push order
    ok_order = !pop_i || (popped_q < pushed_q && front == order_q[popped_q]);

    // every state pushed and not yet taken is held in one of the buffers, so nothing is lost
    held = CountWidth'(u_queue.head_count_q) + CountWidth'(u_queue.tail_count_q) +
        CountWidth'({u_queue.word_count, 1'b0}) + CountWidth'({u_queue.read_pending_q, 1'b0});
    ok_count = held == pushed_q - popped_q;
    ok_count &= empty == (pushed_q == popped_q);
  end

endmodule
