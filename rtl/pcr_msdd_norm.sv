`include "pcr_assert.svh"

module pcr_msdd_norm
  import pcr_pkg::*;
#(
    parameter  int unsigned LANES                  = 48,
    parameter  int unsigned TAPS                   = 8,
    parameter  int unsigned WEIGHT     [NUM_RINGS] = '{1, 4, 8},
    parameter  bit          SPLIT_TABLE            = 1'b0,
    parameter  bit          SUBPOINT               = 1'b0,
    localparam int unsigned DIFF_W                 = 8,
    localparam int unsigned TOTAL_W                = 8,
    localparam int unsigned GROUP                  = 4,
    localparam int unsigned GROUP_W                = 6
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       valid_i,
    input  logic  [LANES-1:0][   TAPS-1:0][DIFF_W-1:0] diff_i,
    input  logic  [LANES-1:0][   TAPS-1:0][NUM_RINGS-1:0] tap_ring_i,
    input  logic  [LANES-1:0][TOTAL_W-1:0]             total_i,
    input  logic  [LANES-1:0][TAPS/GROUP-1:0][GROUP_W-1:0] group_weight_i,
    input  logic  [LANES-1:0][PHASE_W-1:0]             offset_i,
    output logic                                       valid_o,
    output logic  [LANES-1:0][PHASE_W-1:0]             phase_o
);

  function automatic int unsigned max_weight();
    int unsigned result;
    result = 0;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (WEIGHT[ring] > result) result = WEIGHT[ring];
    end
    return result;
  endfunction

  function automatic int unsigned count_ones(input int unsigned value);
    int unsigned count;
    count = 0;
    for (int position = 0; position < 32; position++) count += (value >> position) & 1;
    return count;
  endfunction

  // shifted copies of a tap term that make up its weight, the most of any ring
  function automatic int unsigned max_parts();
    int unsigned result;
    result = 0;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (count_ones(WEIGHT[ring]) > result) result = count_ones(WEIGHT[ring]);
    end
    return result;
  endfunction

  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned MAX_BIASED = 255;
  localparam int unsigned MAX_WEIGHT = max_weight();
  localparam int unsigned PARTS = max_parts();
  localparam int unsigned TERMS = TAPS * PARTS + (SUBPOINT ? TAPS : 0);
  localparam int unsigned NEAR_NEGATIVE = 128 - MIDDLE_OFFSET;
  localparam int unsigned SUM_W = $clog2(TAPS * MAX_WEIGHT * MAX_BIASED + 1);
  localparam int unsigned MAX_SHIFT = 11;
  localparam int unsigned PROD_W = MAX_SHIFT + PHASE_W;
  localparam int unsigned PROD_TERMS = 10;
  localparam int unsigned TABLE_SIZE = 1 << TOTAL_W;
  localparam int unsigned RECIP_RANGE = 128;
  localparam int unsigned M_W = 5;
  localparam int unsigned S_W = 4;
  localparam int CORRECTION_MIN = -135;
  localparam int CORRECTION_MAX = 134;

  if (TAPS * MAX_WEIGHT >= TABLE_SIZE) begin : g_bad_total
    $error("a total weight of %0d does not fit the scale table", TAPS * MAX_WEIGHT);
  end

  typedef logic [PROD_W-1:0] wide_t;

  typedef struct packed {
    logic [M_W-1:0] m;
    logic [S_W-1:0] s;
    wide_t          bias;
  } scale_t;

  // m, s and the constant 2^(s-1) - 1 - 127 * total * m of every total weight, with
  // s = floor(log2 total) + 4 and m the largest value for which 2 * total * m <= 2^(s+1) + total
  function automatic scale_t scale_entry(input int unsigned total);
    scale_t      entry;
    int unsigned s;
    int unsigned m;
    int unsigned product;
    wide_t       scaled_total;

    // no tap: any entry gives a zero correction, so take the one recip gives
    if (total == 0) begin
      s = 10;
      m = 8;
    end else begin
      s = 4;
      while ((total >> (s - 3)) != 0) s++;
      m = 0;
      product = 0;
      while (product + (total << 1) <= (1 << (s + 1)) + total) begin
        m++;
        product += total << 1;
      end
    end
    scaled_total = 0;
    for (int unsigned count = 0; count < m; count++) scaled_total += wide_t'(total);

    entry.m = M_W'(m);
    entry.s = S_W'(s);
    entry.bias = (wide_t'(1) << (s - 1)) - wide_t'(1) - (scaled_total << 7) + scaled_total;
    return entry;
  endfunction

  function automatic scale_t [TABLE_SIZE-1:0] scale_table();
    scale_t [TABLE_SIZE-1:0] entries;
    for (int unsigned total = 0; total < TABLE_SIZE; total++) entries[total] = scale_entry(total);
    return entries;
  endfunction

  localparam scale_t [TABLE_SIZE-1:0] SCALE_TABLE = scale_table();

  // part of a weight, the term shifted to the given set bit of the weight or zero
  function automatic logic [SUM_W-1:0] weight_part(
      input logic [SUM_W-1:0] term, input int unsigned weight, input int unsigned part);
    logic        [SUM_W-1:0] result;
    int unsigned             seen;
    result = '0;
    seen   = 0;
    for (int position = 0; position < WEIGHT_W; position++) begin
      if (((weight >> position) & 1) != 0) begin
        if (seen == part) result = term << position;
        seen++;
      end
    end
    return result;
  endfunction

  // 127 - diff, so every term of the weighted sum is positive
  function automatic logic [SUM_W-1:0] positive_term(input logic [DIFF_W-1:0] diff);
    return SUM_W'({diff[DIFF_W-1], ~diff[DIFF_W-2:0]});
  endfunction

  // a middle tap of pass 1 is a sub-point tap of weight 1
  function automatic int unsigned ring_weight(input int unsigned ring);
    if (SUBPOINT && ring == int'(RING_MIDDLE)) return 1;
    return WEIGHT[ring];
  endfunction

  // correction of the algorithm, written out plainly for the checks
  function automatic int reference_correction(
      input logic [TAPS-1:0][DIFF_W-1:0] diff, input logic [TAPS-1:0][NUM_RINGS-1:0] tap_ring,
      input logic [TOTAL_W-1:0] total);
    int             weighted;
    logic [M_W-1:0] m;
    logic [S_W-1:0] s;
    weighted = 0;
    for (int index = 0; index < TAPS; index++) begin
      if (SUBPOINT && tap_ring[index][RING_MIDDLE]) begin
        weighted += 32'($signed(diff[index])) +
            (diff[index][DIFF_W-1] ? MIDDLE_OFFSET : -MIDDLE_OFFSET);
      end else begin
        for (int ring = 0; ring < NUM_RINGS; ring++) begin
          if (tap_ring[index][ring]) begin
            for (int count = 0; count < WEIGHT[ring]; count++) begin
              weighted += 32'($signed(diff[index]));
            end
          end
        end
      end
    end
    m = SCALE_TABLE[total].m;
    s = SCALE_TABLE[total].s;
    return (scale_by_m(weighted, m) + (32'sd1 <<< (s - 1'b1))) >>> s;
  endfunction

  function automatic logic [TOTAL_W-1:0] reference_total(
      input logic [TAPS-1:0][NUM_RINGS-1:0] tap_ring);
    logic [TOTAL_W-1:0] total;
    total = '0;
    for (int index = 0; index < TAPS; index++) begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (tap_ring[index][ring]) total += TOTAL_W'(ring_weight(ring));
      end
    end
    return total;
  endfunction

  logic                            valid_tree_q;
  logic                            valid_prod_q;
  logic   [LANES-1:0][  SUM_W-1:0] tree_sum_d;
  logic   [LANES-1:0][  SUM_W-1:0] tree_carry_d;
  logic   [LANES-1:0][  SUM_W-1:0] tree_sum_q;
  logic   [LANES-1:0][  SUM_W-1:0] tree_carry_q;
  scale_t [LANES-1:0]              scale_q;
  logic   [LANES-1:0][PHASE_W-1:0] offset_tree_q;
  wide_t  [LANES-1:0]              prod_sum_d;
  wide_t  [LANES-1:0]              prod_carry_d;
  wide_t  [LANES-1:0]              prod_sum_q;
  wide_t  [LANES-1:0]              prod_carry_q;
  logic   [LANES-1:0][    S_W-1:0] shift_prod_q;
  logic   [LANES-1:0][PHASE_W-1:0] phase_d;
  logic   [LANES-1:0][TOTAL_W-1:0] total_weight;

`ifndef SYNTHESIS
  logic [LANES-1:0][PHASE_W-1:0] expected_in;
  logic [LANES-1:0]              bounded_in;
  logic [LANES-1:0][PHASE_W-1:0] expected_tree_q;
  logic [LANES-1:0][PHASE_W-1:0] expected_prod_q;
  logic [LANES-1:0][PHASE_W-1:0] expected_q;
  logic [LANES-1:0]              bounded_q;
`endif

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic  [     TERMS-1:0][SUM_W-1:0] tap_term;
    wide_t [PROD_TERMS-1:0]            prod_term;
    wide_t                             product;

    // weighted taps
    always_comb begin
      for (int tap = 0; tap < TAPS; tap++) begin
        for (int part = 0; part < PARTS; part++) begin
          tap_term[PARTS*tap+part] = '0;
          for (int ring = 0; ring < NUM_RINGS; ring++) begin
            if (tap_ring_i[lane][tap][ring]) begin
              tap_term[PARTS*tap+part] |= weight_part(positive_term(diff_i[lane][tap]),
                                                      WEIGHT[ring], part);
            end
          end
        end
      end

      // A sub-point tap enters as 127 - (v -/+ 76) with weight 1. The term is split into the low
      // seven bits of 127 - v and a constant of 76 or 128 - 76, so both operands stay positive
      // and the tree keeps its width.
      if (SUBPOINT) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          tap_term[TAPS*PARTS+tap] = '0;
          if (tap_ring_i[lane][tap][RING_MIDDLE]) begin
            tap_term[PARTS*tap] = SUM_W'({~diff_i[lane][tap][DIFF_W-2:0]});
            for (int part = 1; part < PARTS; part++) tap_term[PARTS*tap+part] = '0;
            tap_term[TAPS*PARTS+tap] = diff_i[lane][tap][DIFF_W-1] ? SUM_W'(NEAR_NEGATIVE) :
                SUM_W'(MIDDLE_OFFSET);
          end
        end
      end
    end

    pcr_cfo_csa #(
        .OPERANDS(TERMS),
        .WIDTH   (SUM_W)
    ) u_tap_tree (
        .operand_i(tap_term),
        .sum_o    (tree_sum_d[lane]),
        .carry_o  (tree_carry_d[lane])
    );

    // offset - corr equals ((offset << s) + T * m + K) >> s, where T = 127 * Wt - S is the tree
    // sum and K the table constant, so the product needs no sign and no final subtraction
    always_comb begin
      logic [M_W-1:0] m;
      m = scale_q[lane].m;
      for (int row = 0; row < 2; row++) begin
        wide_t value;
        value = row == 0 ? wide_t'(tree_sum_q[lane]) : wide_t'(tree_carry_q[lane]);
        prod_term[4*row] = m[4] ? value << 4 : m[3] ? value << 3 : '0;
        prod_term[4*row+1] = m[2] ? value << 2 : '0;
        prod_term[4*row+2] = m[1] ? value << 1 : '0;
        prod_term[4*row+3] = m[0] ? value : '0;
      end
      prod_term[8] = wide_t'(offset_tree_q[lane]) << scale_q[lane].s;
      prod_term[9] = scale_q[lane].bias;
    end

    pcr_cfo_csa #(
        .OPERANDS(PROD_TERMS),
        .WIDTH   (PROD_W)
    ) u_product_tree (
        .operand_i(prod_term),
        .sum_o    (prod_sum_d[lane]),
        .carry_o  (prod_carry_d[lane])
    );

    // final add, the phase sits at bits s + 9 .. s
    assign product = prod_sum_q[lane] + prod_carry_q[lane];
    assign phase_d[lane] = PHASE_W'(product >> shift_prod_q[lane]);
  end

  // A decided window hands over the weights of its taps summed in groups of four, formed in the
  // window stage. Their total is summed in a stage of its own ahead of the table read, beside the
  // tap tree. The add and the read together missed the clock at full size, and so did the weight
  // tree of 16 taps in either stage.
  if (SPLIT_TABLE) begin : g_split_table
    logic valid_total_q;
    logic unused_total;

    if (TAPS % GROUP != 0) begin : g_bad_group
      $error("the weight groups need a tap count divisible by %0d", GROUP);
    end

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        total_weight[lane] = '0;
        for (int group = 0; group < TAPS / GROUP; group++) begin
          total_weight[lane] += TOTAL_W'(group_weight_i[lane][group]);
        end
      end
    end

    assign unused_total = ^total_i;
    logic [LANES-1:0][TOTAL_W-1:0] total_q;
    logic [LANES-1:0][  SUM_W-1:0] early_sum_q;
    logic [LANES-1:0][  SUM_W-1:0] early_carry_q;
    logic [LANES-1:0][PHASE_W-1:0] early_offset_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_total_q <= 1'b0;
        valid_tree_q  <= 1'b0;
      end else begin
        valid_total_q <= valid_i;
        valid_tree_q  <= valid_total_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        total_q        <= total_weight;
        early_sum_q    <= tree_sum_d;
        early_carry_q  <= tree_carry_d;
        early_offset_q <= offset_i;
      end
      if (valid_total_q) begin
        tree_sum_q    <= early_sum_q;
        tree_carry_q  <= early_carry_q;
        offset_tree_q <= early_offset_q;
        for (int lane = 0; lane < LANES; lane++) scale_q[lane] <= SCALE_TABLE[total_q[lane]];
      end
    end

`ifndef SYNTHESIS
    logic [LANES-1:0][PHASE_W-1:0] expected_total_q;
    logic [LANES-1:0]              bounded_total_q;

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        expected_total_q <= expected_in;
        bounded_total_q  <= bounded_in;
      end
      if (valid_total_q) begin
        expected_tree_q <= expected_total_q;
        bounded_q       <= bounded_total_q;
      end
    end
`endif
  end else begin : g_joint_table
    logic unused_group_weight;

    assign total_weight = total_i;
    assign unused_group_weight = ^group_weight_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_tree_q <= 1'b0;
      end else begin
        valid_tree_q <= valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        tree_sum_q    <= tree_sum_d;
        tree_carry_q  <= tree_carry_d;
        offset_tree_q <= offset_i;
        for (int lane = 0; lane < LANES; lane++) scale_q[lane] <= SCALE_TABLE[total_weight[lane]];
      end
    end

`ifndef SYNTHESIS
    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        expected_tree_q <= expected_in;
        bounded_q       <= bounded_in;
      end
    end
`endif
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_prod_q <= 1'b0;
      valid_o      <= 1'b0;
    end else begin
      valid_prod_q <= valid_tree_q;
      valid_o      <= valid_prod_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_tree_q) begin
      prod_sum_q   <= prod_sum_d;
      prod_carry_q <= prod_carry_d;
      for (int lane = 0; lane < LANES; lane++) shift_prod_q[lane] <= scale_q[lane].s;
    end
    if (valid_prod_q) phase_o <= phase_d;
  end

  `PCR_ASSERT_KNOWN(ValidKnown, valid_i)
  `PCR_ASSERT(OutputKnown, valid_o |-> !$isunknown(phase_o))

`ifndef SYNTHESIS
  // expected phase from the plain formula, carried beside the pipeline
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int correction;
      correction = reference_correction(diff_i[lane], tap_ring_i[lane], total_weight[lane]);
      expected_in[lane] = offset_i[lane] - PHASE_W'(correction);
      bounded_in[lane] = correction >= CORRECTION_MIN && correction <= CORRECTION_MAX;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_tree_q) expected_prod_q <= expected_tree_q;
    if (valid_prod_q) expected_q <= expected_prod_q;
  end

  initial begin
    for (int unsigned total = 1; total < RECIP_RANGE; total++) begin
      ScaleMatchesRecip :
      assert (SCALE_TABLE[total].m == recip(
          7'(total)
      ).m && SCALE_TABLE[total].s == recip(
          7'(total)
      ).s)
      else $error("%m: scale table differs from recip at %0d", total);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    `PCR_ASSERT(TotalMatches,
                valid_i |-> total_weight[lane] == reference_total(tap_ring_i[lane]))
    for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
      `PCR_ASSERT(OneRing, valid_i |-> $onehot0(tap_ring_i[lane][tap]))
    end
    `PCR_ASSERT(CorrectionBounded, valid_tree_q |-> bounded_q[lane])
    `PCR_ASSERT(PhaseMatches, valid_o |-> phase_o[lane] == expected_q[lane])
  end
`endif

endmodule
