`include "pcr_assert.svh"

module pcr_msdd
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter int unsigned POL   = 0
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  polar_t    [LANES-1:0] polar_i,
    input  sideband_t             sb_i,
    output logic                  valid_o,
    output polar_t    [LANES-1:0] polar_o,
    output sideband_t             sb_o
);

  localparam int unsigned TAPS_1 = 16;
  localparam int unsigned TAPS_2 = 8;
  localparam int unsigned DIFF_W = 8;
  localparam int unsigned TOTAL_W = 8;
  localparam int unsigned WINDOW_1 = TAPS_1 + LANES;
  localparam int unsigned WINDOW_2 = TAPS_2 + LANES;
  localparam int unsigned PREFIX_LEVELS = $clog2(LANES + 1);
  localparam int unsigned BIN_W = $clog2(RING_BINS);
  localparam int unsigned LSEL_W = 2;
  localparam int unsigned THRESHOLD_W = 13;
  localparam int unsigned SCALE_W = 22;
  localparam int unsigned SCALE_SHIFT = 9;
  localparam int unsigned OUTER_WEIGHT_SHIFT = 3;
  localparam logic [PHASE_W-1:0] OFFSET = PHASE_W'(MIDDLE_OFFSET);

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic               diagonal;
    ring_e              ring;
  } anchor_entry_t;

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic               nonzero;
    ring_e              ring;
  } decided_entry_t;

  typedef struct packed {
    logic [PHASE_W-1:0] psi;
    logic [MAG_W-1:0]   mag;
    logic               zero;
    logic               sat;
  } symbol_t;

  typedef struct packed {
    logic [MAG_W-1:0] mag;
    ring_e            ring;
    logic             zero;
    logic             sat;
  } passed_t;

  typedef struct packed {
    logic [SCALE_W-1:0] sum;
    logic [SCALE_W-1:0] carry;
  } scaled_t;

  typedef logic [RING_BINS-1:0][THRESHOLD_W-1:0] threshold_table_t;

  // env * factor as a carry-save pair, the final add is one stage later
  function automatic scaled_t scale_env(input logic [ENV_W-1:0] env, input int unsigned factor);
    scaled_t               acc;
    logic    [SCALE_W-1:0] term;
    acc = '0;
    for (int bit_index = 0; bit_index < RING_FACTOR_W; bit_index++) begin
      if (((factor >> bit_index) & 1) != 0) begin
        term = SCALE_W'(env) << bit_index;
        acc = '{
            sum: acc.sum ^ acc.carry ^ term,
            carry: ((acc.sum & acc.carry) | (acc.sum & term) | (acc.carry & term)) << 1
        };
      end
    end
    return acc;
  endfunction

  // parallel prefix, each entry takes the latest diagonal phase at or before it
  function automatic logic [LANES:0][PHASE_W-1:0] select_anchor(
      input logic [LANES:0] found_in, input logic [LANES:0][PHASE_W-1:0] phase_in);
    logic [LANES:0]              found;
    logic [LANES:0][PHASE_W-1:0] phase;
    found = found_in;
    phase = phase_in;
    for (int level = 0; level < PREFIX_LEVELS; level++) begin
      for (int index = LANES; index >= (1 << level); index--) begin
        if (!found[index]) begin
          found[index] = found[index-(1<<level)];
          phase[index] = phase[index-(1<<level)];
        end
      end
    end
    return phase;
  endfunction

  function automatic logic [TAPS_2-1:0] tap_limit(input logic [LSEL_W-1:0] lsel);
    logic [TAPS_2-1:0] limit;
    for (int tap = 0; tap < TAPS_2; tap++) limit[tap] = tap < (1 << lsel);
    return limit;
  endfunction

  function automatic logic [TOTAL_W-1:0] ring_weight(input ring_e ring);
    unique case (ring)
      RING_MIDDLE: return TOTAL_W'(4);
      RING_OUTER:  return TOTAL_W'(8);
      default:     return TOTAL_W'(1);
    endcase
  endfunction

  function automatic logic [TOTAL_W-1:0] count_taps(input logic [TAPS_1-1:0] taps);
    logic [TOTAL_W-1:0] count;
    count = '0;
    for (int tap = 0; tap < TAPS_1; tap++) count += TOTAL_W'(taps[tap]);
    return count;
  endfunction

  // stage registers, numbered by the stage that loads them
  logic                                                      valid_1_q;
  logic                                                      valid_2_q;
  logic                                                      valid_3_q;
  logic                                                      valid_4_q;
  logic                                                      valid_5_q;
  logic                                                      valid_6_q;
  logic                                                      valid_7_q;
  logic                                                      valid_8_q;
  logic                                                      valid_9_q;
  logic                                                      valid_10_q;
  sideband_t                                                 sb_1_q;
  sideband_t                                                 sb_2_q;
  sideband_t                                                 sb_3_q;
  sideband_t                                                 sb_4_q;
  sideband_t                                                 sb_5_q;
  sideband_t                                                 sb_6_q;
  sideband_t                                                 sb_7_q;
  sideband_t                                                 sb_8_q;
  sideband_t                                                 sb_9_q;
  sideband_t                                                 sb_10_q;
  symbol_t          [    LANES-1:0]                          symbol_1_q;
  symbol_t          [    LANES-1:0]                          symbol_2_q;
  symbol_t          [    LANES-1:0]                          symbol_3_q;
  symbol_t          [    LANES-1:0]                          symbol_4_q;
  symbol_t          [    LANES-1:0]                          symbol_5_q;
  symbol_t          [    LANES-1:0]                          symbol_6_q;
  passed_t          [    LANES-1:0]                          passed_7_q;
  passed_t          [    LANES-1:0]                          passed_8_q;
  passed_t          [    LANES-1:0]                          passed_9_q;
  passed_t          [    LANES-1:0]                          passed_10_q;

  // cross-beat history
  anchor_entry_t    [   TAPS_1-1:0]                          anchor_history_q;
  logic             [  PHASE_W-1:0]                          anchor_d;
  logic             [  PHASE_W-1:0]                          anchor_q;
  decided_entry_t   [   TAPS_2-1:0]                          decided_history_q;

  // pass 1
  anchor_entry_t    [ WINDOW_1-1:0]                          anchor_window;
  anchor_entry_t    [ WINDOW_1-1:0]                          window_1_q;
  logic             [    LANES-1:0][PHASE_W-1:0]             base_1_d;
  logic             [    LANES-1:0][PHASE_W-1:0]             base_1_q;
  logic             [    LANES-1:0][ TAPS_1-1:0][DIFF_W-1:0] diff_2_d;
  logic             [    LANES-1:0][ TAPS_1-1:0][DIFF_W-1:0] diff_2_q;
  logic             [    LANES-1:0][ TAPS_1-1:0]             tap_2_d;
  logic             [    LANES-1:0][ TAPS_1-1:0]             tap_2_q;
  ring_e            [    LANES-1:0][ TAPS_1-1:0]             ring_2_d;
  ring_e            [    LANES-1:0][ TAPS_1-1:0]             ring_2_q;
  logic             [    LANES-1:0][TOTAL_W-1:0]             total_2_d;
  logic             [    LANES-1:0][TOTAL_W-1:0]             total_2_q;
  logic             [    LANES-1:0][PHASE_W-1:0]             offset_2_d;
  logic             [    LANES-1:0][PHASE_W-1:0]             offset_2_q;
  logic                                                      valid_norm_1;
  logic             [    LANES-1:0][PHASE_W-1:0]             error_5_q;
  scaled_t          [RING_BINS-1:0]                          inner_scaled_4_d;
  scaled_t          [RING_BINS-1:0]                          inner_scaled_4_q;
  scaled_t          [RING_BINS-1:0]                          outer_scaled_4_d;
  scaled_t          [RING_BINS-1:0]                          outer_scaled_4_q;
  threshold_table_t                                          inner_5_d;
  threshold_table_t                                          inner_5_q;
  threshold_table_t                                          outer_5_d;
  threshold_table_t                                          outer_5_q;
  logic             [    LANES-1:0][PHASE_W-1:0]             minus_5_d;
  logic             [    LANES-1:0][PHASE_W-1:0]             minus_5_q;
  logic             [    LANES-1:0][PHASE_W-1:0]             plus_5_d;
  logic             [    LANES-1:0][PHASE_W-1:0]             plus_5_q;

  // pass-1 decisions
  logic             [    LANES-1:0][PHASE_W-1:0]             x_6_d;
  logic             [    LANES-1:0][PHASE_W-1:0]             x_6_q;
  ring_e            [    LANES-1:0]                          ring_6_d;
  ring_e            [    LANES-1:0]                          ring_6_q;
  logic             [    LANES-1:0][PHASE_W-1:0]             error_6_q;

  // pass 2
  decided_entry_t   [ WINDOW_2-1:0]                          decided_window;
  logic             [    LANES-1:0][ TAPS_2-1:0][DIFF_W-1:0] diff_7_d;
  logic             [    LANES-1:0][ TAPS_2-1:0][DIFF_W-1:0] diff_7_q;
  logic             [    LANES-1:0][ TAPS_2-1:0]             tap_7_d;
  logic             [    LANES-1:0][ TAPS_2-1:0]             tap_7_q;
  ring_e            [    LANES-1:0][ TAPS_2-1:0]             ring_7_d;
  ring_e            [    LANES-1:0][ TAPS_2-1:0]             ring_7_q;
  logic             [    LANES-1:0][TOTAL_W-1:0]             total_7_d;
  logic             [    LANES-1:0][TOTAL_W-1:0]             total_7_q;
  logic             [    LANES-1:0][PHASE_W-1:0]             offset_7_d;
  logic             [    LANES-1:0][PHASE_W-1:0]             offset_7_q;
  logic                                                      valid_norm_2;
  logic             [    LANES-1:0][PHASE_W-1:0]             d_10_q;

  // stage 1: pass-1 window and anchor prefix select
  always_comb begin
    logic                        qpsk;
    logic [LANES:0]              found;
    logic [LANES:0][PHASE_W-1:0] start;
    logic [LANES:0][PHASE_W-1:0] anchor;

    qpsk = sb_i.settings.modulation == MOD_QPSK;

    for (int tap = 0; tap < TAPS_1; tap++) begin
      anchor_window[tap] = sb_i.first ? '0 : anchor_history_q[tap];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      anchor_window[TAPS_1+lane].phase = polar_i[lane].phase;
      anchor_window[TAPS_1+lane].diagonal = !polar_i[lane].zero
          && (qpsk || polar_i[lane].ring != RING_MIDDLE);
      anchor_window[TAPS_1+lane].ring = qpsk ? RING_INNER : polar_i[lane].ring;
    end

    // entry 0 is the anchor carried from earlier beats, entry n + 1 is lane n
    found[0] = 1'b1;
    start[0] = sb_i.first ? '0 : anchor_q;
    for (int lane = 0; lane < LANES; lane++) begin
      found[lane+1] = anchor_window[TAPS_1+lane].diagonal;
      start[lane+1] = anchor_window[TAPS_1+lane].phase;
    end
    anchor   = select_anchor(found, start);
    anchor_d = anchor[LANES];
    for (int lane = 0; lane < LANES; lane++) base_1_d[lane] = anchor[lane];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_history_q <= '0;
      anchor_q <= '0;
    end else if (valid_i) begin
      anchor_history_q <= anchor_window[LANES+:TAPS_1];
      anchor_q <= anchor_d;
    end
  end

  // stage 2: differences to base1, tap weights and their total
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [TAPS_1-1:0] inner;
      logic [TAPS_1-1:0] outer;

      offset_2_d[lane] = symbol_1_q[lane].psi - base_1_q[lane];
      for (int tap = 0; tap < TAPS_1; tap++) begin
        anchor_entry_t entry;
        entry = window_1_q[TAPS_1+lane-tap-1];
        diff_2_d[lane][tap] = DIFF_W'(entry.phase - base_1_q[lane]);
        tap_2_d[lane][tap] = entry.diagonal;
        ring_2_d[lane][tap] = entry.ring;
        inner[tap] = entry.diagonal && entry.ring != RING_OUTER;
        outer[tap] = entry.diagonal && entry.ring == RING_OUTER;
      end
      total_2_d[lane] = count_taps(inner) + (count_taps(outer) << OUTER_WEIGHT_SHIFT);
    end
  end

  // stages 3 to 5: weighted sum, scaling, pass-1 error psi - ref1
  pcr_msdd_norm #(
      .LANES(LANES),
      .TAPS (TAPS_1)
  ) u_norm_1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_2_q),
      .diff_i  (diff_2_q),
      .tap_i   (tap_2_q),
      .ring_i  (ring_2_q),
      .total_i (total_2_q),
      .offset_i(offset_2_q),
      .valid_o (valid_norm_1),
      .phase_o (error_5_q)
  );

  // thresholds of the beat, ready for stage 6
  always_comb begin
    for (int bin = 0; bin < RING_BINS; bin++) begin
      inner_scaled_4_d[bin] = scale_env(sb_3_q.env[POL], RING_CIN[bin]);
      outer_scaled_4_d[bin] = scale_env(sb_3_q.env[POL], RING_COUT[bin]);
      inner_5_d[bin] = THRESHOLD_W'((inner_scaled_4_q[bin].sum + inner_scaled_4_q[bin].carry)
                                    >> SCALE_SHIFT);
      outer_5_d[bin] = THRESHOLD_W'((outer_scaled_4_q[bin].sum + outer_scaled_4_q[bin].carry)
                                    >> SCALE_SHIFT);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      minus_5_d[lane] = symbol_4_q[lane].psi - OFFSET;
      plus_5_d[lane]  = symbol_4_q[lane].psi + OFFSET;
    end
  end

  // stage 6: ring rule on the pass-1 error, sub-point offset removed
  always_comb begin
    logic qpsk;
    qpsk = sb_5_q.settings.modulation == MOD_QPSK;
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [     DIFF_W-1:0] folded;
      logic        [      BIN_W-1:0] bin;
      logic        [THRESHOLD_W-1:0] mag;

      folded = fold8(error_5_q[lane]);
      bin = angle_bin(folded);
      mag = THRESHOLD_W'(symbol_5_q[lane].mag);

      if (qpsk || symbol_5_q[lane].zero) ring_6_d[lane] = RING_INNER;
      else if (mag < inner_5_q[bin]) ring_6_d[lane] = RING_INNER;
      else if (mag >= outer_5_q[bin]) ring_6_d[lane] = RING_OUTER;
      else ring_6_d[lane] = RING_MIDDLE;

      if (ring_6_d[lane] != RING_MIDDLE) x_6_d[lane] = symbol_5_q[lane].psi;
      else if (folded[7]) x_6_d[lane] = plus_5_q[lane];
      else x_6_d[lane] = minus_5_q[lane];
    end
  end

  // stage 7: pass-2 window, nearest non-zero tap as base, differences
  always_comb begin
    logic [TAPS_2-1:0] limit;
    limit = tap_limit(sb_6_q.settings.lsel);

    for (int tap = 0; tap < TAPS_2; tap++) begin
      decided_window[tap] = sb_6_q.first ? '0 : decided_history_q[tap];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      decided_window[TAPS_2+lane].phase = x_6_q[lane];
      decided_window[TAPS_2+lane].nonzero = !symbol_6_q[lane].zero;
      decided_window[TAPS_2+lane].ring = ring_6_q[lane];
    end

    for (int lane = 0; lane < LANES; lane++) begin
      logic               found;
      logic [PHASE_W-1:0] base;

      found = 1'b0;
      base = '0;
      total_7_d[lane] = '0;
      for (int tap = TAPS_2 - 1; tap >= 0; tap--) begin
        tap_7_d[lane][tap]  = decided_window[TAPS_2+lane-tap-1].nonzero && limit[tap];
        ring_7_d[lane][tap] = decided_window[TAPS_2+lane-tap-1].ring;
        if (tap_7_d[lane][tap]) begin
          found = 1'b1;
          base  = decided_window[TAPS_2+lane-tap-1].phase;
          total_7_d[lane] += ring_weight(ring_7_d[lane][tap]);
        end
      end

      for (int tap = 0; tap < TAPS_2; tap++) begin
        diff_7_d[lane][tap] = DIFF_W'(decided_window[TAPS_2+lane-tap-1].phase - base);
      end

      // with no tap in the window ref2 falls back to ref1
      offset_7_d[lane] = found ? symbol_6_q[lane].psi - base : error_6_q[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_history_q <= '0;
    end else if (valid_6_q) begin
      decided_history_q <= decided_window[LANES+:TAPS_2];
    end
  end

  // stages 8 to 10: weighted sum, scaling, d = psi - ref2
  pcr_msdd_norm #(
      .LANES(LANES),
      .TAPS (TAPS_2)
  ) u_norm_2 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_7_q),
      .diff_i  (diff_7_q),
      .tap_i   (tap_7_q),
      .ring_i  (ring_7_q),
      .total_i (total_7_q),
      .offset_i(offset_7_q),
      .valid_o (valid_norm_2),
      .phase_o (d_10_q)
  );

  // valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1_q  <= 1'b0;
      valid_2_q  <= 1'b0;
      valid_3_q  <= 1'b0;
      valid_4_q  <= 1'b0;
      valid_5_q  <= 1'b0;
      valid_6_q  <= 1'b0;
      valid_7_q  <= 1'b0;
      valid_8_q  <= 1'b0;
      valid_9_q  <= 1'b0;
      valid_10_q <= 1'b0;
    end else begin
      valid_1_q  <= valid_i;
      valid_2_q  <= valid_1_q;
      valid_3_q  <= valid_2_q;
      valid_4_q  <= valid_3_q;
      valid_5_q  <= valid_4_q;
      valid_6_q  <= valid_5_q;
      valid_7_q  <= valid_6_q;
      valid_8_q  <= valid_7_q;
      valid_9_q  <= valid_8_q;
      valid_10_q <= valid_9_q;
    end
  end

  // data pipeline, loaded on valid beats only
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      sb_1_q     <= sb_i;
      window_1_q <= anchor_window;
      base_1_q   <= base_1_d;
      for (int lane = 0; lane < LANES; lane++) begin
        symbol_1_q[lane] <= '{
            psi: polar_i[lane].phase,
            mag: polar_i[lane].mag,
            zero: polar_i[lane].zero,
            sat: polar_i[lane].sat
        };
      end
    end
    if (valid_1_q) begin
      sb_2_q     <= sb_1_q;
      symbol_2_q <= symbol_1_q;
      diff_2_q   <= diff_2_d;
      tap_2_q    <= tap_2_d;
      ring_2_q   <= ring_2_d;
      total_2_q  <= total_2_d;
      offset_2_q <= offset_2_d;
    end
    if (valid_2_q) begin
      sb_3_q     <= sb_2_q;
      symbol_3_q <= symbol_2_q;
    end
    if (valid_3_q) begin
      sb_4_q           <= sb_3_q;
      symbol_4_q       <= symbol_3_q;
      inner_scaled_4_q <= inner_scaled_4_d;
      outer_scaled_4_q <= outer_scaled_4_d;
    end
    if (valid_4_q) begin
      sb_5_q     <= sb_4_q;
      symbol_5_q <= symbol_4_q;
      inner_5_q  <= inner_5_d;
      outer_5_q  <= outer_5_d;
      minus_5_q  <= minus_5_d;
      plus_5_q   <= plus_5_d;
    end
    if (valid_5_q) begin
      sb_6_q     <= sb_5_q;
      symbol_6_q <= symbol_5_q;
      x_6_q      <= x_6_d;
      ring_6_q   <= ring_6_d;
      error_6_q  <= error_5_q;
    end
    if (valid_6_q) begin
      sb_7_q     <= sb_6_q;
      diff_7_q   <= diff_7_d;
      tap_7_q    <= tap_7_d;
      ring_7_q   <= ring_7_d;
      total_7_q  <= total_7_d;
      offset_7_q <= offset_7_d;
      for (int lane = 0; lane < LANES; lane++) begin
        passed_7_q[lane] <= '{
            mag: symbol_6_q[lane].mag,
            ring: ring_6_q[lane],
            zero: symbol_6_q[lane].zero,
            sat: symbol_6_q[lane].sat
        };
      end
    end
    if (valid_7_q) begin
      sb_8_q     <= sb_7_q;
      passed_8_q <= passed_7_q;
    end
    if (valid_8_q) begin
      sb_9_q     <= sb_8_q;
      passed_9_q <= passed_8_q;
    end
    if (valid_9_q) begin
      sb_10_q     <= sb_9_q;
      passed_10_q <= passed_9_q;
    end
  end

  assign valid_o = valid_10_q;
  assign sb_o    = sb_10_q;
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      polar_o[lane] = '{
          phase: d_10_q[lane],
          mag: passed_10_q[lane].mag,
          ring: passed_10_q[lane].ring,
          zero: passed_10_q[lane].zero,
          sat: passed_10_q[lane].sat
      };
    end
  end

  `PCR_ASSERT_KNOWN(ValidKnown, valid_i)
  `PCR_ASSERT(InputKnown, valid_i |-> !$isunknown({polar_i, sb_i.first, sb_i.settings.modulation,
                                                   sb_i.settings.lsel, sb_i.env[POL]}))
  `PCR_ASSERT(AnchorHistoryHolds, !valid_i |=> $stable(anchor_history_q) && $stable(anchor_q))
  `PCR_ASSERT(DecidedHistoryHolds, !valid_6_q |=> $stable(decided_history_q))
  `PCR_ASSERT(NormOneAligned, valid_norm_1 == valid_5_q)
  `PCR_ASSERT(NormTwoAligned, valid_norm_2 == valid_10_q)
  `PCR_ASSERT(OutputKnown, valid_o |-> !$isunknown({polar_o, sb_o}))

  for (genvar bin = 0; bin < RING_BINS; bin++) begin : gen_check
    `PCR_ASSERT(InnerThresholdMatches,
                valid_5_q |-> inner_5_q[bin] == threshold_inner(sb_5_q.env[POL], 3'(bin)))
    `PCR_ASSERT(OuterThresholdMatches,
                valid_5_q |-> outer_5_q[bin] == threshold_outer(sb_5_q.env[POL], 3'(bin)))
  end

endmodule
