`include "pcr_assert.svh"

module pcr_pream_sync
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter int unsigned POS_W = 18
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              valid_i,
    input  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    input  logic        [NUM_POL-1:0][LANES-1:0]              usable_i,
    input  logic                                              first_i,
    input  logic                                              close_i,
    input  logic        [        5:0]                         close_lane_i,
    input  logic                                              detected_i,
    input  logic signed [  POS_W-1:0]                         pos_i,
    input  logic        [PHASE_W-1:0]                         offset_i,
    input  logic        [        7:0]                         sync_th_i,
    input  logic        [       15:0]                         timeout_i,
    output burst_sb_t                                         event_o,
    output logic                                              stop_o,
    output logic        [        5:0]                         stop_lane_o
);

  localparam int unsigned TAPS = 64;
  localparam int unsigned HISTORY = TAPS - 1;
  localparam int unsigned SPAN = HISTORY + LANES;
  localparam int unsigned STAT_W = 8;
  localparam int signed SEARCH_START = TAPS + 1;
  localparam logic [TAPS-1:0] SYNC_WORD = 64'h7D59_BB49_C5E5_1841;

  // stage 7: quadrant step against w_sync, one bit per tap value
  // A polarization outside the class of its pair takes the bits of the other one, so a lone
  // polarization counts twice, and a symbol without a usable pair never matches.
  logic [NUM_POL-1:0][LANES-1:0] step_one;
  logic [NUM_POL-1:0][LANES-1:0] step_three;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic                     compared;
      logic [NUM_POL-1:0]       one;
      logic [NUM_POL-1:0]       three;

      compared = detected_i && pos_i >= $signed(POS_W'(SEARCH_START - lane));
      for (int pol = 0; pol < NUM_POL; pol++) begin
        logic       borrow;
        logic [1:0] quadrant;

        // the top bits of dphi - offset, with the low byte reduced to a borrow
        borrow = dphi_i[pol][lane][PHASE_W-3:0] < offset_i[PHASE_W-3:0];
        quadrant = dphi_i[pol][lane][PHASE_W-1-:2] - offset_i[PHASE_W-1-:2] - 2'(borrow);
        one[pol] = compared && quadrant == 2'd1;
        three[pol] = compared && quadrant == 2'd3;
      end

      for (int pol = 0; pol < NUM_POL; pol++) begin
        if (usable_i[pol][lane]) begin
          step_one[pol][lane]   = one[pol];
          step_three[pol][lane] = three[pol];
        end else if (usable_i[1-pol][lane]) begin
          step_one[pol][lane]   = one[1-pol];
          step_three[pol][lane] = three[1-pol];
        end else begin
          step_one[pol][lane]   = 1'b0;
          step_three[pol][lane] = 1'b0;
        end
      end
    end
  end

  // oldest symbol first, the history holds the 63 symbols before the beat
  logic [NUM_POL-1:0][HISTORY-1:0] one_history_q;
  logic [NUM_POL-1:0][HISTORY-1:0] three_history_q;
  logic [NUM_POL-1:0][   SPAN-1:0] one_span;
  logic [NUM_POL-1:0][   SPAN-1:0] three_span;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      one_span[pol]   = {step_one[pol], first_i ? HISTORY'(0) : one_history_q[pol]};
      three_span[pol] = {step_three[pol], first_i ? HISTORY'(0) : three_history_q[pol]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      one_history_q   <= '0;
      three_history_q <= '0;
    end else if (valid_i) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        one_history_q[pol]   <= one_span[pol][SPAN-1-:HISTORY];
        three_history_q[pol] <= three_span[pol][SPAN-1-:HISTORY];
      end
    end
  end

  // correlation at every end lane, tap i on symbol k - 63 + i
  // the tree stops at six words, the last levels run in stage 8
  localparam int unsigned STAT_WORDS = 6;

  logic [LANES-1:0][STAT_WORDS-1:0][STAT_W-1:0] stat_partial;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_correlate
    logic [NUM_POL-1:0][TAPS-1:0] match;

    for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
      for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
        if (SYNC_WORD[tap]) begin : g_three
          assign match[pol][tap] = three_span[pol][lane+tap];
        end else begin : g_one
          assign match[pol][tap] = one_span[pol][lane+tap];
        end
      end
    end

    logic [NUM_POL*TAPS-1:0][STAT_W-1:0] operand;

    for (genvar tap = 0; tap < NUM_POL * TAPS; tap++) begin : g_operand
      assign operand[tap] = STAT_W'(match[tap/TAPS][tap%TAPS]);
    end

    pcr_pream_compress #(
        .OPERANDS(NUM_POL * TAPS),
        .WIDTH   (STAT_W),
        .WORDS   (STAT_WORDS)
    ) u_stat_tree (
        .operand_i(operand),
        .word_o   (stat_partial[lane])
    );
  end

  // searched lanes, kd + 65 .. kd + 64 + SYNC_TIMEOUT, up to the gate-closing symbol
  // A lane after the close is neither searched nor a timeout, so stage 8 needs no mask.
  logic signed [POS_W-1:0] remaining;
  logic        [LANES-1:0] searched;
  logic        [LANES-1:0] expired;
  logic        [LANES-1:0] beyond;
  logic        [      5:0] expired_lane;

  assign remaining = $signed(POS_W'(TAPS)) + $signed(POS_W'(timeout_i)) - pos_i;

  always_comb begin
    expired_lane = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      beyond[lane] = close_i && 6'(lane) > close_lane_i;
      searched[lane] = detected_i && pos_i >= $signed(POS_W'(SEARCH_START - lane)) &&
          remaining >= $signed(POS_W'(lane)) && !beyond[lane];
      expired[lane] = detected_i && remaining == $signed(POS_W'(lane));
      expired_lane = expired_lane | ({6{expired[lane]}} & 6'(lane));
    end
  end

  logic                                         valid7_q;
  logic                                         first7_q;
  logic                                         close7_q;
  logic [      5:0]                             close_lane7_q;
  logic [LANES-1:0][STAT_WORDS-1:0][STAT_W-1:0] stat_partial7_q;
  logic [LANES-1:0]                             searched7_q;
  logic                                         expired7_q;
  logic [      5:0]                             expired_lane7_q;
  logic [      7:0]                             sync_th7_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      first7_q        <= first_i;
      close7_q        <= close_i;
      close_lane7_q   <= close_lane_i;
      stat_partial7_q <= stat_partial;
      searched7_q     <= searched;
      expired7_q      <= |(expired & ~beyond);
      expired_lane7_q <= expired_lane;
      sync_th7_q      <= sync_th_i;
    end
  end

  // stage 8: first searched lane at the threshold, or the timeout
  localparam int unsigned MARGIN_W = STAT_W + 2;

  logic [LANES-1:0] hit;
  logic [LANES-1:0] earliest;

  // the words add up to at most 128 without overflow, and the sign of stat - SYNC_TH decides
  for (genvar lane = 0; lane < LANES; lane++) begin : g_margin
    logic [STAT_WORDS+1:0][MARGIN_W-1:0] operand;
    logic [MARGIN_W-1:0] margin_sum;
    logic [MARGIN_W-1:0] margin_carry;
    logic [MARGIN_W-1:0] margin;

    for (genvar word = 0; word < STAT_WORDS; word++) begin : g_word
      assign operand[word] = MARGIN_W'(stat_partial7_q[lane][word]);
    end
    assign operand[STAT_WORDS]   = ~MARGIN_W'(sync_th7_q);
    assign operand[STAT_WORDS+1] = MARGIN_W'(1);

    pcr_cfo_csa #(
        .OPERANDS(STAT_WORDS + 2),
        .WIDTH   (MARGIN_W)
    ) u_margin_tree (
        .operand_i(operand),
        .sum_o    (margin_sum),
        .carry_o  (margin_carry)
    );

    assign margin = margin_sum + margin_carry;
    assign hit[lane] = searched7_q[lane] && !margin[MARGIN_W-1];
  end

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      earliest[lane] = hit[lane] && !seen;
      seen = seen || hit[lane];
    end
  end

  // The search stops without sync at the timeout or at a gate close, unless a beat before the
  // closing beat found the sync. A sync in the closing beat itself does not count.
  logic       done_q;
  logic       done_now;
  logic       sync;
  logic       nosync;
  logic       stop;
  logic [5:0] sync_lane;

  assign done_now = !first7_q && done_q;
  assign sync = !done_now && (|hit);
  assign nosync = !done_now && !(|hit) && expired7_q;
  assign stop = !done_now && (nosync || close7_q);

  always_comb begin
    sync_lane = '0;
    for (int index = 0; index < LANES; index++) begin
      sync_lane = sync_lane | ({6{earliest[index]}} & 6'(index));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q      <= 1'b0;
      event_o     <= '0;
      stop_o      <= 1'b0;
      stop_lane_o <= '0;
    end else begin
      if (valid7_q) done_q <= done_now || sync || stop;
      event_o     <= '0;
      stop_o      <= 1'b0;
      stop_lane_o <= '0;
      if (valid7_q) begin
        event_o.sync      <= sync;
        event_o.sync_lane <= sync ? sync_lane : '0;
        event_o.nosync    <= nosync;
        stop_o            <= stop;
        stop_lane_o       <= !stop ? '0 : nosync ? expired_lane7_q : close_lane7_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid7_q <= 1'b0;
    end else begin
      valid7_q <= valid_i;
    end
  end

  // checks
  `PCR_ASSERT_KNOWN(valid_known_a, {valid_i, valid7_q})
  `PCR_ASSERT_KNOWN(state_known_a, {done_q, one_history_q, three_history_q})
  `PCR_ASSERT_KNOWN(event_known_a, event_o)
  `PCR_ASSERT(input_known_a, valid_i |-> !$isunknown({dphi_i, usable_i, first_i, close_i,
                                                      close_lane_i, detected_i, pos_i, offset_i,
                                                      timeout_i}))
  `PCR_ASSERT_KNOWN(stop_known_a, {stop_o, stop_lane_o})
  `PCR_ASSERT(stop_on_beat_a, stop_o |-> $past(valid7_q))
  `PCR_ASSERT(sync_before_close_a, valid7_q && sync && close7_q |-> sync_lane <= close_lane7_q)
  `PCR_ASSERT(stop_once_a, valid7_q && stop |=> done_q)
  `PCR_ASSERT(expire_once_a, valid_i |-> $onehot0(expired))
  `PCR_ASSERT(event_single_a, !(event_o.sync && event_o.nosync))
  `PCR_ASSERT(state_hold_a, !valid_i |=> $stable({one_history_q, three_history_q}))
  `PCR_ASSERT(done_hold_a, !valid7_q |=> $stable(done_q))

endmodule
