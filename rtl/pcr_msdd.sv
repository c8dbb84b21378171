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
  localparam int unsigned TAPS_3 = 8;
  localparam int unsigned DIFF_W = 8;
  localparam int unsigned TOTAL_W = 8;
  localparam int unsigned WINDOW_1 = TAPS_1 + LANES;
  localparam int unsigned WINDOW_OUT = TAPS_3 + LANES;
  localparam int unsigned PREFIX_LEVELS = $clog2(LANES + 1);
  localparam int unsigned PREFIX_SPLIT = PREFIX_LEVELS - 1;  // levels done in stage 1
  localparam int unsigned LSEL_W = 2;
  localparam int unsigned THRESHOLD_W = 13;
  localparam int unsigned QUADRANT_W = 2;
  localparam logic [PHASE_W-1:0] HALF_QUADRANT = PHASE_W'(128);

  // tap weights by ring, tentative classes in pass 1 and decided rings after it
  localparam int unsigned WEIGHT_1[NUM_RINGS] = '{1, 4, 8};
  localparam int unsigned WEIGHT[NUM_RINGS] = '{1, 5, 9};

  // no pass-1 tap is middle, so its total is the inner count plus the shifted outer count
  localparam int unsigned OUTER_WEIGHT_SHIFT = $clog2(WEIGHT_1[RING_OUTER]);

  // stage that loads each result, counted from the input register
  localparam int unsigned STAGE_WINDOW_1 = 1;
  localparam int unsigned STAGE_TAPS_1 = 2;
  localparam int unsigned STAGE_ERROR_1 = 5;
  localparam int unsigned STAGE_DECIDE_1 = 6;
  localparam int unsigned STAGE_ERROR_2 = 11;
  localparam int unsigned STAGE_DECIDE_2 = 12;
  localparam int unsigned STAGE_ERROR_3 = 17;
  localparam int unsigned STAGE_DECIDE_3 = 18;
  localparam int unsigned STAGE_OUTPUT = 19;

  if (STAGE_OUTPUT != LAT_MSDD) begin : g_latency_check
    $error("pcr_msdd has %0d stages, LAT_MSDD is %0d", STAGE_OUTPUT, LAT_MSDD);
  end

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic               diagonal;
    ring_e              ring;
  } anchor_entry_t;

  typedef struct packed {
    logic [PHASE_W-1:0] psi;
    logic [MAG_W-1:0]   mag;
    logic               middle;
    logic               zero;
    logic               sat;
  } symbol_t;

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic               nonzero;
  } output_entry_t;

  typedef struct packed {
    logic [MAG_W-1:0] mag;
    ring_e            ring;
    logic             zero;
    logic             sat;
  } passed_t;

  typedef logic [RING_BINS-1:0][THRESHOLD_W-1:0] threshold_table_t;

  typedef struct packed {
    logic               found;
    logic [PHASE_W-1:0] phase;
  } prefix_entry_t;

  // parallel prefix levels first .. last - 1, each entry takes the latest diagonal phase at or
  // before it
  function automatic prefix_entry_t [LANES:0] select_latest(input prefix_entry_t [LANES:0] entries,
                                                            input int first, input int last);
    prefix_entry_t [LANES:0] result;
    result = entries;
    for (int level = first; level < last; level++) begin
      for (int index = LANES; index >= (1 << level); index--) begin
        if (!result[index].found) result[index] = result[index-(1<<level)];
      end
    end
    return result;
  endfunction

  // each entry takes the latest outer phase among itself and the TAPS_1 - 1 entries before it
  function automatic prefix_entry_t [WINDOW_1-1:0] select_outer(
      input prefix_entry_t [WINDOW_1-1:0] entries);
    prefix_entry_t [WINDOW_1-1:0] result;
    result = entries;
    for (int level = 0; level < $clog2(TAPS_1); level++) begin
      for (int index = WINDOW_1 - 1; index >= (1 << level); index--) begin
        if (!result[index].found) result[index] = result[index-(1<<level)];
      end
    end
    return result;
  endfunction

  // balanced priority select, the nearest enabled tap wins in log2(TAPS_3) mux levels
  function automatic output_entry_t nearest_tap(input output_entry_t [TAPS_3-1:0] taps);
    output_entry_t [TAPS_3-1:0] level;
    level = taps;
    for (int width = TAPS_3; width > 1; width = width / 2) begin
      for (int index = 0; index < width / 2; index++) begin
        level[index] = level[2*index].nonzero ? level[2*index] : level[2*index+1];
      end
    end
    return level[0];
  endfunction

  // a 16-QAM tap whose decision contradicts its class about the middle ring is left out
  function automatic logic usable(input logic zero, input logic middle, input ring_e ring,
                                  input mod_e modulation);
    if (zero) return 1'b0;
    if (modulation == MOD_QPSK) return 1'b1;
    return (ring == RING_MIDDLE) == middle;
  endfunction

  function automatic logic [TAPS_3-1:0] tap_limit(input logic [LSEL_W-1:0] lsel);
    logic [TAPS_3-1:0] limit;
    for (int tap = 0; tap < TAPS_3; tap++) limit[tap] = tap < (1 << lsel);
    return limit;
  endfunction

  function automatic logic [TOTAL_W-1:0] count_taps(input logic [TAPS_1-1:0] taps);
    logic [TOTAL_W-1:0] count;
    count = '0;
    for (int tap = 0; tap < TAPS_1; tap++) count += TOTAL_W'(taps[tap]);
    return count;
  endfunction

  // beat pipeline, entry n loaded by stage n
  logic [STAGE_OUTPUT:1] valid_q;
  sideband_t [STAGE_OUTPUT:1] sb_q;
  symbol_t [STAGE_DECIDE_3:1][LANES-1:0] symbol_q;
  threshold_table_t inner_table;
  threshold_table_t outer_table;
  threshold_table_t [STAGE_ERROR_3:STAGE_ERROR_1+1] inner_table_q;
  threshold_table_t [STAGE_ERROR_3:STAGE_ERROR_1+1] outer_table_q;

  // cross-beat history of pass 1
  anchor_entry_t [TAPS_1-1:0] anchor_history_q;
  logic [PHASE_W-1:0] anchor_d;
  logic [PHASE_W-1:0] anchor_start;
  logic [PHASE_W-1:0] anchor_q;

  // pass 1
  anchor_entry_t [WINDOW_1-1:0] anchor_window;
  anchor_entry_t [WINDOW_1-1:0] window_1_q;
  prefix_entry_t [LANES:0] prefix_d;
  prefix_entry_t [LANES:0] prefix_q;
  prefix_entry_t [LANES-1:0] outer_d;
  prefix_entry_t [LANES-1:0] outer_q;
  logic [LANES-1:0][TAPS_1-1:0][DIFF_W-1:0] diff_2_d;
  logic [LANES-1:0][TAPS_1-1:0][DIFF_W-1:0] diff_2_q;
  logic [LANES-1:0][TAPS_1-1:0] tap_2_d;
  logic [LANES-1:0][TAPS_1-1:0] tap_2_q;
  ring_e [LANES-1:0][TAPS_1-1:0] ring_2_d;
  ring_e [LANES-1:0][TAPS_1-1:0] ring_2_q;
  logic [LANES-1:0][TOTAL_W-1:0] total_2_d;
  logic [LANES-1:0][TOTAL_W-1:0] total_2_q;
  logic [LANES-1:0][PHASE_W-1:0] offset_2_d;
  logic [LANES-1:0][PHASE_W-1:0] offset_2_q;
  logic valid_norm_1;
  logic [LANES-1:0][PHASE_W-1:0] error_1;
  logic [LANES-1:0][PHASE_W-1:0] error_1_q;
  logic [LANES-1:0][PHASE_W-1:0] x_1;
  ring_e [LANES-1:0] ring_1;

  // pass 2
  logic valid_norm_2;
  logic [LANES-1:0][PHASE_W-1:0] error_2;
  logic [LANES-1:0][PHASE_W-1:0] error_2_q;
  logic [LANES-1:0][PHASE_W-1:0] x_2;
  logic [STAGE_DECIDE_3:STAGE_DECIDE_2+1][LANES-1:0][PHASE_W-1:0] x_2_q;
  ring_e [LANES-1:0] ring_2;

  // pass 3
  logic valid_norm_3;
  logic [LANES-1:0][PHASE_W-1:0] error_3;
  logic [LANES-1:0][PHASE_W-1:0] error_3_q;
  logic [LANES-1:0][PHASE_W-1:0] x_3_unused;
  ring_e [LANES-1:0] ring_3;
  logic [LANES-1:0][PHASE_W-1:0] quadrant_base_d;
  logic [LANES-1:0][PHASE_W-1:0] quadrant_base_q;

  // symbol fields at the inputs of each pass
  logic [LANES-1:0][PHASE_W-1:0] psi_decide_1;
  logic [LANES-1:0][MAG_W-1:0] mag_decide_1;
  logic [LANES-1:0] zero_decide_1;
  logic [LANES-1:0][PHASE_W-1:0] psi_decide_2;
  logic [LANES-1:0][MAG_W-1:0] mag_decide_2;
  logic [LANES-1:0] zero_decide_2;
  logic [LANES-1:0][PHASE_W-1:0] psi_decide_3;
  logic [LANES-1:0][MAG_W-1:0] mag_decide_3;
  logic [LANES-1:0] zero_decide_3;
  logic [LANES-1:0][DIFF_W-1:0] negated_estimate_1_q;
  logic [LANES-1:0] usable_refine_2;
  logic [LANES-1:0][DIFF_W-1:0] negated_estimate_2_q;
  logic [LANES-1:0] usable_refine_3;

  // tap limits of L and the output clear, registered a stage ahead of their use because they
  // fan out to every lane
  logic [TAPS_3-1:0] limit_3_q;
  logic [TAPS_3-1:0] limit_out_q;
  logic clear_out_q;

  // output stage
  output_entry_t [TAPS_3-1:0] output_history_q;
  output_entry_t [WINDOW_OUT-1:0] output_window;
  logic [LANES-1:0][PHASE_W-1:0] d_d;
  logic [LANES-1:0][PHASE_W-1:0] d_q;
  passed_t [LANES-1:0] passed_q;

  // stage 1: pass-1 window and all but the last level of the prefix within the beat
  always_comb begin
    logic                         qpsk;
    prefix_entry_t [     LANES:0] entries;
    prefix_entry_t [WINDOW_1-1:0] outer_entries;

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

    // entry n + 1 is lane n, and entry 0 stands for the anchor, which joins in stage 2
    entries[0] = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      entries[lane+1] = '{
          found: anchor_window[TAPS_1+lane].diagonal,
          phase: anchor_window[TAPS_1+lane].phase
      };
    end
    prefix_d = select_latest(entries, 0, PREFIX_SPLIT);

    // latest outer symbol among the 16 before each lane, four prefix levels over the window
    for (int index = 0; index < WINDOW_1; index++) begin
      outer_entries[index] = '{
          found: anchor_window[index].ring == RING_OUTER,
          phase: anchor_window[index].phase
      };
    end
    outer_entries = select_outer(outer_entries);
    for (int lane = 0; lane < LANES; lane++) outer_d[lane] = outer_entries[TAPS_1+lane-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_history_q <= '0;
    end else if (valid_i) begin
      anchor_history_q <= anchor_window[LANES+:TAPS_1];
    end
  end

  // stage 2: outer base, or last prefix level and anchor, give base1, then differences and weight
  always_comb begin
    prefix_entry_t [LANES:0] latest;

    anchor_start = sb_q[STAGE_WINDOW_1].first ? '0 : anchor_q;
    latest = select_latest(prefix_q, PREFIX_SPLIT, PREFIX_LEVELS);
    anchor_d = latest[LANES].found ? latest[LANES].phase : anchor_start;

    for (int lane = 0; lane < LANES; lane++) begin
      logic [PHASE_W-1:0] base;
      logic [ TAPS_1-1:0] inner;
      logic [ TAPS_1-1:0] outer;

      if (outer_q[lane].found) base = outer_q[lane].phase;
      else if (latest[lane].found) base = latest[lane].phase;
      else base = anchor_start;
      offset_2_d[lane] = symbol_q[STAGE_WINDOW_1][lane].psi - base;
      for (int tap = 0; tap < TAPS_1; tap++) begin
        anchor_entry_t entry;
        entry = window_1_q[TAPS_1+lane-tap-1];
        diff_2_d[lane][tap] = DIFF_W'(entry.phase - base);
        tap_2_d[lane][tap] = entry.diagonal;
        ring_2_d[lane][tap] = entry.ring;
        inner[tap] = entry.diagonal && entry.ring != RING_OUTER;
        outer[tap] = entry.diagonal && entry.ring == RING_OUTER;
      end
      total_2_d[lane] = count_taps(inner) + (count_taps(outer) << OUTER_WEIGHT_SHIFT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_q <= '0;
    end else if (valid_q[STAGE_WINDOW_1]) begin
      anchor_q <= anchor_d;
    end
  end

  // stages 3 to 5: weighted sum, scaling, pass-1 error e1 = psi - C1
  pcr_msdd_norm #(
      .LANES (LANES),
      .TAPS  (TAPS_1),
      .WEIGHT(WEIGHT_1)
  ) u_norm_1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_q[STAGE_TAPS_1]),
      .diff_i  (diff_2_q),
      .tap_i   (tap_2_q),
      .ring_i  (ring_2_q),
      .total_sum_i  (total_2_q),
      .total_carry_i('0),
      .offset_i(offset_2_q),
      .valid_o (valid_norm_1),
      .phase_o (error_1)
  );

  // ring thresholds of the beat, ready for the pass-1 decisions
  pcr_msdd_thresholds u_thresholds (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[STAGE_ERROR_1-2]),
      .env_i  (sb_q[STAGE_ERROR_1-2].env[POL]),
      .inner_o(inner_table),
      .outer_o(outer_table)
  );

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      psi_decide_1[lane] = symbol_q[STAGE_ERROR_1][lane].psi;
      mag_decide_1[lane] = symbol_q[STAGE_ERROR_1][lane].mag;
      zero_decide_1[lane] = symbol_q[STAGE_ERROR_1][lane].zero;
      usable_refine_2[lane] = usable(
        symbol_q[STAGE_DECIDE_1][lane].zero,
        symbol_q[STAGE_DECIDE_1][lane].middle,
        ring_1[lane],
        sb_q[STAGE_DECIDE_1].settings.modulation
      );
      psi_decide_2[lane] = symbol_q[STAGE_ERROR_2][lane].psi;
      mag_decide_2[lane] = symbol_q[STAGE_ERROR_2][lane].mag;
      zero_decide_2[lane] = symbol_q[STAGE_ERROR_2][lane].zero;
      usable_refine_3[lane] = usable(
        symbol_q[STAGE_DECIDE_2][lane].zero,
        symbol_q[STAGE_DECIDE_2][lane].middle,
        ring_2[lane],
        sb_q[STAGE_DECIDE_2].settings.modulation
      );
      psi_decide_3[lane] = symbol_q[STAGE_ERROR_3][lane].psi;
      mag_decide_3[lane] = symbol_q[STAGE_ERROR_3][lane].mag;
      zero_decide_3[lane] = symbol_q[STAGE_ERROR_3][lane].zero;
    end
  end

  // stage 6: pass-1 decisions
  pcr_msdd_decide #(
      .LANES(LANES)
  ) u_decide_1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[STAGE_ERROR_1]),
      .qpsk_i (sb_q[STAGE_ERROR_1].settings.modulation == MOD_QPSK),
      .error_i(error_1),
      .psi_i  (psi_decide_1),
      .mag_i  (mag_decide_1),
      .zero_i (zero_decide_1),
      .inner_i(inner_table),
      .outer_i(outer_table),
      .x_o    (x_1),
      .ring_o (ring_1)
  );

  // stages 7 to 11: pass 2 over eight decided taps whatever L
  pcr_msdd_refine #(
      .LANES (LANES),
      .TAPS  (TAPS_2),
      .WEIGHT(WEIGHT)
  ) u_refine_2 (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .valid_i           (valid_q[STAGE_DECIDE_1]),
      .clear_i           (sb_q[STAGE_DECIDE_1].first),
      .qpsk_i            (sb_q[STAGE_DECIDE_1].settings.modulation == MOD_QPSK),
      .limit_i           ('1),
      .x_i               (x_1),
      .usable_i          (usable_refine_2),
      .ring_i            (ring_1),
      .negated_estimate_i(negated_estimate_1_q),
      .error_i           (error_1_q),
      .valid_o           (valid_norm_2),
      .phase_o           (error_2)
  );

  // stage 12: pass-2 decisions
  pcr_msdd_decide #(
      .LANES(LANES)
  ) u_decide_2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[STAGE_ERROR_2]),
      .qpsk_i (sb_q[STAGE_ERROR_2].settings.modulation == MOD_QPSK),
      .error_i(error_2),
      .psi_i  (psi_decide_2),
      .mag_i  (mag_decide_2),
      .zero_i (zero_decide_2),
      .inner_i(inner_table_q[STAGE_ERROR_2]),
      .outer_i(outer_table_q[STAGE_ERROR_2]),
      .x_o    (x_2),
      .ring_o (ring_2)
  );

  // stages 13 to 17: pass 3 over L decided taps
  pcr_msdd_refine #(
      .LANES (LANES),
      .TAPS  (TAPS_3),
      .WEIGHT(WEIGHT)
  ) u_refine_3 (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .valid_i           (valid_q[STAGE_DECIDE_2]),
      .clear_i           (sb_q[STAGE_DECIDE_2].first),
      .qpsk_i            (sb_q[STAGE_DECIDE_2].settings.modulation == MOD_QPSK),
      .limit_i           (limit_3_q),
      .x_i               (x_2),
      .usable_i          (usable_refine_3),
      .ring_i            (ring_2),
      .negated_estimate_i(negated_estimate_2_q),
      .error_i           (error_2_q),
      .valid_o           (valid_norm_3),
      .phase_o           (error_3)
  );

  // stage 18: pass-3 decisions, whose decided phase has no load because the quadrant comes
  // from x2, and psi - e3 + 128 = C3 + 128 for the quadrant
  pcr_msdd_decide #(
      .LANES(LANES)
  ) u_decide_3 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[STAGE_ERROR_3]),
      .qpsk_i (sb_q[STAGE_ERROR_3].settings.modulation == MOD_QPSK),
      .error_i(error_3),
      .psi_i  (psi_decide_3),
      .mag_i  (mag_decide_3),
      .zero_i (zero_decide_3),
      .inner_i(inner_table_q[STAGE_ERROR_3]),
      .outer_i(outer_table_q[STAGE_ERROR_3]),
      .x_o    (x_3_unused),
      .ring_o (ring_3)
  );

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      quadrant_base_d[lane] = psi_decide_3[lane] - error_3[lane] + HALF_QUADRANT;
    end
  end

  // stage 19: quadrant of the pass-2 decision of the nearest non-zero predecessor within L
  always_comb begin
    // a cleared entry is never selected, so the clear masks its non-zero flag only
    for (int tap = 0; tap < TAPS_3; tap++) begin
      output_window[tap].phase   = output_history_q[tap].phase;
      output_window[tap].nonzero = output_history_q[tap].nonzero && !clear_out_q;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      output_window[TAPS_3+lane].phase   = x_2_q[STAGE_DECIDE_3][lane];
      output_window[TAPS_3+lane].nonzero = !symbol_q[STAGE_DECIDE_3][lane].zero;
    end

    for (int lane = 0; lane < LANES; lane++) begin
      output_entry_t [    TAPS_3-1:0] candidates;
      output_entry_t                  selected;
      logic                           found;
      logic          [   PHASE_W-1:0] nearest;
      logic          [QUADRANT_W-1:0] quadrant;

      for (int tap = 0; tap < TAPS_3; tap++) begin
        candidates[tap].phase   = output_window[TAPS_3+lane-tap-1].phase;
        candidates[tap].nonzero = output_window[TAPS_3+lane-tap-1].nonzero && limit_out_q[tap];
      end
      selected = nearest_tap(candidates);
      found = selected.nonzero;
      nearest = selected.phase;

      // ref = a + fold8(C3 - a) = C3 - 256 q with q the top bits of C3 - a + 128
      quadrant = found ? QUADRANT_W'(PHASE_W'(quadrant_base_q[lane] - nearest)
                                     >> (PHASE_W - QUADRANT_W)) : '0;
      d_d[lane] = error_3_q[lane] + {quadrant, (PHASE_W - QUADRANT_W)'(0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_history_q <= '0;
    end else if (valid_q[STAGE_DECIDE_3]) begin
      output_history_q <= output_window[LANES+:TAPS_3];
    end
  end

  // valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGE_OUTPUT-1:1], valid_i};
    end
  end

  // data pipeline, loaded on valid beats only
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      sb_q[1]    <= sb_i;
      window_1_q <= anchor_window;
      prefix_q   <= prefix_d;
      outer_q    <= outer_d;
      for (int lane = 0; lane < LANES; lane++) begin
        symbol_q[1][lane] <= '{
            psi: polar_i[lane].phase,
            mag: polar_i[lane].mag,
            middle: polar_i[lane].ring == RING_MIDDLE,
            zero: polar_i[lane].zero,
            sat: polar_i[lane].sat
        };
      end
    end
    if (valid_q[STAGE_WINDOW_1]) begin
      diff_2_q   <= diff_2_d;
      tap_2_q    <= tap_2_d;
      ring_2_q   <= ring_2_d;
      total_2_q  <= total_2_d;
      offset_2_q <= offset_2_d;
    end
    for (int stage = 2; stage <= STAGE_OUTPUT; stage++) begin
      if (valid_q[stage-1]) sb_q[stage] <= sb_q[stage-1];
    end
    for (int stage = 2; stage <= STAGE_DECIDE_3; stage++) begin
      if (valid_q[stage-1]) symbol_q[stage] <= symbol_q[stage-1];
    end
    if (valid_q[STAGE_ERROR_1]) begin
      inner_table_q[STAGE_ERROR_1+1] <= inner_table;
      outer_table_q[STAGE_ERROR_1+1] <= outer_table;
    end
    for (int stage = STAGE_ERROR_1 + 2; stage <= STAGE_ERROR_3; stage++) begin
      if (valid_q[stage-1]) begin
        inner_table_q[stage] <= inner_table_q[stage-1];
        outer_table_q[stage] <= outer_table_q[stage-1];
      end
    end
    // -C = e - psi for the taps of the next pass, formed beside the decision to keep an adder
    // out of the window stage
    if (valid_q[STAGE_ERROR_1]) begin
      error_1_q <= error_1;
      for (int lane = 0; lane < LANES; lane++) begin
        negated_estimate_1_q[lane] <= DIFF_W'(error_1[lane]) - DIFF_W'(psi_decide_1[lane]);
      end
    end
    if (valid_q[STAGE_DECIDE_2]) x_2_q[STAGE_DECIDE_2+1] <= x_2;
    for (int stage = STAGE_DECIDE_2 + 2; stage <= STAGE_DECIDE_3; stage++) begin
      if (valid_q[stage-1]) x_2_q[stage] <= x_2_q[stage-1];
    end
    if (valid_q[STAGE_ERROR_2]) begin
      error_2_q <= error_2;
      for (int lane = 0; lane < LANES; lane++) begin
        negated_estimate_2_q[lane] <= DIFF_W'(error_2[lane]) - DIFF_W'(psi_decide_2[lane]);
      end
      limit_3_q <= tap_limit(sb_q[STAGE_ERROR_2].settings.lsel);
    end
    if (valid_q[STAGE_ERROR_3]) begin
      error_3_q <= error_3;
      limit_out_q <= tap_limit(sb_q[STAGE_ERROR_3].settings.lsel);
      clear_out_q <= sb_q[STAGE_ERROR_3].first;
      quadrant_base_q <= quadrant_base_d;
    end
    if (valid_q[STAGE_DECIDE_3]) begin
      d_q <= d_d;
      for (int lane = 0; lane < LANES; lane++) begin
        passed_q[lane] <= '{
            mag: symbol_q[STAGE_DECIDE_3][lane].mag,
            ring: ring_3[lane],
            zero: symbol_q[STAGE_DECIDE_3][lane].zero,
            sat: symbol_q[STAGE_DECIDE_3][lane].sat
        };
      end
    end
  end

  assign valid_o = valid_q[STAGE_OUTPUT];
  assign sb_o    = sb_q[STAGE_OUTPUT];
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      polar_o[lane] = '{
          phase: d_q[lane],
          mag: passed_q[lane].mag,
          ring: passed_q[lane].ring,
          zero: passed_q[lane].zero,
          sat: passed_q[lane].sat
      };
    end
  end

  `PCR_ASSERT_KNOWN(ValidKnown, valid_i)
  `PCR_ASSERT(InputKnown, valid_i |-> !$isunknown({polar_i, sb_i.first, sb_i.settings.modulation,
                                                   sb_i.settings.lsel, sb_i.env[POL]}))
  `PCR_ASSERT(AnchorHistoryHolds, !valid_i |=> $stable(anchor_history_q))
  `PCR_ASSERT(AnchorHolds, !valid_q[STAGE_WINDOW_1] |=> $stable(anchor_q))
  `PCR_ASSERT(NormOneAligned, valid_norm_1 == valid_q[STAGE_ERROR_1])
  `PCR_ASSERT(NormTwoAligned, valid_norm_2 == valid_q[STAGE_ERROR_2])
  `PCR_ASSERT(NormThreeAligned, valid_norm_3 == valid_q[STAGE_ERROR_3])
  `PCR_ASSERT(OutputKnown, valid_o |-> !$isunknown({polar_o, sb_o}))
  `PCR_ASSERT(OutputHistoryHolds, !valid_q[STAGE_DECIDE_3] |=> $stable(output_history_q))

  // the output keeps the within-quadrant offset of pass 3, so the slicer sees ring_3
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    `PCR_ASSERT(OffsetOfPassThree,
                valid_o |-> fold8(polar_o[lane].phase) == $past(fold8(error_3_q[lane])))
    `PCR_ASSERT(
        QpskRingInner,
        valid_o && sb_o.settings.modulation == MOD_QPSK |-> polar_o[lane].ring == RING_INNER)
    `PCR_ASSERT(ZeroRingInner, valid_o && polar_o[lane].zero |-> polar_o[lane].ring == RING_INNER)
  end

`ifndef SYNTHESIS
  // every clock shifts these, valid or not, so a beat that slips against its sideband shows
  logic [LAT_MSDD:1] shadow_valid_q;
  logic [LAT_MSDD:1] shadow_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shadow_valid_q <= '0;
    else shadow_valid_q <= {shadow_valid_q[LAT_MSDD-1:1], valid_i};
  end

  always_ff @(posedge clk_i) shadow_first_q <= {shadow_first_q[LAT_MSDD-1:1], sb_i.first};

  `PCR_ASSERT(FixedLatency, valid_o == shadow_valid_q[LAT_MSDD])
  `PCR_ASSERT(FirstKeepsItsBeat, valid_o |-> sb_o.first == shadow_first_q[LAT_MSDD])
`endif

endmodule
