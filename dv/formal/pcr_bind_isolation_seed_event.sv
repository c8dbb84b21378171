`default_nettype none

bind pcr_pream pcr_isolation_seed_event_check u_isolation_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid_i        (valid_line_q[FIT_LAT]),
    .first_i        (first_line_q[FIT_LAT]),
    .nosync_i       (sync_event9_q.nosync),
    .nosync_before_i(nosync_before)
);

`default_nettype wire
