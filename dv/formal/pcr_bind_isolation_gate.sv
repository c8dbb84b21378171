`default_nettype none

bind pcr_ingress_gate pcr_isolation_gate_check #(
    .LANES  (LANES),
    .COUNT_W(COUNT_W)
) u_isolation_check (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid6_i (valid_q[6]),
    .valid7_i (valid_q[7]),
    .valid8_i (valid_q[8]),
    .need_i   (COUNT_W'(hold_q + 1'b1)),
    .loud_i   (loud_q),
    .quiet_i  (quiet_q),
    .open_i   (open_now),
    .close_i  (close_now),
    .mode_i   (mode_q),
    .mode_d_i (mode_d),
    .count_q_i(COUNT_W'(GAP_W'(reach_base_8_q) - gap_q)),
    .count_d_i(COUNT_W'(GAP_W'(reach_after_q) - gap_d)),
    .reach_i  (reach_base_8_q),
    .gap_i    (gap_q)
);

`default_nettype wire
