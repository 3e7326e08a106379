// Producer contract and class arbiter checks bound into the transmit arbiter.

// The same contract on the completion and message inputs of the arbiter
bind hnt_tx_arb hnt_tx_stream_props #(
    .Cls  (hnt_tx_arb_pkg::ClassCpl),
    .MaxDw(3 + 128)
) u_cpl_stream_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear_i   (cpl_abort_i || link_reset_i),
    .withdraw_i(fn_reset_i),
    .valid_i   (cpl_valid_i),
    .ready_i   (cpl_ready_o),
    .beat_i    (cpl_beat_i),
    .meta_i    (cpl_meta_i)
);

bind hnt_tx_arb hnt_tx_stream_props #(
    .Cls  (hnt_tx_arb_pkg::ClassMsg),
    .MaxDw(5)
) u_msg_stream_props (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear_i(fn_reset_i || link_reset_i),
    .valid_i(msg_valid_i),
    .ready_i(msg_ready_o),
    .beat_i (msg_beat_i),
    .meta_i (msg_meta_i)
);

// Class arbiter contract
bind hnt_tx_arb_drr hnt_tx_arb_drr_props #(
    .Classes(Classes)
) u_drr_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear_i      (clear_i),
    .enable_i      (enable_i),
    .cand_i        (cand_i),
    .pair_i        (pair_i),
    .grant_o       (grant_o),
    .grant_class_o (grant_class_o),
    .second_o      (second_o),
    .second_class_o(second_class_o)
);
