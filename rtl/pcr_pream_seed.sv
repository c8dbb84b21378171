`include "pcr_assert.svh"

module pcr_pream_seed
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter int unsigned POS_W = 18
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              valid_i,
    input  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    input  logic                                              first_i,
    input  logic                                              found_i,
    input  logic        [  LANES-1:0]                         earliest_i,
    input  logic                                              rate_seed_i,
    input  logic        [        7:0]                         sync_th_i,
    input  logic        [       15:0]                         timeout_i,
    output logic                                              valid_o,
    output logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_o,
    output logic                                              first_o,
    output logic                                              detected_o,
    output logic signed [  POS_W-1:0]                         pos_o,
    output logic        [PHASE_W-1:0]                         offset_o,
    output logic        [        7:0]                         sync_th_o,
    output logic        [       15:0]                         timeout_o,
    output logic                                              seed_o,
    output logic signed [    W_W-1:0]                         w_seed_o,
    output logic signed [ FREQ_W-1:0]                         r_seed_o
);

  localparam int unsigned HALF = 32;
  localparam int unsigned WINDOW = 2 * HALF;
  localparam int unsigned ACC_W = 18;
  localparam int unsigned SEED_W = ACC_W - 1;
  localparam int unsigned TERMS = NUM_POL * LANES;
  localparam int unsigned SUM_WORDS = 6;
  localparam int unsigned MEAN_SHIFT = 7;
  localparam int unsigned RATE_SHIFT = 11;
  localparam logic signed [POS_W-1:0] POS_HOLD = POS_W'(65536 + 2 * WINDOW);
  localparam logic [SEED_W-1:0] OFFSET_BIAS = SEED_W'(128) << MEAN_SHIFT;

  // stage 4: kd lane and dphi(kd), window position of every lane
  logic [        5:0] found_lane;
  logic [PHASE_W-1:0] found_base;

  always_comb begin
    found_lane = '0;
    found_base = '0;
    for (int index = 0; index < LANES; index++) begin
      found_lane = found_lane | ({6{earliest_i[index]}} & 6'(index));
      found_base = found_base | ({PHASE_W{earliest_i[index]}} & dphi_i[0][index]);
    end
  end

  logic                      detected_q;
  logic signed [  POS_W-1:0] next_pos_q;
  logic        [PHASE_W-1:0] base_q;
  logic                      detected;
  logic signed [  POS_W-1:0] pos;
  logic        [PHASE_W-1:0] base;

  assign detected = found_i || (!first_i && detected_q);
  assign pos = found_i ? -$signed(POS_W'(found_lane)) : next_pos_q;
  assign base = found_i ? found_base : base_q;

  logic [LANES-1:0] early_half;
  logic [LANES-1:0] late_half;
  logic             window_end;

  always_comb begin
    window_end = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      early_half[lane] = detected && pos >= $signed(POS_W'(1 - lane)) &&
          pos <= $signed(POS_W'(HALF - lane));
      late_half[lane] = detected && pos >= $signed(POS_W'(HALF + 1 - lane)) &&
          pos <= $signed(POS_W'(WINDOW - lane));
      if (detected && pos == $signed(POS_W'(WINDOW - lane))) window_end = 1'b1;
    end
  end

  // wrap10(z - zb) = wrap10(dphi - dphi(kd)), zero outside the window
  logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] term;
  logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] late_term;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        term[pol][lane] = (early_half[lane] || late_half[lane]) ? dphi_i[pol][lane] - base : '0;
        late_term[pol][lane] = late_half[lane] ? term[pol][lane] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detected_q <= 1'b0;
      next_pos_q <= '0;
      base_q     <= '0;
    end else if (valid_i) begin
      detected_q <= detected;
      next_pos_q <= pos >= POS_HOLD ? pos : pos + POS_W'(LANES);
      base_q     <= base;
    end
  end

  logic                                              valid4_q;
  logic                                              first4_q;
  logic                                              found4_q;
  logic                                              detected4_q;
  logic signed [  POS_W-1:0]                         pos4_q;
  logic                                              seed4_q;
  logic        [PHASE_W-1:0]                         base4_q;
  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] term4_q;
  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] late_term4_q;
  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi4_q;
  logic                                              rate_seed4_q;
  logic        [        7:0]                         sync_th4_q;
  logic        [       15:0]                         timeout4_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      first4_q     <= first_i;
      found4_q     <= found_i;
      detected4_q  <= detected;
      pos4_q       <= pos;
      seed4_q      <= window_end;
      base4_q      <= base;
      term4_q      <= term;
      late_term4_q <= late_term;
      dphi4_q      <= dphi_i;
      rate_seed4_q <= rate_seed_i;
      sync_th4_q   <= sync_th_i;
      timeout4_q   <= timeout_i;
    end
  end

  // stage 5: terms of the beat down to six words per sum
  // Each term enters as term + 512 on ten bits, and one constant takes TERMS * 512 off again.
  // This keeps the sign extensions out of the upper columns of the trees.
  localparam logic [ACC_W-1:0] TERM_BIAS = ACC_W'(-(TERMS * (1 << (PHASE_W - 1))));

  logic [TERMS:0][ACC_W-1:0] all_operand;
  logic [TERMS:0][ACC_W-1:0] late_operand;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        all_operand[pol*LANES+lane] = ACC_W'({
          ~term4_q[pol][lane][PHASE_W-1], term4_q[pol][lane][PHASE_W-2:0]
        });
        late_operand[pol*LANES+lane] = ACC_W'({
          ~late_term4_q[pol][lane][PHASE_W-1], late_term4_q[pol][lane][PHASE_W-2:0]
        });
      end
    end
    all_operand[TERMS]  = TERM_BIAS;
    late_operand[TERMS] = TERM_BIAS;
  end

  logic [SUM_WORDS-1:0][ACC_W-1:0] all_words;
  logic [SUM_WORDS-1:0][ACC_W-1:0] late_words;

  pcr_pream_compress #(
      .OPERANDS(TERMS + 1),
      .WIDTH   (ACC_W),
      .WORDS   (SUM_WORDS)
  ) u_all_tree (
      .operand_i(all_operand),
      .word_o   (all_words)
  );

  pcr_pream_compress #(
      .OPERANDS(TERMS + 1),
      .WIDTH   (ACC_W),
      .WORDS   (SUM_WORDS)
  ) u_late_tree (
      .operand_i(late_operand),
      .word_o   (late_words)
  );

  logic                                                valid5_q;
  logic                                                first5_q;
  logic                                                found5_q;
  logic                                                detected5_q;
  logic signed [    POS_W-1:0]                         pos5_q;
  logic                                                seed5_q;
  logic        [  PHASE_W-1:0]                         base5_q;
  logic        [SUM_WORDS-1:0][ACC_W-1:0]              all_words5_q;
  logic        [SUM_WORDS-1:0][ACC_W-1:0]              late_words5_q;
  logic        [  NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi5_q;
  logic                                                rate_seed5_q;
  logic        [          7:0]                         sync_th5_q;
  logic        [         15:0]                         timeout5_q;

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      first5_q      <= first4_q;
      found5_q      <= found4_q;
      detected5_q   <= detected4_q;
      pos5_q        <= pos4_q;
      seed5_q       <= seed4_q;
      base5_q       <= base4_q;
      all_words5_q  <= all_words;
      late_words5_q <= late_words;
      dphi5_q       <= dphi4_q;
      rate_seed5_q  <= rate_seed4_q;
      sync_th5_q    <= sync_th4_q;
      timeout5_q    <= timeout4_q;
    end
  end

  // stage 6: window sums in carry-save form, the detection beat starts from zero
  logic [ACC_W-1:0] all_sum_q;
  logic [ACC_W-1:0] all_carry_q;
  logic [ACC_W-1:0] late_sum_q;
  logic [ACC_W-1:0] late_carry_q;
  logic [ACC_W-1:0] all_sum;
  logic [ACC_W-1:0] all_carry;
  logic [ACC_W-1:0] late_sum;
  logic [ACC_W-1:0] late_carry;

  pcr_cfo_csa #(
      .OPERANDS(SUM_WORDS + 2),
      .WIDTH   (ACC_W)
  ) u_all_sum (
      .operand_i({
        all_words5_q, found5_q ? ACC_W'(0) : all_sum_q, found5_q ? ACC_W'(0) : all_carry_q
      }),
      .sum_o(all_sum),
      .carry_o(all_carry)
  );

  pcr_cfo_csa #(
      .OPERANDS(SUM_WORDS + 2),
      .WIDTH   (ACC_W)
  ) u_late_sum (
      .operand_i({
        late_words5_q, found5_q ? ACC_W'(0) : late_sum_q, found5_q ? ACC_W'(0) : late_carry_q
      }),
      .sum_o(late_sum),
      .carry_o(late_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      all_sum_q    <= '0;
      all_carry_q  <= '0;
      late_sum_q   <= '0;
      late_carry_q <= '0;
    end else if (valid5_q) begin
      all_sum_q    <= all_sum;
      all_carry_q  <= all_carry;
      late_sum_q   <= late_sum;
      late_carry_q <= late_carry;
    end
  end

  // step estimate less 128 for the sync search, bits 7 .. 16 of (zb << 7) + S1 + S2 - (128 << 7)
  // The offset tree takes the operands of the window sum rather than its result, which would
  // add a level of counters in front of the final add.
  logic [SEED_W-1:0] offset_sum;
  logic [SEED_W-1:0] offset_carry;
  logic [SEED_W-1:0] offset_base;
  logic [SUM_WORDS+2:0][SEED_W-1:0] offset_operand;

  // zb = z(kd) is dphi(kd) with the top bit flipped
  assign offset_base = (SEED_W'({~base5_q[PHASE_W-1], base5_q[PHASE_W-2:0]}) << MEAN_SHIFT)
      - OFFSET_BIAS;

  always_comb begin
    for (int word = 0; word < SUM_WORDS; word++) offset_operand[word] = SEED_W'(all_words5_q[word]);
    offset_operand[SUM_WORDS]   = found5_q ? '0 : SEED_W'(all_sum_q);
    offset_operand[SUM_WORDS+1] = found5_q ? '0 : SEED_W'(all_carry_q);
    offset_operand[SUM_WORDS+2] = offset_base;
  end

  pcr_cfo_csa #(
      .OPERANDS(SUM_WORDS + 3),
      .WIDTH   (SEED_W)
  ) u_offset_tree (
      .operand_i(offset_operand),
      .sum_o    (offset_sum),
      .carry_o  (offset_carry)
  );

  always_ff @(posedge clk_i) begin
    if (valid5_q) begin
      first_o    <= first5_q;
      detected_o <= detected5_q;
      pos_o      <= pos5_q;
      offset_o   <= PHASE_W'((offset_sum + offset_carry) >> MEAN_SHIFT);
      dphi_o     <= dphi5_q;
      sync_th_o  <= sync_th5_q;
      timeout_o  <= timeout5_q;
    end
  end

  logic               valid6_q;
  logic               seed6_q;
  logic [PHASE_W-1:0] base6_q;
  logic               rate_seed6_q;

  always_ff @(posedge clk_i) begin
    if (valid5_q) begin
      seed6_q      <= seed5_q;
      base6_q      <= base5_q;
      rate_seed6_q <= rate_seed5_q;
    end
  end

  // stage 7: seeds from the window sums, which stay constant after the window
  logic [SEED_W-1:0] mean_base;
  logic [SEED_W-1:0] mean_sum;
  logic [SEED_W-1:0] mean_carry;
  logic [SEED_W-1:0] mean;

  assign mean_base = SEED_W'({~base6_q[PHASE_W-1], base6_q[PHASE_W-2:0]}) << MEAN_SHIFT;

  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (SEED_W)
  ) u_mean_tree (
      .operand_i({mean_base, SEED_W'(all_sum_q), SEED_W'(all_carry_q)}),
      .sum_o    (mean_sum),
      .carry_o  (mean_carry)
  );

  assign mean = mean_sum + mean_carry;

  // 3 (S2 - S1) = 6 S2 - 3 (S1 + S2), with the complements' +1s in one constant
  logic [8:0][SEED_W-1:0] rate_operand;
  logic [SEED_W-1:0] rate_sum;
  logic [SEED_W-1:0] rate_carry;
  logic [SEED_W-1:0] rate;

  assign rate_operand = {
    SEED_W'(late_sum_q) << 2,
    SEED_W'(late_carry_q) << 2,
    SEED_W'(late_sum_q) << 1,
    SEED_W'(late_carry_q) << 1,
    ~(SEED_W'(all_sum_q) << 1),
    ~(SEED_W'(all_carry_q) << 1),
    ~SEED_W'(all_sum_q),
    ~SEED_W'(all_carry_q),
    SEED_W'(4)
  };

  pcr_cfo_csa #(
      .OPERANDS(9),
      .WIDTH   (SEED_W)
  ) u_rate_tree (
      .operand_i(rate_operand),
      .sum_o    (rate_sum),
      .carry_o  (rate_carry)
  );

  assign rate = rate_sum + rate_carry;

  always_ff @(posedge clk_i) begin
    if (valid6_q) begin
      w_seed_o <= {mean, MEAN_SHIFT'(0)};
      r_seed_o <= rate_seed6_q ? {rate, RATE_SHIFT'(0)} : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
      valid5_q <= 1'b0;
      valid6_q <= 1'b0;
      valid_o  <= 1'b0;
      seed_o   <= 1'b0;
    end else begin
      valid4_q <= valid_i;
      valid5_q <= valid4_q;
      valid6_q <= valid5_q;
      valid_o  <= valid5_q;
      seed_o   <= valid6_q && seed6_q;
    end
  end

  // checks
  `PCR_ASSERT_KNOWN(valid_known_a, {valid_i, valid4_q, valid5_q, valid6_q, valid_o, seed_o})
  `PCR_ASSERT_KNOWN(state_known_a, {detected_q, next_pos_q, base_q})
  `PCR_ASSERT(input_known_a, valid_i |-> !$isunknown({dphi_i, first_i, found_i, earliest_i}))
  `PCR_ASSERT(found_lane_a, valid_i && found_i |-> $onehot(earliest_i))
  `PCR_ASSERT(halves_apart_a, valid_i |-> (early_half & late_half) == '0)
  `PCR_ASSERT(state_hold_a, !valid_i |=> $stable({detected_q, next_pos_q, base_q}))
  `PCR_ASSERT(sums_hold_a, !valid5_q |=> $stable({all_sum_q, all_carry_q, late_sum_q, late_carry_q}
                                                    ))
  `PCR_ASSERT(position_hold_a,
              valid_i && detected_q && !first_i && !found_i |=> next_pos_q >= $past(next_pos_q))

endmodule
