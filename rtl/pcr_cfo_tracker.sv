`include "pcr_assert.svh"

module pcr_cfo_tracker
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              valid_i,
    input  logic                                              first_i,
    input  logic                                              bypass_i,
    input  mod_e                                              modulation_i,
    input  logic signed [    W_W-1:0]                         init_offset_i,
    input  gains_t                                            gains_i,
    input  logic                                              seed_i,
    input  logic signed [    W_W-1:0]                         w_seed_i,
    input  logic signed [ FREQ_W-1:0]                         r_seed_i,
    input  polar_t      [NUM_POL-1:0][LANES-1:0]              polar_i,
    input  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    output logic        [    W_W-1:0]                         w_o
);

  localparam int unsigned W0_SHIFT = FREQ_W - W_W;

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
        seed_next_q <= {w_seed_i, W0_SHIFT'(0)} + r_seed_i;
        seed_rate_q <= r_seed_i;
      end
    end
  end

  // reference of the beat at the input, and the ramp it follows until a live W arrives
  logic [FREQ_W-1:0] ref_q;
  logic [FREQ_W-1:0] initial_ref;
  logic [FREQ_W-1:0] ref_now;
  logic [FREQ_W-1:0] hold_rate_q;
  logic [FREQ_W-1:0] rate_now;

  assign initial_ref = bypass_i ? '0 : {init_offset_i, W0_SHIFT'(0)};
  assign ref_now = (first_i || bypass_i) ? initial_ref : seeded ? seed_ref_q : ref_q;
  assign rate_now = (first_i || bypass_i) ? '0 : seeded ? seed_rate_q : hold_rate_q;
  assign w_o = ref_now[FREQ_W-1:W0_SHIFT];

  // detector
  logic                     detector_live;
  logic                     detector_measure;
  logic signed [FREQ_W-1:0] detector_eps_w;
  logic signed [FREQ_W-1:0] detector_eps_r;
  logic        [FREQ_W-1:0] detector_ndref;
  logic        [FREQ_W-1:0] detector_ref_next;
  logic        [       3:0] detector_kw;
  logic        [       3:0] detector_kr;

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
      .ref_i       (ref_now),
      .live_o      (detector_live),
      .measure_o   (detector_measure),
      .eps_w_o     (detector_eps_w),
      .eps_r_o     (detector_eps_r),
      .ndref_o     (detector_ndref),
      .ref_next_o  (detector_ref_next),
      .kw_o        (detector_kw),
      .kr_o        (detector_kr)
  );

  // loop update, one beat per iteration
  logic signed [FREQ_W-1:0] v_q;
  logic signed [FREQ_W-1:0] r_q;
  logic signed [FREQ_W-1:0] v_shift_w;
  logic signed [FREQ_W-1:0] v_shift_r;
  logic        [FREQ_W-1:0] v_gain_w;
  logic        [FREQ_W-1:0] v_gain_r;

  assign v_shift_w = v_q >>> detector_kw;
  assign v_shift_r = v_q >>> detector_kr;
  assign v_gain_w  = detector_measure ? v_shift_w : '0;
  assign v_gain_r  = detector_measure ? v_shift_r : '0;

  logic [FREQ_W-1:0] v_sum;
  logic [FREQ_W-1:0] v_carry;
  logic [FREQ_W-1:0] r_sum;
  logic [FREQ_W-1:0] r_carry;
  logic [FREQ_W-1:0] v_next;
  logic [FREQ_W-1:0] r_next;

  pcr_cfo_csa #(
      .OPERANDS(5),
      .WIDTH   (FREQ_W)
  ) u_v_tree (
      .operand_i({v_q, detector_ndref, r_q, detector_eps_w, ~v_gain_w}),
      .sum_o    (v_sum),
      .carry_o  (v_carry)
  );

  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (FREQ_W)
  ) u_r_tree (
      .operand_i({r_q, detector_eps_r, ~v_gain_r}),
      .sum_o    (r_sum),
      .carry_o  (r_carry)
  );

  // the +1 of each complement goes into the low bit of the carry vector, which a 3:2 level leaves zero
  assign v_next = v_sum + (v_carry | FREQ_W'(1));
  assign r_next = r_sum + (r_carry | FREQ_W'(1));

  logic              loop_live_q;
  logic [FREQ_W-1:0] loop_ref_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_q         <= '0;
      r_q         <= '0;
      loop_live_q <= 1'b0;
    end else if (valid_i) begin
      if (restart) begin
        v_q <= '0;
        r_q <= rate_now;
      end else if (detector_live) begin
        v_q <= v_next;
        r_q <= r_next;
      end
      loop_live_q <= detector_live && !restart;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) loop_ref_next_q <= detector_ref_next;
  end

  // W and 7 R
  logic              w_live_q;
  logic [FREQ_W-1:0] w_q;
  logic [FREQ_W-1:0] r7_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_live_q <= 1'b0;
    end else if (valid_i) begin
      w_live_q <= loop_live_q && !restart;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      w_q  <= loop_ref_next_q + v_q;
      r7_q <= (r_q << 3) - r_q;
    end
  end

  // REF(n+8), which follows the clear or seed ramp until the first live W arrives
  logic [FREQ_W-1:0] ref_ramp;

  assign ref_ramp = ref_q + hold_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q       <= '0;
      hold_rate_q <= '0;
    end else if (valid_i) begin
      hold_rate_q <= rate_now;
      if (first_i || bypass_i) ref_q <= initial_ref;
      else if (seeded) ref_q <= seed_next_q;
      else if (w_live_q) ref_q <= w_q + r7_q;
      else ref_q <= ref_ramp;
    end
  end

  // checks
  `PCR_ASSERT_KNOWN(live_known_a, {loop_live_q, w_live_q})
  `PCR_ASSERT_KNOWN(state_known_a, {ref_q, v_q, r_q, seed_pending_q, hold_rate_q})
  `PCR_ASSERT(state_hold_a, !valid_i |=> $stable({ref_q, v_q, r_q, loop_live_q, w_live_q,
                                                  seed_pending_q, hold_rate_q}))
  `PCR_ASSERT(seed_state_a, valid_i && seeded |=> v_q == '0 && r_q == $past(seed_rate_q)
                            && !loop_live_q && !w_live_q && ref_q == $past(seed_next_q))
  `PCR_ASSERT(seed_ramp_a, valid_i && !restart && !w_live_q && !bypass_i |=> ref_q == $past
                           (ref_ramp))
  `PCR_ASSERT(bypass_zero_a, valid_i && bypass_i |-> ref_now == '0)
  `PCR_ASSERT(carry_free_a, !v_carry[0] && !r_carry[0])
  `PCR_ASSERT(clear_state_a,
              valid_i && first_i |=> v_q == '0 && r_q == '0 && !loop_live_q && !w_live_q)

endmodule
