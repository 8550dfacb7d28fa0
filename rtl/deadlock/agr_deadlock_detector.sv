module agr_deadlock_detector
  import agr_pkg::*;
#(
    parameter int unsigned NumChannels = NumVcs,
    // channels below this one carry control and escape packets and have no timer
    parameter int unsigned FirstTimed  = int'(VcAdaptive0)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic        [TimeoutWidth-1:0] timeout_i,
    // the pending epoch matters to the input's static-window rule only
    /* verilator lint_off UNUSEDSIGNAL */
    input  agr_window_t                    window_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           table_active_i,
    // registered state of every channel
    input  logic        [ NumChannels-1:0] blocked_i,
    // late, from switch allocation
    input  logic        [ NumChannels-1:0] granted_i,
    // decisions for a head that is not granted in this cycle
    output logic        [ NumChannels-1:0] enter_o,
    output logic        [ NumChannels-1:0] drain_o
);

  typedef logic [TimeoutWidth-1:0] timer_t;

  timer_t [NumChannels-1:0] count_q;
  timer_t [NumChannels-1:0] count_d;
  timer_t [NumChannels-1:0] count;
  logic   [NumChannels-1:0] expired_q;
  logic   [NumChannels-1:0] expired_d;
  logic   [NumChannels-1:0] expired;
  logic   [NumChannels-1:0] restart_q;
  logic   [NumChannels-1:0] last_cycle;
  logic   [NumChannels-1:0] timed_out;

  logic                     drain_protocol;

  // The grant comes late in the cycle, so it is registered and clears the timer as it is read
  // in the next cycle, instead of fanning out to every count bit.
  always_comb begin
    for (int v = 0; v < NumChannels; v++) begin
      count[v] = restart_q[v] ? '0 : count_q[v];
      expired[v] = expired_q[v] && !restart_q[v];
      last_cycle[v] = {1'b0, count[v]} + (TimeoutWidth + 1)'(1) >= {1'b0, timeout_i};
      timed_out[v] = v >= int'(FirstTimed) && blocked_i[v] && (expired[v] || last_cycle[v]);

      if (!blocked_i[v] || v < int'(FirstTimed)) begin
        count_d[v]   = '0;
        expired_d[v] = 1'b0;
      end else begin
        count_d[v]   = expired[v] ? count[v] : count[v] + 1'b1;
        expired_d[v] = timed_out[v];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      expired_q <= '0;
      restart_q <= '0;
    end else begin
      count_q   <= count_d;
      expired_q <= expired_d;
      restart_q <= granted_i;
    end
  end

  // outcome by window state and protocol
  assign drain_protocol = window_i.protocol == ProtocolStatic || window_i.protocol == ProtocolFaSel;

  always_comb begin
    for (int v = 0; v < NumChannels; v++) begin
      enter_o[v] = timed_out[v] && !window_i.open && table_active_i;
      drain_o[v] = timed_out[v] && window_i.open && drain_protocol;
    end
  end

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  for (genvar v = 0; v < NumChannels; v++) begin : g_checks
    assert property (!(enter_o[v] && drain_o[v]))
    else $error("agr_deadlock_detector: channel both enters escape and drains");

    assert property (expired[v] |-> $past(blocked_i[v] && !granted_i[v]))
    else $error("agr_deadlock_detector: time-out kept across a grant");

    assert property (blocked_i[v] && !last_cycle[v] && !expired[v] |=> !expired[v])
    else $error("agr_deadlock_detector: time-out before the programmed count");

    if (v < FirstTimed) begin : g_untimed
      assert property (!timed_out[v])
      else $error("agr_deadlock_detector: untimed channel timed out");
    end
  end
`endif

endmodule
