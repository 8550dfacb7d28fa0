module agr_link_tx
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type phy_req_t = agr_phy_req_t
) (
    input  logic                                          clk_i,
    // the assertions use the reset in disable iff, which lint takes for a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // the transmitter reads three of the configuration fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  agr_csr_cfg_t                                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          enable_i,
    input  logic                                          link_up_i,
    input  logic                                          link_down_i,
    input  logic                                          hold_i,
    input  agr_train_e                                    train_i,
    input  logic                                          clear_i,
    input  logic                                          tx_valid_i,
    input  agr_flit_t                                     tx_flit_i,
    output logic                                          tx_ready_o,
    output logic           [  NumVcs-1:0]                 tx_store_ok_o,
    input  logic                                          ack_valid_i,
    input  logic           [SeqWidth-1:0]                 ack_i,
    input  logic                                          replay_req_i,
    input  logic           [SeqWidth-1:0]                 last_seq_i,
    input  logic                                          request_pending_i,
    input  logic           [  NumVcs-1:0][FreedWidth-1:0] freed_i,
    output logic                                          request_sent_o,
    output logic                                          empty_o,
    output logic                                          replay_o,
    output logic                                          replay_limit_o,
    output logic                                          flit_out_o,
    output logic                                          user_out_o,
    output phy_req_t                                      phy_tx_o,
    output logic                                          arriving_o,
    output logic                                          store_empty_o,
    output logic           [  NumVcs-1:0]                 open_o,
    output logic           [SeqWidth-1:0]                 next_seq_o,
    output logic                                          walk_idle_o,
    input  logic                                          scan_start_i,
    input  logic                                          scan_take_i,
    input  logic                                          scan_finish_i,
    output logic                                          scan_valid_o,
    output logic                                          scan_stored_o,
    output logic           [SeqWidth-1:0]                 scan_seq_o,
    output logic           [ VcWidth-1:0]                 scan_vc_o,
    output agr_flit_type_e                                scan_ftype_o,
    output logic                                          scan_read_o,
    output agr_flit_t                                     scan_flit_o
);

  localparam int unsigned SkidCountWidth = $clog2(Cfg.SkidDepth + 1);
  localparam int unsigned SkidIndexWidth = (Cfg.SkidDepth > 1) ? $clog2(Cfg.SkidDepth) : 1;
  localparam int unsigned ReadyMargin = 3;
  localparam int unsigned QuietCycles = 3;

  // skid behind tx_ready_o
  agr_flit_t [Cfg.SkidDepth-1:0] skid_q;
  logic [SkidIndexWidth-1:0] skid_head_q;
  logic [SkidIndexWidth-1:0] skid_tail_q;
  logic [SkidCountWidth-1:0] skid_count_q;
  logic [SkidCountWidth-1:0] skid_count_next;
  logic skid_push;
  logic skid_pop;

  // store
  logic [NumVcs-1:0] store_ok;
  logic [NumVcs-1:0] store_ok_next;
  logic store_push;
  agr_flit_t store_flit;
  logic [SeqWidth-1:0] next_seq;
  logic ack_progress;
  logic replay_start;
  logic replaying;
  logic replay_valid;
  logic [SeqWidth-1:0] replay_seq;
  agr_flit_t replay_flit;
  logic unacked;
  logic store_empty;

  // word choice
  logic send_replay;
  logic send_new;
  logic park;
  logic send_idle;
  logic send_any;
  agr_flit_t new_flit;

  assign new_flit = (skid_count_q != '0) ? skid_q[skid_head_q] : tx_flit_i;
  assign send_replay = link_up_i && replay_valid;
  assign send_new = link_up_i && !replaying && ((skid_count_q != '0) || tx_valid_i);

  // a down or recovering link still takes the rest of every packet that holds
  // one of its channels and keeps it in the store, unsent, for recovery
  assign park = hold_i && ((skid_count_q != '0) || tx_valid_i);

  assign store_push = send_new || park;
  assign store_flit = new_flit;

  assign skid_pop = store_push && (skid_count_q != '0);
  assign skid_push = tx_valid_i && !(store_push && (skid_count_q == '0));

  always_comb begin
    skid_count_next = skid_count_q;
    if (skid_push && !skid_pop) begin
      skid_count_next = skid_count_q + 1'b1;
    end else if (!skid_push && skid_pop) begin
      skid_count_next = skid_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_head_q  <= '0;
      skid_tail_q  <= '0;
      skid_count_q <= '0;
    end else begin
      if (skid_push) begin
        skid_tail_q <= (skid_tail_q == SkidIndexWidth'(Cfg.SkidDepth - 1)) ? '0 : skid_tail_q + 1'b1;
      end
      if (skid_pop) begin
        skid_head_q <= (skid_head_q == SkidIndexWidth'(Cfg.SkidDepth - 1)) ? '0 : skid_head_q + 1'b1;
      end
      skid_count_q <= skid_count_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_push) begin
      skid_q[skid_tail_q] <= tx_flit_i;
    end
  end

  // acknowledgment time-out and replay count
  logic [TimeoutWidth-1:0] ack_timer_q;
  logic [3:0] replay_count_q;
  logic ack_timeout;
  logic replay_due;

  assign ack_timeout = link_up_i && unacked && (cfg_i.ack_timeout != '0)
                     && (ack_timer_q >= cfg_i.ack_timeout);
  assign replay_due = link_up_i && (replay_req_i || ack_timeout);
  assign replay_limit_o = replay_due && !ack_progress && (cfg_i.replay_limit != '0)
                        && (replay_count_q >= cfg_i.replay_limit);
  assign replay_start = replay_due && !replay_limit_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_timer_q <= '0;
      replay_count_q <= '0;
    end else begin
      if (!link_up_i || !unacked || ack_progress || replay_start) begin
        ack_timer_q <= '0;
      end else if (ack_timer_q != '1) begin
        ack_timer_q <= ack_timer_q + 1'b1;
      end
      if (!link_up_i || ack_progress) begin
        replay_count_q <= replay_start ? 4'd1 : 4'd0;
      end else if (replay_start && replay_count_q != '1) begin
        replay_count_q <= replay_count_q + 1'b1;
      end
    end
  end

  agr_retry_store #(
      .Cfg(Cfg)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .arrive_valid_i (tx_valid_i),
      .arrive_vc_i    (tx_flit_i.vc),
      .arrive_ftype_i (tx_flit_i.ftype),
      .store_ok_o     (store_ok),
      .store_ok_next_o(store_ok_next),
      .push_i         (store_push),
      .push_flit_i    (store_flit),
      .next_seq_o     (next_seq),
      .ack_valid_i    (ack_valid_i),
      .ack_i          (ack_i),
      .ack_progress_o (ack_progress),
      .replay_start_i (replay_start),
      .replay_enable_i(link_up_i),
      .replaying_o    (replaying),
      .replay_valid_o (replay_valid),
      .replay_seq_o   (replay_seq),
      .replay_flit_o  (replay_flit),
      .unacked_o      (unacked),
      .empty_o        (store_empty),
      .open_o         (open_o),
      .walk_idle_o    (walk_idle_o),
      .scan_start_i   (scan_start_i),
      .scan_take_i    (scan_take_i),
      .scan_finish_i  (scan_finish_i),
      .scan_valid_o   (scan_valid_o),
      .scan_stored_o  (scan_stored_o),
      .scan_seq_o     (scan_seq_o),
      .scan_vc_o      (scan_vc_o),
      .scan_ftype_o   (scan_ftype_o),
      .scan_read_o    (scan_read_o),
      .scan_flit_o    (scan_flit_o)
  );

  assign arriving_o = tx_valid_i || (skid_count_q != '0);
  assign store_empty_o = store_empty;
  assign next_seq_o = next_seq;

  // idle words on change, request and heartbeat
  logic [SeqWidth-1:0] sent_ack_q;
  logic [NumVcs-1:0][FreedWidth-1:0] sent_freed_q;
  logic [TimeoutWidth-1:0] silent_q;
  logic training;
  logic heartbeat_due;
  logic idle_due;

  assign training = (train_i == TrainReset) || (train_i == TrainReady);
  assign heartbeat_due = (cfg_i.heartbeat != '0) && (silent_q >= cfg_i.heartbeat);
  assign idle_due = (sent_ack_q != last_seq_i) || (sent_freed_q != freed_i)
                  || (link_up_i && request_pending_i) || heartbeat_due;
  assign send_idle = enable_i && !send_replay && !send_new
                   && (training || ((link_up_i || link_down_i) && idle_due));
  assign send_any = send_replay || send_new || send_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_ack_q <= '1;
      sent_freed_q <= '0;
      silent_q <= '0;
    end else begin
      if (send_any) begin
        sent_ack_q <= last_seq_i;
        sent_freed_q <= freed_i;
        silent_q <= TimeoutWidth'(1);
      end else if (silent_q != '1) begin
        silent_q <= silent_q + 1'b1;
      end
    end
  end

  assign request_sent_o = send_any && link_up_i && request_pending_i;

  // framing and crc
  agr_phy_word_t word;
  logic [CrcWidth-1:0] crc;

  always_comb begin
    word = '0;
    word.valid = send_any;
    word.ctrl.train = train_i;
    word.ctrl.ack = last_seq_i;
    word.ctrl.replay_req = link_up_i && request_pending_i;
    word.ctrl.freed = freed_i;
    if (send_replay) begin
      word.ctrl.is_data = 1'b1;
      word.ctrl.seq = replay_seq;
      word.ctrl.vc = replay_flit.vc;
      word.ctrl.ftype = replay_flit.ftype;
      word.ctrl.poison = replay_flit.poison;
      word.data = replay_flit.data;
    end else if (send_new) begin
      word.ctrl.is_data = 1'b1;
      word.ctrl.seq = next_seq;
      word.ctrl.vc = new_flit.vc;
      word.ctrl.ftype = new_flit.ftype;
      word.ctrl.poison = new_flit.poison;
      word.data = new_flit.data;
    end
  end

  agr_crc32 u_crc (
      .message_i({word.ctrl[$bits(agr_link_ctrl_t)-CrcWidth-1:0], word.data}),
      .crc_o    (crc)
  );

  agr_phy_word_t phy_q;
  logic user_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_q  <= '0;
      user_q <= 1'b0;
    end else begin
      user_q <= send_new && new_flit.vc != VcControl;
      phy_q <= word;
      phy_q.ctrl.crc <= crc;
      if (!send_any) begin
        phy_q <= '0;
      end
    end
  end

  assign phy_tx_o = '{word: phy_q};

  // link ready, dropped early enough that the skid takes every flit in flight
  logic ready_q;
  logic [NumVcs-1:0] store_ok_up_q;
  logic [1:0] quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      store_ok_up_q <= '0;
      quiet_q <= '0;
    end else begin
      ready_q <= ((link_up_i && !replaying && !replay_start) || hold_i)
               && (skid_count_next <= SkidCountWidth'(Cfg.SkidDepth - ReadyMargin));
      store_ok_up_q <= store_ok_next & {NumVcs{link_up_i}};
      if (ready_q) begin
        quiet_q <= '0;
      end else if (quiet_q != 2'(QuietCycles)) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  assign tx_ready_o = ready_q;
  assign empty_o = store_empty && (skid_count_q == '0) && !tx_valid_i
                 && (quiet_q == 2'(QuietCycles));
  assign replay_o = replay_start;
  assign flit_out_o = phy_q.valid && phy_q.ctrl.is_data;
  assign user_out_o = user_q;
  // the store's space and the link's up state are combined before the flop, because the
  // allocators read this at the start of their stage
  assign tx_store_ok_o = store_ok_up_q;

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_store_ok_o == (store_ok & {NumVcs{$past(
      link_up_i
  )}}))
  else $error("agr_link_tx: store space offered apart from the link state");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   skid_push |-> (skid_count_q < SkidCountWidth'(Cfg.SkidDepth)) || skid_pop)
  else $error("agr_link_tx: skid overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_pop |-> skid_count_q != '0)
  else $error("agr_link_tx: skid underflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(send_replay && send_new))
  else $error("agr_link_tx: resend and new flit in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_valid_i |-> !$isunknown(
      tx_flit_i.ftype
  ) && !$isunknown(
      tx_flit_i.vc
  ))
  else $error("agr_link_tx: flit control unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) send_any |-> enable_i)
  else $error("agr_link_tx: word sent on a disabled link");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_up_i |-> !send_new)
  else $error("agr_link_tx: new flit sent while the link is not up");

  assert property (@(posedge clk_i) disable iff (!rst_ni) link_up_i |-> !hold_i)
  else $error("agr_link_tx: flits parked while the link is up");

  assert property (@(posedge clk_i) disable iff (!rst_ni) user_out_o |->
                   flit_out_o && phy_q.ctrl.vc != VcControl)
  else $error("agr_link_tx: user flit counted without a user data word");
`endif

endmodule
