`default_nettype none

bind pcr_egress pcr_isolation_egress_check #(
    .INDEX_W($bits(report_o.lock) + 1)
) u_isolation_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (valid_i),
    .first_i     (sb_i.first),
    .sync_i      (sb_i.burst.sync),
    .gate_close_i(sb_i.burst.gate_close),
    .nosync_i    (sb_i.burst.nosync),
    .cut_i       (g_burst.cut),
    .mode_i      (g_burst.mode),
    .mode_q_i    (g_burst.mode_q),
    .base_i      (g_burst.base)
);

`default_nettype wire
