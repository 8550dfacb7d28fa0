module agr_link
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter int unsigned Port = 0,
    parameter type phy_req_t = agr_phy_req_t,
    parameter type phy_rsp_t = agr_phy_rsp_t
) (
    input  logic                                                   clk_i,
    // the assertions use the reset in disable iff, which lint takes for a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output phy_req_t                                               phy_tx_o,
    input  phy_rsp_t                                               phy_rx_i,
    input  agr_csr_cfg_t                                           cfg_i,
    input  logic                                                   enable_i,
    input  logic                                                   retrain_i,
    input  logic                                                   declare_i,
    input  logic                                                   far_notice_i,
    input  logic             [       SeqWidth-1:0]                 far_seq_i,
    output logic                                                   rx_valid_o,
    output agr_flit_t                                              rx_flit_o,
    output agr_table_read_t                                        lookahead_o,
    input  logic             [         NumVcs-1:0]                 rx_freed_i,
    input  logic                                                   rx_empty_i,
    input  logic             [         NumVcs-1:0]                 rx_poison_i,
    input  logic                                                   tx_valid_i,
    input  agr_flit_t                                              tx_flit_i,
    output logic                                                   tx_ready_o,
    output logic             [         NumVcs-1:0]                 tx_store_ok_o,
    output logic             [         NumVcs-1:0][FreedWidth-1:0] credit_return_o,
    output logic                                                   credit_reset_o,
    output agr_link_status_t                                       status_o,
    output logic                                                   down_o,
    output logic             [       SeqWidth-1:0]                 last_rx_seq_o,
    output logic             [NumPortCounters-1:0]                 count_o,
    // first transmission of a user flit on phy_tx_o
    output logic                                                   user_out_o,
    output agr_event_t                                             event_o
);

  typedef enum logic [1:0] {
    LinkTrainReset = 2'd0,
    LinkTrainReady = 2'd1,
    LinkUp         = 2'd2,
    LinkDown       = 2'd3
  } link_state_e;

  link_state_e state_q;
  link_state_e state_next;
  agr_fault_kind_e cause_q;
  agr_fault_kind_e cause_next;
  logic far_cause_q;
  logic far_cause_next;
  logic go_down;
  logic clear;

  logic link_up;
  logic link_down;
  logic train_ready;
  agr_train_e train;

  assign link_up = (state_q == LinkUp);
  assign link_down = (state_q == LinkDown);
  assign train_ready = (state_q == LinkTrainReady);

  always_comb begin
    unique case (state_q)
      LinkUp: train = TrainUp;
      LinkTrainReset: train = TrainReset;
      LinkTrainReady: train = TrainReady;
      default: train = TrainDown;
    endcase
  end

  // receive side, far-end fields one cycle after the word; an acknowledgment
  // taken before the numbering was cleared is dropped in the ready state
  logic good;
  logic bad;
  agr_train_e far_train;
  logic ack_valid;
  logic [SeqWidth-1:0] ack;
  logic replay_req;
  logic restart;
  logic [SeqWidth-1:0] last_seq;
  logic request_pending;
  logic request_sent;
  logic loop_valid;
  agr_flit_t loop_flit;

  agr_link_rx #(
      .phy_rsp_t(phy_rsp_t)
  ) u_rx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .phy_rx_i         (phy_rx_i),
      .link_up_i        (link_up),
      .train_ready_i    (train_ready),
      .take_old_ack_i   (link_down || (state_q == LinkTrainReset)),
      .request_sent_i   (request_sent),
      .loop_valid_i     (loop_valid),
      .loop_flit_i      (loop_flit),
      .lookahead_o      (lookahead_o),
      .rx_valid_o       (rx_valid_o),
      .rx_flit_o        (rx_flit_o),
      .credit_return_o  (credit_return_o),
      .good_o           (good),
      .bad_o            (bad),
      .far_train_o      (far_train),
      .ack_valid_o      (ack_valid),
      .ack_o            (ack),
      .replay_req_o     (replay_req),
      .restart_o        (restart),
      .last_seq_o       (last_seq),
      .request_pending_o(request_pending)
  );

  // freed slots of this end, cumulative per channel
  logic [NumVcs-1:0][FreedWidth-1:0] freed_q;
  logic [NumVcs-1:0][FreedWidth-1:0] freed;

  always_comb begin
    for (int vc = 0; vc < NumVcs; vc++) begin
      freed[vc] = freed_q[vc] + FreedWidth'(rx_freed_i[vc]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else if (restart) begin
      freed_q <= '0;
    end else begin
      freed_q <= freed;
    end
  end

  // transmit side
  logic tx_empty;
  logic replay;
  logic replay_limit;
  logic flit_out;
  logic recovering;
  logic ack_force;
  logic [SeqWidth-1:0] far_ack;
  logic ack_hold;
  logic tx_ack_valid;
  logic [SeqWidth-1:0] tx_ack;
  logic arriving;
  logic store_empty;
  logic [NumVcs-1:0] store_open;
  logic [SeqWidth-1:0] next_seq;
  logic walk_idle;
  logic scan_start;
  logic scan_take;
  logic scan_finish;
  logic scan_valid;
  logic scan_stored;
  logic [SeqWidth-1:0] scan_seq;
  logic [VcWidth-1:0] scan_vc;
  agr_flit_type_e scan_ftype;
  logic scan_read;
  agr_flit_t scan_flit;
  agr_event_t recovery_event;

  // the far end's last accepted number acts as a final acknowledgment
  assign tx_ack_valid = ack_force || (ack_valid && !train_ready && !ack_hold);
  assign tx_ack = ack_force ? far_ack : ack;

  agr_link_tx #(
      .Cfg      (Cfg),
      .phy_req_t(phy_req_t)
  ) u_tx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .enable_i         (enable_i),
      .link_up_i        (link_up),
      .link_down_i      (link_down),
      .hold_i           (link_down || recovering),
      .train_i          (train),
      .clear_i          (clear),
      .tx_valid_i       (tx_valid_i),
      .tx_flit_i        (tx_flit_i),
      .tx_ready_o       (tx_ready_o),
      .tx_store_ok_o    (tx_store_ok_o),
      .ack_valid_i      (tx_ack_valid),
      .ack_i            (tx_ack),
      .replay_req_i     (replay_req),
      .last_seq_i       (last_seq),
      .request_pending_i(request_pending),
      .freed_i          (freed),
      .request_sent_o   (request_sent),
      .empty_o          (tx_empty),
      .replay_o         (replay),
      .replay_limit_o   (replay_limit),
      .flit_out_o       (flit_out),
      .user_out_o       (user_out_o),
      .phy_tx_o         (phy_tx_o),
      .arriving_o       (arriving),
      .store_empty_o    (store_empty),
      .open_o           (store_open),
      .next_seq_o       (next_seq),
      .walk_idle_o      (walk_idle),
      .scan_start_i     (scan_start),
      .scan_take_i      (scan_take),
      .scan_finish_i    (scan_finish),
      .scan_valid_o     (scan_valid),
      .scan_stored_o    (scan_stored),
      .scan_seq_o       (scan_seq),
      .scan_vc_o        (scan_vc),
      .scan_ftype_o     (scan_ftype),
      .scan_read_o      (scan_read),
      .scan_flit_o      (scan_flit)
  );

  // loop-back and discard of the stored packets once the link has left the up state
  agr_link_recovery #(
      .Cfg (Cfg),
      .Port(Port)
  ) u_recovery (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .timeout_i    (cfg_i.recovery_timeout),
      .start_i      (go_down),
      .notice_i     (far_notice_i),
      .notice_seq_i (far_seq_i),
      .active_o     (recovering),
      .ack_force_o  (ack_force),
      .ack_seq_o    (far_ack),
      .ack_hold_o   (ack_hold),
      .store_empty_i(store_empty),
      .arriving_i   (arriving),
      .open_i       (store_open),
      .next_seq_i   (next_seq),
      .walk_idle_i  (walk_idle),
      .scan_start_o (scan_start),
      .scan_take_o  (scan_take),
      .scan_finish_o(scan_finish),
      .scan_valid_i (scan_valid),
      .scan_stored_i(scan_stored),
      .scan_seq_i   (scan_seq),
      .scan_vc_i    (scan_vc),
      .scan_ftype_i (scan_ftype),
      .scan_read_i  (scan_read),
      .scan_flit_i  (scan_flit),
      .rx_valid_i   (rx_valid_o),
      .rx_vc_i      (rx_flit_o.vc),
      .rx_freed_i   (rx_freed_i),
      .rx_poison_i  (rx_poison_i),
      .loop_valid_o (loop_valid),
      .loop_flit_o  (loop_flit),
      .event_o      (recovery_event)
  );

  // no good word within the link-down time-out
  logic [TimeoutWidth-1:0] silent_q;
  logic rx_timeout;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silent_q <= '0;
    end else if (!link_up || good) begin
      silent_q <= '0;
    end else if (silent_q != '1) begin
      silent_q <= silent_q + 1'b1;
    end
  end

  assign rx_timeout = (cfg_i.link_down_timeout != '0) && (silent_q >= cfg_i.link_down_timeout);

  // far end seen out of the up state since this end began training
  logic far_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_left_q <= 1'b0;
    end else if (state_q != LinkTrainReset) begin
      far_left_q <= 1'b0;
    end else if (good && far_train != TrainUp) begin
      far_left_q <= 1'b1;
    end
  end

  // link state
  always_comb begin
    state_next = state_q;
    cause_next = cause_q;
    far_cause_next = far_cause_q;
    go_down = 1'b0;
    clear = 1'b0;
    if (!enable_i) begin
      state_next = LinkDown;
      if (link_up) begin
        go_down = 1'b1;
        cause_next = FaultSoftware;
        far_cause_next = 1'b0;
      end
    end else begin
      unique case (state_q)
        LinkUp: begin
          go_down = 1'b1;
          far_cause_next = 1'b0;
          state_next = LinkDown;
          if (phy_rx_i.los) begin
            cause_next = FaultLossOfSignal;
          end else if (good && (far_train == TrainReset || far_train == TrainDown)) begin
            cause_next = FaultLossOfSignal;
            far_cause_next = 1'b1;
          end else if (rx_timeout) begin
            cause_next = FaultTimeout;
          end else if (replay_limit) begin
            cause_next = FaultReplayLimit;
          end else if (declare_i) begin
            cause_next = FaultSoftware;
          end else if (retrain_i) begin
            cause_next = FaultSoftware;
            state_next = LinkTrainReset;
          end else begin
            go_down = 1'b0;
            far_cause_next = far_cause_q;
            state_next = LinkUp;
          end
        end
        LinkDown: begin
          if (retrain_i) begin
            state_next = LinkTrainReset;
          end
        end
        LinkTrainReset: begin
          if (tx_empty && !recovering && rx_empty_i && !rx_valid_o && far_left_q) begin
            state_next = LinkTrainReady;
            clear = 1'b1;
          end
        end
        LinkTrainReady: begin
          if (restart) begin
            state_next = LinkUp;
          end
        end
        default: state_next = LinkDown;
      endcase
    end
  end

  // the up flag has its own flop because live ports fan out into every allocation path
  logic status_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LinkTrainReset;
      status_up_q <= 1'b0;
      cause_q <= FaultLossOfSignal;
      far_cause_q <= 1'b0;
    end else begin
      state_q <= state_next;
      status_up_q <= state_next == LinkUp;
      cause_q <= cause_next;
      far_cause_q <= far_cause_next;
    end
  end

  // status, pulses and events
  logic up_event;

  assign up_event = train_ready && enable_i && restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_o <= 1'b0;
      credit_reset_o <= 1'b0;
      event_o <= '0;
    end else begin
      down_o <= go_down;
      credit_reset_o <= up_event;
      event_o <= recovery_event;
      if (go_down || up_event) begin
        event_o.valid  <= 1'b1;
        event_o.kind   <= go_down ? EventLinkDown : EventLinkUp;
        event_o.port   <= PortWidth'(Port);
        event_o.info   <= go_down ? {4'd0, far_cause_next, cause_next} : '0;
        event_o.header <= '0;
        event_o.epoch  <= '0;
      end
    end
  end

  assign status_o = '{
          up: status_up_q,
          training: (state_q == LinkTrainReset) || (state_q == LinkTrainReady),
          cause: cause_q
      };

  assign last_rx_seq_o = last_seq;

  always_comb begin
    count_o = '0;
    count_o[PortCountFlitIn] = rx_valid_o;
    count_o[PortCountFlitOut] = flit_out;
    count_o[PortCountCrcError] = bad;
    count_o[PortCountReplay] = replay;
    count_o[PortCountLinkDown] = down_o;
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear |-> state_q == LinkTrainReset)
  else $error("agr_link: numbering cleared outside training");

  assert property (@(posedge clk_i) disable iff (!rst_ni) down_o |=> !down_o)
  else $error("agr_link: down pulse longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) status_up_q == link_up)
  else $error("agr_link: status up flag disagrees with the link state");

  assert property (@(posedge clk_i) disable iff (!rst_ni) recovery_event.valid |-> !(go_down || up_event))
  else $error("agr_link: recovery entry meets a link entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) loop_valid |-> !link_up)
  else $error("agr_link: loop-back while the link is up");

  // cover points
  cover_down_on_head :
  cover property (@(posedge clk_i) disable iff (!rst_ni) go_down && tx_valid_i && is_head(
      tx_flit_i.ftype
  ));
  cover_retrain_input_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                                             state_q == LinkTrainReset && far_left_q &&
                                             !rx_empty_i);

`endif

endmodule
