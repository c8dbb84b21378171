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
    output logic        [        3:0]                         kr_o,
    output logic        [ FREQ_W-1:0]                         ndref_next_o,
    output logic        [        7:0]                         kw_split_o,
    output logic        [        7:0]                         kr_split_o,
    output logic signed [ FREQ_W-1:0]                         eps_w_next_o
);

  localparam int unsigned PAIRS = NUM_POL * LANES;
  localparam int unsigned SUM_W = FOLD_W + $clog2(PAIRS);
  localparam int unsigned COUNT_W = $clog2(PAIRS + 1);
  localparam int unsigned GEAR_W = $bits(gains_i.gear_len);
  localparam int unsigned DPHI_SHIFT = 6;
  localparam int unsigned REF_SHIFT = 12;
  localparam int unsigned SHIFT_MIN = 2;
  localparam int unsigned SHIFT_MAX = 8;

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

  // symbol classes and pairs
  logic [NUM_POL-1:0][LANES-1:0] diagonal;
  logic [NUM_POL-1:0][LANES-1:0] middle;
  logic [NUM_POL-1:0][LANES-1:0] diagonal_pair;
  logic [NUM_POL-1:0][LANES-1:0] middle_pair;
  logic [NUM_POL-1:0]            last_diagonal_q;
  logic [NUM_POL-1:0]            last_middle_q;
  logic                          any_diagonal;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        diagonal[pol][lane] = !polar_i[pol][lane].zero
            && (modulation_i == MOD_QPSK
                || polar_i[pol][lane].ring == RING_INNER
                || polar_i[pol][lane].ring == RING_OUTER);
        middle[pol][lane] = !polar_i[pol][lane].zero && !polar_i[pol][lane].sat
            && modulation_i == MOD_QAM16 && polar_i[pol][lane].ring == RING_MIDDLE;
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      diagonal_pair[pol][0] = diagonal[pol][0] && last_diagonal_q[pol] && !first_i;
      middle_pair[pol][0]   = middle[pol][0] && last_middle_q[pol] && !first_i;
      for (int lane = 1; lane < LANES; lane++) begin
        diagonal_pair[pol][lane] = diagonal[pol][lane] && diagonal[pol][lane-1];
        middle_pair[pol][lane]   = middle[pol][lane] && middle[pol][lane-1];
      end
    end
  end

  assign any_diagonal = |diagonal_pair;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_diagonal_q <= '0;
      last_middle_q   <= '0;
    end else if (valid_i) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        last_diagonal_q[pol] <= diagonal[pol][LANES-1];
        last_middle_q[pol]   <= middle[pol][LANES-1];
      end
    end
  end

  // gear from the beat index, the number of thresholds GEAR_LEN << i passed
  localparam int unsigned GEARS = 15;
  localparam int unsigned GEAR_COUNT_W = $clog2(GEARS + 1);

  logic [      GEAR_W-1:0] beat_q;
  logic [      GEAR_W-1:0] beat_index;
  logic [       GEARS-1:0] passed;
  logic [GEAR_COUNT_W-1:0] gear_kept;
  logic [GEAR_COUNT_W-1:0] gear_first;
  logic [GEAR_COUNT_W-1:0] gear;

  assign beat_index = restart_i ? '0 : beat_q;

  // the thresholds rise with i, so the passed bits form a thermometer code
  always_comb begin
    gear_kept = '0;
    for (int index = 0; index < GEARS; index++) begin
      passed[index] = (beat_q >> index) >= gains_i.gear_len;
      if (passed[index]) gear_kept = GEAR_COUNT_W'(index + 1);
    end
  end

  assign gear_first = gains_i.gear_len == '0 ? GEAR_COUNT_W'(GEARS) : '0;
  assign gear = restart_i ? gear_first : gear_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (valid_i) begin
      beat_q <= (&beat_index) ? beat_index : beat_index + 1'b1;
    end
  end

  // fold against the reference
  // A beat without a diagonal pair measures on its middle pairs instead. Only those within
  // MIDDLE_WINDOW of the reference are kept, which are pairs of the same sub-point, because
  // pairs of opposite sub-points fold to about 36.9 degrees either side.
  localparam logic signed [FOLD_W-1:0] MIDDLE_WINDOW = 3072;

  logic [NUM_POL-1:0][LANES-1:0][FOLD_W-1:0] residual;
  logic [NUM_POL-1:0][LANES-1:0]             in_window;
  logic [NUM_POL-1:0][LANES-1:0]             pair_mask;
  logic [NUM_POL-1:0][LANES-1:0][FOLD_W-1:0] fold;
  logic [ FOLD_W-1:0]                        ref_fold;

  assign ref_fold = ref_i[FOLD_W+REF_SHIFT-1:REF_SHIFT];

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        residual[pol][lane] = {dphi_i[pol][lane][FOLD_W-DPHI_SHIFT-1:0], DPHI_SHIFT'(0)} - ref_fold;
        in_window[pol][lane] = $signed(residual[pol][lane]) >= -MIDDLE_WINDOW &&
            $signed(residual[pol][lane]) < MIDDLE_WINDOW;
        pair_mask[pol][lane] = (any_diagonal && diagonal_pair[pol][lane])
            || (!any_diagonal && middle_pair[pol][lane] && in_window[pol][lane]);
        fold[pol][lane] = pair_mask[pol][lane] ? residual[pol][lane] : '0;
      end
    end
  end

  // first levels of the sum and count trees, four pairs per group
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = (PAIRS + GROUP - 1) / GROUP;

  logic [GROUPS*GROUP-1:0][SUM_W-1:0] sum_operand;
  logic [GROUPS*GROUP-1:0][COUNT_W-1:0] count_operand;
  logic [GROUPS-1:0][1:0][SUM_W-1:0] group_sum;
  logic [GROUPS-1:0][1:0][COUNT_W-1:0] group_count;

  always_comb begin
    sum_operand   = '0;
    count_operand = '0;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sum_operand[pol*LANES+lane] = {
          {(SUM_W - FOLD_W) {fold[pol][lane][FOLD_W-1]}}, fold[pol][lane]
        };
        count_operand[pol*LANES+lane] = COUNT_W'(pair_mask[pol][lane]);
      end
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    pcr_cfo_csa #(
        .OPERANDS(GROUP),
        .WIDTH   (SUM_W)
    ) u_sum_group (
        .operand_i(sum_operand[group*GROUP+:GROUP]),
        .sum_o    (group_sum[group][0]),
        .carry_o  (group_sum[group][1])
    );

    pcr_cfo_csa #(
        .OPERANDS(GROUP),
        .WIDTH   (COUNT_W)
    ) u_count_group (
        .operand_i(count_operand[group*GROUP+:GROUP]),
        .sum_o    (group_count[group][0]),
        .carry_o  (group_count[group][1])
    );
  end

  logic                                      fold_live_q;
  logic [      GROUPS-1:0][1:0][  SUM_W-1:0] fold_sum_q;
  logic [      GROUPS-1:0][1:0][COUNT_W-1:0] fold_count_q;
  logic [      FREQ_W-1:0]                   fold_ref_q;
  logic [             3:0]                   fold_acq_kw_q;
  logic [             3:0]                   fold_acq_kr_q;
  logic [             3:0]                   fold_trk_kw_q;
  logic [             3:0]                   fold_trk_kr_q;
  logic [GEAR_COUNT_W-1:0]                   fold_gear_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      fold_sum_q <= group_sum;
      fold_count_q <= group_count;
      fold_ref_q <= ref_i;
      fold_acq_kw_q <= gains_i.acq_kw;
      fold_acq_kr_q <= gains_i.acq_kr;
      fold_trk_kw_q <= gains_i.trk_kw;
      fold_trk_kr_q <= gains_i.trk_kr;
    end
  end

  // rest of the trees
  logic [  SUM_W-1:0] sum_partial;
  logic [  SUM_W-1:0] sum_carry;
  logic [COUNT_W-1:0] count_partial;
  logic [COUNT_W-1:0] count_carry;

  pcr_cfo_csa #(
      .OPERANDS(2 * GROUPS),
      .WIDTH   (SUM_W)
  ) u_sum_tree (
      .operand_i(fold_sum_q),
      .sum_o    (sum_partial),
      .carry_o  (sum_carry)
  );

  pcr_cfo_csa #(
      .OPERANDS(2 * GROUPS),
      .WIDTH   (COUNT_W)
  ) u_count_tree (
      .operand_i(fold_count_q),
      .sum_o    (count_partial),
      .carry_o  (count_carry)
  );

  // gain pair of the gear, kw = min(ACQ_KW + g, TRK_KW) and kr = min(ACQ_KR + 2g, TRK_KR)
  logic [4:0] kw_step;
  logic [5:0] kr_step;
  logic [3:0] gain_kw;
  logic [3:0] gain_kr;

  assign kw_step = 5'(fold_acq_kw_q) + 5'(fold_gear_q);
  assign kr_step = 6'(fold_acq_kr_q) + 6'({fold_gear_q, 1'b0});
  assign gain_kw = kw_step < 5'(fold_trk_kw_q) ? kw_step[3:0] : fold_trk_kw_q;
  assign gain_kr = kr_step < 6'(fold_trk_kr_q) ? kr_step[3:0] : fold_trk_kr_q;

  logic               tree_live_q;
  logic [  SUM_W-1:0] tree_sum_q;
  logic [  SUM_W-1:0] tree_carry_q;
  logic [COUNT_W-1:0] tree_count_sum_q;
  logic [COUNT_W-1:0] tree_count_carry_q;
  logic [ FREQ_W-1:0] tree_ref_q;
  logic [ FREQ_W-1:0] tree_ref_next_q;
  logic [        3:0] tree_kw_q;
  logic [        3:0] tree_kr_q;

  // the next beat is the one that holds REF(n+1)
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      tree_sum_q         <= sum_partial;
      tree_carry_q       <= sum_carry;
      tree_count_sum_q   <= count_partial;
      tree_count_carry_q <= count_carry;
      tree_ref_q         <= fold_ref_q;
      tree_ref_next_q    <= ref_i;
      tree_kw_q          <= gain_kw;
      tree_kr_q          <= gain_kr;
    end
  end

  // total, count and reciprocal
  logic   [  SUM_W-1:0] total;
  logic   [COUNT_W-1:0] count;
  recip_t               reciprocal;

  assign total = SUM_W'(add_fast(FREQ_W'(tree_sum_q), FREQ_W'(tree_carry_q), 1'b0));
  assign count = COUNT_W'(add_fast(FREQ_W'(tree_count_sum_q), FREQ_W'(tree_count_carry_q), 1'b0));
  assign reciprocal = recip(7'(count));

  // e*m is up to three shifted terms of e, at most one of them negated, and each term
  // takes the shift 12 - s as well, so the scale stage needs no shifter
  typedef struct packed {
    logic high_4;
    logic mid_1;
    logic mid_2;
    logic mid_negated;
    logic low;
    logic low_negated;
  } terms_t;

  terms_t terms;

  always_comb begin
    terms = '0;
    unique case (reciprocal.m)
      5'd8:    ;
      5'd9:    terms.low = 1'b1;
      5'd10:   terms.mid_1 = 1'b1;
      5'd11: begin
        terms.mid_1 = 1'b1;
        terms.low   = 1'b1;
      end
      5'd12:   terms.mid_2 = 1'b1;
      5'd13: begin
        terms.mid_2 = 1'b1;
        terms.low   = 1'b1;
      end
      5'd14: begin
        terms.high_4      = 1'b1;
        terms.mid_1       = 1'b1;
        terms.mid_negated = 1'b1;
      end
      5'd15: begin
        terms.high_4      = 1'b1;
        terms.low         = 1'b1;
        terms.low_negated = 1'b1;
      end
      default: terms.high_4 = 1'b1;
    endcase
  end

  localparam int unsigned POSITIONS = SHIFT_MAX + 5;

  logic [SHIFT_MAX:SHIFT_MIN] shift_select;
  logic [POSITIONS-1:0] high_select;
  logic [POSITIONS-1:0] mid_select;
  logic [POSITIONS-1:0] low_select;

  always_comb begin
    for (int shift = SHIFT_MIN; shift <= SHIFT_MAX; shift++) begin
      shift_select[shift] = 4'd12 - reciprocal.s == 4'(shift);
    end
    high_select = '0;
    mid_select  = '0;
    low_select  = '0;
    for (int shift = SHIFT_MIN; shift <= SHIFT_MAX; shift++) begin
      high_select[shift+4] |= shift_select[shift] && terms.high_4;
      high_select[shift+3] |= shift_select[shift] && !terms.high_4;
      mid_select[shift+2] |= shift_select[shift] && terms.mid_2;
      mid_select[shift+1] |= shift_select[shift] && terms.mid_1;
      low_select[shift] |= shift_select[shift] && terms.low;
    end
  end

  // terms are sign-extended to the eps width, so their sum wraps as eps does
  logic [FREQ_W-1:0] total_wide;
  logic [FREQ_W-1:0] term_high;
  logic [FREQ_W-1:0] term_mid;
  logic [FREQ_W-1:0] term_low;

  assign total_wide = {{(FREQ_W - SUM_W) {total[SUM_W-1]}}, total};

  always_comb begin
    term_high = '0;
    term_mid  = '0;
    term_low  = '0;
    for (int position = 0; position < POSITIONS; position++) begin
      if (high_select[position]) term_high |= total_wide << position;
      if (mid_select[position]) term_mid |= total_wide << position;
      if (low_select[position]) term_low |= total_wide << position;
    end
    term_mid ^= {FREQ_W{terms.mid_negated}};
    term_low ^= {FREQ_W{terms.low_negated}};
  end

  logic              total_live_q;
  logic [FREQ_W-1:0] total_high_q;
  logic [FREQ_W-1:0] total_mid_q;
  logic [FREQ_W-1:0] total_low_q;
  logic              total_negated_q;
  logic              total_nonzero_q;
  logic [FREQ_W-1:0] total_ndref_q;
  logic [FREQ_W-1:0] total_ref_next_q;
  logic [       3:0] total_kw_q;
  logic [       3:0] total_kr_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      total_high_q     <= term_high;
      total_mid_q      <= term_mid;
      total_low_q      <= term_low;
      total_negated_q  <= terms.mid_negated || terms.low_negated;
      total_nonzero_q  <= count != '0;
      total_ndref_q    <= add_fast(tree_ref_q, ~tree_ref_next_q, 1'b1);
      total_ref_next_q <= tree_ref_next_q;
      total_kw_q       <= tree_kw_q;
      total_kr_q       <= tree_kr_q;
    end
  end

  // eps = (e*m) << (12 - s), the +1 of a negated term is the carry in
  logic [FREQ_W-1:0] product_sum;
  logic [FREQ_W-1:0] product_carry;
  logic [FREQ_W-1:0] eps;

  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (FREQ_W)
  ) u_product_tree (
      .operand_i({total_low_q, total_mid_q, total_high_q}),
      .sum_o    (product_sum),
      .carry_o  (product_carry)
  );

  assign eps = add_fast(product_sum, product_carry, total_negated_q);

  // The loop reads eps >>> kw of this stage a beat ahead. The shift is cut in two one-hot steps
  // of four, by kw[3:2] here behind the adder and by kw[1:0] in front of the step tree, and the
  // first step is cleared for a beat without a live measurement. The loop shifts V the same way.
  logic select_live;
  logic [7:0] kw_split;
  logic [7:0] kr_split;
  logic signed [FREQ_W-1:0] eps_coarse;

  assign select_live = total_nonzero_q && total_live_q && !restart_i;
  assign kw_split = {select_live ? 4'(1) << total_kw_q[3:2] : 4'd0, 4'(1) << total_kw_q[1:0]};
  assign kr_split = {select_live ? 4'(1) << total_kr_q[3:2] : 4'd0, 4'(1) << total_kr_q[1:0]};

  always_comb begin
    logic signed [FREQ_W-1:0] shifted;
    eps_coarse = '0;
    for (int step = 0; step < 4; step++) begin
      shifted = $signed(eps) >>> (4 * step);
      if (kw_split[4+step]) eps_coarse |= shifted;
    end
  end

  logic                     scale_live_q;
  logic signed [FREQ_W-1:0] scale_eps_q;
  logic signed [FREQ_W-1:0] scale_eps_coarse_q;
  logic                     scale_nonzero_q;
  logic        [FREQ_W-1:0] scale_ndref_q;
  logic        [FREQ_W-1:0] scale_ref_next_q;
  logic        [       3:0] scale_kw_q;
  logic        [       3:0] scale_kr_q;
  logic        [       7:0] scale_kw_split_q;
  logic        [       7:0] scale_kr_split_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      scale_eps_q        <= eps;
      scale_eps_coarse_q <= eps_coarse;
      scale_nonzero_q    <= total_nonzero_q;
      scale_ndref_q      <= total_ndref_q;
      scale_ref_next_q   <= total_ref_next_q;
      scale_kw_q         <= total_kw_q;
      scale_kr_q         <= total_kr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_kw_split_q <= '0;
      scale_kr_split_q <= '0;
    end else if (valid_i) begin
      scale_kw_split_q <= kw_split;
      scale_kr_split_q <= kr_split;
    end
  end

  // gain shifts of eps
  logic signed [FREQ_W-1:0] eps_w;
  logic signed [FREQ_W-1:0] eps_r;
  logic signed [FREQ_W-1:0] eps_w_next;

  assign eps_w = scale_eps_q >>> scale_kw_q;
  assign eps_r = scale_eps_q >>> scale_kr_q;

  always_comb begin
    logic signed [FREQ_W-1:0] shifted;
    eps_w_next = '0;
    for (int step = 0; step < 4; step++) begin
      shifted = scale_eps_coarse_q >>> step;
      if (scale_kw_split_q[step]) eps_w_next |= shifted;
    end
  end

  logic                     shift_live_q;
  logic                     shift_measure_q;
  logic signed [FREQ_W-1:0] shift_eps_w_q;
  logic signed [FREQ_W-1:0] shift_eps_r_q;
  logic        [FREQ_W-1:0] shift_ndref_q;
  logic        [FREQ_W-1:0] shift_ref_next_q;
  logic        [       3:0] shift_kw_q;
  logic        [       3:0] shift_kr_q;

  // eps is zero for a beat that does not reach the loop live, so the loop sums need no gate
  logic                     measure_next;

  assign measure_next = scale_nonzero_q && scale_live_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      shift_eps_w_q    <= restart_i ? '0 : eps_w_next;
      shift_eps_r_q    <= measure_next && !restart_i ? eps_r : '0;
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
      fold_gear_q     <= '0;
      tree_live_q     <= 1'b0;
      total_live_q    <= 1'b0;
      scale_live_q    <= 1'b0;
      shift_live_q    <= 1'b0;
      shift_measure_q <= 1'b0;
    end else if (valid_i) begin
      fold_live_q     <= live_i;
      fold_gear_q     <= gear;
      tree_live_q     <= fold_live_q && !restart_i;
      total_live_q    <= tree_live_q && !restart_i;
      scale_live_q    <= total_live_q && !restart_i;
      shift_live_q    <= scale_live_q && !restart_i;
      shift_measure_q <= scale_nonzero_q;
    end
  end

  assign live_o       = shift_live_q;
  assign measure_o    = shift_measure_q;
  assign eps_w_o      = shift_eps_w_q;
  assign eps_r_o      = shift_eps_r_q;
  assign ndref_o      = shift_ndref_q;
  assign ref_next_o   = shift_ref_next_q;
  assign kw_o         = shift_kw_q;
  assign kr_o         = shift_kr_q;

  // the beat that reaches the loop next
  assign ndref_next_o = scale_ndref_q;
  assign kw_split_o   = scale_kw_split_q;
  assign kr_split_o   = scale_kr_split_q;
  assign eps_w_next_o = eps_w_next;

  // checks
  `PCR_ASSERT(select_kw_a, eps_w_next == (measure_next ? eps_w : '0))
  `PCR_ASSERT(
      split_w_a,
      measure_next ? scale_kw_split_q == {4'(1) << scale_kw_q[3:2], 4'(1) << scale_kw_q[1:0]} : scale_kw_split_q[7:4] == '0)
  `PCR_ASSERT(
      split_r_a,
      measure_next ? scale_kr_split_q == {4'(1) << scale_kr_q[3:2], 4'(1) << scale_kr_q[1:0]} : scale_kr_split_q[7:4] == '0)
  `PCR_ASSERT_KNOWN(live_known_a, {fold_live_q, tree_live_q, total_live_q, scale_live_q,
                                   shift_live_q})
  `PCR_ASSERT(count_range_a, valid_i && tree_live_q |-> count <= COUNT_W'(PAIRS))
  `PCR_ASSERT(shift_range_a,
              valid_i && tree_live_q && count != '0 |-> 4'd12 - reciprocal.s inside {[4'd2 : 4'd8]})
  `PCR_ASSERT(gear_rise_a, valid_i && !restart_i |-> gear >= fold_gear_q)
  `PCR_ASSERT(gear_thermometer_a, valid_i |-> passed == GEARS'((1 << gear_kept) - 1))
  `PCR_ASSERT(stages_hold_a, !valid_i |=> $stable({fold_live_q, tree_live_q, total_live_q,
                                                   scale_live_q, shift_live_q, beat_q}))
  `PCR_ASSERT(input_known_a, valid_i |-> !$isunknown({first_i, restart_i, live_i, polar_i, dphi_i,
                                                      ref_i}))

endmodule
