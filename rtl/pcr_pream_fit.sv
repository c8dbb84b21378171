`include "pcr_assert.svh"

module pcr_pream_fit
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter int unsigned STEP_W = PHASE_W + 1,
    parameter int unsigned PARTS = 2,
    parameter int unsigned PART_W = 1,
    parameter int unsigned ROTATE_W = 6
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   valid_i,
    input  logic                                   first_i,
    input  logic        [   LANES-1:0][STEP_W-1:0] step_i,
    input  logic                                   turn_i,
    input  logic        [  PART_W-1:0]             part_i,
    input  logic        [ROTATE_W-1:0]             rotate_i,
    input  logic        [ PHASE_W-1:0]             zf_i,
    input  logic                                   seed_i,
    output logic                                   seed_o,
    output logic signed [     W_W-1:0]             w_seed_o,
    output logic signed [  FREQ_W-1:0]             r_seed_o
);

  // w_seed takes bits 27 .. 50 of Nw * 1619 + (zf << 41), r_seed bits 13 .. 40 of Nr * 759.
  // Both sums run modulo the width of their product, so no final add is needed before the scale.
  localparam longint SCALE_W = 1619;
  localparam int unsigned SHIFT_W = 27;
  localparam longint SCALE_R = 759;
  localparam int unsigned SHIFT_R = 13;
  localparam int unsigned NW_W = SHIFT_W + W_W;
  localparam int unsigned NR_W = SHIFT_R + FREQ_W;
  localparam int unsigned TREE_WORDS = 18;

  // stage 5: virtual beat v of steps i = v*LANES + 1 .. v*LANES + LANES, from this beat and the last
  logic [LANES-1:0][STEP_W-1:0] last_step_q;
  logic [LANES-1:0][STEP_W-1:0] virtual_step;

  always_comb begin
    logic [2*LANES-1:0][STEP_W-1:0] span;
    span = {step_i, last_step_q};
    for (int unsigned bit_index = 0; bit_index < ROTATE_W; bit_index++) begin
      if (rotate_i[bit_index]) span = span >> (STEP_W << bit_index);
    end
    virtual_step = span[LANES-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_step_q <= '0;
    else if (valid_i) last_step_q <= step_i;
  end

  logic                            valid5_q;
  logic                            first5_q;
  logic                            turn5_q;
  logic [   PARTS-1:0]             select5_q;
  logic                            seed5_q;
  logic [ PHASE_W-1:0]             zf5_q;
  logic [   LANES-1:0][STEP_W-1:0] virtual5_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      first5_q   <= first_i;
      turn5_q    <= turn_i;
      select5_q  <= turn_i ? PARTS'(1) << part_i : '0;
      seed5_q    <= seed_i;
      zf5_q      <= zf_i;
      virtual5_q <= virtual_step;
    end
  end

  // stage 6: constant-weight trees of the virtual beat, first levels
  logic [TREE_WORDS-1:0][NW_W-1:0] nw_words;
  logic [TREE_WORDS-1:0][NR_W-1:0] nr_words;

  pcr_pream_fit_tree #(
      .LANES (LANES),
      .PARTS (PARTS),
      .STEP_W(STEP_W),
      .KIND  (0),
      .WIDTH (NW_W),
      .WORDS (TREE_WORDS)
  ) u_nw_tree (
      .step_i  (virtual5_q),
      .select_i(select5_q),
      .word_o  (nw_words)
  );

  pcr_pream_fit_tree #(
      .LANES (LANES),
      .PARTS (PARTS),
      .STEP_W(STEP_W),
      .KIND  (1),
      .WIDTH (NR_W),
      .WORDS (TREE_WORDS)
  ) u_nr_tree (
      .step_i  (virtual5_q),
      .select_i(select5_q),
      .word_o  (nr_words)
  );

  logic                            valid6_q;
  logic                            first6_q;
  logic                            turn6_q;
  logic                            start6_q;
  logic                            seed6_q;
  logic [   PHASE_W-1:0]           zf6_q;
  logic [TREE_WORDS-1:0][NW_W-1:0] nw_words6_q;
  logic [TREE_WORDS-1:0][NR_W-1:0] nr_words6_q;

  always_ff @(posedge clk_i) begin
    if (valid5_q) begin
      first6_q    <= first5_q;
      turn6_q     <= turn5_q;
      start6_q    <= select5_q[0];
      seed6_q     <= seed5_q;
      zf6_q       <= zf5_q;
      nw_words6_q <= nw_words;
      nr_words6_q <= nr_words;
    end
  end

  // stage 7: rest of the trees with the sums of the earlier virtual beats, in carry-save form
  logic [NW_W-1:0] nw_sum_q;
  logic [NW_W-1:0] nw_carry_q;
  logic [NR_W-1:0] nr_sum_q;
  logic [NR_W-1:0] nr_carry_q;
  logic [NW_W-1:0] nw_sum;
  logic [NW_W-1:0] nw_carry;
  logic [NR_W-1:0] nr_sum;
  logic [NR_W-1:0] nr_carry;

  pcr_cfo_csa #(
      .OPERANDS(TREE_WORDS + 2),
      .WIDTH   (NW_W)
  ) u_nw_total (
      .operand_i({nw_words6_q, start6_q ? NW_W'(0) : nw_sum_q, start6_q ? NW_W'(0) : nw_carry_q}),
      .sum_o    (nw_sum),
      .carry_o  (nw_carry)
  );

  pcr_cfo_csa #(
      .OPERANDS(TREE_WORDS + 2),
      .WIDTH   (NR_W)
  ) u_nr_total (
      .operand_i({nr_words6_q, start6_q ? NR_W'(0) : nr_sum_q, start6_q ? NR_W'(0) : nr_carry_q}),
      .sum_o    (nr_sum),
      .carry_o  (nr_carry)
  );

  // a burst start clears the sums, so nothing of the last burst stays in them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nw_sum_q   <= '0;
      nw_carry_q <= '0;
      nr_sum_q   <= '0;
      nr_carry_q <= '0;
    end else if (valid6_q && first6_q) begin
      nw_sum_q   <= '0;
      nw_carry_q <= '0;
      nr_sum_q   <= '0;
      nr_carry_q <= '0;
    end else if (valid6_q && turn6_q) begin
      nw_sum_q   <= nw_sum;
      nw_carry_q <= nw_carry;
      nr_sum_q   <= nr_sum;
      nr_carry_q <= nr_carry;
    end
  end

  logic               valid7_q;
  logic               seed7_q;
  logic [PHASE_W-1:0] zf7_q;

  always_ff @(posedge clk_i) begin
    if (valid6_q) begin
      seed7_q <= seed6_q;
      zf7_q   <= zf6_q;
    end
  end

  // stage 8: the scales as shift-add sums of the carry-save words

  function automatic int unsigned naf_minus(input longint value);
    int unsigned count;
    count = 0;
    for (int unsigned index = 0; index < naf_count(value); index++) begin
      if (naf_negative(value, index)) count++;
    end
    return count;
  endfunction

  // a negative digit adds the complement of both words, and the constant holds their +1s
  localparam int unsigned W_DIGITS = naf_count(SCALE_W);
  localparam int unsigned R_DIGITS = naf_count(SCALE_R);

  logic [2*W_DIGITS+1:0][NW_W-1:0] w_operand;
  logic [2*R_DIGITS:0][NR_W-1:0] r_operand;

  for (genvar index = 0; index < W_DIGITS; index++) begin : g_w_digit
    localparam int unsigned SHIFT = naf_shift(SCALE_W, index);

    if (naf_negative(SCALE_W, index)) begin : g_minus
      assign w_operand[2*index]   = ~(nw_sum_q << SHIFT);
      assign w_operand[2*index+1] = ~(nw_carry_q << SHIFT);
    end else begin : g_plus
      assign w_operand[2*index]   = nw_sum_q << SHIFT;
      assign w_operand[2*index+1] = nw_carry_q << SHIFT;
    end
  end

  assign w_operand[2*W_DIGITS]   = {zf7_q, (NW_W - PHASE_W)'(0)};
  assign w_operand[2*W_DIGITS+1] = NW_W'(2 * naf_minus(SCALE_W));

  for (genvar index = 0; index < R_DIGITS; index++) begin : g_r_digit
    localparam int unsigned SHIFT = naf_shift(SCALE_R, index);

    if (naf_negative(SCALE_R, index)) begin : g_minus
      assign r_operand[2*index]   = ~(nr_sum_q << SHIFT);
      assign r_operand[2*index+1] = ~(nr_carry_q << SHIFT);
    end else begin : g_plus
      assign r_operand[2*index]   = nr_sum_q << SHIFT;
      assign r_operand[2*index+1] = nr_carry_q << SHIFT;
    end
  end

  assign r_operand[2*R_DIGITS] = NR_W'(2 * naf_minus(SCALE_R));

  logic [NW_W-1:0] w_sum;
  logic [NW_W-1:0] w_carry;
  logic [NR_W-1:0] r_sum;
  logic [NR_W-1:0] r_carry;

  pcr_cfo_csa #(
      .OPERANDS(2 * W_DIGITS + 2),
      .WIDTH   (NW_W)
  ) u_w_scale (
      .operand_i(w_operand),
      .sum_o    (w_sum),
      .carry_o  (w_carry)
  );

  pcr_cfo_csa #(
      .OPERANDS(2 * R_DIGITS + 1),
      .WIDTH   (NR_W)
  ) u_r_scale (
      .operand_i(r_operand),
      .sum_o    (r_sum),
      .carry_o  (r_carry)
  );

  // the carries out of the bits below each result are added here, so stage 9 adds only the
  // result bits
  logic [SHIFT_W:0] w_low;
  logic [SHIFT_R:0] r_low;

  assign w_low = (SHIFT_W + 1)'(w_sum[SHIFT_W-1:0]) + (SHIFT_W + 1)'(w_carry[SHIFT_W-1:0]);
  assign r_low = (SHIFT_R + 1)'(r_sum[SHIFT_R-1:0]) + (SHIFT_R + 1)'(r_carry[SHIFT_R-1:0]);

  logic              valid8_q;
  logic              seed8_q;
  logic [   W_W-1:0] w_sum8_q;
  logic [   W_W-1:0] w_carry8_q;
  logic              w_low8_q;
  logic [FREQ_W-1:0] r_sum8_q;
  logic [FREQ_W-1:0] r_carry8_q;
  logic              r_low8_q;

  always_ff @(posedge clk_i) begin
    if (valid7_q) begin
      seed8_q    <= seed7_q;
      w_sum8_q   <= w_sum[NW_W-1:SHIFT_W];
      w_carry8_q <= w_carry[NW_W-1:SHIFT_W];
      w_low8_q   <= w_low[SHIFT_W];
      r_sum8_q   <= r_sum[NR_W-1:SHIFT_R];
      r_carry8_q <= r_carry[NR_W-1:SHIFT_R];
      r_low8_q   <= r_low[SHIFT_R];
    end
  end

  // stage 9: final adders
  always_ff @(posedge clk_i) begin
    if (valid8_q) begin
      w_seed_o <= w_sum8_q + w_carry8_q + W_W'(w_low8_q);
      r_seed_o <= r_sum8_q + r_carry8_q + FREQ_W'(r_low8_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
      valid6_q <= 1'b0;
      valid7_q <= 1'b0;
      valid8_q <= 1'b0;
      seed_o   <= 1'b0;
    end else begin
      valid5_q <= valid_i;
      valid6_q <= valid5_q;
      valid7_q <= valid6_q;
      valid8_q <= valid7_q;
      seed_o   <= valid8_q && seed8_q;
    end
  end

  // checks
  `PCR_ASSERT_KNOWN(valid_known_a, {valid_i, valid5_q, valid6_q, valid7_q, valid8_q, seed_o})
  `PCR_ASSERT_KNOWN(sums_known_a, {nw_sum_q, nw_carry_q, nr_sum_q, nr_carry_q})
  `PCR_ASSERT(input_known_a, valid_i |-> !$isunknown({first_i, turn_i, seed_i}))
  `PCR_ASSERT(rotate_range_a, valid_i && turn_i |-> rotate_i >= ROTATE_W'(1)
                                                   && rotate_i <= ROTATE_W'(LANES))
  `PCR_ASSERT(sums_hold_a, !valid6_q |=> $stable({nw_sum_q, nw_carry_q, nr_sum_q, nr_carry_q}))

  if (PARTS * LANES != 96) begin : g_parts_check
    $error("the fit window of 96 steps must be a whole number of beats");
  end

endmodule
