module agr_inject_throttle
  import agr_pkg::*;
(
    input  logic                    clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input  logic                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [TimeoutWidth-1:0] rate_i,
    input  logic [TimeoutWidth-1:0] burst_i,
    input  logic                    limit_i,
    input  logic                    take_i,
    output logic                    token_o
);

  logic [TimeoutWidth-1:0] tokens_q;
  logic [TimeoutWidth-1:0] remaining_q;
  logic [TimeoutWidth-1:0] reload;
  logic                    refill;
  logic [  TimeoutWidth:0] tokens_sum;
  logic [TimeoutWidth-1:0] tokens_kept;
  logic [TimeoutWidth-1:0] tokens_taken;
  logic [TimeoutWidth-1:0] tokens_d;

  // one token at the end of every rate-th cycle, rates 0 and 1 refill every cycle. The timer
  // counts down to the refill so that the token sum starts from a zero compare of a flop
  assign reload = (rate_i > TimeoutWidth'(1)) ? rate_i - 1'b1 : '0;
  assign refill = remaining_q == '0;

  // The refill is added before the take, and the sum is capped at the burst. The take comes
  // late from the stream, so both sums are formed and capped first and the take only selects.
  assign tokens_sum = {1'b0, tokens_q} + (TimeoutWidth + 1)'(refill);
  assign tokens_kept = (tokens_sum > {1'b0, burst_i}) ? burst_i : tokens_sum[TimeoutWidth-1:0];
  assign tokens_taken = (tokens_sum > {1'b0, burst_i} + 1'b1) ?
      burst_i : tokens_sum[TimeoutWidth-1:0] - 1'b1;
  assign tokens_d = take_i ? tokens_taken : tokens_kept;

  // outside a window the bucket is kept full and the refill timer loaded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q    <= '0;
      remaining_q <= '0;
    end else if (!limit_i) begin
      tokens_q    <= burst_i;
      remaining_q <= reload;
    end else begin
      tokens_q    <= tokens_d;
      remaining_q <= refill ? reload : remaining_q - 1'b1;
    end
  end

  assign token_o = !limit_i || tokens_q != '0;

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (take_i |-> token_o)
  else $error("agr_inject_throttle: packet taken without a token");

  assert property (limit_i |=> tokens_q <= $past(burst_i))
  else $error("agr_inject_throttle: bucket above its burst");

  cover_bucket_empty :
  cover property (limit_i && tokens_q == '0);
`endif

endmodule
