bind agr_sw_alloc agr_sw_alloc_checker #(
    .NumClasses(NumClasses)
) u_sw_alloc_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .eligible_i          (eligible_i),
    .target_i            (target_i),
    .class_i             (class_i),
    .escape_head_i       (escape_head),
    .input_pick_i        (input_pick),
    .input_class_i       (input_class),
    .input_target_i      (input_target),
    .input_escape_entry_i(input_escape_entry),
    .head_turn_i         (head_turn_q),
    .head_asked_i        (head_asked_q),
    .grant_i             (grant_o),
    .send_input_i        (send_input_o)
);

bind agr_xbar agr_xbar_checker #(
    .NumIn (NumIn),
    .NumOut(NumOut)
) u_xbar_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .sel_valid_i(sel_valid_i),
    .sel_i      (sel_i),
    .sel_vc_i   (sel_vc_i),
    .in_flit_i  (in_flit_i),
    .out_valid_i(out_valid_o),
    .out_flit_i (out_flit_o)
);

// a begin of the compute unit in the cycle of a commit refuses the commit
bind agr_table_mgr agr_table_mgr_checker u_table_mgr_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .commit_i      (commit_i && !unit_begin_i),
    .commit_epoch_i(commit_epoch_i),
    .state_i       (state_q),
    .copy_state_i  (copy_state_q)
);

bind agr_input_unit agr_input_swap_checker u_input_swap_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .table_state_i(table_state_i),
    .alloc_req_i  (alloc_req_o),
    .grant_i      (grant_i)
);

bind agr_input_route agr_input_route_checker u_input_route_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .table_state_i(table_state_i),
    .route_used_i (compute_arrival || reread_q),
    .word_i       (compute_word),
    .route_i      (computed_route)
);

bind agr_drain agr_drain_checker #(
    .WindowDepth(WindowDepth),
    .SlotWidth  ($bits(slot_t)),
    .CountWidth (BufCountWidth)
) u_drain_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .reinject_valid_i(reinject_valid_o),
    .reinject_flit_i (reinject_flit_o),
    .reinject_ready_i(reinject_ready_i),
    .window_i        (window_q),
    .b_okay_i        (rsp_i.b_valid && req_o.b_ready && rsp_i.b.resp == 2'b00),
    .flits_i         (flits_q),
    .window_free_i   (window_free),
    .poison_drop_i   (stage_pop && drop)
);

bind agr_input_unit agr_input_control_checker u_input_control_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rx_valid_i     (rx_valid_i),
    .rx_flit_i      (rx_flit_i),
    .control_keep_i (control_keep_i),
    .control_valid_i(control_valid_o),
    .control_flit_i (control_flit_o),
    .write_valid_i  (write_valid)
);

bind agr_reconfig agr_record_checker #(
    .Depth     (Cfg.RecordDepth),
    .NumAlloc  (NumNew),
    .CountWidth(CountWidth)
) u_record_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .active_i       (active),
    .active_valid_i (active_valid),
    .live_ports_i   (live_ports_i),
    .declared_i     (closed_q),
    .closed_early_i (closed_early),
    .drop_ports_i   (declare_drop),
    .control_valid_i(control_valid_i),
    .control_flit_i (control_flit_i),
    .valid_i        (u_record.valid_q),
    .notice_i       (u_record.notice_q),
    .queued_i       (u_record.queued_q),
    .expected_i     (u_record.expected_q),
    .retire_i       (u_record.retire),
    .retired_i      (u_record.retired_q),
    .stale_i        (u_record.stale_q),
    .behind_i       (u_record.behind),
    .map_busy_i     (entry_busy),
    .written_i      (entry_written),
    .written_owed_i (u_record.written_owed),
    .deferring_i    (deferring),
    .queue_valid_i  (u_defer.queue_valid_q),
    .queue_notice_i (u_defer.queue_notice_q),
    .deferred_i     (deferred[NumTorusPorts-1:0]),
    .dim_last_i     (cfg_i.dim_last),
    .map_op_valid_i (map_op_valid_o),
    .map_op_ready_i (map_op_ready_i),
    .map_op_i       (map_op_o),
    .map_op_done_i  (map_op_done_i),
    .stage_valid_i  (u_record.stage_valid_q),
    .stage_notice_i (u_record.stage_notice_q),
    .stage_queued_i (u_record.stage_queued_q),
    .free_slot_i    (u_record.free_slot_q),
    .rank_slot_i    (u_record.rank_slot_q),
    .rank_written_i (u_record.rank_written_q),
    .alloc_ok_i     (alloc_ok),
    .alloc_notice_i (alloc_notice),
    .alloc_owed_i   (alloc_owed),
    .alloc_queued_i (alloc_ports),
    .alloc_taken_i  (alloc_taken),
    .take_i         (record_take),
    .select_notice_i(record_notice),
    .select_ports_i (record_ports),
    .used_i         (record_used),
    .in_alloc_i     (u_send.req_valid_q && u_send.req_notice_q),
    .alloc_flit_i   (done_notice),
    .alloc_ports_i  (u_send.req_ports_q),
    .alloc_epoch_i  (u_send.req_epoch_q),
    .alloc_gone_i   (u_send.req_gone_q),
    .ack_request_i  (u_send.req_valid_q && !u_send.req_notice_q),
    .older_i        (u_record.older_q),
    .ack_chosen_i   (u_send.load && u_send.choose_ack ? u_send.ack_pick : '0),
    .ack_push_i     (u_send.ack_push),
    .ack_count_i    (u_send.ack_count_q),
    .lookup_new_i   (decide_new),
    .declaring_i    (|(link_declare_q | settle_q | waiting_q)),
    .map_waiting_i  (map_busy || defer_busy),
    .flood_busy_i   (flood_busy_o)
);
