`include "pcr_assert.svh"

module pcr_pream_seed
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter int unsigned POS_W = 18,
    parameter int unsigned STEP_W = PHASE_W + 1,
    parameter int unsigned PARTS = 2,
    parameter int unsigned PART_W = 1,
    parameter int unsigned ROTATE_W = 6
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              valid_i,
    input  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    input  logic        [NUM_POL-1:0][LANES-1:0]              usable_i,
    input  logic                                              first_i,
    input  logic                                              found_i,
    input  logic        [  LANES-1:0]                         earliest_i,
    input  logic                                              rate_seed_i,
    input  logic        [        7:0]                         sync_th_i,
    input  logic        [       15:0]                         timeout_i,
    output logic                                              valid_o,
    output logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_o,
    output logic        [NUM_POL-1:0][LANES-1:0]              usable_o,
    output logic                                              first_o,
    output logic                                              detected_o,
    output logic signed [  POS_W-1:0]                         pos_o,
    output logic        [PHASE_W-1:0]                         offset_o,
    output logic        [        7:0]                         sync_th_o,
    output logic        [       15:0]                         timeout_o,
    output logic signed [    W_W-1:0]                         w_sync_o,
    output logic                                              fit_valid_o,
    output logic                                              fit_first_o,
    output logic        [  LANES-1:0][ STEP_W-1:0]            fit_step_o,
    output logic                                              fit_turn_o,
    output logic        [ PART_W-1:0]                         fit_part_o,
    output logic                                              fit_last_o,
    output logic        [ROTATE_W-1:0]                        fit_rotate_o,
    output logic        [PHASE_W-1:0]                         fit_zb_o,
    output logic                                              fit_rate_seed_o,
    output logic        [       15:0]                         fit_timeout_o
);

  localparam int unsigned WINDOW = 64;
  localparam int unsigned ACC_W = 18;
  localparam int unsigned SEED_W = ACC_W - 1;
  localparam int unsigned SUM_WORDS = 6;
  localparam int unsigned MEAN_SHIFT = 7;
  localparam logic signed [POS_W-1:0] POS_HOLD = POS_W'(65536 + 2 * WINDOW);
  localparam logic [SEED_W-1:0] OFFSET_BIAS = SEED_W'(128) << MEAN_SHIFT;
  localparam logic [PHASE_W-1:0] NO_BASE = PHASE_W'(1 << (PHASE_W - 1));

  // stage 4: kd lane and the base phase, z(kd) of the first usable polarization
  logic [        5:0] found_lane;
  logic [PHASE_W-1:0] found_base;

  always_comb begin
    found_lane = '0;
    found_base = '0;
    for (int index = 0; index < LANES; index++) begin
      logic [PHASE_W-1:0] lane_base;
      lane_base = usable_i[0][index] ? dphi_i[0][index] :
                  usable_i[1][index] ? dphi_i[1][index] : NO_BASE;
      found_lane = found_lane | ({6{earliest_i[index]}} & 6'(index));
      found_base = found_base | ({PHASE_W{earliest_i[index]}} & lane_base);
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

  logic [LANES-1:0] in_mean;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_mean[lane] = detected && pos >= $signed(POS_W'(1 - lane)) &&
          pos <= $signed(POS_W'(WINDOW - lane));
    end
  end

  // t = d0 + d1, or twice the deviation of the one usable polarization
  logic [LANES-1:0][STEP_W-1:0] step;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [PHASE_W-1:0] deviation0;
      logic [PHASE_W-1:0] deviation1;
      deviation0 = dphi_i[0][lane] - base;
      deviation1 = dphi_i[1][lane] - base;
      unique case ({
        usable_i[1][lane], usable_i[0][lane]
      })
        2'b11:
        step[lane] = STEP_W'($signed(deviation0)) + STEP_W'($signed(deviation1));
        2'b01: step[lane] = {deviation0, 1'b0};
        2'b10: step[lane] = {deviation1, 1'b0};
        default: step[lane] = '0;
      endcase
    end
  end

  // the fit window is cut into virtual beats of LANES steps starting at kd + 1, and a beat
  // completes one of them when its lanes up to the kd lane are in
  logic                fitting_q;
  logic [  PART_W-1:0] part_q;
  logic [ROTATE_W-1:0] rotate_q;
  logic                turn;
  logic                last;

  assign turn = fitting_q && !first_i && !found_i;
  assign last = turn && part_q == PART_W'(PARTS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detected_q <= 1'b0;
      next_pos_q <= '0;
      base_q     <= '0;
      fitting_q  <= 1'b0;
      part_q     <= '0;
      rotate_q   <= '0;
    end else if (valid_i) begin
      detected_q <= detected;
      next_pos_q <= pos >= POS_HOLD ? pos : pos + POS_W'(LANES);
      base_q     <= base;
      if (found_i) begin
        fitting_q <= 1'b1;
        part_q    <= '0;
        rotate_q  <= ROTATE_W'(found_lane) + ROTATE_W'(1);
      end else if (first_i || last) begin
        fitting_q <= 1'b0;
        part_q    <= '0;
      end else if (turn) begin
        part_q <= part_q + PART_W'(1);
      end
    end
  end

  logic                                              valid4_q;
  logic                                              first4_q;
  logic                                              found4_q;
  logic                                              detected4_q;
  logic signed [  POS_W-1:0]                         pos4_q;
  logic        [PHASE_W-1:0]                         base4_q;
  logic        [  LANES-1:0][ STEP_W-1:0]            step4_q;
  logic        [  LANES-1:0]                         in_mean4_q;
  logic        [NUM_POL-1:0][  LANES-1:0][PHASE_W-1:0] dphi4_q;
  logic        [NUM_POL-1:0][  LANES-1:0]              usable4_q;
  logic                                              turn4_q;
  logic        [ PART_W-1:0]                         part4_q;
  logic                                              last4_q;
  logic        [ROTATE_W-1:0]                        rotate4_q;
  logic                                              rate_seed4_q;
  logic        [        7:0]                         sync_th4_q;
  logic        [       15:0]                         timeout4_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      first4_q     <= first_i;
      found4_q     <= found_i;
      detected4_q  <= detected;
      pos4_q       <= pos;
      base4_q      <= base;
      step4_q      <= step;
      in_mean4_q   <= in_mean;
      dphi4_q      <= dphi_i;
      usable4_q    <= usable_i;
      turn4_q      <= turn;
      part4_q      <= part_q;
      last4_q      <= last;
      rotate4_q    <= rotate_q;
      rate_seed4_q <= rate_seed_i;
      sync_th4_q   <= sync_th_i;
      timeout4_q   <= timeout_i;
    end
  end

  // zb = z(kd) is the base phase with the top bit flipped
  assign fit_valid_o     = valid4_q;
  assign fit_first_o     = first4_q;
  assign fit_step_o      = step4_q;
  assign fit_turn_o      = turn4_q;
  assign fit_part_o      = part4_q;
  assign fit_last_o      = last4_q;
  assign fit_rotate_o    = rotate4_q;
  assign fit_zb_o        = {~base4_q[PHASE_W-1], base4_q[PHASE_W-2:0]};
  assign fit_rate_seed_o = rate_seed4_q;
  assign fit_timeout_o   = timeout4_q;

  // stage 5: steps of the 64-symbol window down to six words
  // Each step enters as t + 1024 on eleven bits, and one constant takes LANES * 1024 off again.
  // This keeps the sign extensions out of the upper columns of the tree.
  localparam logic [ACC_W-1:0] STEP_BIAS = ACC_W'(-(LANES * (1 << (STEP_W - 1))));

  logic [LANES:0][ACC_W-1:0] mean_operand;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      mean_operand[lane] = in_mean4_q[lane] ?
          ACC_W'({~step4_q[lane][STEP_W-1], step4_q[lane][STEP_W-2:0]}) :
          ACC_W'(1 << (STEP_W - 1));
    end
    mean_operand[LANES] = STEP_BIAS;
  end

  logic [SUM_WORDS-1:0][ACC_W-1:0] mean_words;

  pcr_pream_compress #(
      .OPERANDS(LANES + 1),
      .WIDTH   (ACC_W),
      .WORDS   (SUM_WORDS)
  ) u_mean_tree (
      .operand_i(mean_operand),
      .word_o   (mean_words)
  );

  logic                                                valid5_q;
  logic                                                first5_q;
  logic                                                found5_q;
  logic                                                detected5_q;
  logic signed [    POS_W-1:0]                         pos5_q;
  logic        [  PHASE_W-1:0]                         base5_q;
  logic        [SUM_WORDS-1:0][ACC_W-1:0]              mean_words5_q;
  logic        [  NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi5_q;
  logic        [  NUM_POL-1:0][LANES-1:0]              usable5_q;
  logic        [          7:0]                         sync_th5_q;
  logic        [         15:0]                         timeout5_q;

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      first5_q      <= first4_q;
      found5_q      <= found4_q;
      detected5_q   <= detected4_q;
      pos5_q        <= pos4_q;
      base5_q       <= base4_q;
      mean_words5_q <= mean_words;
      dphi5_q       <= dphi4_q;
      usable5_q     <= usable4_q;
      sync_th5_q    <= sync_th4_q;
      timeout5_q    <= timeout4_q;
    end
  end

  // stage 6: window sum in carry-save form, the detection beat starts from zero
  logic [ACC_W-1:0] mean_sum_q;
  logic [ACC_W-1:0] mean_carry_q;
  logic [ACC_W-1:0] mean_sum;
  logic [ACC_W-1:0] mean_carry;

  pcr_cfo_csa #(
      .OPERANDS(SUM_WORDS + 2),
      .WIDTH   (ACC_W)
  ) u_mean_sum (
      .operand_i({
        mean_words5_q, found5_q ? ACC_W'(0) : mean_sum_q, found5_q ? ACC_W'(0) : mean_carry_q
      }),
      .sum_o(mean_sum),
      .carry_o(mean_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_sum_q   <= '0;
      mean_carry_q <= '0;
    end else if (valid5_q) begin
      mean_sum_q   <= mean_sum;
      mean_carry_q <= mean_carry;
    end
  end

  // step estimate less 128 for the sync search, bits 7 .. 16 of (zb << 7) + S - (128 << 7)
  // The offset tree takes the operands of the window sum rather than its result, which would
  // add a level of counters in front of the final add.
  logic [SEED_W-1:0] offset_sum;
  logic [SEED_W-1:0] offset_carry;
  logic [SEED_W-1:0] offset_base;
  logic [SUM_WORDS+2:0][SEED_W-1:0] offset_operand;

  assign offset_base = (SEED_W'({~base5_q[PHASE_W-1], base5_q[PHASE_W-2:0]}) << MEAN_SHIFT)
      - OFFSET_BIAS;

  always_comb begin
    for (int word = 0; word < SUM_WORDS; word++) offset_operand[word] = SEED_W'(mean_words5_q[word]);
    offset_operand[SUM_WORDS]   = found5_q ? '0 : SEED_W'(mean_sum_q);
    offset_operand[SUM_WORDS+1] = found5_q ? '0 : SEED_W'(mean_carry_q);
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
      usable_o   <= usable5_q;
      sync_th_o  <= sync_th5_q;
      timeout_o  <= timeout5_q;
    end
  end

  logic               valid6_q;
  logic [PHASE_W-1:0] base6_q;

  always_ff @(posedge clk_i) begin
    if (valid5_q) base6_q <= base5_q;
  end

  // stage 7: w_sync from the window sum, which stays constant after the window
  logic [SEED_W-1:0] mean_base;
  logic [SEED_W-1:0] total_sum;
  logic [SEED_W-1:0] total_carry;

  assign mean_base = SEED_W'({~base6_q[PHASE_W-1], base6_q[PHASE_W-2:0]}) << MEAN_SHIFT;

  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (SEED_W)
  ) u_total_tree (
      .operand_i({mean_base, SEED_W'(mean_sum_q), SEED_W'(mean_carry_q)}),
      .sum_o    (total_sum),
      .carry_o  (total_carry)
  );

  always_ff @(posedge clk_i) begin
    if (valid6_q) w_sync_o <= {total_sum + total_carry, MEAN_SHIFT'(0)};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
      valid5_q <= 1'b0;
      valid6_q <= 1'b0;
      valid_o  <= 1'b0;
    end else begin
      valid4_q <= valid_i;
      valid5_q <= valid4_q;
      valid6_q <= valid5_q;
      valid_o  <= valid5_q;
    end
  end

  // checks
  `PCR_ASSERT_KNOWN(valid_known_a, {valid_i, valid4_q, valid5_q, valid6_q, valid_o})
  `PCR_ASSERT_KNOWN(state_known_a, {detected_q, next_pos_q, base_q, fitting_q, part_q, rotate_q})
  `PCR_ASSERT(input_known_a, valid_i |-> !$isunknown({dphi_i, usable_i, first_i, found_i,
                                                      earliest_i}))
  `PCR_ASSERT(found_lane_a, valid_i && found_i |-> $onehot(earliest_i))
  `PCR_ASSERT(state_hold_a, !valid_i |=> $stable({detected_q, next_pos_q, base_q, fitting_q,
                                                   part_q, rotate_q}))
  `PCR_ASSERT(sums_hold_a, !valid5_q |=> $stable({mean_sum_q, mean_carry_q}))
  `PCR_ASSERT(part_range_a, fitting_q |-> int'(part_q) < PARTS)
  `PCR_ASSERT(position_hold_a,
              valid_i && detected_q && !first_i && !found_i |=> next_pos_q >= $past(next_pos_q))

endmodule
