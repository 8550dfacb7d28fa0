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
    .NumOut(NumOut),
    .flit_t(flit_t)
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
