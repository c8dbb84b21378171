`default_nettype none

bind pcr_cfo pcr_cfo_check #(
    .LANES(LANES)
) u_cfo_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .first_i(sb_i.first),
    .polar_i(polar_i),
    .ramp_q (ramp_q),
    .w_i    (u_tracker.w_o),
    .u_i    (u_tracker.u_o),
    .valid_o(valid_o),
    .polar_o(polar_o)
);

bind pcr_cfo_tracker pcr_cfo_tracker_check u_tracker_check (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .valid_i            (valid_i),
    .first_i            (first_i),
    .bypass_i           (bypass_i),
    .seed_i             (seed_i),
    .w_seed_i           (w_seed_i),
    .r_seed_i           (r_seed_i),
    .restart            (restart),
    .seeded             (seeded),
    .detector_live      (detector_live),
    .detector_eps_r     (detector_eps_r),
    .detector_eps_w_next(detector_eps_w_next),
    .detector_ndref_next(detector_ndref_next),
    .v_q                (v_q),
    .r_q                (r_q),
    .v_step_q           (v_step_q),
    .v_shift_w_q        (v_shift_w_q),
    .v_shift_r_q        (v_shift_r_q),
    .loop_ref_next_q    (loop_ref_next_q),
    .w_live_q           (w_live_q),
    .ref_q              (ref_q),
    .hold_rate_q        (hold_rate_q),
    .seed_next_q        (seed_next_q)
);

`default_nettype wire
