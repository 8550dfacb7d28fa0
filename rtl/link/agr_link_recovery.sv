module agr_link_recovery
  import agr_pkg::*;
#(
    parameter agr_cfg_t    Cfg  = AgrDefaultCfg,
    parameter int unsigned Port = 0
) (
    input  logic                              clk_i,
    // the assertions use the reset in disable iff, which lint takes for a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           [TimeoutWidth-1:0] timeout_i,
    input  logic                              start_i,
    input  logic                              notice_i,
    input  logic           [    SeqWidth-1:0] notice_seq_i,
    output logic                              active_o,
    output logic                              ack_force_o,
    output logic           [    SeqWidth-1:0] ack_seq_o,
    output logic                              ack_hold_o,
    input  logic                              store_empty_i,
    input  logic                              arriving_i,
    input  logic           [      NumVcs-1:0] open_i,
    input  logic           [    SeqWidth-1:0] next_seq_i,
    input  logic                              walk_idle_i,
    output logic                              scan_start_o,
    output logic                              scan_take_o,
    output logic                              scan_finish_o,
    input  logic                              scan_valid_i,
    input  logic                              scan_stored_i,
    input  logic           [    SeqWidth-1:0] scan_seq_i,
    input  logic           [     VcWidth-1:0] scan_vc_i,
    input  agr_flit_type_e                    scan_ftype_i,
    input  logic                              scan_read_i,
    input  agr_flit_t                         scan_flit_i,
    input  logic                              rx_valid_i,
    input  logic           [     VcWidth-1:0] rx_vc_i,
    input  logic           [      NumVcs-1:0] rx_freed_i,
    input  logic           [      NumVcs-1:0] rx_poison_i,
    output logic                              loop_valid_o,
    output agr_flit_t                         loop_flit_o,
    output agr_event_t                        event_o
);

  localparam int unsigned OccWidth = $clog2(Cfg.BufDepth + 1);
  localparam int unsigned SharedWidth = OccWidth + 3;
  localparam int unsigned SharedSlots = Cfg.BufDepth - NumVcs * Cfg.BufReserved;
  localparam int unsigned AdaptiveSlots = SharedSlots - Cfg.BufEscapeShare;
  localparam int unsigned QuietCycles = 3;
  // the event log serves its sources round robin, so one entry per round never finds the
  // holding register still full
  localparam int unsigned EventSpacing = NumEventSrcs + 1;
  localparam int unsigned SpacingWidth = $clog2(EventSpacing + 1);

  typedef enum logic [1:0] {
    RecoverIdle   = 2'd0,
    RecoverWait   = 2'd1,
    RecoverSettle = 2'd2,
    RecoverScan   = 2'd3
  } recover_state_e;

  typedef logic [OccWidth-1:0] occ_t;

  recover_state_e state_q;
  recover_state_e state_d;
  logic far_q;
  logic far_d;
  logic [SeqWidth-1:0] sent_end_q;
  logic [TimeoutWidth-1:0] timer_q;
  logic [1:0] quiet_q;
  logic quiet;
  logic timed_out;
  logic scan_done;
  logic loop_pending_q;
  logic start_q;

  // arrivals for packets that still hold this port's channels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (start_i || arriving_i) begin
      quiet_q <= '0;
    end else if (quiet_q != 2'(QuietCycles)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign quiet = (quiet_q == 2'(QuietCycles)) && !arriving_i && (open_i == '0);

  // far notice or time-out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (start_i || state_q != RecoverWait) begin
      timer_q <= '0;
    end else if (timer_q != '1) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  assign timed_out = (timeout_i != '0) && (timer_q >= timeout_i);

  // input occupancy under the send rule of the far end, counted as the loop-back is issued
  occ_t [NumVcs-1:0] occ_q;
  logic [NumVcs-1:0] send_ok;
  logic [SharedWidth-1:0] shared;
  logic loop_issue;
  logic loop_sent_q;

  always_comb begin
    shared = '0;
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (occ_q[vc] > occ_t'(Cfg.BufReserved)) begin
        shared = shared + SharedWidth'(occ_q[vc] - occ_t'(Cfg.BufReserved));
      end
    end
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (vc >= int'(VcAdaptive0)) begin
        send_ok[vc] = (occ_q[vc] < occ_t'(Cfg.BufReserved)) || (shared < SharedWidth'(AdaptiveSlots));
      end else begin
        send_ok[vc] = (occ_q[vc] < occ_t'(Cfg.BufReserved)) || (shared < SharedWidth'(SharedSlots));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q <= '0;
      loop_sent_q <= 1'b0;
    end else begin
      loop_sent_q <= loop_valid_o;
      for (int vc = 0; vc < NumVcs; vc++) begin
        occ_q[vc] <= occ_q[vc]
                   + occ_t'(rx_valid_i && !loop_sent_q && rx_vc_i == VcWidth'(vc))
                   + occ_t'(loop_issue && scan_vc_i == VcWidth'(vc))
                   - occ_t'(rx_freed_i[vc]);
      end
    end
  end

  // per-packet decision, taken at the head and kept to the tail
  logic [NumVcs-1:0] drop_q;
  logic [SpacingWidth-1:0] spacing_q;
  logic scan_head;
  logic scan_control;
  logic scan_loop;
  logic scan_wait;
  logic head_sent;

  logic scan_drop;
  logic scan_send_ok;
  logic scan_poison;

  always_comb begin
    scan_drop = 1'b0;
    scan_send_ok = 1'b0;
    scan_poison = 1'b0;
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (scan_vc_i == VcWidth'(vc)) begin
        scan_drop = drop_q[vc];
        scan_send_ok = send_ok[vc];
        scan_poison = rx_poison_i[vc];
      end
    end
  end

  assign scan_head = is_head(scan_ftype_i);
  assign scan_control = scan_vc_i == VcControl;
  assign head_sent = (next_seq_i - scan_seq_i) > (next_seq_i - sent_end_q);

  always_comb begin
    if (scan_control) begin
      scan_loop = 1'b0;
    end else if (scan_head) begin
      scan_loop = far_q || !head_sent;
    end else begin
      scan_loop = !scan_drop;
    end
  end

  always_comb begin
    scan_wait = 1'b0;
    if (scan_stored_i) begin
      if (scan_head && !scan_control && spacing_q != '0) begin
        scan_wait = 1'b1;
      end
      if (scan_loop && !scan_send_ok) begin
        scan_wait = 1'b1;
      end
      // a looped-back head joins the cut worm of its channel unless the input has sent that
      // worm's poisoned tail first
      if (scan_loop && scan_head && scan_poison) begin
        scan_wait = 1'b1;
      end
    end
  end

  assign scan_take_o = (state_q == RecoverScan) && scan_valid_i && !scan_wait;
  assign loop_issue  = scan_read_i && scan_loop;

  // logged entries, one for each looped-back or discarded packet
  logic log_q;
  logic log_loop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
      spacing_q <= '0;
      loop_valid_o <= 1'b0;
      log_q <= 1'b0;
      log_loop_q <= 1'b0;
    end else begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (scan_read_i && scan_head && !scan_control && scan_vc_i == VcWidth'(vc)) begin
          drop_q[vc] <= !scan_loop;
        end
      end
      if (start_i || (scan_read_i && scan_head && !scan_control)) begin
        spacing_q <= SpacingWidth'(EventSpacing);
      end else if (spacing_q != '0) begin
        spacing_q <= spacing_q - 1'b1;
      end
      loop_valid_o <= loop_issue;
      log_q <= scan_read_i && scan_head && !scan_control;
      log_loop_q <= scan_loop;
    end
  end

  assign loop_flit_o = scan_flit_i;

  // the routing word is taken from the flit as it leaves the store
  agr_route_word_t log_word;

  assign log_word = agr_route_word_t'(scan_flit_i.data[RouteWordWidth-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_o <= '0;
    end else begin
      event_o <= '0;
      if (log_q) begin
        event_o.valid  <= 1'b1;
        event_o.kind   <= EventCut;
        event_o.port   <= PortWidth'(Port);
        event_o.epoch  <= agr_epoch_t'(log_word.epoch);
        event_o.info   <= {3'b000, log_loop_q, scan_flit_i.vc};
        event_o.header <= log_word;
      end
    end
  end

  // recovery state
  assign scan_done = !scan_valid_i && quiet && !loop_pending_q;
  // the far end's number is applied one cycle after the notice is taken, because the
  // acknowledgment path reaches the replay limit and so the go-down decision
  logic notice_take;
  logic apply_q;
  logic [SeqWidth-1:0] apply_seq_q;

  assign notice_take = notice_i && (state_q == RecoverWait || (state_q == RecoverIdle && start_i));
  assign ack_force_o = apply_q;
  assign ack_seq_o   = apply_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q <= 1'b0;
      apply_seq_q <= '0;
    end else begin
      apply_q <= notice_take;
      if (notice_take) begin
        apply_seq_q <= notice_seq_i;
      end
    end
  end

  always_comb begin
    state_d = state_q;
    far_d = far_q;
    scan_start_o = 1'b0;
    scan_finish_o = 1'b0;
    unique case (state_q)
      RecoverIdle: begin
        if (start_i) begin
          state_d = notice_i ? RecoverSettle : RecoverWait;
          far_d   = notice_i;
        end
      end
      RecoverWait: begin
        if (notice_i) begin
          state_d = RecoverSettle;
          far_d   = 1'b1;
        end else if (timed_out) begin
          state_d = RecoverSettle;
          far_d   = 1'b0;
        end else if (store_empty_i && quiet) begin
          state_d = RecoverIdle;
        end
      end
      RecoverSettle: begin
        if (walk_idle_i && !apply_q) begin
          state_d = RecoverScan;
          scan_start_o = 1'b1;
        end
      end
      RecoverScan: begin
        if (scan_done) begin
          state_d = RecoverIdle;
          scan_finish_o = 1'b1;
        end
      end
      default: state_d = RecoverIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RecoverIdle;
      far_q <= 1'b0;
      sent_end_q <= '0;
      loop_pending_q <= 1'b0;
      start_q <= 1'b0;
    end else begin
      state_q <= state_d;
      far_q <= far_d;
      loop_pending_q <= scan_read_i;
      start_q <= start_i;
      // taken a cycle late, so that it counts the flit sent in the last cycle up
      if (start_q) begin
        sent_end_q <= next_seq_i;
      end
    end
  end

  assign active_o   = state_q != RecoverIdle;
  assign ack_hold_o = (state_q == RecoverSettle) || (state_q == RecoverScan);

  // assertions
`ifndef SYNTHESIS
  logic [SharedWidth-1:0] occ_total;

  always_comb begin
    occ_total = '0;
    for (int vc = 0; vc < NumVcs; vc++) begin
      occ_total = occ_total + SharedWidth'(occ_q[vc]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) loop_issue |-> scan_send_ok)
  else $error("agr_link_recovery: loop-back flit beyond the input's space");

  assert property (@(posedge clk_i) disable iff (!rst_ni) loop_issue && scan_head |-> !scan_poison)
  else $error("agr_link_recovery: looped-back head before the poisoned tail of its channel");

  assert property (@(posedge clk_i) disable iff (!rst_ni) occ_total <= SharedWidth'(Cfg.BufDepth))
  else $error("agr_link_recovery: input occupancy above its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) loop_issue |-> !scan_control)
  else $error("agr_link_recovery: control flit looped back");

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == RecoverIdle)
  else $error("agr_link_recovery: link left the up state during recovery");

  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_q |-> state_q == RecoverSettle)
  else $error("agr_link_recovery: far end's number applied outside the settle step");

  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_read_i |-> state_q == RecoverScan)
  else $error("agr_link_recovery: store read outside the scan");

  // cover points
  cover_loop_input_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                                          state_q == RecoverScan && scan_valid_i &&
                                          scan_stored_i && scan_loop && !scan_send_ok);
  cover_timeout_discard :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                                          scan_read_i && scan_head && !scan_control &&
                                          !scan_loop && !far_q);
  cover_recover_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == RecoverSettle && !walk_idle_i);
`endif

endmodule
