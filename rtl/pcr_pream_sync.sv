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
    input  logic                                              first_i,
    input  logic                                              detected_i,
    input  logic signed [  POS_W-1:0]                         pos_i,
    input  logic                                              seed_i,
    input  logic signed [    W_W-1:0]                         w_seed_i,
    input  logic signed [ FREQ_W-1:0]                         r_seed_i,
    input  logic        [PHASE_W-1:0]                         offset_i,
    input  logic        [        7:0]                         sync_th_i,
    input  logic        [       15:0]                         timeout_i,
    output burst_sb_t                                         event_o
);

  localparam int unsigned TAPS = 64;
  localparam int unsigned HISTORY = TAPS - 1;
  localparam int unsigned SPAN = HISTORY + LANES;
  localparam int unsigned STAT_W = 8;
  localparam int signed SEARCH_START = TAPS + 1;
  localparam logic [TAPS-1:0] SYNC_WORD = 64'h7D59_BB49_C5E5_1841;

  // stage 6: quadrant step against the seed, one bit per tap value
  logic [NUM_POL-1:0][LANES-1:0] step_one;
  logic [NUM_POL-1:0][LANES-1:0] step_three;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic       compared;
        logic [1:0] quadrant;
        compared = detected_i && pos_i >= $signed(POS_W'(SEARCH_START - lane));
        quadrant = 2'((dphi_i[pol][lane] - offset_i) >> (PHASE_W - 2));
        step_one[pol][lane] = compared && quadrant == 2'd1;
        step_three[pol][lane] = compared && quadrant == 2'd3;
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
  logic [LANES-1:0][STAT_W-1:0] stat_sum;
  logic [LANES-1:0][STAT_W-1:0] stat_carry;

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

    pcr_pream_popcount #(
        .BITS (NUM_POL * TAPS),
        .WIDTH(STAT_W)
    ) u_stat_tree (
        .bits_i (match),
        .sum_o  (stat_sum[lane]),
        .carry_o(stat_carry[lane])
    );
  end

  // searched lanes, kd + 65 .. kd + 64 + SYNC_TIMEOUT
  logic signed [POS_W-1:0] remaining;
  logic        [LANES-1:0] searched;
  logic        [LANES-1:0] expired;

  assign remaining = $signed(POS_W'(TAPS)) + $signed(POS_W'(timeout_i)) - pos_i;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      searched[lane] = detected_i && pos_i >= $signed(POS_W'(SEARCH_START - lane)) &&
          remaining >= $signed(POS_W'(lane));
      expired[lane] = detected_i && remaining == $signed(POS_W'(lane));
    end
  end

  logic                                 valid6_q;
  logic                                 first6_q;
  logic        [ LANES-1:0][STAT_W-1:0] stat_sum6_q;
  logic        [ LANES-1:0][STAT_W-1:0] stat_carry6_q;
  logic        [ LANES-1:0]             searched6_q;
  logic                                 expired6_q;
  logic                                 seed6_q;
  logic signed [   W_W-1:0]             w_seed6_q;
  logic signed [FREQ_W-1:0]             r_seed6_q;
  logic        [       7:0]             sync_th6_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      first6_q      <= first_i;
      stat_sum6_q   <= stat_sum;
      stat_carry6_q <= stat_carry;
      searched6_q   <= searched;
      expired6_q    <= |expired;
      seed6_q       <= seed_i;
      w_seed6_q     <= w_seed_i;
      r_seed6_q     <= r_seed_i;
      sync_th6_q    <= sync_th_i;
    end
  end

  // stage 7: first searched lane at the threshold, or the timeout
  logic [LANES-1:0] hit;
  logic [LANES-1:0] earliest;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [STAT_W-1:0] stat;
      stat = stat_sum6_q[lane] + stat_carry6_q[lane];
      hit[lane] = searched6_q[lane] && stat >= sync_th6_q;
      earliest[lane] = hit[lane] && !seen;
      seen = seen || hit[lane];
    end
  end

  logic       done_q;
  logic       done_now;
  logic       sync;
  logic       nosync;
  logic [5:0] sync_lane;

  assign done_now = !first6_q && done_q;
  assign sync = !done_now && (|hit);
  assign nosync = !done_now && !(|hit) && expired6_q;

  always_comb begin
    sync_lane = '0;
    for (int index = 0; index < LANES; index++) begin
      sync_lane = sync_lane | ({6{earliest[index]}} & 6'(index));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      event_o <= '0;
    end else begin
      if (valid6_q) done_q <= done_now || sync || nosync;
      event_o <= '0;
      if (valid6_q) begin
        event_o.seed      <= seed6_q;
        event_o.w_seed    <= seed6_q ? w_seed6_q : '0;
        event_o.r_seed    <= seed6_q ? r_seed6_q : '0;
        event_o.sync      <= sync;
        event_o.sync_lane <= sync ? sync_lane : '0;
        event_o.nosync    <= nosync;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid6_q <= 1'b0;
    end else begin
      valid6_q <= valid_i;
    end
  end

  // checks
  `PCR_ASSERT_KNOWN(valid_known_a, {valid_i, valid6_q})
  `PCR_ASSERT_KNOWN(state_known_a, {done_q, one_history_q, three_history_q})
  `PCR_ASSERT_KNOWN(event_known_a, event_o)
  `PCR_ASSERT(input_known_a, valid_i |-> !$isunknown({dphi_i, first_i, detected_i, pos_i, seed_i,
                                                      offset_i, timeout_i}))
  `PCR_ASSERT(expire_once_a, valid_i |-> $onehot0(expired))
  `PCR_ASSERT(event_single_a, !(event_o.sync && event_o.nosync))
  `PCR_ASSERT(state_hold_a, !valid_i |=> $stable({one_history_q, three_history_q}))
  `PCR_ASSERT(done_hold_a, !valid6_q |=> $stable(done_q))

endmodule
