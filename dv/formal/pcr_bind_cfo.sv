`default_nettype none

// the derotation of the beat that leaves the delay line with its own frequency
bind pcr_cfo pcr_cfo_check #(
    .LANES  (LANES),
    .LATENCY(pcr_pkg::LAT_CFO - pcr_pkg::LAT_TRACK)
) u_cfo_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(line_valid),
    .first_i(sb1.first),
    .polar_i(polar1),
    .ramp_q (ramp_q),
    .w_i    (w_copy[0]),
    .u_i    (u_copy[0]),
    .valid_o(valid_o),
    .polar_o(polar_o)
);

bind pcr_cfo_tracker pcr_cfo_tracker_check u_tracker_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (valid_i),
    .first_i     (first_i),
    .bypass_i    (bypass_i),
    .seed_i      (seed_i),
    .w_seed_i    (w_seed_i),
    .r_seed_i    (r_seed_i),
    .seeded      (seeded),
    .base_next_q (base_next_q),
    .base_rate_q (base_rate_q),
    .seed_ref_q  (seed_ref_q),
    .seed_after_q(seed_after_q),
    .valid10_q   (valid10_q),
    .slot10_q    (slot10_q),
    .ref_next10_q(ref_next10_q),
    .reference_v (loop_v[0]),
    .reference_r (loop_r[0]),
    .history_q   (history_q),
    .w_copy_q    (w_copy_q),
    .u_copy_q    (u_copy_q)
);

bind pcr_cfo_loop pcr_cfo_loop_check u_loop_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (valid_i),
    .restart_i  (restart_i),
    .rate_i     (rate_i),
    .ndref_i    (ndref_i),
    .eps_w      (eps_w),
    .valid9_q   (valid9_q),
    .v_q        (v_q),
    .r_q        (r_q),
    .v_step_q   (v_step_q),
    .eps_r_q    (eps_r_q),
    .v_shift_w_q(v_shift_w_q),
    .v_shift_r_q(v_shift_r_q)
);

`default_nettype wire
