`include "pcr_assert.svh"

module pcr_cfo_detector
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              valid_i,
    input  logic                                              first_i,
    input  logic                                              restart_i,
    input  logic                                              live_i,
    input  mod_e                                              modulation_i,
    input  gains_t                                            gains_i,
    input  polar_t      [NUM_POL-1:0][LANES-1:0]              polar_i,
    input  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    input  logic        [ FREQ_W-1:0]                         ref_i,
    output logic                                              live_o,
    output logic                                              measure_o,
    output logic signed [ FREQ_W-1:0]                         eps_w_o,
    output logic signed [ FREQ_W-1:0]                         eps_r_o,
    output logic        [ FREQ_W-1:0]                         ndref_o,
    output logic        [ FREQ_W-1:0]                         ref_next_o,
    output logic        [        3:0]                         kw_o,
    output logic        [        3:0]                         kr_o
);

  localparam int unsigned PAIRS = NUM_POL * LANES;
  localparam int unsigned SUM_W = FOLD_W + $clog2(PAIRS);
  localparam int unsigned COUNT_W = $clog2(PAIRS + 1);
  localparam int unsigned PROD_W = SUM_W + 4;
  localparam int unsigned GEAR_W = $bits(gains_i.gear_len);
  localparam int unsigned DPHI_SHIFT = 6;
  localparam int unsigned REF_SHIFT = 12;

  // symbol classes and pair mask
  logic [NUM_POL-1:0][LANES-1:0] diagonal;
  logic [NUM_POL-1:0][LANES-1:0] pair_mask;
  logic [NUM_POL-1:0]            last_diagonal_q;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        diagonal[pol][lane] = !polar_i[pol][lane].zero
            && (modulation_i == MOD_QPSK
                || polar_i[pol][lane].ring == RING_INNER
                || polar_i[pol][lane].ring == RING_OUTER);
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      pair_mask[pol][0] = diagonal[pol][0] && last_diagonal_q[pol] && !first_i;
      for (int lane = 1; lane < LANES; lane++) begin
        pair_mask[pol][lane] = diagonal[pol][lane] && diagonal[pol][lane-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_diagonal_q <= '0;
    end else if (valid_i) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        last_diagonal_q[pol] <= diagonal[pol][LANES-1];
      end
    end
  end

  // gear from the beat index
  logic [GEAR_W-1:0] beat_q;
  logic [GEAR_W-1:0] beat_index;
  logic              acquire;

  assign beat_index = restart_i ? '0 : beat_q;
  assign acquire = beat_index < gains_i.gear_len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (valid_i) begin
      beat_q <= (&beat_index) ? beat_index : beat_index + 1'b1;
    end
  end

  // fold against the reference
  logic [NUM_POL-1:0][LANES-1:0][FOLD_W-1:0] fold;
  logic [ FOLD_W-1:0]                        ref_fold;

  assign ref_fold = ref_i[FOLD_W+REF_SHIFT-1:REF_SHIFT];

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        fold[pol][lane] = pair_mask[pol][lane]
            ? {dphi_i[pol][lane][FOLD_W-DPHI_SHIFT-1:0], DPHI_SHIFT'(0)} - ref_fold : '0;
      end
    end
  end

  logic                                      fold_live_q;
  logic [NUM_POL-1:0][LANES-1:0][FOLD_W-1:0] fold_q;
  logic [NUM_POL-1:0][LANES-1:0]             fold_mask_q;
  logic [ FREQ_W-1:0]                        fold_ref_q;
  logic [        3:0]                        fold_kw_q;
  logic [        3:0]                        fold_kr_q;
  logic                                      fold_acquire_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      fold_q      <= fold;
      fold_mask_q <= pair_mask;
      fold_ref_q  <= ref_i;
      fold_kw_q   <= acquire ? gains_i.acq_kw : gains_i.trk_kw;
      fold_kr_q   <= acquire ? gains_i.acq_kr : gains_i.trk_kr;
    end
  end

  // compress the sum and the count
  logic [NUM_POL-1:0][LANES-1:0][  SUM_W-1:0] sum_operand;
  logic [NUM_POL-1:0][LANES-1:0][COUNT_W-1:0] count_operand;
  logic [  SUM_W-1:0]                         sum_partial;
  logic [  SUM_W-1:0]                         sum_carry;
  logic [COUNT_W-1:0]                         count_partial;
  logic [COUNT_W-1:0]                         count_carry;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sum_operand[pol][lane] = {
          {(SUM_W - FOLD_W) {fold_q[pol][lane][FOLD_W-1]}}, fold_q[pol][lane]
        };
        count_operand[pol][lane] = COUNT_W'(fold_mask_q[pol][lane]);
      end
    end
  end

  pcr_cfo_csa #(
      .OPERANDS(PAIRS),
      .WIDTH   (SUM_W)
  ) u_sum_tree (
      .operand_i(sum_operand),
      .sum_o    (sum_partial),
      .carry_o  (sum_carry)
  );

  pcr_cfo_csa #(
      .OPERANDS(PAIRS),
      .WIDTH   (COUNT_W)
  ) u_count_tree (
      .operand_i(count_operand),
      .sum_o    (count_partial),
      .carry_o  (count_carry)
  );

  logic               tree_live_q;
  logic [  SUM_W-1:0] tree_sum_q;
  logic [  SUM_W-1:0] tree_carry_q;
  logic [COUNT_W-1:0] tree_count_sum_q;
  logic [COUNT_W-1:0] tree_count_carry_q;
  logic [ FREQ_W-1:0] tree_ndref_q;
  logic [ FREQ_W-1:0] tree_ref_next_q;
  logic [        3:0] tree_kw_q;
  logic [        3:0] tree_kr_q;

  // the next beat is the one that holds REF(n+1), so ndref is formed here
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      tree_sum_q         <= sum_partial;
      tree_carry_q       <= sum_carry;
      tree_count_sum_q   <= count_partial;
      tree_count_carry_q <= count_carry;
      tree_ndref_q       <= fold_ref_q - ref_i;
      tree_ref_next_q    <= ref_i;
      tree_kw_q          <= fold_kw_q;
      tree_kr_q          <= fold_kr_q;
    end
  end

  // total, count and reciprocal
  logic   [  SUM_W-1:0] total;
  logic   [COUNT_W-1:0] count;
  recip_t               reciprocal;

  assign total = tree_sum_q + tree_carry_q;
  assign count = tree_count_sum_q + tree_count_carry_q;
  assign reciprocal = recip(7'(count));

  logic              total_live_q;
  logic [ SUM_W-1:0] total_q;
  logic [       4:0] total_m_q;
  logic [       3:0] total_shift_q;
  logic              total_nonzero_q;
  logic [FREQ_W-1:0] total_ndref_q;
  logic [FREQ_W-1:0] total_ref_next_q;
  logic [       3:0] total_kw_q;
  logic [       3:0] total_kr_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      total_q          <= total;
      total_m_q        <= reciprocal.m;
      total_shift_q    <= 4'd12 - reciprocal.s;
      total_nonzero_q  <= count != '0;
      total_ndref_q    <= tree_ndref_q;
      total_ref_next_q <= tree_ref_next_q;
      total_kw_q       <= tree_kw_q;
      total_kr_q       <= tree_kr_q;
    end
  end

  // e times m as three shifted terms, at most one of them negated
  logic [PROD_W-1:0] total_wide;
  logic [PROD_W-1:0] term_high;
  logic [PROD_W-1:0] term_mid;
  logic [PROD_W-1:0] term_low;
  logic              term_negated;

  assign total_wide = {{(PROD_W - SUM_W) {total_q[SUM_W-1]}}, total_q};

  always_comb begin
    term_high    = total_wide << 3;
    term_mid     = '0;
    term_low     = '0;
    term_negated = 1'b0;
    unique case (total_m_q)
      5'd8:    ;
      5'd9:    term_low = total_wide;
      5'd10:   term_mid = total_wide << 1;
      5'd11: begin
        term_mid = total_wide << 1;
        term_low = total_wide;
      end
      5'd12:   term_mid = total_wide << 2;
      5'd13: begin
        term_mid = total_wide << 2;
        term_low = total_wide;
      end
      5'd14: begin
        term_high    = total_wide << 4;
        term_mid     = ~(total_wide << 1);
        term_negated = 1'b1;
      end
      5'd15: begin
        term_high    = total_wide << 4;
        term_low     = ~total_wide;
        term_negated = 1'b1;
      end
      default: term_high = total_wide << 4;
    endcase
  end

  logic [PROD_W-1:0] product_sum;
  logic [PROD_W-1:0] product_carry;

  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (PROD_W)
  ) u_product_tree (
      .operand_i({term_low, term_mid, term_high}),
      .sum_o    (product_sum),
      .carry_o  (product_carry)
  );

  logic              scale_live_q;
  logic [PROD_W-1:0] scale_product_q;
  logic [       3:0] scale_shift_q;
  logic              scale_nonzero_q;
  logic [FREQ_W-1:0] scale_ndref_q;
  logic [FREQ_W-1:0] scale_ref_next_q;
  logic [       3:0] scale_kw_q;
  logic [       3:0] scale_kr_q;

  // the carry vector leaves its low bit zero, which takes the +1 of the negation
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      scale_product_q  <= product_sum + (product_carry | PROD_W'(term_negated));
      scale_shift_q    <= total_shift_q;
      scale_nonzero_q  <= total_nonzero_q;
      scale_ndref_q    <= total_ndref_q;
      scale_ref_next_q <= total_ref_next_q;
      scale_kw_q       <= total_kw_q;
      scale_kr_q       <= total_kr_q;
    end
  end

  // eps and its gain shifts
  logic signed [FREQ_W-1:0] eps;
  logic signed [FREQ_W-1:0] eps_w;
  logic signed [FREQ_W-1:0] eps_r;

  assign eps = {{(FREQ_W - PROD_W) {scale_product_q[PROD_W-1]}}, scale_product_q} << scale_shift_q;
  assign eps_w = eps >>> scale_kw_q;
  assign eps_r = eps >>> scale_kr_q;

  logic                     shift_live_q;
  logic                     shift_measure_q;
  logic signed [FREQ_W-1:0] shift_eps_w_q;
  logic signed [FREQ_W-1:0] shift_eps_r_q;
  logic        [FREQ_W-1:0] shift_ndref_q;
  logic        [FREQ_W-1:0] shift_ref_next_q;
  logic        [       3:0] shift_kw_q;
  logic        [       3:0] shift_kr_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      shift_eps_w_q    <= scale_nonzero_q ? eps_w : '0;
      shift_eps_r_q    <= scale_nonzero_q ? eps_r : '0;
      shift_ndref_q    <= scale_ndref_q;
      shift_ref_next_q <= scale_ref_next_q;
      shift_kw_q       <= scale_kw_q;
      shift_kr_q       <= scale_kr_q;
    end
  end

  // live bits, cleared for every beat behind a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_live_q     <= 1'b0;
      fold_acquire_q  <= 1'b0;
      tree_live_q     <= 1'b0;
      total_live_q    <= 1'b0;
      scale_live_q    <= 1'b0;
      shift_live_q    <= 1'b0;
      shift_measure_q <= 1'b0;
    end else if (valid_i) begin
      fold_live_q     <= live_i;
      fold_acquire_q  <= acquire;
      tree_live_q     <= fold_live_q && !restart_i;
      total_live_q    <= tree_live_q && !restart_i;
      scale_live_q    <= total_live_q && !restart_i;
      shift_live_q    <= scale_live_q && !restart_i;
      shift_measure_q <= scale_nonzero_q;
    end
  end

  assign live_o     = shift_live_q;
  assign measure_o  = shift_measure_q;
  assign eps_w_o    = shift_eps_w_q;
  assign eps_r_o    = shift_eps_r_q;
  assign ndref_o    = shift_ndref_q;
  assign ref_next_o = shift_ref_next_q;
  assign kw_o       = shift_kw_q;
  assign kr_o       = shift_kr_q;

  // checks
  `PCR_ASSERT(carry_free_a, !product_carry[0])
  `PCR_ASSERT_KNOWN(live_known_a, {fold_live_q, tree_live_q, total_live_q, scale_live_q,
                                   shift_live_q})
  `PCR_ASSERT(count_range_a, valid_i && tree_live_q |-> count <= COUNT_W'(PAIRS))
  `PCR_ASSERT(shift_range_a,
              valid_i && tree_live_q && count != '0 |-> 4'd12 - reciprocal.s inside {[4'd2 : 4'd8]})
  `PCR_ASSERT(gear_once_a, valid_i && !restart_i && acquire |-> fold_acquire_q)
  `PCR_ASSERT(stages_hold_a, !valid_i |=> $stable({fold_live_q, tree_live_q, total_live_q,
                                                   scale_live_q, shift_live_q, beat_q}))
  `PCR_ASSERT(input_known_a, valid_i |-> !$isunknown({first_i, restart_i, live_i, polar_i, dphi_i,
                                                      ref_i}))

endmodule
