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

bind agr_table_mgr agr_table_mgr_checker u_table_mgr_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .commit_i      (commit_i),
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

bind agr_reconfig_record agr_record_checker #(
    .Depth     (Depth),
    .NumAlloc  (NumAlloc),
    .CountWidth(CountWidth),
    .RankWidth ($bits(rank_t))
) u_record_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .valid_i         (valid_q),
    .notice_i        (notice_q),
    .queued_i        (queued_q),
    .expected_i      (expected_q),
    .retire_i        (retire),
    .stage_valid_i   (stage_valid_q),
    .stage_notice_i  (stage_notice_q),
    .stage_queued_i  (stage_queued_q),
    .stage_expected_i(stage_expected_q),
    .free_slot_i     (free_slot_q),
    .stage_rank_i    (stage_rank),
    .alloc_ok_i      (alloc_ok_o),
    .alloc_notice_i  (alloc_notice_i),
    .alloc_queued_i  (alloc_queued_i),
    .drop_ports_i    (drop_ports_i),
    .ack_valid_i     (ack_valid_i),
    .ack_i           (ack_i),
    .used_i          (used_o)
);
