module agr_reconfig_epoch
  import agr_pkg::*;
#(
    parameter int unsigned NumNew = NumTorusPorts + 2
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  agr_epoch_t                 active_i,
    input  logic                       active_valid_i,
    input  agr_protocol_e              protocol_i,
    input  logic                       raise_valid_i,
    input  agr_epoch_t                 raise_epoch_i,
    // notices recorded in this cycle, the declaration last
    input  logic          [NumNew-1:0] new_valid_i,
    input  agr_epoch_t    [NumNew-1:0] new_epoch_i,
    output logic                       window_open_o,
    output logic                       window_was_open_o,
    output agr_protocol_e              protocol_o,
    // pending epoch as reported, the one after it, and whether it lies two or more ahead
    output agr_epoch_t                 report_o,
    output agr_epoch_t                 report_next_o,
    output logic                       report_valid_o,
    output logic                       report_far_o,
    // the recorded epoch, with this cycle's notices, two or more ahead of the active epoch
    output logic                       second_epoch_o
);

  localparam int unsigned Declare = NumNew - 1;

  agr_epoch_t active;
  agr_epoch_t base;
  agr_epoch_t pending_q, pending_d;
  agr_epoch_t pending;
  logic pending_set_q;
  logic window_open;
  agr_protocol_e protocol_q;
  logic open_q;

  // Until the first commit no epoch is active, so no window opens and new notices are measured
  // from the recorded epoch, which holds from the first notice on.
  assign active = active_i;
  assign base = active_valid_i ? active : pending_q;
  assign window_open = active_valid_i && pending_set_q && epoch_ahead(pending_q, active);
  assign pending = (window_open || !active_valid_i) ? pending_q : active;

  // A raised epoch moves the reported pending epoch, and so the epoch of the next declaration,
  // without opening a window. It is forgotten once it is no longer ahead of the active epoch,
  // so that it cannot come round again.
  agr_epoch_t raised_q;
  logic raised_valid_q;
  logic raised_ahead;
  logic report_raised;

  // Both epochs lie less than half the space ahead of the active one when they are compared,
  // so the raised one is the further ahead exactly when it is ahead of the pending one. This
  // keeps the subtractions from the active epoch off the reported epoch.
  assign raised_ahead = raised_valid_q && epoch_ahead(raised_q, active) &&
      (!window_open || epoch_ahead(raised_q, pending_q));
  assign report_raised = !active_valid_i || raised_ahead;

  // the report is chosen among registered epochs, each with its successor and predecessor
  // worked out from the register, and the active epoch itself
  agr_epoch_t raised_next;
  agr_epoch_t raised_prev;
  agr_epoch_t pending_next;
  agr_epoch_t pending_prev;
  agr_epoch_t active_next;

  assign raised_next  = raised_q + EpochNumWidth'(1);
  assign raised_prev  = raised_q - EpochNumWidth'(1);
  assign pending_next = pending_q + EpochNumWidth'(1);
  assign pending_prev = pending_q - EpochNumWidth'(1);
  assign active_next  = active + EpochNumWidth'(1);

  // before the first commit the last table begun is the pending epoch, whatever its number
  always_comb begin
    if (report_raised) begin
      report_o = raised_q;
      report_next_o = raised_next;
    end else if (window_open) begin
      report_o = pending_q;
      report_next_o = pending_next;
    end else begin
      report_o = active;
      report_next_o = active_next;
    end
  end

  // a report ahead of the active epoch is at least one ahead, so two or more means it is not
  // the active epoch's successor
  assign report_far_o = active_valid_i && (raised_ahead ? raised_prev != active :
      window_open && pending_prev != active);
  assign report_valid_o = active_valid_i || raised_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raised_valid_q <= 1'b0;
      raised_q <= '0;
    end else if (raise_valid_i && (!active_valid_i || epoch_ahead(raise_epoch_i, report_o))) begin
      raised_valid_q <= 1'b1;
      raised_q <= raise_epoch_i;
    end else begin
      raised_valid_q <= raised_valid_q && (!active_valid_i || epoch_ahead(raised_q, active));
    end
  end

  // While the window is closed, the pending epoch moves ahead exactly when a notice is recorded,
  // unless a recorded declaration's epoch lies behind the active one. Taking the opening from
  // the grants keeps the protocol register off the pending epoch's compare chain.
  logic window_opening;

  always_comb begin
    agr_epoch_t declare_lead;
    declare_lead = new_epoch_i[Declare] - active;
    window_opening = active_valid_i && !window_open &&
        ((|new_valid_i[Declare-1:0] && !(new_valid_i[Declare] && declare_lead[EpochNumWidth-1])) ||
         (new_valid_i[Declare] && epoch_ahead(new_epoch_i[Declare], active)));
  end

  // The pending epoch after this cycle's new notices is the one furthest ahead of the active
  // epoch. Every pair of candidates is compared at once, so the grants only gate the choice.
  localparam int unsigned NumPending = NumNew + 1;

  always_comb begin
    agr_epoch_t [NumPending-1:0] choice;
    agr_epoch_t [NumPending-1:0] ahead_by;
    logic [NumPending-1:0] counted;
    logic [NumPending-1:0] furthest;
    choice  = {new_epoch_i, pending};
    counted = {new_valid_i, active_valid_i || pending_set_q};
    for (int c = 0; c < NumPending; c++) begin
      ahead_by[c] = choice[c] - base;
    end
    // before the first commit a notice behind the recorded epoch leaves it in place
    for (int c = 1; c < NumPending; c++) begin
      if (!active_valid_i && pending_set_q && ahead_by[c][EpochNumWidth-1]) begin
        counted[c] = 1'b0;
      end
    end
    pending_d = '0;
    for (int c = 0; c < NumPending; c++) begin
      furthest[c] = counted[c];
      for (int other = 0; other < NumPending; other++) begin
        if (other != c && counted[other] && (ahead_by[other] > ahead_by[c] ||
            (ahead_by[other] == ahead_by[c] && other < c))) begin
          furthest[c] = 1'b0;
        end
      end
      if (furthest[c]) begin
        pending_d |= choice[c];
      end
    end
  end

  // taken from every candidate at once, beside the furthest-ahead choice
  always_comb begin
    agr_epoch_t distance;
    distance = pending_q - active;
    second_epoch_o = pending_set_q && distance > EpochNumWidth'(1) && !distance[EpochNumWidth-1];
    for (int k = 0; k < NumNew; k++) begin
      distance = new_epoch_i[k] - active;
      if (new_valid_i[k] && distance > EpochNumWidth'(1) && !distance[EpochNumWidth-1]) begin
        second_epoch_o = 1'b1;
      end
    end
    second_epoch_o = second_epoch_o && active_valid_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      pending_set_q <= 1'b0;
      protocol_q <= ProtocolStatic;
      open_q <= 1'b0;
    end else begin
      pending_q <= pending_d;
      pending_set_q <= pending_set_q || active_valid_i || |new_valid_i;
      open_q <= window_open;
      // a window that opens at the first commit keeps the protocol of the last notice before it
      if (window_opening || (!active_valid_i && |new_valid_i)) begin
        protocol_q <= protocol_i;
      end
    end
  end

  assign window_open_o = window_open;
  assign window_was_open_o = open_q;
  assign protocol_o = protocol_q;

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  agr_epoch_t pending_serial;

  always_comb begin
    agr_epoch_t distance;
    agr_epoch_t newest;
    logic found;
    found = active_valid_i || pending_set_q;
    newest = pending - base;
    pending_serial = found ? pending : '0;
    for (int k = 0; k < NumNew; k++) begin
      distance = new_epoch_i[k] - base;
      if (new_valid_i[k] && (!found || distance > newest) &&
          (active_valid_i || !pending_set_q || !distance[EpochNumWidth-1])) begin
        found = 1'b1;
        newest = distance;
        pending_serial = new_epoch_i[k];
      end
    end
  end

  assert property (pending_d == pending_serial)
  else $error("agr_reconfig_epoch: pending epoch not the furthest ahead of the new notices");

  assert property (active_valid_i |-> window_opening == (!window_open && epoch_ahead(
      pending_d, active
  )))
  else $error("agr_reconfig_epoch: window opening differs from the pending epoch");

  assert property (active_valid_i && raised_valid_q |-> !epoch_ahead(active, raised_q))
  else $error("agr_reconfig_epoch: raised epoch kept behind the active epoch");

  assert property (active_valid_i && !window_open |-> !epoch_ahead(
      report_o, active
  ) || raised_ahead)
  else $error("agr_reconfig_epoch: pending epoch reported ahead without a window or a raise");

  // nothing opens a window or moves an epoch against a reset value before the first commit
  assert property (window_open |-> active_valid_i)
  else $error("agr_reconfig_epoch: window open before the first commit");

  assert property (!active_valid_i |-> !window_opening && !report_far_o)
  else $error("agr_reconfig_epoch: window opening or epoch lead before the first commit");

  // the reported epoch against its distance from the active one
  agr_epoch_t report_lead;

  assign report_lead = report_o - active;

  assert property (active_valid_i |-> report_far_o == (report_lead >= EpochNumWidth'(2)))
  else $error("agr_reconfig_epoch: reported epoch's distance from the active one wrong");

  assert property (window_open && raised_valid_q && epoch_ahead(raised_q, active) |->
                   epoch_ahead(raised_q, pending_q) == (raised_q - active > pending_q - active))
  else $error("agr_reconfig_epoch: raised and pending epochs ordered apart from the active one");

  assert property (report_next_o == report_o + EpochNumWidth'(1))
  else $error("agr_reconfig_epoch: epoch after the reported one wrong");

  assert property (!active_valid_i && raise_valid_i |=> raised_valid_q && raised_q == $past(
      raise_epoch_i
  ))
  else $error("agr_reconfig_epoch: first table begun did not set the pending epoch");

  assert property (!active_valid_i && !pending_set_q |-> pending_q == '0)
  else $error("agr_reconfig_epoch: recorded epoch set before any notice");

  cover_pending_raised :
  cover property (raise_valid_i && epoch_ahead(raise_epoch_i, report_o) && !window_open);
  cover_window_at_first_commit :
  cover property (window_open && !open_q && !$past(active_valid_i));
`endif

endmodule
