module agr_drain_checker
  import agr_pkg::*;
#(
    parameter int unsigned WindowDepth = 8,
    parameter int unsigned SlotWidth = 2,
    parameter int unsigned CountWidth = 12
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   reinject_valid_i,
    input agr_flit_t                              reinject_flit_i,
    input logic                                   reinject_ready_i,
    input logic      [WindowDepth-1:0][SlotWidth-1:0] window_i,
    input logic                                   b_okay_i,
    input logic      [ CountWidth-1:0]            flits_i,
    input logic                                   window_free_i,
    input logic                                   poison_drop_i
);

  localparam logic [1:0] SlotSpill = 2'd0;
  localparam logic [1:0] SlotDone = 2'd3;

  // reinjected packet in progress
  logic take;
  logic open_q;
  logic [LengthWidth-1:0] index_q;
  logic [LengthWidth-1:0] length_q;
  logic [LengthWidth-1:0] index;
  logic [LengthWidth-1:0] length;
  agr_route_word_t word;

  assign take = reinject_valid_i && reinject_ready_i;
  assign word = reinject_flit_i.data[RouteWordWidth-1:0];
  assign index = open_q ? index_q : '0;
  assign length = open_q ? length_q : word.length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      index_q <= '0;
      length_q <= '0;
    end else if (take) begin
      open_q <= !is_tail(reinject_flit_i.ftype);
      index_q <= index + 1'b1;
      length_q <= length;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  a_reinject_head_first :
  assert property (take |-> is_head(reinject_flit_i.ftype) == !open_q);
  a_reinject_length :
  assert property (take && !open_q |-> word.length >= LengthWidth'(1) &&
                   word.length <= LengthWidth'(MaxPacketFlits));
  a_reinject_whole :
  assert property (take |-> is_tail(reinject_flit_i.ftype) == (index + 1'b1 == length));
  a_reinject_clean :
  assert property (take |-> reinject_flit_i.vc == '0 && !reinject_flit_i.poison);
  a_space_freed :
  assert property (flits_i < $past(flits_i) |-> $past(window_free_i || poison_drop_i));

  for (genvar s = 0; s < WindowDepth; s++) begin : g_slot
    a_spill_freed_at_okay :
    assert property (window_i[s][1:0] == SlotSpill ##1 window_i[s][1:0] == SlotDone |->
                     $past(b_okay_i));
  end

endmodule
