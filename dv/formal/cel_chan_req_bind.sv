bind cel_chan_req cel_chan_req_props u_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_credits   (i_credits),
    .rreq_issue  (rreq_issue),
    .i_pop       (i_pop),
    .rreq_valid_r(rreq_valid_r),
    .count_r     (count_r)
);
