bind cel_seq_recovery cel_seq_recovery_props u_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_wait_push    (i_wait_push),
    .wait_in_ready  (wait_in_ready),
    .o_grant_valid  (o_grant_valid),
    .o_grant_entry  (o_grant_entry),
    .o_grant_reserve(o_grant_reserve),
    .o_grant_slot   (o_grant_slot),
    .i_grant_take   (i_grant_take),
    .i_free         (i_free),
    .i_free_slot    (i_free_slot),
    .i_free_channel (i_free_channel),
    .busy_r         (busy_r),
    .used_r         (used_r),
    .chan_used_r    (chan_used_r)
);
