`include "pcr_assert.svh"

module pcr_slice
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             valid_i,
    input  polar_t    [NUM_POL-1:0][LANES-1:0]               polar_i,
    input  sideband_t                                        sb_i,
    output logic                                             valid_o,
    output logic      [NUM_POL-1:0][LANES-1:0][NIBBLE_W-1:0] nibble_o,
    output logic      [NUM_POL-1:0][LANES-1:0][   REL_W-1:0] rel_o,
    output sideband_t                                        sb_o
);

  localparam int unsigned THRESHOLD_W = 13;
  localparam int unsigned FOLD_ABS_W = 8;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned QUADRANT_W = 2;
  localparam int unsigned QUADRANT_SHIFT = PHASE_W - QUADRANT_W;
  localparam logic [PHASE_W-1:0] ROUND_NONE = 10'd128;
  localparam logic [PHASE_W-1:0] ROUND_PLUS = 10'd128 - 10'(MIDDLE_OFFSET);
  localparam logic [PHASE_W-1:0] ROUND_MINUS = 10'd128 + 10'(MIDDLE_OFFSET);
  localparam logic [FOLD_ABS_W-1:0] HALF_QUADRANT = 8'd128;
  localparam logic [REL_W-1:0] REL_MAX = '1;

  localparam int unsigned PRODUCT_W = 22;
  localparam int unsigned PRODUCT_SHIFT = 9;

  typedef logic [THRESHOLD_W-1:0] threshold_t;
  typedef logic [RING_BINS-1:0][THRESHOLD_W-1:0] threshold_table_t;

  typedef struct packed {
    logic [FOLD_ABS_W-1:0] fold_abs;
    logic                  negative;
    logic [2:0]            bin;
    logic [MAG_W-1:0]      mag;
    logic                  rel_clear;
    logic [QUADRANT_W-1:0] quadrant_none;
    logic [QUADRANT_W-1:0] quadrant_plus;
    logic [QUADRANT_W-1:0] quadrant_minus;
  } fold_t;

  typedef struct packed {
    ring_e                  ring;
    logic                   negative;
    logic [THRESHOLD_W-1:0] inner_distance;
    logic [THRESHOLD_W-1:0] outer_distance;
    logic [REL_W-1:0]       rp_edge;
    logic [REL_W-1:0]       rp_middle;
    logic                   rel_clear;
    logic [QUADRANT_W-1:0]  quadrant_none;
    logic [QUADRANT_W-1:0]  quadrant_plus;
    logic [QUADRANT_W-1:0]  quadrant_minus;
  } margin_t;

  // max(0, floor(log2(max(1, env >> 3))) - 4) needs only the top four bits of env
  function automatic logic [SHIFT_W-1:0] margin_shift(input logic [3:0] env_top);
    if (env_top[3]) return 3'd4;
    if (env_top[2]) return 3'd3;
    if (env_top[1]) return 3'd2;
    if (env_top[0]) return 3'd1;
    return 3'd0;
  endfunction

  // set bits of a factor below a bit position, the operand index of that bit
  function automatic int unsigned ones_below(input int unsigned factor,
                                             input int unsigned position);
    int unsigned count;
    count = 0;
    for (int unsigned index = 0; index < position; index++) count += (factor >> index) & 1;
    return count;
  endfunction

  function automatic logic [REL_W-1:0] saturate_rel(input logic [THRESHOLD_W-1:0] value);
    if (|value[THRESHOLD_W-1:REL_W]) return REL_MAX;
    return value[REL_W-1:0];
  endfunction

  logic valid_fold_q;
  logic valid_table_q;
  logic valid_margin_q;
  sideband_t sb_fold_q;
  sideband_t sb_table_q;
  sideband_t sb_margin_q;
  logic [NUM_POL-1:0] last_zero_q;
  fold_t [NUM_POL-1:0][LANES-1:0] fold_d;
  fold_t [NUM_POL-1:0][LANES-1:0] fold_q;
  fold_t [NUM_POL-1:0][LANES-1:0] fold_table_q;
  logic [NUM_POL-1:0][RING_BINS-1:0][PRODUCT_W-1:0] inner_sum_d;
  logic [NUM_POL-1:0][RING_BINS-1:0][PRODUCT_W-1:0] inner_carry_d;
  logic [NUM_POL-1:0][RING_BINS-1:0][PRODUCT_W-1:0] outer_sum_d;
  logic [NUM_POL-1:0][RING_BINS-1:0][PRODUCT_W-1:0] outer_carry_d;
  logic [NUM_POL-1:0][RING_BINS-1:0][PRODUCT_W-1:0] inner_sum_q;
  logic [NUM_POL-1:0][RING_BINS-1:0][PRODUCT_W-1:0] inner_carry_q;
  logic [NUM_POL-1:0][RING_BINS-1:0][PRODUCT_W-1:0] outer_sum_q;
  logic [NUM_POL-1:0][RING_BINS-1:0][PRODUCT_W-1:0] outer_carry_q;
  threshold_table_t [NUM_POL-1:0] inner_table_d;
  threshold_table_t [NUM_POL-1:0] inner_table_q;
  threshold_table_t [NUM_POL-1:0] outer_table_d;
  threshold_table_t [NUM_POL-1:0] outer_table_q;
  logic [NUM_POL-1:0][SHIFT_W-1:0] shift_fold_d;
  logic [NUM_POL-1:0][SHIFT_W-1:0] shift_fold_q;
  logic [NUM_POL-1:0][SHIFT_W-1:0] shift_table_q;
  logic [NUM_POL-1:0][SHIFT_W-1:0] shift_margin_q;
  margin_t [NUM_POL-1:0][LANES-1:0] margin_d;
  margin_t [NUM_POL-1:0][LANES-1:0] margin_q;
  logic [NUM_POL-1:0][LANES-1:0][NIBBLE_W-1:0] nibble_d;
  logic [NUM_POL-1:0][LANES-1:0][REL_W-1:0] rel_d;

  // stage 1: threshold products in carry-save form, one operand per set bit of the factor
  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
    for (genvar index = 0; index < RING_BINS; index++) begin : g_bin
      localparam int unsigned INNER_TERMS = ones_below(RING_CIN[index], RING_FACTOR_W);
      localparam int unsigned OUTER_TERMS = ones_below(RING_COUT[index], RING_FACTOR_W);

      logic [INNER_TERMS-1:0][PRODUCT_W-1:0] inner_terms;
      logic [OUTER_TERMS-1:0][PRODUCT_W-1:0] outer_terms;

      for (genvar position = 0; position < RING_FACTOR_W; position++) begin : g_term
        if (((RING_CIN[index] >> position) & 1) != 0) begin : g_inner
          assign inner_terms[ones_below(
              RING_CIN[index], position
          )] = PRODUCT_W'(sb_i.env[pol]) << position;
        end
        if (((RING_COUT[index] >> position) & 1) != 0) begin : g_outer
          assign outer_terms[ones_below(
              RING_COUT[index], position
          )] = PRODUCT_W'(sb_i.env[pol]) << position;
        end
      end

      pcr_cfo_csa #(
          .OPERANDS(INNER_TERMS),
          .WIDTH   (PRODUCT_W)
      ) u_inner (
          .operand_i(inner_terms),
          .sum_o    (inner_sum_d[pol][index]),
          .carry_o  (inner_carry_d[pol][index])
      );

      pcr_cfo_csa #(
          .OPERANDS(OUTER_TERMS),
          .WIDTH   (PRODUCT_W)
      ) u_outer (
          .operand_i(outer_terms),
          .sum_o    (outer_sum_d[pol][index]),
          .carry_o  (outer_carry_d[pol][index])
      );
    end
  end

  // stage 1: fold, bin, quadrant candidates, margin shift
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      shift_fold_d[pol] = margin_shift(sb_i.env[pol][ENV_W-1-:4]);

      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [        7:0] folded;
        logic        [PHASE_W-1:0] phase;
        logic                      previous_zero;

        phase  = polar_i[pol][lane].phase;
        folded = fold8(phase);
        if (lane == 0) previous_zero = sb_i.first || last_zero_q[pol];
        else previous_zero = polar_i[pol][lane-1].zero;

        fold_d[pol][lane].fold_abs = folded[7] ? FOLD_ABS_W'(-folded) : FOLD_ABS_W'(folded);
        fold_d[pol][lane].negative = folded[7];
        fold_d[pol][lane].bin = angle_bin(folded);
        fold_d[pol][lane].mag = polar_i[pol][lane].mag;
        fold_d[pol][lane].rel_clear = polar_i[pol][lane].zero || previous_zero
            || polar_i[pol][lane].sat;
        fold_d[pol][lane].quadrant_none = QUADRANT_W'((phase + ROUND_NONE) >> QUADRANT_SHIFT);
        fold_d[pol][lane].quadrant_plus = QUADRANT_W'((phase + ROUND_PLUS) >> QUADRANT_SHIFT);
        fold_d[pol][lane].quadrant_minus = QUADRANT_W'((phase + ROUND_MINUS) >> QUADRANT_SHIFT);
      end
    end
  end

  // lane 0 of the next beat takes its predecessor from here
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_zero_q <= '1;
    end else if (valid_i) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        last_zero_q[pol] <= polar_i[pol][LANES-1].zero;
      end
    end
  end

  // stage 2: final adds of the threshold tables, wrapping at 22 bits like the products
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int index = 0; index < RING_BINS; index++) begin
        inner_table_d[pol][index] = THRESHOLD_W'(PRODUCT_W'(
            inner_sum_q[pol][index] + inner_carry_q[pol][index]) >> PRODUCT_SHIFT);
        outer_table_d[pol][index] = THRESHOLD_W'(PRODUCT_W'(
            outer_sum_q[pol][index] + outer_carry_q[pol][index]) >> PRODUCT_SHIFT);
      end
    end
  end

  // stage 3: ring decision, distances to both thresholds, phase margins
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        fold_t                        fold;
        threshold_t                   inner_threshold;
        threshold_t                   outer_threshold;
        logic signed [ THRESHOLD_W:0] above_inner;
        threshold_t                   below_inner;
        logic signed [ THRESHOLD_W:0] above_outer;
        threshold_t                   below_outer;
        logic        [FOLD_ABS_W-1:0] pm_edge;
        logic        [FOLD_ABS_W-1:0] pm_middle;

        fold = fold_table_q[pol][lane];
        inner_threshold = inner_table_q[pol][fold.bin];
        outer_threshold = outer_table_q[pol][fold.bin];

        above_inner = $signed({1'b0, THRESHOLD_W'(fold.mag)}) - $signed({1'b0, inner_threshold});
        below_inner = inner_threshold - THRESHOLD_W'(fold.mag);
        above_outer = $signed({1'b0, THRESHOLD_W'(fold.mag)}) - $signed({1'b0, outer_threshold});
        below_outer = outer_threshold - THRESHOLD_W'(fold.mag);

        if (above_inner < 0) margin_d[pol][lane].ring = RING_INNER;
        else if (above_outer >= 0) margin_d[pol][lane].ring = RING_OUTER;
        else margin_d[pol][lane].ring = RING_MIDDLE;

        margin_d[pol][lane].inner_distance =
            above_inner < 0 ? below_inner : THRESHOLD_W'(above_inner);
        margin_d[pol][lane].outer_distance =
            above_outer < 0 ? below_outer : THRESHOLD_W'(above_outer);

        pm_edge = HALF_QUADRANT - fold.fold_abs;
        pm_middle = fold.fold_abs[7:6] == 2'b00 ? fold.fold_abs : pm_edge;
        margin_d[pol][lane].rp_edge = saturate_rel(THRESHOLD_W'(pm_edge >> 3));
        margin_d[pol][lane].rp_middle = saturate_rel(THRESHOLD_W'(pm_middle >> 3));

        margin_d[pol][lane].negative = fold.negative;
        margin_d[pol][lane].rel_clear = fold.rel_clear;
        margin_d[pol][lane].quadrant_none = fold.quadrant_none;
        margin_d[pol][lane].quadrant_plus = fold.quadrant_plus;
        margin_d[pol][lane].quadrant_minus = fold.quadrant_minus;
      end
    end
  end

  // stage 4: magnitude margin, reliability, bits
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        margin_t                     margin;
        threshold_t                  mm;
        logic       [     REL_W-1:0] rp;
        logic       [     REL_W-1:0] rm;
        logic       [     REL_W-1:0] rel;
        logic       [QUADRANT_W-1:0] quadrant;
        logic       [           1:0] ring_bits;

        margin = margin_q[pol][lane];
        unique case (margin.ring)
          RING_INNER: mm = margin.inner_distance;
          RING_OUTER: mm = margin.outer_distance;
          default: begin
            mm = margin.inner_distance < margin.outer_distance ? margin.inner_distance :
                margin.outer_distance;
          end
        endcase
        rm = saturate_rel(mm >> shift_margin_q[pol]);

        if (sb_margin_q.settings.modulation == MOD_QPSK) begin
          rp = margin.rp_edge;
          rel = rp;
          quadrant = margin.quadrant_none;
          ring_bits = 2'b00;
        end else begin
          rp  = margin.ring == RING_MIDDLE ? margin.rp_middle : margin.rp_edge;
          rel = rm < rp ? rm : rp;
          unique case (margin.ring)
            RING_INNER: begin
              quadrant  = margin.quadrant_none;
              ring_bits = 2'b00;
            end
            RING_OUTER: begin
              quadrant  = margin.quadrant_none;
              ring_bits = 2'b11;
            end
            default: begin
              quadrant  = margin.negative ? margin.quadrant_minus : margin.quadrant_plus;
              ring_bits = margin.negative ? 2'b10 : 2'b01;
            end
          endcase
        end

        nibble_d[pol][lane] = {ring_bits, quadrant[1], quadrant[1] ^ quadrant[0]};
        rel_d[pol][lane] = margin.rel_clear ? '0 : rel;
      end
    end
  end

  // valid chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_fold_q <= 1'b0;
      valid_table_q <= 1'b0;
      valid_margin_q <= 1'b0;
      valid_o <= 1'b0;
    end else begin
      valid_fold_q <= valid_i;
      valid_table_q <= valid_fold_q;
      valid_margin_q <= valid_table_q;
      valid_o <= valid_margin_q;
    end
  end

  // data path, loaded on valid beats only
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      fold_q <= fold_d;
      inner_sum_q <= inner_sum_d;
      inner_carry_q <= inner_carry_d;
      outer_sum_q <= outer_sum_d;
      outer_carry_q <= outer_carry_d;
      shift_fold_q <= shift_fold_d;
      sb_fold_q <= sb_i;
    end
    if (valid_fold_q) begin
      fold_table_q <= fold_q;
      inner_table_q <= inner_table_d;
      outer_table_q <= outer_table_d;
      shift_table_q <= shift_fold_q;
      sb_table_q <= sb_fold_q;
    end
    if (valid_table_q) begin
      margin_q <= margin_d;
      shift_margin_q <= shift_table_q;
      sb_margin_q <= sb_table_q;
    end
    if (valid_margin_q) begin
      nibble_o <= nibble_d;
      rel_o <= rel_d;
      sb_o <= sb_margin_q;
    end
  end

  `PCR_ASSERT_KNOWN(ValidKnown, valid_o)
  `PCR_ASSERT_KNOWN(OutputKnown, valid_o ? {nibble_o, rel_o, sb_o.first} : '0)
`ifndef SYNTHESIS
  logic tables_match;

  always_comb begin
    tables_match = 1'b1;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int index = 0; index < RING_BINS; index++) begin
        logic [ENV_W-1:0] env;
        env = sb_table_q.env[pol];
        if (inner_table_q[pol][index] != threshold_inner(env, 3'(index))) tables_match = 1'b0;
        if (outer_table_q[pol][index] != threshold_outer(env, 3'(index))) tables_match = 1'b0;
      end
    end
  end

  `PCR_ASSERT(TablesMatchEnvelope, valid_table_q |-> tables_match)

  logic upper_bits_set;

  always_comb begin
    upper_bits_set = 1'b0;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) upper_bits_set |= |nibble_o[pol][lane][3:2];
    end
  end

  `PCR_ASSERT(QpskUpperBitsZero,
              valid_o && sb_o.settings.modulation == MOD_QPSK |-> !upper_bits_set)
`endif
  `PCR_ASSERT(FirstSymbolUnreliable,
              valid_o && sb_o.first |-> rel_o[0][0] == '0 && rel_o[NUM_POL-1][0] == '0)

endmodule
