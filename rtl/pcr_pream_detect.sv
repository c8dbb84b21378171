`include "pcr_assert.svh"

module pcr_pream_detect
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       valid_i,
    input  logic [NUM_POL-1:0][LANES-1:0]              zero_i,
    input  logic [NUM_POL-1:0][LANES-1:0]              sat_i,
    input  logic [        5:0]                         open_lane_i,
    input  logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    input  logic                                       first_i,
    input  logic                                       cut_i,
    input  logic                                       close_i,
    input  logic [        5:0]                         close_lane_i,
    input  logic [        7:0]                         threshold_i,
    input  logic                                       rate_seed_i,
    input  logic [        7:0]                         sync_th_i,
    input  logic [       15:0]                         timeout_i,
    output logic                                       valid_o,
    output logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_o,
    output logic [NUM_POL-1:0][LANES-1:0]              usable_o,
    output logic                                       first_o,
    output logic                                       cut_o,
    output logic                                       close_o,
    output logic [        5:0]                         close_lane_o,
    output logic [        5:0]                         open_lane_o,
    output logic                                       found_o,
    output logic [  LANES-1:0]                         earliest_o,
    output logic                                       rate_seed_o,
    output logic [        7:0]                         sync_th_o,
    output logic [       15:0]                         timeout_o
);

  localparam int unsigned WINDOW = 64;
  localparam int unsigned TAIL = WINDOW - 1;
  localparam int unsigned COUNT_W = $clog2(NUM_POL * WINDOW + 1) - 1;
  localparam int unsigned COUNT_WORDS = 2;
  localparam int unsigned MARGIN_W = 10;
  localparam logic [MARGIN_W-1:0] UNREACHABLE = MARGIN_W'((1 << (MARGIN_W - 1)) - 1);
  localparam int unsigned STEP_LIMIT_BIT = 7;

  // stage 1: agreement of neighbouring steps
  // A kept symbol has a phase and is not ahead of the gate opening, and a clean one is also not
  // saturated. Pairs and pairs of pairs take the clean class where a polarization has one and
  // the kept class otherwise, and a polarization alone in its class counts twice.
  logic [NUM_POL-1:0][PHASE_W-1:0] last_dphi_q;
  logic [NUM_POL-1:0]              last_kept_q;
  logic [NUM_POL-1:0]              last_clean_q;
  logic [NUM_POL-1:0]              last_pair_kept_q;
  logic [NUM_POL-1:0]              last_pair_clean_q;
  logic [NUM_POL-1:0][  LANES-1:0] kept;
  logic [NUM_POL-1:0][  LANES-1:0] clean;
  logic [NUM_POL-1:0][  LANES-1:0] pair_kept;
  logic [NUM_POL-1:0][  LANES-1:0] pair_clean;
  logic [NUM_POL-1:0][  LANES-1:0] usable;
  logic [NUM_POL-1:0][  LANES-1:0] agreeing;
  logic [NUM_POL-1:0][  LANES-1:0] close;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        kept[pol][lane]  = !zero_i[pol][lane] && !(first_i && 6'(lane) < open_lane_i);
        clean[pol][lane] = kept[pol][lane] && !sat_i[pol][lane];
      end
      pair_kept[pol][0]  = kept[pol][0] && !first_i && last_kept_q[pol];
      pair_clean[pol][0] = clean[pol][0] && !first_i && last_clean_q[pol];
      for (int lane = 1; lane < LANES; lane++) begin
        pair_kept[pol][lane]  = kept[pol][lane] && kept[pol][lane-1];
        pair_clean[pol][lane] = clean[pol][lane] && clean[pol][lane-1];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [NUM_POL-1:0] twice_kept;
      logic [NUM_POL-1:0] twice_clean;

      for (int pol = 0; pol < NUM_POL; pol++) begin
        if (lane == 0) begin
          twice_kept[pol]  = pair_kept[pol][0] && last_pair_kept_q[pol];
          twice_clean[pol] = pair_clean[pol][0] && last_pair_clean_q[pol];
        end else begin
          twice_kept[pol]  = pair_kept[pol][lane] && pair_kept[pol][lane-1];
          twice_clean[pol] = pair_clean[pol][lane] && pair_clean[pol][lane-1];
        end
      end

      for (int pol = 0; pol < NUM_POL; pol++) begin
        usable[pol][lane] = (pair_clean[0][lane] || pair_clean[1][lane]) ?
            pair_clean[pol][lane] : pair_kept[pol][lane];
        agreeing[pol][lane] = (twice_clean[0] || twice_clean[1]) ? twice_clean[pol] :
            twice_kept[pol];
      end
    end
  end

  // z(k) - z(k-1) equals dphi(k) - dphi(k-1), and |change| < 128 excludes -128
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [PHASE_W-1:0] change;

        if (lane == 0) change = dphi_i[pol][0] - last_dphi_q[pol];
        else change = dphi_i[pol][lane] - dphi_i[pol][lane-1];

        close[pol][lane] = change[PHASE_W-1:STEP_LIMIT_BIT] == '0
            || (change[PHASE_W-1:STEP_LIMIT_BIT] == '1 && change[STEP_LIMIT_BIT-1:0] != '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_dphi_q       <= '0;
      last_kept_q       <= '0;
      last_clean_q      <= '0;
      last_pair_kept_q  <= '0;
      last_pair_clean_q <= '0;
    end else if (valid_i) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        last_dphi_q[pol]       <= dphi_i[pol][LANES-1];
        last_kept_q[pol]       <= kept[pol][LANES-1];
        last_clean_q[pol]      <= clean[pol][LANES-1];
        last_pair_kept_q[pol]  <= pair_kept[pol][LANES-1];
        last_pair_clean_q[pol] <= pair_clean[pol][LANES-1];
      end
    end
  end

  // agreements of both polarizations per lane, and per group of three lanes
  localparam int unsigned GROUP = 3;
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned GROUP_TOP = GROUPS > 0 ? GROUPS - 1 : 0;

  logic [  LANES-1:0][1:0] pair;
  logic [GROUP_TOP:0][2:0] group;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      unique case ({agreeing[1][lane], agreeing[0][lane]})
        2'b11: pair[lane] = 2'(close[0][lane]) + 2'(close[1][lane]);
        2'b01: pair[lane] = {close[0][lane], 1'b0};
        2'b10: pair[lane] = {close[1][lane], 1'b0};
        default: pair[lane] = '0;
      endcase
    end
    group = '0;
    for (int index = 0; index < GROUPS; index++) begin
      group[index] = 3'(pair[GROUP*index]) + 3'(pair[GROUP*index+1]) + 3'(pair[GROUP*index+2]);
    end
  end

  logic                                       valid1_q;
  logic                                       cut1_q;
  logic                                       first1_q;
  logic                                       close1_q;
  logic [        5:0]                         close_lane1_q;
  logic [        5:0]                         open_lane1_q;
  logic [  LANES-1:0][      1:0]              pair1_q;
  logic [GROUP_TOP:0][      2:0]              group1_q;
  logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi1_q;
  logic [NUM_POL-1:0][LANES-1:0]              usable1_q;
  logic [        7:0]                         threshold1_q;
  logic                                       rate_seed1_q;
  logic [        7:0]                         sync_th1_q;
  logic [       15:0]                         timeout1_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      rate_seed1_q  <= rate_seed_i;
      sync_th1_q    <= sync_th_i;
      timeout1_q    <= timeout_i;
      first1_q      <= first_i;
      close1_q      <= close_i;
      close_lane1_q <= close_lane_i;
      open_lane1_q  <= open_lane_i;
      pair1_q       <= pair;
      group1_q      <= group;
      dphi1_q       <= dphi_i;
      usable1_q     <= usable;
      threshold1_q  <= threshold_i;
    end
  end

  // stage 2: agreements up to each lane, as two words
  logic [LANES-1:0][COUNT_WORDS-1:0][COUNT_W-1:0] partial;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_count
    localparam int unsigned WHOLE = (lane + 1) / GROUP;
    localparam int unsigned REST = (lane + 1) % GROUP;

    logic [WHOLE+REST-1:0][COUNT_W-1:0] operand;

    for (genvar index = 0; index < WHOLE; index++) begin : g_group
      assign operand[index] = COUNT_W'(group1_q[index]);
    end
    for (genvar index = 0; index < REST; index++) begin : g_pair
      assign operand[WHOLE+index] = COUNT_W'(pair1_q[GROUP*WHOLE+index]);
    end

    pcr_pream_compress #(
        .OPERANDS(WHOLE + REST),
        .WIDTH   (COUNT_W),
        .WORDS   (COUNT_WORDS)
    ) u_count_tree (
        .operand_i(operand),
        .word_o   (partial[lane])
    );
  end

  logic                                             valid2_q;
  logic                                             cut2_q;
  logic                                             first2_q;
  logic                                             close2_q;
  logic [        5:0]                               close_lane2_q;
  logic [        5:0]                               open_lane2_q;
  logic [  LANES-1:0][COUNT_WORDS-1:0][COUNT_W-1:0] partial2_q;
  logic [NUM_POL-1:0][      LANES-1:0][PHASE_W-1:0] dphi2_q;
  logic [NUM_POL-1:0][      LANES-1:0]              usable2_q;
  logic                                             rate_seed2_q;
  logic [        7:0]                               sync_th2_q;
  logic [       15:0]                               timeout2_q;

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      rate_seed2_q  <= rate_seed1_q;
      sync_th2_q    <= sync_th1_q;
      timeout2_q    <= timeout1_q;
      first2_q      <= first1_q;
      close2_q      <= close1_q;
      close_lane2_q <= close_lane1_q;
      open_lane2_q  <= open_lane1_q;
      partial2_q    <= partial;
      dphi2_q       <= dphi1_q;
      usable2_q     <= usable1_q;
    end
  end

  // stage 3: counts, and beat_tail[c], the agreements of the last c symbols before the beat
  // The tails of the next beat are formed here and held in tail_q. A first beat has no tail and
  // masks them.
  logic [LANES-1:0][COUNT_W-1:0] count;
  logic [TAIL:1][COUNT_W-1:0] tail_q;
  logic [TAIL:1][COUNT_W-1:0] tail;
  logic [TAIL:1][COUNT_W-1:0] beat_tail;
  logic [COUNT_W-1:0] beat_total;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_total
    logic [COUNT_W-1:0] count_sum;
    logic [COUNT_W-1:0] count_carry;

    pcr_cfo_csa #(
        .OPERANDS(COUNT_WORDS),
        .WIDTH   (COUNT_W)
    ) u_count_tree (
        .operand_i(partial2_q[lane]),
        .sum_o    (count_sum),
        .carry_o  (count_carry)
    );

    assign count[lane] = count_sum + count_carry;
  end

  assign beat_total = count[LANES-1];

  always_comb begin
    for (int back = 1; back <= TAIL; back++) begin
      beat_tail[back] = first2_q ? '0 : tail_q[back];
      if (back < LANES) tail[back] = beat_total - count[LANES-1-back];
      else if (back == LANES) tail[back] = beat_total;
      else tail[back] = beat_total + beat_tail[back-LANES];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (valid2_q) begin
      tail_q <= tail;
    end
  end

  // Each lane's tail less PREAMBLE_TH is formed while its beat is in stage 2, from the tails
  // that stage 3 forms in the same clock or holds, so that the threshold test of stage 3 adds
  // only three registered rows.
  // Lanes after the gate-closing symbol take a threshold that no count reaches. The mask then
  // costs nothing in stage 3, and the threshold is ready long before the tails.
  logic [TAIL:1][COUNT_W-1:0] next_tail;
  logic [LANES-1:0][MARGIN_W-1:0] limit;
  logic [LANES-1:0][MARGIN_W-1:0] base_d;
  logic [LANES-1:0][MARGIN_W-1:0] base2_q;

  assign next_tail = valid2_q ? tail : tail_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      limit[lane] = close1_q && 6'(lane) > close_lane1_q ? UNREACHABLE : MARGIN_W'(threshold1_q);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_base
    localparam int BACK = int'(TAIL) - lane;

    if (BACK <= 0) begin : g_inside
      assign base_d[lane] = -limit[lane];
    end else begin : g_before
      assign base_d[lane] = (first1_q ? '0 : MARGIN_W'(next_tail[BACK])) - limit[lane];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) base2_q <= base_d;
  end

  // C(k) >= PREAMBLE_TH as the sign of words + tail - threshold
  logic [LANES-1:0] hit;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_hit
    logic [COUNT_WORDS:0][MARGIN_W-1:0] operand;
    logic [ MARGIN_W-1:0]               margin_sum;
    logic [ MARGIN_W-1:0]               margin_carry;
    logic [ MARGIN_W-1:0]               margin;

    for (genvar word = 0; word < COUNT_WORDS; word++) begin : g_word
      assign operand[word] = MARGIN_W'(partial2_q[lane][word]);
    end
    assign operand[COUNT_WORDS] = base2_q[lane];

    pcr_cfo_csa #(
        .OPERANDS(COUNT_WORDS + 1),
        .WIDTH   (MARGIN_W)
    ) u_margin_tree (
        .operand_i(operand),
        .sum_o    (margin_sum),
        .carry_o  (margin_carry)
    );

    assign margin = margin_sum + margin_carry;
    assign hit[lane] = !margin[MARGIN_W-1];
  end

  // first lane whose window reaches the threshold
  logic [LANES-1:0] earliest;
  logic             search_q;
  logic             search_now;
  logic             found;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      earliest[lane] = hit[lane] && !seen;
      seen = seen || hit[lane];
    end
  end

  assign search_now = first2_q || search_q;
  assign found = search_now && (|hit);

  // the search ends with the detection, a gate close or the cut after the last beat of a run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_q <= 1'b0;
    end else if (cut2_q) begin
      search_q <= 1'b0;
    end else if (valid2_q) begin
      search_q <= search_now && !(|hit) && !close2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      first_o      <= first2_q;
      close_o      <= close2_q;
      close_lane_o <= close_lane2_q;
      open_lane_o  <= open_lane2_q;
      found_o      <= found;
      earliest_o   <= earliest;
      dphi_o       <= dphi2_q;
      usable_o     <= usable2_q;
      rate_seed_o  <= rate_seed2_q;
      sync_th_o    <= sync_th2_q;
      timeout_o    <= timeout2_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid_o  <= 1'b0;
      cut1_q   <= 1'b0;
      cut2_q   <= 1'b0;
      cut_o    <= 1'b0;
    end else begin
      valid1_q <= valid_i;
      valid2_q <= valid1_q;
      valid_o  <= valid2_q;
      cut1_q   <= cut_i;
      cut2_q   <= cut1_q;
      cut_o    <= cut2_q;
    end
  end

  // checks
  `PCR_ASSERT_KNOWN(valid_known_a, {valid_i, valid1_q, valid2_q, valid_o, cut_i, cut1_q, cut2_q,
                                    cut_o})
  `PCR_ASSERT_KNOWN(state_known_a, {search_q, last_kept_q, last_clean_q, last_pair_kept_q,
                                    last_pair_clean_q})
  `PCR_ASSERT(input_known_a, valid_i |-> !$isunknown({zero_i, sat_i, open_lane_i, dphi_i, first_i,
                                                      close_i, close_lane_i, threshold_i,
                                                      rate_seed_i, sync_th_i, timeout_i}))
  `PCR_ASSERT(cut_between_beats_a, cut_i |-> !valid_i)
  `PCR_ASSERT(window_range_a, valid2_q |-> count[LANES-1] <= COUNT_W'(NUM_POL * LANES))
  `PCR_ASSERT(found_once_a, valid2_q && found |=> !search_q)
  `PCR_ASSERT(search_hold_a, !valid2_q && !cut2_q |=> $stable(search_q))
  `PCR_ASSERT(close_ends_a, valid2_q && close2_q |=> !search_q)
  `PCR_ASSERT(close_lane_a, valid2_q && close2_q && found |-> (earliest >> close_lane2_q) <= 1)
  `PCR_ASSERT(window_hold_a, !valid2_q |=> $stable(tail_q))
  `PCR_ASSERT(earliest_one_a, valid2_q |-> $onehot0(earliest))

endmodule
