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
  localparam int unsigned PREFIX_LEVELS = $clog2(LANES + 1);
  localparam int unsigned LSEL_W = 2;
  localparam int unsigned THRESHOLD_W = 13;
  localparam int unsigned OUTER_WEIGHT_SHIFT = 3;

  // stage that loads each result, counted from the input register
  localparam int unsigned STAGE_BASE_1 = 1;
  localparam int unsigned STAGE_TAPS_1 = 2;
  localparam int unsigned STAGE_ERROR_1 = 5;
  localparam int unsigned STAGE_DECIDE_1 = 6;
  localparam int unsigned STAGE_OUTPUT = 10;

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
    logic               zero;
    logic               sat;
  } symbol_t;

  typedef struct packed {
    logic [MAG_W-1:0] mag;
    ring_e            ring;
    logic             zero;
    logic             sat;
  } passed_t;

  typedef logic [RING_BINS-1:0][THRESHOLD_W-1:0] threshold_table_t;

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

  function automatic logic [TOTAL_W-1:0] count_taps(input logic [TAPS_1-1:0] taps);
    logic [TOTAL_W-1:0] count;
    count = '0;
    for (int tap = 0; tap < TAPS_1; tap++) count += TOTAL_W'(taps[tap]);
    return count;
  endfunction

  // beat pipeline, entry n loaded by stage n
  logic             [               STAGE_OUTPUT:1]                          valid_q;
  sideband_t        [               STAGE_OUTPUT:1]                          sb_q;
  symbol_t          [             STAGE_DECIDE_1:1][  LANES-1:0]             symbol_q;
  passed_t          [STAGE_OUTPUT:STAGE_DECIDE_1+1][  LANES-1:0]             passed_q;

  // cross-beat history of pass 1
  anchor_entry_t    [                   TAPS_1-1:0]                          anchor_history_q;
  logic             [                  PHASE_W-1:0]                          anchor_d;
  logic             [                  PHASE_W-1:0]                          anchor_q;

  // pass 1
  anchor_entry_t    [                 WINDOW_1-1:0]                          anchor_window;
  anchor_entry_t    [                 WINDOW_1-1:0]                          window_1_q;
  logic             [                    LANES-1:0][PHASE_W-1:0]             base_1_d;
  logic             [                    LANES-1:0][PHASE_W-1:0]             base_1_q;
  logic             [                    LANES-1:0][ TAPS_1-1:0][DIFF_W-1:0] diff_2_d;
  logic             [                    LANES-1:0][ TAPS_1-1:0][DIFF_W-1:0] diff_2_q;
  logic             [                    LANES-1:0][ TAPS_1-1:0]             tap_2_d;
  logic             [                    LANES-1:0][ TAPS_1-1:0]             tap_2_q;
  ring_e            [                    LANES-1:0][ TAPS_1-1:0]             ring_2_d;
  ring_e            [                    LANES-1:0][ TAPS_1-1:0]             ring_2_q;
  logic             [                    LANES-1:0][TOTAL_W-1:0]             total_2_d;
  logic             [                    LANES-1:0][TOTAL_W-1:0]             total_2_q;
  logic             [                    LANES-1:0][PHASE_W-1:0]             offset_2_d;
  logic             [                    LANES-1:0][PHASE_W-1:0]             offset_2_q;
  logic                                                                      valid_norm_1;
  logic             [                    LANES-1:0][PHASE_W-1:0]             error_1;
  threshold_table_t                                                          inner_table;
  threshold_table_t                                                          outer_table;

  // pass-1 decisions
  logic             [                    LANES-1:0][PHASE_W-1:0]             psi_1;
  logic             [                    LANES-1:0][  MAG_W-1:0]             mag_1;
  logic             [                    LANES-1:0]                          zero_1;
  logic             [                    LANES-1:0][PHASE_W-1:0]             x_1;
  ring_e            [                    LANES-1:0]                          ring_1;
  logic             [                    LANES-1:0][PHASE_W-1:0]             error_1_q;

  // pass 2
  logic             [                    LANES-1:0]                          nonzero_2;
  logic             [                    LANES-1:0][PHASE_W-1:0]             psi_2;
  logic                                                                      valid_norm_2;
  logic             [                    LANES-1:0][PHASE_W-1:0]             d;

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

      offset_2_d[lane] = symbol_q[1][lane].psi - base_1_q[lane];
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
      .valid_i (valid_q[STAGE_TAPS_1]),
      .diff_i  (diff_2_q),
      .tap_i   (tap_2_q),
      .ring_i  (ring_2_q),
      .total_i (total_2_q),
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

  // stage 6: ring rule on the pass-1 error, sub-point offset removed
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      psi_1[lane]  = symbol_q[STAGE_ERROR_1][lane].psi;
      mag_1[lane]  = symbol_q[STAGE_ERROR_1][lane].mag;
      zero_1[lane] = symbol_q[STAGE_ERROR_1][lane].zero;
    end
  end

  pcr_msdd_decide #(
      .LANES(LANES)
  ) u_decide_1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[STAGE_ERROR_1]),
      .qpsk_i (sb_q[STAGE_ERROR_1].settings.modulation == MOD_QPSK),
      .error_i(error_1),
      .psi_i  (psi_1),
      .mag_i  (mag_1),
      .zero_i (zero_1),
      .inner_i(inner_table),
      .outer_i(outer_table),
      .x_o    (x_1),
      .ring_o (ring_1)
  );

  // stages 7 to 10: pass-2 window on the decided phases, d = psi - ref2
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      nonzero_2[lane] = !symbol_q[STAGE_DECIDE_1][lane].zero;
      psi_2[lane] = symbol_q[STAGE_DECIDE_1][lane].psi;
    end
  end

  pcr_msdd_refine #(
      .LANES(LANES),
      .TAPS (TAPS_2)
  ) u_refine_2 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_q[STAGE_DECIDE_1]),
      .clear_i   (sb_q[STAGE_DECIDE_1].first),
      .limit_i   (tap_limit(sb_q[STAGE_DECIDE_1].settings.lsel)),
      .x_i       (x_1),
      .nonzero_i (nonzero_2),
      .ring_i    (ring_1),
      .psi_i     (psi_2),
      .fallback_i(error_1_q),
      .valid_o   (valid_norm_2),
      .phase_o   (d)
  );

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
      base_1_q   <= base_1_d;
      for (int lane = 0; lane < LANES; lane++) begin
        symbol_q[1][lane] <= '{
            psi: polar_i[lane].phase,
            mag: polar_i[lane].mag,
            zero: polar_i[lane].zero,
            sat: polar_i[lane].sat
        };
      end
    end
    if (valid_q[STAGE_BASE_1]) begin
      diff_2_q   <= diff_2_d;
      tap_2_q    <= tap_2_d;
      ring_2_q   <= ring_2_d;
      total_2_q  <= total_2_d;
      offset_2_q <= offset_2_d;
    end
    if (valid_q[STAGE_ERROR_1]) error_1_q <= error_1;
    for (int stage = 2; stage <= STAGE_OUTPUT; stage++) begin
      if (valid_q[stage-1]) sb_q[stage] <= sb_q[stage-1];
    end
    for (int stage = 2; stage <= STAGE_DECIDE_1; stage++) begin
      if (valid_q[stage-1]) symbol_q[stage] <= symbol_q[stage-1];
    end
    if (valid_q[STAGE_DECIDE_1]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        passed_q[STAGE_DECIDE_1+1][lane] <= '{
            mag: symbol_q[STAGE_DECIDE_1][lane].mag,
            ring: ring_1[lane],
            zero: symbol_q[STAGE_DECIDE_1][lane].zero,
            sat: symbol_q[STAGE_DECIDE_1][lane].sat
        };
      end
    end
    for (int stage = STAGE_DECIDE_1 + 2; stage <= STAGE_OUTPUT; stage++) begin
      if (valid_q[stage-1]) passed_q[stage] <= passed_q[stage-1];
    end
  end

  assign valid_o = valid_q[STAGE_OUTPUT];
  assign sb_o    = sb_q[STAGE_OUTPUT];
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      polar_o[lane] = '{
          phase: d[lane],
          mag: passed_q[STAGE_OUTPUT][lane].mag,
          ring: passed_q[STAGE_OUTPUT][lane].ring,
          zero: passed_q[STAGE_OUTPUT][lane].zero,
          sat: passed_q[STAGE_OUTPUT][lane].sat
      };
    end
  end

  `PCR_ASSERT_KNOWN(ValidKnown, valid_i)
  `PCR_ASSERT(InputKnown, valid_i |-> !$isunknown({polar_i, sb_i.first, sb_i.settings.modulation,
                                                   sb_i.settings.lsel, sb_i.env[POL]}))
  `PCR_ASSERT(AnchorHistoryHolds, !valid_i |=> $stable(anchor_history_q) && $stable(anchor_q))
  `PCR_ASSERT(NormOneAligned, valid_norm_1 == valid_q[STAGE_ERROR_1])
  `PCR_ASSERT(NormTwoAligned, valid_norm_2 == valid_q[STAGE_OUTPUT])
  `PCR_ASSERT(OutputKnown, valid_o |-> !$isunknown({polar_o, sb_o}))

endmodule
