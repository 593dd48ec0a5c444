// ============================================================================
// gmb_fv_bind_sum.sv  Contribution and progress checks bound into simulation
// ============================================================================

bind gmb_slice_acc gmb_fv_sum_slice u_fv_sum_slice (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (i_valid),
    .i_stop       (o_stop),
    .i_tag        (i_tag),
    .i_channel    (i_channel),
    .i_issued     (i_issued),
    .i_z          (i_z),
    .i_acc_valid  (o_acc_valid),
    .i_acc_stop   (i_acc_stop),
    .i_acc_tag    (o_acc_tag),
    .i_acc_partial(o_acc_partial)
);

bind gmb_cascade_node gmb_fv_sum_node #(
    .IS_HEAD(IS_HEAD)
) u_fv_sum_node (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_acc_valid   (i_acc_valid),
    .i_acc_stop    (o_acc_stop),
    .i_acc_tag     (i_acc_tag),
    .i_acc_group   (i_acc_group),
    .i_acc_partial (i_acc_partial),
    .i_in_valid    (i_chain_valid),
    .i_in_stop     (o_chain_stop),
    .i_in_tag      (i_chain_tag),
    .i_in_group    (i_chain_group),
    .i_in_value    (i_chain_value),
    .i_out_valid   (o_chain_valid),
    .i_out_stop    (i_chain_stop),
    .i_out_tag     (o_chain_tag),
    .i_out_group   (o_chain_group),
    .i_out_value   (o_chain_value),
    .i_window_id   (i_window_id),
    .i_record_valid(i_record_valid),
    .i_line_mode   (i_line_mode),
    .i_skip        (i_skip),
    .i_length      (i_length),
    .i_wake_valid  (i_wake_valid),
    .i_wake_sample (i_wake_sample),
    .i_abandon     (i_abandon),
    .i_abandon_id  (i_abandon_id)
);

bind gmb_cascade_node gmb_fv_abandon_progress #(
    .IS_HEAD(IS_HEAD)
) u_fv_abandon_progress (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_in_valid    (i_chain_valid),
    .i_in_stop     (o_chain_stop),
    .i_in_tag      (i_chain_tag),
    .i_in_group    (i_chain_group),
    .i_out_valid   (o_chain_valid),
    .i_out_stop    (i_chain_stop),
    .i_out_tag     (o_chain_tag),
    .i_out_group   (o_chain_group),
    .i_window_id   (i_window_id),
    .i_record_valid(i_record_valid),
    .i_line_mode   (i_line_mode),
    .i_abandon     (i_abandon),
    .i_abandon_id  (i_abandon_id)
);
