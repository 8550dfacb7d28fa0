module agr_event_queue
  import agr_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input  logic       clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input  logic       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic       push_i,
    input  agr_event_t entry_i,
    // a lower-ranked entry, taken only when nothing waits
    input  logic       fill_valid_i,
    input  agr_event_t fill_entry_i,
    output logic       fill_take_o,
    output agr_event_t event_o,
    input  logic       event_ready_i,
    // a pushed entry that found the queue full
    output logic       lost_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  agr_event_t [Depth-1:0] queue_q;
  logic [PtrWidth-1:0] head_q;
  logic [CountWidth-1:0] count_q;
  logic take;
  logic pop;
  logic bypass;
  logic queue_push;

  // the entry on the port stays until the log takes it
  assign take = !event_o.valid || event_ready_i;
  assign pop = take && count_q != '0;
  assign bypass = take && count_q == '0 && push_i;
  assign queue_push = push_i && !bypass && (count_q != CountWidth'(Depth) || pop);
  assign fill_take_o = take && count_q == '0 && !push_i && fill_valid_i;
  assign lost_o = push_i && !bypass && !queue_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      count_q <= '0;
      event_o <= '0;
    end else begin
      head_q <= head_q + PtrWidth'(pop);
      count_q <= count_q + CountWidth'(queue_push) - CountWidth'(pop);
      if (pop) begin
        event_o <= queue_q[head_q];
      end else if (bypass) begin
        event_o <= entry_i;
      end else if (fill_take_o) begin
        event_o <= fill_entry_i;
      end else if (take) begin
        event_o <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[head_q+PtrWidth'(count_q)] <= entry_i;
    end
  end

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert (Depth == 2 ** PtrWidth)
    else $fatal(1, "agr_event_queue: the depth must be a power of two");
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (event_o.valid && !event_ready_i |=> $stable(event_o))
  else $error("agr_event_queue: entry changed before the log took it");

  assert property (count_q <= CountWidth'(Depth))
  else $error("agr_event_queue: queue over capacity");

  assert property (fill_take_o |-> fill_valid_i && count_q == '0 && !push_i)
  else $error("agr_event_queue: lower-ranked entry taken ahead of a waiting one");

  assert property (push_i |-> entry_i.valid)
  else $error("agr_event_queue: pushed entry without its valid bit");

  cover_event_queue_full :
  cover property (count_q == CountWidth'(Depth));
`endif

endmodule
