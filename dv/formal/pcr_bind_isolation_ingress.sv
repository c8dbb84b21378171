`default_nettype none

bind pcr_ingress pcr_isolation_ingress_check u_isolation_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (valid_q[LAST-1] && burst_open),
    .beat_sat_i     (g_burst.beat_sat_q[LAST-1]),
    .beat_settings_i(g_burst.beat_settings_q[LAST-1]),
    .sb_valid_i     (sb_valid_o),
    .sb_i           (sb_o)
);

`default_nettype wire
