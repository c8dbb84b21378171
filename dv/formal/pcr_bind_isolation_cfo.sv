`default_nettype none

bind pcr_cfo pcr_isolation_cfo_check #(
    .LANES(LANES)
) u_isolation_check (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (line_valid),
    .sb_i     (sb1),
    .w_i        (w_copy[COPIES-1]),
    .w_applied_i(w_copy[0]),
    .u_i        (u_copy[COPIES-1]),
    .ramp_now (ramp_now),
    .ramp_next(ramp_next),
    .range_ref(range_ref),
    .w_est_o  (w_est_o)
);

bind pcr_cfo_tracker pcr_isolation_tracker_check u_isolation_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (valid_i),
    .first_i      (first_i),
    .bypass_i     (bypass_i),
    .init_offset_i(init_offset_i),
    .ref_now      (ref_now),
    .ref_next_now (ref_next_now),
    .fold_ref     (fold_ref),
    .restart_rate (restart_rate),
    .tracking     (tracking),
    .slot_q       (slot_q),
    .slot_new     (slot_new),
    .since_q      (32'(since_q)),
    .since_new    (32'(since_new)),
    .base_new     (base_new),
    .base_next_new(base_next_new),
    .base_rate_new(base_rate_new),
    .ref_q        (ref_q),
    .ref_next_q   (ref_next_q),
    .valid10_q    (valid10_q),
    .slot10_q     (slot10_q)
);

bind pcr_cfo_detector pcr_isolation_detector_check #(
    .LANES  (LANES),
    .LOOPS  (LOOPS),
    .GEAR_W ($bits(gains_i.gear_len)),
    .COUNT_W(GEAR_COUNT_W),
    .GEARS  (GEARS)
) u_isolation_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (valid_i),
    .first_i      (first_i),
    .restart_i    (restart_i),
    .diagonal_pair(diagonal_pair),
    .middle_pair  (middle_pair),
    .gear_len_i   ({$bits(gains_i.gear_len)'(apply_gains_i.gear_len), gains_i.gear_len}),
    .beat_index   (beat_index),
    .gear         (gear)
);

bind pcr_cfo_loop pcr_isolation_loop_check u_isolation_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (valid_i),
    .restart_i   (restart_i),
    .rate_i      (rate_i),
    .ndref_i     (ndref_i),
    .eps_w       (eps_w),
    .eps_r       (eps_r),
    .step_next   (step_next),
    .valid9_q    (valid9_q),
    .restart9_q  (restart9_q),
    .rate9_q     (rate9_q),
    .v_q         (v_q),
    .r_q         (r_q),
    .r_before_q  (r_before_q)
);

`default_nettype wire
