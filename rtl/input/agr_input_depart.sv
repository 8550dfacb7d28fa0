module agr_input_depart
  import agr_pkg::*;
#(
    parameter int unsigned Port = 0,
    parameter int unsigned CountWidth = 6
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // grant, cycle 2, whose new_channel flag matters to the channel state only
    /* verilator lint_off UNUSEDSIGNAL */
    input  agr_grant_t                            grant_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [         NumVcs-1:0] routed_i,
    input  logic            [         NumVcs-1:0] nonempty_i,
    input  agr_route_t      [         NumVcs-1:0] route_i,
    input  logic            [         NumVcs-1:0] stale_i,
    input  logic            [         NumVcs-1:0] window_drain_i,
    // buffer read, cycle 3
    input  logic                                  read_poison_i,
    input  agr_flit_type_e                        read_ftype_i,
    input  logic            [      FlitWidth-1:0] read_data_i,
    // write side, cycle 1
    input  logic                                  head_write_i,
    input  logic            [        VcWidth-1:0] write_vc_i,
    input  agr_route_word_t                       arrival_word_i,
    input  logic            [         NumVcs-1:0] cut_start_i,
    input  logic                                  consumed_i,
    output agr_xbar_in_t                          xbar_o,
    output logic            [         NumVcs-1:0] rx_freed_o,
    output agr_event_t                            event_o,
    // the log's holding register of this input is free
    input  logic                                  event_ready_i,
    output logic            [                2:0] event_lost_o,
    output logic            [  NumEventKinds-1:0] event_due_o,
    output logic            [NumNodeCounters-1:0] count_o
);

  // flit leaving in cycle 3
  typedef struct packed {
    logic                  valid;
    logic                  synthetic;
    logic [VcWidth-1:0]    vc;
    logic [PortWidth-1:0]  out_port;
    logic [VcWidth-1:0]    out_vc;
    logic                  rewrite;
    logic                  nonminimal;
    logic                  phase_down;
    logic [EpochWidth-1:0] epoch;
    logic                  drained;
    logic                  discarded;
    logic                  stale;
    logic                  window_drain;
  } departure_t;

  logic            [    NumVcs-1:0] grant_onehot;
  logic            [    NumVcs-1:0] pop;
  departure_t                       departure_q;
  departure_t                       departure_d;
  agr_route_word_t                  departure_word;
  agr_route_word_t                  out_word;

  logic            [    NumVcs-1:0] cut_q;
  logic            [    NumVcs-1:0] cut_d;
  logic            [    NumVcs-1:0] cut_log;
  agr_route_word_t [    NumVcs-1:0] header_q;
  agr_route_word_t [    NumVcs-1:0] cut_header_q;

  logic            [CountWidth-1:0] control_free_q;
  logic            [CountWidth-1:0] control_free_d;
  logic            [    NumVcs-1:0] freed_q;
  logic            [    NumVcs-1:0] freed_d;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      grant_onehot[v] = grant_i.valid && grant_i.vc == VcWidth'(v);
      pop[v] = grant_onehot[v] && nonempty_i[v];
    end
  end

  // departure record for cycle 3
  always_comb begin
    departure_d = '0;
    departure_d.valid = grant_i.valid;
    departure_d.synthetic = |(grant_onehot & ~nonempty_i);
    departure_d.vc = grant_i.vc;
    departure_d.out_port = grant_i.out_port;
    departure_d.out_vc = grant_i.out_vc;
    departure_d.nonminimal = grant_i.nonminimal;
    departure_d.phase_down = grant_i.phase_down;
    // the head's fields are picked by the granted channel alone, because they are read only
    // with a valid departure and the valid flag comes last
    for (int v = 0; v < NumVcs; v++) begin
      if (grant_i.vc == VcWidth'(v) && routed_i[v]) begin
        departure_d.rewrite = v != int'(VcControl) && grant_i.out_port < PortWidth'(NumTorusPorts);
        departure_d.epoch = route_i[v].epoch;
        // the allocator also drains an escape head whose port went down in this cycle
        departure_d.drained = grant_i.out_port == PortService && !route_i[v].discard;
        departure_d.discarded = route_i[v].discard;
        departure_d.stale = stale_i[v];
        departure_d.window_drain = window_drain_i[v];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departure_q <= '0;
    end else begin
      departure_q <= departure_d;
    end
  end

  // header rewrite
  assign departure_word = read_data_i[RouteWordWidth-1:0];

  always_comb begin
    out_word = departure_word;
    if (departure_q.nonminimal && out_word.misroute != '1) begin
      out_word.misroute = out_word.misroute + 1'b1;
    end
    if (departure_q.out_vc == VcEscape) begin
      out_word.escape = 1'b1;
    end
    out_word.phase_down = out_word.phase_down || departure_q.phase_down;
    out_word.epoch = departure_q.epoch;
  end

  always_comb begin
    xbar_o = '0;
    xbar_o.valid = departure_q.valid;
    xbar_o.out_port = departure_q.out_port;
    xbar_o.flit.vc = departure_q.out_vc;
    if (departure_q.synthetic) begin
      xbar_o.flit.ftype  = FlitTail;
      xbar_o.flit.poison = 1'b1;
    end else begin
      xbar_o.flit.data = read_data_i;
      if (departure_q.rewrite) begin
        xbar_o.flit.data[RouteWordWidth-1:0] = out_word;
      end
      if (departure_q.valid) begin
        xbar_o.flit.ftype  = read_ftype_i;
        xbar_o.flit.poison = read_poison_i;
      end
    end
  end

  // credit return, two frees of channel 0 in one cycle are spread out
  always_comb begin
    logic [CountWidth-1:0] control_total;
    freed_d = pop;
    control_total = control_free_q + CountWidth'(pop[VcControl]) + CountWidth'(consumed_i);
    freed_d[VcControl] = control_total != '0;
    control_free_d = control_total - CountWidth'(freed_d[VcControl]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
      control_free_q <= '0;
    end else begin
      freed_q <= freed_d;
      control_free_q <= control_free_d;
    end
  end

  assign rx_freed_o = freed_q;

  // log entries, departures in a queue and cut worms after every waiting departure
  logic departure_event;
  agr_event_t departure_entry;
  agr_event_t cut_entry;
  logic cut_take;
  logic departure_lost;
  logic [NumVcs-1:0] cut_again;
  logic [NumVcs-1:0] cut_capture;
  logic [2:0] cut_lost;

  assign departure_event = departure_q.valid && (departure_q.drained || departure_q.discarded);

  always_comb begin
    departure_entry = '0;
    departure_entry.valid = 1'b1;
    departure_entry.kind = departure_q.discarded ? EventUnreachable : EventDrain;
    departure_entry.port = PortWidth'(Port);
    departure_entry.epoch = agr_epoch_t'(departure_word.epoch);
    departure_entry.info = departure_q.discarded ? {4'b0000, departure_q.vc} :
        {2'b00, departure_q.window_drain, departure_q.stale, departure_q.vc};
    departure_entry.header = departure_word;
  end

  // lowest pending channel
  always_comb begin
    cut_entry = '0;
    for (int v = NumVcs - 1; v >= 0; v--) begin
      if (cut_q[v]) begin
        cut_entry.valid  = 1'b1;
        cut_entry.kind   = EventCut;
        cut_entry.port   = PortWidth'(Port);
        cut_entry.epoch  = agr_epoch_t'(cut_header_q[v].epoch);
        cut_entry.info   = 7'(v);
        cut_entry.header = cut_header_q[v];
      end
    end
  end

  agr_event_queue #(
      .Depth(4)
  ) u_events (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (departure_event),
      .entry_i      (departure_entry),
      .fill_valid_i (cut_entry.valid),
      .fill_entry_i (cut_entry),
      .fill_take_o  (cut_take),
      .event_o      (event_o),
      .event_ready_i(event_ready_i),
      .lost_o       (departure_lost)
  );

  // Each cut keeps the routing word of its worm, because a looped-back head can reach the
  // channel before the cut is logged.
  assign cut_log = cut_take ? NumVcs'(1) << cut_entry.info[VcWidth-1:0] : '0;
  assign cut_again = cut_start_i & cut_q & ~cut_log;
  assign cut_capture = cut_start_i & ~cut_again;
  assign cut_d = (cut_q & ~cut_log) | cut_start_i;

  always_comb begin
    cut_lost = '0;
    for (int v = 0; v < NumVcs; v++) begin
      cut_lost = cut_lost + 3'(cut_again[v]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q <= '0;
      header_q <= '0;
      cut_header_q <= '0;
    end else begin
      cut_q <= cut_d;
      if (head_write_i) begin
        header_q[write_vc_i] <= arrival_word_i;
      end
      // a head written in the cycle of its cut is the worm's own
      for (int v = 0; v < NumVcs; v++) begin
        if (cut_capture[v]) begin
          cut_header_q[v] <= head_write_i && write_vc_i == VcWidth'(v) ? arrival_word_i :
              header_q[v];
        end
      end
    end
  end

  // lost entries, kinds that fell due and counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_lost_o <= '0;
      event_due_o <= '0;
      count_o <= '0;
    end else begin
      event_lost_o <= cut_lost + 3'(departure_lost);
      event_due_o <= '0;
      event_due_o[EventCut] <= |cut_start_i;
      event_due_o[EventUnreachable] <= departure_event && departure_q.discarded;
      event_due_o[EventDrain] <= departure_event && departure_q.drained;
      count_o <= '0;
      count_o[NodeCountUnreachable] <= departure_event && departure_q.discarded;
      count_o[NodeCountDrained] <= departure_event && departure_q.drained;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  assert property (departure_q.valid && departure_q.discarded |-> departure_q.out_port == PortService
                   && departure_q.out_vc == VcEscape)
  else $error("agr_input_depart: discarded packet outside channel 1 of output 7");

  assert property (departure_q.valid && departure_q.drained |-> departure_q.out_vc == VcControl)
  else $error("agr_input_depart: drained packet outside channel 0 of output 7");

  assert property (!(departure_q.drained && departure_q.discarded))
  else $error("agr_input_depart: packet both drained and discarded");

  assert property (|cut_log |-> $onehot(cut_log) && (cut_log & cut_q) == cut_log)
  else $error("agr_input_depart: cut logged for a channel without a pending cut");

  cover_cut_waits :
  cover property (cut_q != '0 && !cut_take);
`endif

endmodule
