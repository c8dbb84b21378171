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
    input  logic                                              cut_i,
    input  logic                                              close_i,
    input  logic        [        5:0]                         close_lane_i,
    input  logic        [        5:0]                         open_lane_i,
    input  logic                                              found_i,
    input  logic        [  LANES-1:0]                         earliest_i,
    input  logic                                              rate_seed_i,
    input  logic        [        7:0]                         sync_th_i,
    input  logic        [       15:0]                         timeout_i,
    output logic                                              valid_o,
    output logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_o,
    output logic        [NUM_POL-1:0][LANES-1:0]              usable_o,
    output logic                                              first_o,
    output logic                                              close_o,
    output logic        [        5:0]                         close_lane_o,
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
    output logic        [ROTATE_W-1:0]                        fit_rotate_o,
    output logic        [PHASE_W-1:0]                         fit_zf_o,
    output logic                                              fit_seed_o,
    output logic                                              fit_rate_seed_o,
    output logic        [        5:0]                         seed_lane_o
);

  localparam int unsigned WINDOW = 64;
  localparam int unsigned ACC_W = 18;
  localparam int unsigned SEED_W = ACC_W - 1;
  localparam int unsigned SUM_WORDS = 6;
  localparam int unsigned MEAN_SHIFT = 7;
  localparam logic signed [POS_W-1:0] POS_HOLD = POS_W'(65536 + 2 * WINDOW);
  localparam logic [SEED_W-1:0] OFFSET_BIAS = SEED_W'(128) << MEAN_SHIFT;
  localparam logic [PHASE_W-1:0] NO_BASE = PHASE_W'(1 << (PHASE_W - 1));

  // the fit window starts after symbol g + 32 of the burst, g the gate-opening lane
  localparam int unsigned FIT_START = 32;
  localparam int unsigned ANCHOR_BEAT = FIT_START / LANES;
  localparam int unsigned ANCHOR_LANE = FIT_START % LANES;
  localparam int unsigned BEAT_END = ANCHOR_BEAT + PARTS + 2;
  localparam int unsigned BEAT_W = $clog2(BEAT_END + 1);
  localparam int unsigned LANE_W = $clog2(2 * LANES);

  // stage 4: the lane of kd and of the fit anchor g + 32, and their references, z of the first
  // usable polarization
  logic [ LANE_W-1:0] anchor_sum;
  logic [ LANE_W-1:0] open_anchor_lane;
  logic [ BEAT_W-1:0] open_anchor_beat;
  logic [ LANE_W-1:0] anchor_lane_q;
  logic [ BEAT_W-1:0] anchor_beat_q;
  logic [ LANE_W-1:0] anchor_lane;
  logic [ BEAT_W-1:0] anchor_beat;

  assign anchor_sum = LANE_W'(open_lane_i) + LANE_W'(ANCHOR_LANE);
  assign open_anchor_lane = anchor_sum >= LANE_W'(LANES) ? anchor_sum - LANE_W'(LANES) : anchor_sum;
  assign open_anchor_beat = BEAT_W'(ANCHOR_BEAT) + BEAT_W'(anchor_sum >= LANE_W'(LANES));
  assign anchor_lane = first_i ? open_anchor_lane : anchor_lane_q;
  assign anchor_beat = first_i ? open_anchor_beat : anchor_beat_q;

  logic [        5:0] found_lane;
  logic [PHASE_W-1:0] found_base;
  logic [PHASE_W-1:0] anchor_base;

  always_comb begin
    found_lane  = '0;
    found_base  = '0;
    anchor_base = '0;
    for (int index = 0; index < LANES; index++) begin
      logic [PHASE_W-1:0] lane_base;
      logic               anchor_here;
      lane_base = usable_i[0][index] ? dphi_i[0][index] :
                  usable_i[1][index] ? dphi_i[1][index] : NO_BASE;
      anchor_here = anchor_lane == LANE_W'(index);
      found_lane = found_lane | ({6{earliest_i[index]}} & 6'(index));
      found_base = found_base | ({PHASE_W{earliest_i[index]}} & lane_base);
      anchor_base = anchor_base | ({PHASE_W{anchor_here}} & lane_base);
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
  logic             window_end;
  logic [      5:0] mean_lane;

  always_comb begin
    window_end = 1'b0;
    mean_lane  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic window_last;
      in_mean[lane] = detected && pos >= $signed(POS_W'(1 - lane)) &&
          pos <= $signed(POS_W'(WINDOW - lane));
      window_last = detected && pos == $signed(POS_W'(WINDOW - lane));
      window_end = window_end || window_last;
      mean_lane = mean_lane | ({6{window_last}} & 6'(lane));
    end
  end

  // t = d0 + d1 about a reference, or twice the deviation of the one usable polarization
  function automatic logic [STEP_W-1:0] step_of(input logic [PHASE_W-1:0] dphi0,
                                                input logic [PHASE_W-1:0] dphi1,
                                                input logic [1:0] usable,
                                                input logic [PHASE_W-1:0] reference);
    logic [PHASE_W-1:0] deviation0;
    logic [PHASE_W-1:0] deviation1;
    deviation0 = dphi0 - reference;
    deviation1 = dphi1 - reference;
    unique case (usable)
      2'b11: return STEP_W'($signed(deviation0)) + STEP_W'($signed(deviation1));
      2'b01: return {deviation0, 1'b0};
      2'b10: return {deviation1, 1'b0};
      default: return '0;
    endcase
  endfunction

  // the fit runs on every burst, with beats counted from the burst start
  logic [ BEAT_W-1:0] beat_q;
  logic [ BEAT_W-1:0] beat;
  logic [PHASE_W-1:0] fit_base_q;
  logic [PHASE_W-1:0] fit_base;
  logic               at_anchor;
  logic               turn;
  logic               fit_end;
  logic [ PART_W-1:0] part;

  assign beat = first_i ? '0 : beat_q;
  assign at_anchor = beat == anchor_beat;
  assign turn = beat > anchor_beat && beat <= anchor_beat + BEAT_W'(PARTS);
  assign fit_end = beat == anchor_beat + BEAT_W'(PARTS);
  assign part = PART_W'(beat - anchor_beat - BEAT_W'(1));
  assign fit_base = at_anchor ? anchor_base : fit_base_q;

  logic [LANES-1:0][STEP_W-1:0] step;
  logic [LANES-1:0][STEP_W-1:0] fit_step;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      step[lane] = step_of(dphi_i[0][lane], dphi_i[1][lane], {usable_i[1][lane], usable_i[0][lane]},
                           base);
      fit_step[lane] = step_of(dphi_i[0][lane], dphi_i[1][lane],
                               {usable_i[1][lane], usable_i[0][lane]}, fit_base);
    end
  end

  // seed on e = max(kd + 64, g + 128), once the mean and the fit have both ended
  logic seed_pending_q;
  logic mean_done_q;
  logic fit_done_q;
  logic seed_pending;
  logic mean_done;
  logic fit_done;
  logic seed;

  assign seed_pending = found_i || (!first_i && seed_pending_q);
  assign mean_done = window_end || (!first_i && mean_done_q);
  assign fit_done = fit_end || (!first_i && fit_done_q);
  assign seed = seed_pending && mean_done && fit_done;

  // lane of e in the seed beat, for the cancel by an earlier end of the search in stage 9
  logic [5:0] seed_lane;

  assign seed_lane = window_end && !(fit_end && 6'(anchor_lane) > mean_lane) ? mean_lane :
      6'(anchor_lane);

  // the cut after the last beat of a run ends the mean, the search and the pending seed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detected_q     <= 1'b0;
      next_pos_q     <= '0;
      base_q         <= '0;
      beat_q         <= BEAT_W'(BEAT_END);
      anchor_beat_q  <= '0;
      anchor_lane_q  <= '0;
      fit_base_q     <= '0;
      seed_pending_q <= 1'b0;
      mean_done_q    <= 1'b0;
      fit_done_q     <= 1'b0;
    end else if (cut_i) begin
      detected_q     <= 1'b0;
      seed_pending_q <= 1'b0;
    end else if (valid_i) begin
      detected_q     <= detected;
      next_pos_q     <= pos >= POS_HOLD ? pos : pos + POS_W'(LANES);
      base_q         <= base;
      beat_q         <= beat == BEAT_W'(BEAT_END) ? beat : beat + BEAT_W'(1);
      anchor_beat_q  <= anchor_beat;
      anchor_lane_q  <= anchor_lane;
      fit_base_q     <= fit_base;
      seed_pending_q <= seed_pending && !seed;
      mean_done_q    <= mean_done;
      fit_done_q     <= fit_done;
    end
  end

  logic                                              valid4_q;
  logic                                              first4_q;
  logic                                              close4_q;
  logic        [        5:0]                         close_lane4_q;
  logic                                              found4_q;
  logic                                              detected4_q;
  logic signed [  POS_W-1:0]                         pos4_q;
  logic        [PHASE_W-1:0]                         base4_q;
  logic        [  LANES-1:0][ STEP_W-1:0]            step4_q;
  logic        [  LANES-1:0][ STEP_W-1:0]            fit_step4_q;
  logic        [  LANES-1:0]                         in_mean4_q;
  logic        [NUM_POL-1:0][  LANES-1:0][PHASE_W-1:0] dphi4_q;
  logic        [NUM_POL-1:0][  LANES-1:0]              usable4_q;
  logic                                              turn4_q;
  logic        [ PART_W-1:0]                         part4_q;
  logic        [ROTATE_W-1:0]                        rotate4_q;
  logic        [PHASE_W-1:0]                         fit_base4_q;
  logic                                              seed4_q;
  logic        [        5:0]                         seed_lane4_q;
  logic                                              rate_seed4_q;
  logic        [        7:0]                         sync_th4_q;
  logic        [       15:0]                         timeout4_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      first4_q      <= first_i;
      close4_q      <= close_i;
      close_lane4_q <= close_lane_i;
      found4_q      <= found_i;
      detected4_q   <= detected;
      pos4_q        <= pos;
      base4_q       <= base;
      step4_q       <= step;
      fit_step4_q   <= fit_step;
      in_mean4_q    <= in_mean;
      dphi4_q       <= dphi_i;
      usable4_q     <= usable_i;
      turn4_q       <= turn;
      part4_q       <= part;
      rotate4_q     <= ROTATE_W'(anchor_lane) + ROTATE_W'(1);
      fit_base4_q   <= fit_base;
      seed4_q       <= seed;
      seed_lane4_q  <= seed_lane;
      rate_seed4_q  <= rate_seed_i;
      sync_th4_q    <= sync_th_i;
      timeout4_q    <= timeout_i;
    end
  end

  // a reference z is its base phase with the top bit flipped
  assign fit_valid_o     = valid4_q;
  assign fit_first_o     = first4_q;
  assign fit_step_o      = fit_step4_q;
  assign fit_turn_o      = turn4_q;
  assign fit_part_o      = part4_q;
  assign fit_rotate_o    = rotate4_q;
  assign fit_zf_o        = {~fit_base4_q[PHASE_W-1], fit_base4_q[PHASE_W-2:0]};
  assign fit_seed_o      = seed4_q;
  assign fit_rate_seed_o = rate_seed4_q;
  assign seed_lane_o     = seed_lane4_q;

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
  logic                                                close5_q;
  logic        [          5:0]                         close_lane5_q;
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
      close5_q      <= close4_q;
      close_lane5_q <= close_lane4_q;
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
      first_o      <= first5_q;
      close_o      <= close5_q;
      close_lane_o <= close_lane5_q;
      detected_o   <= detected5_q;
      pos_o        <= pos5_q;
      offset_o     <= PHASE_W'((offset_sum + offset_carry) >> MEAN_SHIFT);
      dphi_o       <= dphi5_q;
      usable_o     <= usable5_q;
      sync_th_o    <= sync_th5_q;
      timeout_o    <= timeout5_q;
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
  `PCR_ASSERT_KNOWN(state_known_a, {detected_q, next_pos_q, base_q, beat_q, anchor_beat_q,
                                    anchor_lane_q, fit_base_q, seed_pending_q, mean_done_q,
                                    fit_done_q})
  `PCR_ASSERT(input_known_a, valid_i |-> !$isunknown({dphi_i, usable_i, first_i, close_i,
                                                      close_lane_i, open_lane_i, found_i,
                                                      earliest_i, timeout_i}))
  `PCR_ASSERT_KNOWN(cut_known_a, cut_i)
  `PCR_ASSERT(cut_between_beats_a, cut_i |-> !valid_i)
  `PCR_ASSERT(cut_clears_a, cut_i |=> !detected_q && !seed_pending_q)
  `PCR_ASSERT(window_after_found_a, valid_i && found_i |-> !window_end)
  `PCR_ASSERT(found_lane_a, valid_i && found_i |-> $onehot(earliest_i))
  `PCR_ASSERT(state_hold_a, !valid_i && !cut_i |=> $stable({detected_q, next_pos_q, base_q,
                                                             beat_q, anchor_beat_q, anchor_lane_q,
                                                             fit_base_q, seed_pending_q,
                                                             mean_done_q, fit_done_q}))
  `PCR_ASSERT(sums_hold_a, !valid5_q |=> $stable({mean_sum_q, mean_carry_q}))
  `PCR_ASSERT(part_range_a, valid_i && turn |-> int'(part) < PARTS)
  `PCR_ASSERT(anchor_range_a, valid_i |-> int'(anchor_lane) < LANES)
  `PCR_ASSERT(seed_once_a, valid_i && seed |=> !seed_pending_q)
  `PCR_ASSERT(position_hold_a,
              valid_i && detected_q && !first_i && !found_i |=> next_pos_q >= $past(next_pos_q))

endmodule
