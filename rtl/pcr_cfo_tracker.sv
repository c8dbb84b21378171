`include "pcr_assert.svh"

module pcr_cfo_tracker
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  valid_i,
    input  logic                                                  first_i,
    input  logic                                                  bypass_i,
    input  mod_e                                                  modulation_i,
    input  logic signed [        W_W-1:0]                         init_offset_i,
    input  gains_t                                                gains_i,
    input  logic                                                  seed_i,
    input  logic signed [        W_W-1:0]                         w_seed_i,
    input  logic signed [     FREQ_W-1:0]                         r_seed_i,
    input  polar_t      [    NUM_POL-1:0][LANES-1:0]              polar_i,
    input  logic        [    NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    output logic        [        W_W-1:0]                         w_o,
    output logic        [        W_W-1:0]                         w_kept_o,
    output logic        [RAMP_RATE_W-1:0]                         u_o,
    output logic        [RAMP_RATE_W-1:0]                         u_kept_o
);

  localparam int unsigned W0_SHIFT = FREQ_W - W_W;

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

  // a seed restarts the tracker at the valid beat after the one that carried it
  logic              seed_pending_q;
  logic [FREQ_W-1:0] seed_ref_q;
  logic [FREQ_W-1:0] seed_next_q;
  logic [FREQ_W-1:0] seed_rate_q;
  logic              seeded;
  logic              restart;

  assign seeded  = seed_pending_q && !first_i;
  assign restart = first_i || seed_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_pending_q <= 1'b0;
      seed_ref_q     <= '0;
      seed_next_q    <= '0;
      seed_rate_q    <= '0;
    end else if (valid_i) begin
      seed_pending_q <= seed_i && !bypass_i;
      if (seed_i) begin
        seed_ref_q  <= {w_seed_i, W0_SHIFT'(0)};
        seed_next_q <= add_fast({w_seed_i, W0_SHIFT'(0)}, r_seed_i, 1'b0);
        seed_rate_q <= r_seed_i;
      end
    end
  end

  // reference of the beat at the input, and the ramp it follows until a live W arrives
  logic [FREQ_W-1:0] ref_q;
  logic [FREQ_W-1:0] initial_ref;
  logic [FREQ_W-1:0] ref_now;
  logic [FREQ_W-1:0] ref_kept;
  logic [FREQ_W-1:0] hold_rate_q;
  logic [FREQ_W-1:0] rate_now;

  assign initial_ref = bypass_i ? '0 : {init_offset_i, W0_SHIFT'(0)};
  // the bypass changes only with a clear, and a bypassed run keeps REF at zero, so the
  // bypass stays off the path to the fold
  assign ref_kept = seed_pending_q ? seed_ref_q : ref_q;
  assign ref_now = first_i ? initial_ref : ref_kept;

  // A bypassed run takes no beat as live, so its folds are never used and the detector may
  // fold against INIT_OFFSET on a clear whatever the bypass. That keeps the bypass out of the
  // fold path entirely.
  logic [FREQ_W-1:0] fold_ref;

  assign fold_ref = first_i ? {init_offset_i, W0_SHIFT'(0)} : ref_kept;
  assign rate_now = (first_i || bypass_i) ? '0 : seeded ? seed_rate_q : hold_rate_q;
  assign w_o = ref_now[FREQ_W-1:W0_SHIFT];
  assign w_kept_o = ref_kept[FREQ_W-1:W0_SHIFT];

  // ramp rate u = R >>> RAMP_RATE_SHIFT, taken from the state that formed the reference
  logic [RAMP_RATE_W-1:0] rate_q;
  logic [RAMP_RATE_W-1:0] rate_kept;

  assign rate_kept = seed_pending_q ? seed_rate_q[FREQ_W-1:RAMP_RATE_SHIFT] : rate_q;
  assign u_o = first_i ? '0 : rate_kept;
  assign u_kept_o = rate_kept;

  // detector
  logic                     detector_live;
  logic                     detector_measure;
  logic signed [FREQ_W-1:0] detector_eps_w;
  logic signed [FREQ_W-1:0] detector_eps_r;
  logic        [FREQ_W-1:0] detector_ndref;
  logic        [FREQ_W-1:0] detector_ref_next;
  logic        [       3:0] detector_kw;
  logic        [       3:0] detector_kr;
  logic        [FREQ_W-1:0] detector_ndref_next;
  logic        [       7:0] detector_kw_split;
  logic        [       7:0] detector_kr_split;
  logic signed [FREQ_W-1:0] detector_eps_w_next;

  pcr_cfo_detector #(
      .LANES(LANES)
  ) u_detector (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_i),
      .first_i     (first_i),
      .restart_i   (restart),
      .live_i      (!bypass_i),
      .modulation_i(modulation_i),
      .gains_i     (gains_i),
      .polar_i     (polar_i),
      .dphi_i      (dphi_i),
      .ref_i       (fold_ref),
      .live_o      (detector_live),
      .measure_o   (detector_measure),
      .eps_w_o     (detector_eps_w),
      .eps_r_o     (detector_eps_r),
      .ndref_o     (detector_ndref),
      .ref_next_o  (detector_ref_next),
      .kw_o        (detector_kw),
      .kr_o        (detector_kr),
      .ndref_next_o(detector_ndref_next),
      .kw_split_o  (detector_kw_split),
      .kr_split_o  (detector_kr_split),
      .eps_w_next_o(detector_eps_w_next)
  );

  // loop update, one beat per iteration
  logic signed [FREQ_W-1:0] v_q;
  logic signed [FREQ_W-1:0] r_q;
  logic        [FREQ_W-1:0] v_step_q;
  logic signed [FREQ_W-1:0] v_shift_w_q;
  logic signed [FREQ_W-1:0] v_shift_r_q;

  logic        [FREQ_W-1:0] v_sum;
  logic        [FREQ_W-1:0] v_carry;
  logic        [FREQ_W-1:0] r_sum;
  logic        [FREQ_W-1:0] r_carry;
  logic        [FREQ_W-1:0] step_sum;
  logic        [FREQ_W-1:0] step_carry;

  // v_step_q holds R(n-1) - dref(n) + (eps(n) >>> kw), so V takes three operands
  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (FREQ_W)
  ) u_v_tree (
      .operand_i({~v_shift_w_q, v_step_q, v_q}),
      .sum_o    (v_sum),
      .carry_o  (v_carry)
  );

  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (FREQ_W)
  ) u_r_tree (
      .operand_i({~v_shift_r_q, detector_eps_r, r_q}),
      .sum_o    (r_sum),
      .carry_o  (r_carry)
  );

  // step of the next beat, whose dref and eps wait in the scale stage
  pcr_cfo_csa #(
      .OPERANDS(5),
      .WIDTH   (FREQ_W)
  ) u_step_tree (
      .operand_i({detector_eps_w_next, ~v_shift_r_q, detector_eps_r, detector_ndref_next, r_q}),
      .sum_o    (step_sum),
      .carry_o  (step_carry)
  );

  // the +1 of each complement enters as the carry of the final adder
  logic [FREQ_W-1:0] v_next;
  logic [FREQ_W-1:0] r_next;
  logic [FREQ_W-1:0] step_next;

  assign v_next = add_fast(v_sum, v_carry, 1'b1);
  assign r_next = add_fast(r_sum, r_carry, 1'b1);
  assign step_next = add_fast(step_sum, step_carry, 1'b1);

  // The copies for the next beat are shifted in two one-hot steps whose first select already
  // carries its measurement. V is zero whenever the loop beat is not live, because only a clear
  // or a seed empties the loop and both set V to zero, so that select is simply cleared then.
  function automatic logic [FREQ_W-1:0] shift_split(input logic signed [FREQ_W-1:0] value,
                                                    input logic [7:0] split);
    logic signed [FREQ_W-1:0] coarse;
    logic signed [FREQ_W-1:0] fine;
    logic signed [FREQ_W-1:0] moved;
    coarse = '0;
    for (int step = 0; step < 4; step++) begin
      moved = value >>> (4 * step);
      if (split[4+step]) coarse |= moved;
    end
    fine = '0;
    for (int step = 0; step < 4; step++) begin
      moved = coarse >>> step;
      if (split[step]) fine |= moved;
    end
    return fine;
  endfunction

  logic [FREQ_W-1:0] v_next_w;
  logic [FREQ_W-1:0] v_next_r;

  logic [       7:0] kw_split;
  logic [       7:0] kr_split;

  logic              copy_live;

  assign copy_live = detector_live && !restart;
  assign kw_split  = {detector_kw_split[7:4] & {4{copy_live}}, detector_kw_split[3:0]};
  assign kr_split  = {detector_kr_split[7:4] & {4{copy_live}}, detector_kr_split[3:0]};
  assign v_next_w  = shift_split(v_next, kw_split);
  assign v_next_r  = shift_split(v_next, kr_split);

  // shifted alone, since an unsigned operand beside the shift would make it logical
  logic signed [FREQ_W-1:0] v_now_w;
  logic signed [FREQ_W-1:0] v_now_r;

  assign v_now_w = v_q >>> detector_kw;
  assign v_now_r = v_q >>> detector_kr;

  // the step ignores a clear or a seed, because the restart empties the stages in front of the
  // loop and the step is formed again on every valid beat before the first live beat arrives
  logic              loop_live_q;
  logic [FREQ_W-1:0] loop_ref_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_q         <= '0;
      r_q         <= '0;
      v_step_q    <= '0;
      v_shift_w_q <= '0;
      v_shift_r_q <= '0;
      loop_live_q <= 1'b0;
    end else if (valid_i) begin
      if (restart) begin
        v_q <= '0;
        r_q <= rate_now;
      end else if (detector_live) begin
        v_q <= v_next;
        r_q <= r_next;
      end
      v_step_q    <= step_next;
      v_shift_w_q <= v_next_w;
      v_shift_r_q <= v_next_r;
      loop_live_q <= detector_live && !restart;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) loop_ref_next_q <= detector_ref_next;
  end

  // W(n) + 7 R(n) = REF(n+1) + V(n) + 8 R(n) - R(n), left in carry-save form for the REF stage
  logic                   w_live_q;
  logic [     FREQ_W-1:0] ref_sum;
  logic [     FREQ_W-1:0] ref_carry;
  logic [     FREQ_W-1:0] ref_sum_q;
  logic [     FREQ_W-1:0] ref_carry_q;
  logic [RAMP_RATE_W-1:0] rate_w_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_live_q <= 1'b0;
    end else if (valid_i) begin
      w_live_q <= loop_live_q && !restart;
    end
  end

  pcr_cfo_csa #(
      .OPERANDS(4),
      .WIDTH   (FREQ_W)
  ) u_ref_tree (
      .operand_i({~r_q, r_q << 3, v_q, loop_ref_next_q}),
      .sum_o    (ref_sum),
      .carry_o  (ref_carry)
  );

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      ref_sum_q   <= ref_sum;
      ref_carry_q <= ref_carry;
      rate_w_q    <= r_q[FREQ_W-1:RAMP_RATE_SHIFT];
    end
  end

  // REF(n+8) and u(n+8), which follow the clear or seed ramp until the first live W arrives
  logic [FREQ_W-1:0] ref_ramp;
  logic [FREQ_W-1:0] ref_loop;

  assign ref_ramp = add_fast(ref_q, hold_rate_q, 1'b0);
  assign ref_loop = add_fast(ref_sum_q, ref_carry_q, 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q       <= '0;
      rate_q      <= '0;
      hold_rate_q <= '0;
    end else if (valid_i) begin
      hold_rate_q <= rate_now;
      if (first_i || bypass_i) begin
        ref_q  <= initial_ref;
        rate_q <= '0;
      end else if (seeded) begin
        ref_q  <= seed_next_q;
        rate_q <= seed_rate_q[FREQ_W-1:RAMP_RATE_SHIFT];
      end else if (w_live_q) begin
        ref_q  <= ref_loop;
        rate_q <= rate_w_q;
      end else begin
        ref_q  <= ref_ramp;
        rate_q <= hold_rate_q[FREQ_W-1:RAMP_RATE_SHIFT];
      end
    end
  end

  // checks
  `PCR_ASSERT_KNOWN(live_known_a, {loop_live_q, w_live_q})
  `PCR_ASSERT_KNOWN(state_known_a, {ref_q, v_q, r_q, seed_pending_q, hold_rate_q})
  `PCR_ASSERT(state_hold_a, !valid_i |=> $stable({ref_q, v_q, r_q, v_step_q, v_shift_w_q,
                                                  v_shift_r_q, loop_live_q, w_live_q,
                                                  seed_pending_q, hold_rate_q}))
  `PCR_ASSERT(seed_state_a, valid_i && seeded |=> v_q == '0 && r_q == $past(seed_rate_q)
                            && !loop_live_q && !w_live_q && ref_q == $past(seed_next_q))
  `PCR_ASSERT(seed_ramp_a, valid_i && !restart && !w_live_q && !bypass_i |=> ref_q == $past
                           (ref_ramp))
  `PCR_ASSERT(bypass_zero_a, valid_i && bypass_i |-> ref_now == '0 && !seed_pending_q)
  `PCR_ASSERT(fold_ref_a, valid_i && !bypass_i |-> fold_ref == ref_now)
  `PCR_ASSERT(step_copy_a, detector_live |-> v_step_q == r_q + detector_ndref + detector_eps_w)
  `PCR_ASSERT(shift_w_copy_a, detector_live |-> v_shift_w_q == (detector_measure ? v_now_w : '0))
  `PCR_ASSERT(shift_r_copy_a, detector_live |-> v_shift_r_q == (detector_measure ? v_now_r : '0))
  `PCR_ASSERT(rate_ramp_a, valid_i && !restart && !w_live_q |=> rate_q == $past
                           (hold_rate_q[FREQ_W-1:RAMP_RATE_SHIFT]))
  `PCR_ASSERT(bypass_rate_a, valid_i && bypass_i |-> u_o == '0 && (first_i || hold_rate_q == '0))

  // the state wraps modulo 2^28 and never saturates
  `PCR_ASSERT(v_wrap_a, valid_i && !restart && detector_live |=> v_q == FREQ_W'($past
                        (v_q + v_step_q - v_shift_w_q)))
  `PCR_ASSERT(r_wrap_a, valid_i && !restart && detector_live |=> r_q == FREQ_W'($past
                        (r_q + detector_eps_r - v_shift_r_q)))
`ifndef SYNTHESIS
  logic [FREQ_W-1:0] ref_expected_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) ref_expected_q <= FREQ_W'(loop_ref_next_q + v_q + (r_q << 3) - r_q);
  end

  `PCR_ASSERT(ref_wrap_a, valid_i && !restart && !bypass_i && w_live_q |=> ref_q == $past
                          (ref_expected_q))
`endif
  `PCR_ASSERT(idle_zero_a, !detector_live |-> v_q == '0)
  `PCR_ASSERT(clear_state_a,
              valid_i && first_i |=> v_q == '0 && r_q == '0 && !loop_live_q && !w_live_q)

endmodule
