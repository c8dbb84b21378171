`include "pcr_assert.svh"

module pcr_msdd_norm
  import pcr_pkg::*;
#(
    parameter  int unsigned LANES  = 48,
    localparam int unsigned TAPS   = 8,
    localparam int unsigned DIFF_W = 8
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       valid_i,
    input  logic  [LANES-1:0][   TAPS-1:0][DIFF_W-1:0] diff_i,
    input  logic  [LANES-1:0][   TAPS-1:0]             tap_i,
    input  ring_e [LANES-1:0][   TAPS-1:0]             ring_i,
    input  logic  [LANES-1:0][PHASE_W-1:0]             offset_i,
    output logic                                       valid_o,
    output logic  [LANES-1:0][PHASE_W-1:0]             phase_o
);

  localparam int unsigned SUM_W = 15;
  localparam int unsigned PROD_W = 20;
  localparam int unsigned TOTAL_W = 7;
  localparam int unsigned WEIGHT_W = 4;
  localparam int CORRECTION_MIN = -135;
  localparam int CORRECTION_MAX = 134;
  localparam int unsigned M_W = 5;
  localparam int unsigned S_W = 4;

  typedef logic signed [PROD_W-1:0] wide_t;

  typedef struct packed {
    wide_t sum;
    wide_t carry;
  } redundant_t;

  function automatic redundant_t compress(input wide_t a, input wide_t b, input wide_t c);
    redundant_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) <<< 1;
    return result;
  endfunction

  function automatic logic [WEIGHT_W-1:0] ring_weight(input ring_e ring);
    logic [WEIGHT_W-1:0] weight;
    unique case (ring)
      RING_MIDDLE: weight = WEIGHT_W'(4);
      RING_OUTER:  weight = WEIGHT_W'(8);
      default:     weight = WEIGHT_W'(1);
    endcase
    return weight;
  endfunction

  function automatic wide_t weighted_term(input logic [DIFF_W-1:0] diff, input ring_e ring);
    wide_t term;
    term = wide_t'($signed(diff));
    unique case (ring)
      RING_MIDDLE: term = term <<< 2;
      RING_OUTER:  term = term <<< 3;
      default:     ;
    endcase
    return term;
  endfunction

  function automatic wide_t rounded_shift(input logic [PROD_W-1:0] product,
                                          input logic [S_W-1:0] shift);
    return $signed(product) >>> shift;
  endfunction

  function automatic logic correction_in_range(input logic [PROD_W-1:0] product,
                                               input logic [S_W-1:0] shift);
    wide_t correction;
    correction = rounded_shift(product, shift);
    return correction >= wide_t'(CORRECTION_MIN) && correction <= wide_t'(CORRECTION_MAX);
  endfunction

  logic                            valid_sum_q;
  logic                            valid_prod_q;
  logic   [LANES-1:0][  SUM_W-1:0] sum_d;
  logic   [LANES-1:0][  SUM_W-1:0] sum_q;
  recip_t [LANES-1:0]              recip_d;
  recip_t [LANES-1:0]              recip_q;
  logic   [LANES-1:0][PHASE_W-1:0] offset_sum_q;
  logic   [LANES-1:0][ PROD_W-1:0] prod_d;
  logic   [LANES-1:0][ PROD_W-1:0] prod_q;
  logic   [LANES-1:0][    S_W-1:0] shift_prod_q;
  logic   [LANES-1:0][PHASE_W-1:0] offset_prod_q;
  logic   [LANES-1:0][PHASE_W-1:0] phase_d;

  // weighted sum and total weight
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wide_t      [   TAPS-1:0]               terms;
      logic       [   TAPS-1:0][WEIGHT_W-1:0] weights;
      redundant_t                             level_a;
      redundant_t                             level_b;
      redundant_t                             level_c;
      redundant_t                             level_d;
      redundant_t                             level_e;
      redundant_t                             level_f;
      logic       [ TAPS/2-1:0][ TOTAL_W-1:0] pairs;
      logic       [TOTAL_W-1:0]               total;

      for (int tap = 0; tap < TAPS; tap++) begin
        terms[tap]   = tap_i[lane][tap] ? weighted_term(diff_i[lane][tap], ring_i[lane][tap]) : '0;
        weights[tap] = tap_i[lane][tap] ? ring_weight(ring_i[lane][tap]) : '0;
      end

      level_a = compress(terms[0], terms[1], terms[2]);
      level_b = compress(terms[3], terms[4], terms[5]);
      level_c = compress(level_a.sum, level_a.carry, level_b.sum);
      level_d = compress(level_b.carry, terms[6], terms[7]);
      level_e = compress(level_c.sum, level_c.carry, level_d.sum);
      level_f = compress(level_e.sum, level_e.carry, level_d.carry);

      for (int pair = 0; pair < TAPS / 2; pair++) begin
        pairs[pair] = TOTAL_W'(weights[pair]) + TOTAL_W'(weights[pair+TAPS/2]);
      end
      total = (pairs[0] + pairs[1]) + (pairs[2] + pairs[3]);

      sum_d[lane] = SUM_W'(level_f.sum + level_f.carry);
      recip_d[lane] = recip(total);
    end
  end

  // product with the reciprocal, rounding constant folded in
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wide_t                value;
      wide_t                high;
      logic       [M_W-1:0] m;
      wide_t                round;
      redundant_t           level_a;
      redundant_t           level_b;
      redundant_t           level_c;

      value = wide_t'($signed(sum_q[lane]));
      m = recip_q[lane].m;
      round = wide_t'(1) <<< (recip_q[lane].s - 1'b1);

      if (m[4]) high = value <<< 4;
      else if (m[3]) high = value <<< 3;
      else high = '0;

      level_a = compress(high, m[2] ? value <<< 2 : '0, m[1] ? value <<< 1 : '0);
      level_b = compress(level_a.sum, level_a.carry, m[0] ? value : '0);
      level_c = compress(level_b.sum, level_b.carry, round);
      prod_d[lane] = level_c.sum + level_c.carry;
    end
  end

  // rounding shift and offset
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [PHASE_W-1:0] correction;
      correction = PHASE_W'(rounded_shift(prod_q[lane], shift_prod_q[lane]));
      phase_d[lane] = offset_prod_q[lane] - correction;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_sum_q  <= 1'b0;
      valid_prod_q <= 1'b0;
      valid_o      <= 1'b0;
    end else begin
      valid_sum_q  <= valid_i;
      valid_prod_q <= valid_sum_q;
      valid_o      <= valid_prod_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      sum_q        <= sum_d;
      recip_q      <= recip_d;
      offset_sum_q <= offset_i;
    end
    if (valid_sum_q) begin
      prod_q        <= prod_d;
      offset_prod_q <= offset_sum_q;
      for (int lane = 0; lane < LANES; lane++) shift_prod_q[lane] <= recip_q[lane].s;
    end
    if (valid_prod_q) phase_o <= phase_d;
  end

  // the carry-save product must agree with the package's shift-add form
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_check
    `PCR_ASSERT(ProductMatches,
                valid_sum_q |-> prod_d[lane] == PROD_W'(scale_by_m(
                    32'($signed(sum_q[lane])), recip_q[lane].m
                ) + (32'sd1 <<< (recip_q[lane].s - 1'b1))))
  end

  // a weighted mean of fold8 values, scaled by recip, stays within these bounds for every Wt
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_bound
    `PCR_ASSERT(CorrectionBounded,
                valid_prod_q |-> correction_in_range(prod_q[lane], shift_prod_q[lane]))
  end

  `PCR_ASSERT_KNOWN(ValidKnown, valid_i)
  `PCR_ASSERT(OutputKnown, valid_o |-> !$isunknown(phase_o))

endmodule
