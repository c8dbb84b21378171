`default_nettype none

bind pcr_pream_seed pcr_isolation_seed_check #(
    .LANES    (LANES),
    .PARTS    (PARTS),
    .PART_W   (PART_W),
    .BEAT_W   (BEAT_W),
    .LANE_W   (LANE_W),
    .ACC_W    (ACC_W),
    .SUM_WORDS(SUM_WORDS)
) u_isolation_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .valid_i         (valid_i),
    .first_i         (first_i),
    .cut_i           (cut_i),
    .open_lane_i     (open_lane_i),
    .found_i         (found_i),
    .earliest_i      (earliest_i),
    .beat_i          (beat),
    .anchor_beat_i   (anchor_beat),
    .anchor_lane_i   (anchor_lane),
    .at_anchor_i     (at_anchor),
    .turn_i          (turn),
    .part_i          (part),
    .detected_i      (detected),
    .seed_pending_i  (seed_pending),
    .mean_done_i     (mean_done),
    .fit_done_i      (fit_done),
    .seed_i          (seed),
    .seed_lane_i     (seed_lane),
    .detected_held_i (detected_q),
    .pending_held_i  (seed_pending_q),
    .valid5_i        (valid5_q),
    .found5_i        (found5_q),
    .mean_words5_i   (mean_words5_q),
    .mean_sum_i      (mean_sum_q),
    .mean_carry_i    (mean_carry_q)
);

bind pcr_pream_fit pcr_isolation_fit_check #(
    .PARTS     (PARTS),
    .PART_W    (PART_W),
    .NW_W      (NW_W),
    .NR_W      (NR_W),
    .TREE_WORDS(TREE_WORDS)
) u_isolation_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (valid_i),
    .first_i    (first_i),
    .turn_i     (turn_i),
    .part_i     (part_i),
    .seed_i     (seed_i),
    .valid5_i   (valid5_q),
    .valid6_i   (valid6_q),
    .first6_i   (first6_q),
    .nw_words6_i(nw_words6_q),
    .nr_words6_i(nr_words6_q),
    .nw_sum_i   (nw_sum_q),
    .nw_carry_i (nw_carry_q),
    .nr_sum_i   (nr_sum_q),
    .nr_carry_i (nr_carry_q)
);

`default_nettype wire
