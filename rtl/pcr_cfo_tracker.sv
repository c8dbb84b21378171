`include "pcr_assert.svh"

module pcr_cfo_tracker
  import pcr_pkg::*;
#(
    parameter int unsigned LANES  = 48,
    parameter int unsigned COPIES = 8
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  valid_i,
    input  logic                                                  first_i,
    input  logic                                                  bypass_i,
    input  mod_e                                                  modulation_i,
    input  logic signed [        W_W-1:0]                         init_offset_i,
    input  gains_t                                                gains_i,
    input  apply_gains_t                                          apply_gains_i,
    input  logic                                                  rate_seed_i,
    input  logic        [          5:0]                           open_lane_i,
    input  logic        [          6:0]                           end_lane_i,
    input  logic                                                  seed_i,
    input  logic signed [        W_W-1:0]                         w_seed_i,
    input  logic signed [     FREQ_W-1:0]                         r_seed_i,
    input  polar_t      [    NUM_POL-1:0][LANES-1:0]              polar_i,
    input  logic        [    NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    output logic                                                  valid_o,
    output logic        [     COPIES-1:0][    W_W-1:0]            w_o,
    output logic        [     COPIES-1:0][RAMP_RATE_W-1:0]        u_o
);

  localparam int unsigned W0_SHIFT = FREQ_W - W_W;
  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned SINCE_W = $clog2(TRACK_LAG + 1);

  if (TRACK_LAG < LAT_TRACK + 2 || TRACK_LAG > SLOTS) begin : g_lag_check
    $error("TRACK_LAG must lie in LAT_TRACK + 2 .. 2^SLOT_W");
  end

  // Wide sums take a Kogge-Stone carry network. Synthesis builds ripple chains from a plain sum
  // wherever its layout estimate allows, and those miss the clock in the netlist report.
  function automatic logic [FREQ_W-1:0] add_fast(input logic [FREQ_W-1:0] a,
                                                 input logic [FREQ_W-1:0] b, input logic carry);
    logic [FREQ_W-1:0] carry_generate;
    logic [FREQ_W-1:0] carry_propagate;
    carry_generate = a & b;
    carry_propagate = a ^ b;
    carry_generate[0] = carry_generate[0] | (carry_propagate[0] & carry);
    for (int span = 1; span < FREQ_W; span *= 2) begin
      for (int position = FREQ_W - 1; position >= span; position--) begin
        carry_generate[position] = carry_generate[position]
            | (carry_propagate[position] & carry_generate[position-span]);
        carry_propagate[position] = carry_propagate[position] & carry_propagate[position-span];
      end
    end
    return a ^ b ^ {carry_generate[FREQ_W-2:0], carry};
  endfunction

  function automatic int unsigned count_ones(input int unsigned value);
    int unsigned ones;
    ones = 0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) ones += (value >> bit_index) & 1;
    return ones;
  endfunction

  function automatic int unsigned bit_position(input int unsigned value, input int unsigned rank);
    int unsigned seen;
    int unsigned position;
    seen = 0;
    position = 0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      if (((value >> bit_index) & 1) != 0) begin
        if (seen == rank) position = bit_index;
        seen++;
      end
    end
    return position;
  endfunction

  // a seed restarts the tracker at the valid beat after the one that carried it
  logic              seed_pending_q;
  logic [FREQ_W-1:0] seed_ref_q;
  logic [FREQ_W-1:0] seed_next_q;
  logic [FREQ_W-1:0] seed_after_q;
  logic [FREQ_W-1:0] seed_rate_q;
  logic [FREQ_W-1:0] seed_base;
  logic [FREQ_W-1:0] seed_twice;
  logic [FREQ_W-1:0] seed_thrice;
  logic              seeded;
  logic              restart;

  assign seeded    = seed_pending_q && !first_i;
  assign restart   = first_i || seed_pending_q;
  assign seed_base = {w_seed_i, W0_SHIFT'(0)};

  // W0 = (w_seed << 4) + r_seed, and the two references after it
  logic [2:0][FREQ_W-1:0] thrice_operand;
  logic [FREQ_W-1:0]      thrice_sum;
  logic [FREQ_W-1:0]      thrice_carry;

  assign thrice_operand = {seed_base, r_seed_i << 1, r_seed_i};
  assign seed_twice = add_fast(seed_base, r_seed_i << 1, 1'b0);

  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (FREQ_W)
  ) u_seed_tree (
      .operand_i(thrice_operand),
      .sum_o    (thrice_sum),
      .carry_o  (thrice_carry)
  );

  assign seed_thrice = add_fast(thrice_sum, thrice_carry, 1'b0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_pending_q <= 1'b0;
      seed_ref_q     <= '0;
      seed_next_q    <= '0;
      seed_after_q   <= '0;
      seed_rate_q    <= '0;
    end else if (valid_i) begin
      seed_pending_q <= seed_i && !bypass_i;
      if (seed_i) begin
        seed_ref_q   <= add_fast(seed_base, r_seed_i, 1'b0);
        seed_next_q  <= seed_twice;
        seed_after_q <= seed_thrice;
        seed_rate_q  <= r_seed_i;
      end
    end
  end

  // A seed without a rate puts the applied loop into its tracking pair until the next clear,
  // because its acquisition gears would only add noise to a seed that carries no rate.
  logic tracking_q;
  logic tracking;

  assign tracking = first_i ? 1'b0 : seeded ? !rate_seed_i : tracking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
    end else if (valid_i) begin
      tracking_q <= tracking;
    end
  end

  // reference of the beat at the input, and of the beat after it on the same trajectory
  // REF(n) = W(n - TRACK_LAG) + (TRACK_LAG - 1) R(n - TRACK_LAG) comes from the history once
  // TRACK_LAG beats have passed since the restart, and from the restart ramp before that.
  logic [FREQ_W-1:0] ref_q;
  logic [FREQ_W-1:0] ref_next_q;
  logic [FREQ_W-1:0] initial_ref;
  logic [FREQ_W-1:0] ref_kept;
  logic [FREQ_W-1:0] ref_next_kept;
  logic [FREQ_W-1:0] ref_now;
  logic [FREQ_W-1:0] ref_next_now;
  logic [FREQ_W-1:0] fold_ref;
  logic [FREQ_W-1:0] restart_rate;

  assign initial_ref = bypass_i ? '0 : {init_offset_i, W0_SHIFT'(0)};
  assign ref_kept = seed_pending_q ? seed_ref_q : ref_q;
  assign ref_next_kept = seed_pending_q ? seed_next_q : ref_next_q;
  assign ref_now = first_i ? initial_ref : ref_kept;
  assign ref_next_now = first_i ? initial_ref : ref_next_kept;
  assign restart_rate = first_i ? '0 : seed_rate_q;

  // A bypassed run takes no beat as live, so its folds are never used and the detector may
  // fold against INIT_OFFSET on a clear whatever the bypass. That keeps the bypass out of the
  // fold path entirely.
  assign fold_ref = first_i ? {init_offset_i, W0_SHIFT'(0)} : ref_kept;

  // history and restart ramp, read one clock ahead for the next beat
  logic [ SLOTS-1:0][FREQ_W-1:0] history_q;
  logic [SLOT_W-1:0]             slot_q;
  logic [SINCE_W-1:0]            since_q;
  logic [FREQ_W-1:0]             base_q;
  logic [FREQ_W-1:0]             base_next_q;
  logic [FREQ_W-1:0]             base_rate_q;
  logic [SLOT_W-1:0]             slot_new;
  logic [SINCE_W-1:0]            since_new;
  logic [FREQ_W-1:0]             base_new;
  logic [FREQ_W-1:0]             base_next_new;
  logic [FREQ_W-1:0]             base_rate_new;
  logic [FREQ_W-1:0]             base_step;

  assign base_step = add_fast(base_next_q, base_rate_q, 1'b0);

  always_comb begin
    slot_new      = slot_q;
    since_new     = since_q;
    base_new      = base_q;
    base_next_new = base_next_q;
    base_rate_new = base_rate_q;
    if (valid_i) begin
      slot_new = slot_q + 1'b1;
      if (restart) since_new = SINCE_W'(1);
      else if (since_q != SINCE_W'(TRACK_LAG)) since_new = since_q + 1'b1;
      if (first_i) begin
        base_new      = initial_ref;
        base_next_new = initial_ref;
        base_rate_new = '0;
      end else if (seeded) begin
        base_new      = seed_next_q;
        base_next_new = seed_after_q;
        base_rate_new = seed_rate_q;
      end else begin
        base_new      = base_next_q;
        base_next_new = base_step;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q      <= '0;
      since_q     <= '0;
      base_q      <= '0;
      base_next_q <= '0;
      base_rate_q <= '0;
      ref_q       <= '0;
      ref_next_q  <= '0;
    end else begin
      slot_q      <= slot_new;
      since_q     <= since_new;
      base_q      <= base_new;
      base_next_q <= base_next_new;
      base_rate_q <= base_rate_new;
      ref_q       <= since_new < SINCE_W'(TRACK_LAG) ? base_new
          : history_q[SLOT_W'(slot_new - SLOT_W'(TRACK_LAG))];
      ref_next_q  <= since_new < SINCE_W'(TRACK_LAG - 1) ? base_next_new
          : history_q[SLOT_W'(slot_new + 1'b1 - SLOT_W'(TRACK_LAG))];
    end
  end

  // detector, clocks 0 to 7
  localparam int unsigned LOOPS = 2;
  localparam int unsigned REFERENCE = 0;
  localparam int unsigned APPLIED = 1;

  logic                                   detector_valid;
  logic                                   detector_restart;
  logic                                   detector_measure;
  logic signed [FREQ_W-1:0]               detector_eps;
  logic signed [ LOOPS-1:0][ FREQ_W-1:0]  detector_eps_coarse;
  logic signed [ LOOPS-1:0][ FREQ_W-1:0]  detector_eps_r_coarse;
  split_t      [ LOOPS-1:0]               detector_kw_split;
  split_t      [ LOOPS-1:0]               detector_kr_split;
  logic        [FREQ_W-1:0]               detector_ndref;
  logic        [FREQ_W-1:0]               detector_ref_next;
  logic        [FREQ_W-1:0]               detector_rate;
  logic        [SLOT_W-1:0]               detector_slot;

  pcr_cfo_detector #(
      .LANES(LANES),
      .LOOPS(LOOPS)
  ) u_detector (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_i),
      .first_i      (first_i),
      .restart_i    (restart),
      .live_i       (!bypass_i),
      .tracking_i   (tracking),
      .open_lane_i  (open_lane_i),
      .end_lane_i   (end_lane_i),
      .modulation_i (modulation_i),
      .gains_i      (gains_i),
      .apply_gains_i(apply_gains_i),
      .polar_i      (polar_i),
      .dphi_i       (dphi_i),
      .fold_ref_i   (fold_ref),
      .ref_i        (ref_now),
      .ref_next_i   (ref_next_now),
      .rate_i       (restart_rate),
      .slot_i       (slot_q),
      .valid_o      (detector_valid),
      .restart_o    (detector_restart),
      .measure_o    (detector_measure),
      .eps_o        (detector_eps),
      .eps_coarse_o (detector_eps_coarse),
      .eps_r_coarse_o(detector_eps_r_coarse),
      .kw_split_o   (detector_kw_split),
      .kr_split_o   (detector_kr_split),
      .ndref_o      (detector_ndref),
      .ref_next_o   (detector_ref_next),
      .rate_o       (detector_rate),
      .slot_o       (detector_slot)
  );

  // c8 and c9 reference loop and applied loop, on the same measurement
  logic [LOOPS-1:0][FREQ_W-1:0] loop_v;
  logic [LOOPS-1:0][FREQ_W-1:0] loop_r;
  logic [LOOPS-1:0][FREQ_W-1:0] loop_r_before;

  for (genvar loop = 0; loop < LOOPS; loop++) begin : g_loop
    pcr_cfo_loop u_loop (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .valid_i     (detector_valid),
        .restart_i   (detector_restart),
        .measure_i   (detector_measure),
        .rate_i      (detector_rate),
        .eps_i       (detector_eps),
        .eps_coarse_i(detector_eps_coarse[loop]),
        .eps_r_coarse_i(detector_eps_r_coarse[loop]),
        .kw_split_i  (detector_kw_split[loop]),
        .kr_split_i  (detector_kr_split[loop]),
        .ndref_i     (detector_ndref),
        .v_o         (loop_v[loop]),
        .r_o         (loop_r[loop]),
        .r_before_o  (loop_r_before[loop])
    );
  end

  logic              valid9_q;
  logic              valid10_q;
  logic [FREQ_W-1:0] ref_next9_q;
  logic [FREQ_W-1:0] ref_next10_q;
  logic [SLOT_W-1:0] slot9_q;
  logic [SLOT_W-1:0] slot10_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid9_q  <= 1'b0;
      valid10_q <= 1'b0;
    end else begin
      valid9_q  <= detector_valid;
      valid10_q <= valid9_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (detector_valid) begin
      ref_next9_q <= detector_ref_next;
      slot9_q     <= detector_slot;
    end
    if (valid9_q) begin
      ref_next10_q <= ref_next9_q;
      slot10_q     <= slot9_q;
    end
  end

  // c10 history entry W(n) + (TRACK_LAG - 1) R(n) of the reference loop, with
  // W(n) = REF(n+1) + V(n)
  localparam int unsigned LAG_FACTOR = TRACK_LAG - 1;
  localparam int unsigned LAG_TERMS = count_ones(LAG_FACTOR);

  logic [LAG_TERMS+1:0][FREQ_W-1:0] history_operand;
  logic [FREQ_W-1:0]                history_sum;
  logic [FREQ_W-1:0]                history_carry;

  assign history_operand[0] = ref_next10_q;
  assign history_operand[1] = loop_v[REFERENCE];

  for (genvar term = 0; term < LAG_TERMS; term++) begin : g_lag_term
    assign history_operand[term+2] = loop_r[REFERENCE] << bit_position(LAG_FACTOR, term);
  end

  pcr_cfo_csa #(
      .OPERANDS(LAG_TERMS + 2),
      .WIDTH   (FREQ_W)
  ) u_history_tree (
      .operand_i(history_operand),
      .sum_o    (history_sum),
      .carry_o  (history_carry)
  );

  // applied frequency F(n) = W2(n) - R2(n-1) = REF(n+1) + V2(n) - R2(n-1)
  logic [FREQ_W-1:0] applied_sum;
  logic [FREQ_W-1:0] applied_carry;
  logic [FREQ_W-1:0] applied;
  logic              unused_fraction;

  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (FREQ_W)
  ) u_applied_tree (
      .operand_i({~loop_r_before[APPLIED], loop_v[APPLIED], ref_next10_q}),
      .sum_o    (applied_sum),
      .carry_o  (applied_carry)
  );

  assign applied = add_fast(applied_sum, applied_carry, 1'b1);
  assign unused_fraction = ^{applied[W0_SHIFT-1:0], loop_r_before[REFERENCE]};

  logic                               valid11_q;
  logic [COPIES-1:0][        W_W-1:0] w_copy_q;
  logic [COPIES-1:0][RAMP_RATE_W-1:0] u_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid11_q <= 1'b0;
      history_q <= '0;
      w_copy_q  <= '0;
      u_copy_q  <= '0;
    end else begin
      valid11_q <= valid10_q;
      if (valid10_q) begin
        history_q[slot10_q] <= add_fast(history_sum, history_carry, 1'b0);
        w_copy_q            <= {COPIES{applied[FREQ_W-1:W0_SHIFT]}};
        u_copy_q            <= {COPIES{loop_r[APPLIED][FREQ_W-1:RAMP_RATE_SHIFT]}};
      end
    end
  end

  assign valid_o = valid11_q;
  assign w_o     = w_copy_q;
  assign u_o     = u_copy_q;

  // checks
  `PCR_ASSERT_KNOWN(valid_known_a, {valid9_q, valid10_q, valid11_q})
  `PCR_ASSERT_KNOWN(state_known_a, {ref_q, ref_next_q, seed_pending_q, since_q, slot_q})
  `PCR_ASSERT(state_hold_a, !valid_i |=> $stable({slot_q, since_q, base_q, base_next_q,
                                                  base_rate_q, seed_pending_q}))
  `PCR_ASSERT(bypass_zero_a, valid_i && bypass_i |-> ref_now == '0 && ref_next_now == '0
                             && !seed_pending_q)
  `PCR_ASSERT(fold_ref_a, valid_i && !bypass_i |-> fold_ref == ref_now)
  `PCR_ASSERT(copies_a, w_copy_q == {COPIES{w_copy_q[0]}} && u_copy_q == {COPIES{u_copy_q[0]}})
  `PCR_ASSERT(lag_reach_a, valid_i |-> since_q <= SINCE_W'(TRACK_LAG))
`ifndef SYNTHESIS
  logic [FREQ_W-1:0] history_expected;

  always_comb begin
    history_expected = ref_next10_q + loop_v[REFERENCE];
    for (int beat = 0; beat < LAG_FACTOR; beat++) history_expected += loop_r[REFERENCE];
  end

  `PCR_ASSERT(history_a, valid10_q |=> history_q[$past(slot10_q)] == $past(history_expected))
`endif

endmodule
