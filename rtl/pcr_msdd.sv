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

  localparam int unsigned PASSES = 4;
  localparam int unsigned TAPS_1 = 16;
  localparam int unsigned TAPS_MIDDLE = 16;
  localparam int unsigned AHEAD_MIDDLE = 8;
  localparam int unsigned TAPS_OUT = 8;
  localparam int unsigned DIFF_W = 8;
  localparam int unsigned TOTAL_W = 8;
  localparam int unsigned WINDOW_OUT = TAPS_OUT + LANES;
  localparam int unsigned LSEL_W = 2;
  localparam int unsigned THRESHOLD_W = 13;
  localparam int unsigned QUADRANT_W = 2;
  localparam logic [PHASE_W-1:0] HALF_QUADRANT = PHASE_W'(128);

  // the quadrant of a symbol comes from this pass's decision of its nearest predecessor
  localparam int unsigned QUADRANT_PASS = PASSES - 1;

  // tap weights by ring, tentative classes in pass 1 and decided rings after it
  localparam int unsigned WEIGHT_1[NUM_RINGS] = '{1, 4, 8};
  localparam int unsigned WEIGHT[NUM_RINGS] = '{1, 5, 9};

  // decided taps of each refinement: the middle passes centre a window on the lane, and the last
  // pass looks back over L of them
  function automatic int unsigned taps_of(input int unsigned pass);
    return pass == PASSES ? TAPS_OUT : TAPS_MIDDLE;
  endfunction

  function automatic int unsigned ahead_of(input int unsigned pass);
    return pass == PASSES ? 0 : AHEAD_MIDDLE;
  endfunction

  // stage that loads each result, counted from the input register; a pass takes six stages
  localparam int unsigned STAGE_TAPS_1 = 2;
  localparam int unsigned STAGES_PER_PASS = 6;

  function automatic int unsigned decide_stage(input int unsigned pass);
    return STAGES_PER_PASS * pass;
  endfunction

  function automatic int unsigned error_stage(input int unsigned pass);
    return decide_stage(pass) - 1;
  endfunction

  localparam int unsigned STAGE_LAST = decide_stage(PASSES);
  localparam int unsigned STAGE_OUTPUT = STAGE_LAST + 1;

  if (STAGE_OUTPUT != LAT_MSDD) begin : g_latency_check
    $error("pcr_msdd has %0d stages, LAT_MSDD is %0d", STAGE_OUTPUT, LAT_MSDD);
  end

  // absent is zero magnitude or a lane ahead of a burst's first symbol, tap marks a symbol that
  // may serve as a tap, and zero is the input's flag for the slicer
  typedef struct packed {
    logic [PHASE_W-1:0] psi;
    logic [MAG_W-1:0]   mag;
    logic               middle;
    logic               zero;
    logic               tap;
    logic               absent;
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

  // balanced priority select, the nearest enabled tap wins in log2(TAPS_OUT) mux levels
  function automatic output_entry_t nearest_tap(input output_entry_t [TAPS_OUT-1:0] taps);
    output_entry_t [TAPS_OUT-1:0] level;
    level = taps;
    for (int width = TAPS_OUT; width > 1; width = width / 2) begin
      for (int index = 0; index < width / 2; index++) begin
        level[index] = level[2*index].nonzero ? level[2*index] : level[2*index+1];
      end
    end
    return level[0];
  endfunction

  // A 16-QAM tap whose decision contradicts its class about the middle ring is left out of the
  // middle passes. The last pass leaves out only a diagonal symbol decided middle.
  function automatic logic usable(input logic tap, input logic middle, input ring_e ring,
                                  input mod_e modulation, input logic last);
    if (!tap) return 1'b0;
    if (modulation == MOD_QPSK) return 1'b1;
    if (last) return !(ring == RING_MIDDLE && !middle);
    return (ring == RING_MIDDLE) == middle;
  endfunction

  function automatic logic [TAPS_OUT-1:0] tap_limit(input logic [LSEL_W-1:0] lsel);
    logic [TAPS_OUT-1:0] limit;
    for (int tap = 0; tap < TAPS_OUT; tap++) limit[tap] = tap < (1 << lsel);
    return limit;
  endfunction

  // beat pipeline, entry n loaded by stage n
  logic [STAGE_OUTPUT:1] valid_q;
  sideband_t [STAGE_OUTPUT:1] sb_q;
  symbol_t [STAGE_LAST:1][LANES-1:0] symbol_q;
  threshold_table_t inner_table;
  threshold_table_t outer_table;
  threshold_table_t [error_stage(PASSES):error_stage(1)+1] inner_table_q;
  threshold_table_t [error_stage(PASSES):error_stage(1)+1] outer_table_q;

  // pass 1 window
  logic valid_taps_1;
  logic [LANES-1:0][TAPS_1-1:0][DIFF_W-1:0] diff_1;
  logic [LANES-1:0][TAPS_1-1:0][NUM_RINGS-1:0] tap_ring_1;
  logic [LANES-1:0][TOTAL_W-1:0] total_1;
  logic [LANES-1:0][PHASE_W-1:0] offset_1;

  // results of each pass: error e = psi - C, decided phase and ring, and -C for the next window
  logic [PASSES:1] valid_norm;
  logic [PASSES:1][LANES-1:0][PHASE_W-1:0] error;
  logic [PASSES:1][LANES-1:0][PHASE_W-1:0] error_q;
  logic [PASSES:1][LANES-1:0][PHASE_W-1:0] x;
  ring_e [PASSES:1][LANES-1:0] ring;
  logic [PASSES-1:1][LANES-1:0][DIFF_W-1:0] negated_estimate_q;
  logic [PASSES-1:1][LANES-1:0] usable_next;
  logic unused_last_x;
  logic [STAGE_LAST:decide_stage(QUADRANT_PASS)+1][LANES-1:0][PHASE_W-1:0] x_quadrant_q;
  logic [LANES-1:0][PHASE_W-1:0] quadrant_base_d;
  logic [LANES-1:0][PHASE_W-1:0] quadrant_base_q;

  // tap limits of L and the output clear, registered a stage ahead of their use because they
  // fan out to every lane
  logic [TAPS_OUT-1:0] limit_last_q;
  logic [TAPS_OUT-1:0] limit_out_q;
  logic clear_out_q;

  // output stage
  output_entry_t [TAPS_OUT-1:0] output_history_q;
  output_entry_t [WINDOW_OUT-1:0] output_window;
  logic [LANES-1:0][PHASE_W-1:0] d_d;
  logic [LANES-1:0][PHASE_W-1:0] d_q;
  passed_t [LANES-1:0] passed_q;

  // lanes outside the payload window count as zero magnitude, and saturated symbols are no taps
  logic [LANES-1:0] absent_in;
  logic [LANES-1:0] tap_in;
  logic [LANES-1:0][PHASE_W-1:0] phase_in;
  ring_e [LANES-1:0] class_in;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      absent_in[lane] = polar_i[lane].zero || (sb_i.first && 6'(lane) < sb_i.burst.open_lane)
          || 7'(lane) >= sb_i.burst.end_lane;
      tap_in[lane] = !absent_in[lane] && !polar_i[lane].sat;
      phase_in[lane] = polar_i[lane].phase;
      class_in[lane] = polar_i[lane].ring;
    end
  end

  // stages 1 and 2: pass-1 window, base1 and differences
  pcr_msdd_anchor #(
      .LANES (LANES),
      .TAPS  (TAPS_1),
      .WEIGHT(WEIGHT_1)
  ) u_anchor (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .phase_i (phase_in),
      .tap_i   (tap_in),
      .class_i (class_in),
      .first_i (sb_i.first),
      .qpsk_i  (sb_i.settings.modulation == MOD_QPSK),
      .valid_o (valid_taps_1),
      .diff_o  (diff_1),
      .tap_ring_o(tap_ring_1),
      .total_o   (total_1),
      .offset_o  (offset_1)
  );

  // stages 3 to 5: weighted sum, scaling, pass-1 error e1 = psi - C1
  pcr_msdd_norm #(
      .LANES   (LANES),
      .TAPS    (TAPS_1),
      .WEIGHT  (WEIGHT_1),
      .SUBPOINT(1'b1)
  ) u_norm_1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_q[STAGE_TAPS_1]),
      .diff_i  (diff_1),
      .tap_ring_i(tap_ring_1),
      .total_i   (total_1),
      .group_weight_i('0),
      .offset_i  (offset_1),
      .valid_o (valid_norm[1]),
      .phase_o (error[1])
  );

  // ring thresholds of the beat, ready for the pass-1 decisions
  pcr_msdd_thresholds u_thresholds (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[error_stage(1)-2]),
      .env_i  (sb_q[error_stage(1)-2].env[POL]),
      .inner_o(inner_table),
      .outer_o(outer_table)
  );

  for (genvar pass = 1; pass <= PASSES; pass++) begin : g_pass
    localparam int unsigned ERROR = error_stage(pass);
    localparam int unsigned DECIDE = decide_stage(pass);
    logic [LANES-1:0][PHASE_W-1:0] psi;
    logic [LANES-1:0][MAG_W-1:0] mag;
    logic [LANES-1:0] zero;
    threshold_table_t inner;
    threshold_table_t outer;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        psi[lane]  = symbol_q[ERROR][lane].psi;
        mag[lane]  = symbol_q[ERROR][lane].mag;
        zero[lane] = symbol_q[ERROR][lane].absent;
      end
    end

    if (pass == 1) begin : g_first_tables
      assign inner = inner_table;
      assign outer = outer_table;
    end else begin : g_carried_tables
      assign inner = inner_table_q[ERROR];
      assign outer = outer_table_q[ERROR];
    end

    // refinement over the decided taps of the pass before
    if (pass > 1) begin : g_refine
      localparam int unsigned TAPS = taps_of(pass);
      logic [TAPS-1:0] limit;

      if (pass == PASSES) begin : g_last
        assign limit = limit_last_q;
      end else begin : g_full
        assign limit = '1;
      end

      pcr_msdd_refine #(
          .LANES (LANES),
          .TAPS  (TAPS),
          .AHEAD (ahead_of(pass)),
          .WEIGHT(WEIGHT)
      ) u_refine (
          .clk_i             (clk_i),
          .rst_ni            (rst_ni),
          .valid_i           (valid_q[DECIDE-STAGES_PER_PASS]),
          .clear_i           (sb_q[DECIDE-STAGES_PER_PASS].first),
          .limit_i           (limit),
          .x_i               (x[pass-1]),
          .usable_i          (usable_next[pass-1]),
          .ring_i            (ring[pass-1]),
          .negated_estimate_i(negated_estimate_q[pass-1]),
          .error_i           (error_q[pass-1]),
          .valid_o           (valid_norm[pass]),
          .phase_o           (error[pass])
      );
    end

    // decisions of the pass
    pcr_msdd_decide #(
        .LANES(LANES)
    ) u_decide (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[ERROR]),
        .qpsk_i (sb_q[ERROR].settings.modulation == MOD_QPSK),
        .error_i(error[pass]),
        .psi_i  (psi),
        .mag_i  (mag),
        .zero_i (zero),
        .inner_i(inner),
        .outer_i(outer),
        .x_o    (x[pass]),
        .ring_o (ring[pass])
    );

    always_ff @(posedge clk_i) begin
      if (valid_q[ERROR]) error_q[pass] <= error[pass];
    end

    // what the next pass takes from this one: -C = e - psi, formed beside the decision to keep
    // an adder out of the window stage, and the usable flag of each decided symbol
    if (pass < PASSES) begin : g_next
      always_ff @(posedge clk_i) begin
        if (valid_q[ERROR]) begin
          for (int lane = 0; lane < LANES; lane++) begin
            negated_estimate_q[pass][lane] <= DIFF_W'(error[pass][lane]) - DIFF_W'(psi[lane]);
          end
        end
      end

      always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
          usable_next[pass][lane] = usable(
            symbol_q[DECIDE][lane].tap,
            symbol_q[DECIDE][lane].middle,
            ring[pass][lane],
            sb_q[DECIDE].settings.modulation,
            pass == PASSES - 1
          );
        end
      end
    end

    `PCR_ASSERT(NormAligned, valid_norm[pass] == valid_q[ERROR])
  end

  // the last decided phase has no load because the quadrant comes from an earlier pass, and
  // psi - e + 128 = C + 128 for the quadrant
  assign unused_last_x = ^x[PASSES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      quadrant_base_d[lane] = symbol_q[error_stage(PASSES)][lane].psi - error[PASSES][lane] +
          HALF_QUADRANT;
    end
  end

  // output stage: quadrant of the decision of the nearest non-zero predecessor within L
  always_comb begin
    // a cleared entry is never selected, so the clear masks its non-zero flag only
    for (int tap = 0; tap < TAPS_OUT; tap++) begin
      output_window[tap].phase   = output_history_q[tap].phase;
      output_window[tap].nonzero = output_history_q[tap].nonzero && !clear_out_q;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      output_window[TAPS_OUT+lane].phase   = x_quadrant_q[STAGE_LAST][lane];
      output_window[TAPS_OUT+lane].nonzero = !symbol_q[STAGE_LAST][lane].absent;
    end

    for (int lane = 0; lane < LANES; lane++) begin
      output_entry_t [  TAPS_OUT-1:0] candidates;
      output_entry_t                  selected;
      logic                           found;
      logic          [   PHASE_W-1:0] nearest;
      logic          [QUADRANT_W-1:0] quadrant;

      for (int tap = 0; tap < TAPS_OUT; tap++) begin
        candidates[tap].phase   = output_window[TAPS_OUT+lane-tap-1].phase;
        candidates[tap].nonzero = output_window[TAPS_OUT+lane-tap-1].nonzero && limit_out_q[tap];
      end
      selected = nearest_tap(candidates);
      found = selected.nonzero;
      nearest = selected.phase;

      // ref = a + fold8(C - a) = C - 256 q with q the top bits of C - a + 128
      quadrant = found ? QUADRANT_W'(PHASE_W'(quadrant_base_q[lane] - nearest)
                                     >> (PHASE_W - QUADRANT_W)) : '0;
      d_d[lane] = error_q[PASSES][lane] + {quadrant, (PHASE_W - QUADRANT_W)'(0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_history_q <= '0;
    end else if (valid_q[STAGE_LAST]) begin
      output_history_q <= output_window[LANES+:TAPS_OUT];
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
      sb_q[1] <= sb_i;
      for (int lane = 0; lane < LANES; lane++) begin
        symbol_q[1][lane] <= '{
            psi: polar_i[lane].phase,
            mag: polar_i[lane].mag,
            middle: polar_i[lane].ring == RING_MIDDLE,
            zero: polar_i[lane].zero,
            tap: tap_in[lane],
            absent: absent_in[lane],
            sat: polar_i[lane].sat
        };
      end
    end
    for (int stage = 2; stage <= STAGE_OUTPUT; stage++) begin
      if (valid_q[stage-1]) sb_q[stage] <= sb_q[stage-1];
    end
    for (int stage = 2; stage <= STAGE_LAST; stage++) begin
      if (valid_q[stage-1]) symbol_q[stage] <= symbol_q[stage-1];
    end
    if (valid_q[error_stage(1)]) begin
      inner_table_q[error_stage(1)+1] <= inner_table;
      outer_table_q[error_stage(1)+1] <= outer_table;
    end
    for (int stage = error_stage(1) + 2; stage <= error_stage(PASSES); stage++) begin
      if (valid_q[stage-1]) begin
        inner_table_q[stage] <= inner_table_q[stage-1];
        outer_table_q[stage] <= outer_table_q[stage-1];
      end
    end
    if (valid_q[decide_stage(QUADRANT_PASS)]) begin
      x_quadrant_q[decide_stage(QUADRANT_PASS)+1] <= x[QUADRANT_PASS];
    end
    for (int stage = decide_stage(QUADRANT_PASS) + 2; stage <= STAGE_LAST; stage++) begin
      if (valid_q[stage-1]) x_quadrant_q[stage] <= x_quadrant_q[stage-1];
    end
    if (valid_q[error_stage(PASSES-1)]) begin
      limit_last_q <= tap_limit(sb_q[error_stage(PASSES-1)].settings.lsel);
    end
    if (valid_q[error_stage(PASSES)]) begin
      limit_out_q <= tap_limit(sb_q[error_stage(PASSES)].settings.lsel);
      clear_out_q <= sb_q[error_stage(PASSES)].first;
      quadrant_base_q <= quadrant_base_d;
    end
    if (valid_q[STAGE_LAST]) begin
      d_q <= d_d;
      for (int lane = 0; lane < LANES; lane++) begin
        passed_q[lane] <= '{
            mag: symbol_q[STAGE_LAST][lane].mag,
            ring: ring[PASSES][lane],
            zero: symbol_q[STAGE_LAST][lane].zero,
            sat: symbol_q[STAGE_LAST][lane].sat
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
  `PCR_ASSERT(TapsOneAligned, valid_taps_1 == valid_q[STAGE_TAPS_1])
  `PCR_ASSERT(OutputKnown, valid_o |-> !$isunknown({polar_o, sb_o}))
  `PCR_ASSERT(OutputHistoryHolds, !valid_q[STAGE_LAST] |=> $stable(output_history_q))

  // the output keeps the within-quadrant offset of the last pass, so the slicer sees its ring
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    `PCR_ASSERT(OffsetOfLastPass,
                valid_o |-> fold8(polar_o[lane].phase) == $past(fold8(error_q[PASSES][lane])))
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
