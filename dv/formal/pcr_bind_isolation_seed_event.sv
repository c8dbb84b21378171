`default_nettype none

bind pcr_pream pcr_isolation_seed_event_check #(
    .LATENCY(PREAM_LAT)
) u_isolation_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .in_valid_i      (valid_i),
    .in_first_i      (sb_i.first),
    .in_close_i      (sb_i.burst.gate_close),
    .in_close_lane_i (sb_i.burst.gate_close_lane),
    .cut_i           (cut_q[CUT_DELAY]),
    .valid_i         (valid_line_q[FIT_LAT]),
    .first_i         (first_line_q[FIT_LAT]),
    .stop_i          (stop9_q),
    .stopped_before_i(stopped_before),
    .event_i         (event_o)
);

`default_nettype wire
