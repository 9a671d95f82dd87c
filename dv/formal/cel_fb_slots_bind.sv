bind cel_fb_slots cel_fb_slots_props u_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .o_bind_grant(o_bind_grant),
    .o_bind_slot (o_bind_slot),
    .i_free      (i_free),
    .free_r      (free_r),
    .owner_r     (owner_r),
    .held_r      (held_r)
);
