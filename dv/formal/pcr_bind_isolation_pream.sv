`default_nettype none

bind pcr_pream_detect pcr_isolation_pream_check #(
    .LANES   (LANES),
    .TAIL    (TAIL),
    .COUNT_W (COUNT_W),
    .MARGIN_W(MARGIN_W)
) u_isolation_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (valid_i),
    .first_i      (first_i),
    .usable_i     (usable),
    .agree_i      (agreeing),
    .valid1_i     (valid1_q),
    .first1_i     (first1_q),
    .close1_i     (close1_q),
    .close_lane1_i(close_lane1_q),
    .threshold1_i (threshold1_q),
    .base_i       (base_d),
    .valid2_i     (valid2_q),
    .first2_i     (first2_q),
    .cut2_i       (cut2_q),
    .close2_i     (close2_q),
    .close_lane2_i(close_lane2_q),
    .beat_tail_i  (beat_tail),
    .search_i     (search_now),
    .found_i      (found),
    .earliest_i   (earliest)
);

bind pcr_pream_sync pcr_isolation_sync_check #(
    .LANES  (LANES),
    .HISTORY(HISTORY)
) u_isolation_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (valid_i),
    .first_i     (first_i),
    .one_span_i  (one_span),
    .three_span_i(three_span),
    .valid7_i    (valid7_q),
    .first7_i    (first7_q),
    .close7_i    (close7_q),
    .done_i      (done_now),
    .sync_i      (sync),
    .nosync_i    (nosync)
);

`default_nettype wire
