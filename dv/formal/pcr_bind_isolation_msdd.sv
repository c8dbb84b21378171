`default_nettype none

bind pcr_msdd pcr_isolation_msdd_check #(
    .LANES   (LANES),
    .TAPS_OUT(TAPS_OUT),
    .ENTRY_W ($bits(output_history_q) / TAPS_OUT)
) u_isolation_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (valid_i),
    .first_i       (sb_i.first),
    .open_lane_i   (sb_i.burst.open_lane),
    .absent_in     (absent_in),
    .valid_last_i  (valid_q[STAGE_LAST]),
    .first_last_i  (sb_q[STAGE_LAST].first),
    .history_window(output_window[TAPS_OUT-1:0])
);

bind pcr_msdd_anchor pcr_isolation_anchor_check #(
    .HISTORY_W($bits(anchor_history_q))
) u_isolation_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (valid_i),
    .first_i       (first_i),
    .history_window(anchor_window[TAPS-1:0]),
    .valid_q       (valid_q),
    .first_q       (first_q),
    .anchor_start  (anchor_start)
);

bind pcr_msdd_refine pcr_isolation_refine_check #(
    .TAPS      (TAPS),
    .ENTRY_W   ($bits(decided_history_q) / TAPS),
    .USABLE_BIT($bits(ring_e))
) u_isolation_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (valid_i),
    .clear_i       (clear_i),
    .history_window(decided_window[TAPS-1:0])
);

`default_nettype wire
