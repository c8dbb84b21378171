`default_nettype none

bind pcr_ingress_envelope pcr_isolation_envelope_check #(
    .STATE_W  (STATE_W),
    .INDEX_W  (INDEX_W),
    .POINTER_W(POINTER_W),
    .RETURN   (RETURN),
    .DISCARD_W(DISCARD_W)
) u_isolation_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .update_i   (update_i),
    .clear_i    (clear_i),
    .burst_i    (burst_i),
    .guard_i    (guard_i),
    .qpsk_i     (qpsk_i),
    .dd_valid_i (dd_valid_i),
    .blind      (blind),
    .refined    (refined),
    .clipped    (clipped),
    .any_usable (any_usable),
    .state_d    (state_d),
    .index_d    (index_d),
    .burst_d    (burst_d),
    .load       (load),
    .fast       (fast),
    .decided    (decided),
    .lag_reached(lag_reached),
    .push       (push),
    .write_q    (write_q),
    .read_q     (read_q),
    .read_d     (read_d),
    .count_q    (count_q),
    .discard_q  (discard_q),
    .index_q    (index_q),
    .next_lag_q (next_lag_q)
);

`default_nettype wire
