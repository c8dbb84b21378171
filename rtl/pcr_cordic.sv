`include "pcr_assert.svh"

module pcr_cordic
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            valid_i,
    input  sample_t   [NUM_POL-1:0][LANES-1:0]              sample_i,
    input  logic      [NUM_POL-1:0][LANES-1:0]              sat_i,
    input  logic                                            sb_valid_i,
    input  sideband_t                                       sb_i,
    output logic                                            valid_o,
    output polar_t    [NUM_POL-1:0][LANES-1:0]              polar_o,
    output logic      [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_o,
    output sideband_t                                       sb_o
);

  localparam int unsigned STAGES = LAT_CORDIC - 1;
  localparam int unsigned SB_FIRST = LAT_SIDEBAND + 1;
  localparam int unsigned BIAS_FIRST = SB_FIRST + 1;

  if (BIAS_FIRST > STAGES) begin : g_bad_sideband
    $error("pcr_cordic needs the sideband before its last stage");
  end
  localparam int unsigned THRESHOLD_W = 13;
  localparam int unsigned BIAS_W = 20;
  localparam int unsigned MAG_SHIFT = 7;
  localparam logic [THRESHOLD_W-1:0] MAG_LIMIT = THRESHOLD_W'(2 ** MAG_W - 1);

  // per-beat ring bias, 64 - (T << 7), so that rho < T reads 13*X + bias < 0
  function automatic logic signed [BIAS_W-1:0] ring_bias(input logic [THRESHOLD_W-1:0] threshold);
    return BIAS_W'(64) - (BIAS_W'(threshold) << MAG_SHIFT);
  endfunction

  logic [STAGES:1] valid_q;
  sideband_t sb_q[SB_FIRST:STAGES];
  logic [NUM_POL-1:0][LANES-1:0] sat_q[1:STAGES];
  logic [NUM_POL-1:0][THRESHOLD_W-1:0] inner_threshold_q;
  logic [NUM_POL-1:0][THRESHOLD_W-1:0] outer_threshold_q;
  logic signed [NUM_POL-1:0][BIAS_W-1:0] bias_inner_q[BIAS_FIRST:STAGES];
  logic signed [NUM_POL-1:0][BIAS_W-1:0] bias_outer_q[BIAS_FIRST:STAGES];
  logic [NUM_POL-1:0] outer_allowed_q[BIAS_FIRST:STAGES];

  // control and per-beat pipeline, with the sideband joining its beat LAT_SIDEBAND stages in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int stage = SB_FIRST; stage <= STAGES; stage++) sb_q[stage] <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], valid_i};
      if (sb_valid_i) sb_q[SB_FIRST] <= sb_i;
      for (int stage = SB_FIRST + 1; stage <= STAGES; stage++) begin
        if (valid_q[stage-1]) sb_q[stage] <= sb_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) sat_q[1] <= sat_i;
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (valid_q[stage-1]) sat_q[stage] <= sat_q[stage-1];
    end
    if (sb_valid_i) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        inner_threshold_q[pol] <= threshold_tentative(sb_i.env[pol], 1'b0);
        outer_threshold_q[pol] <= threshold_tentative(sb_i.env[pol], 1'b1);
      end
    end
    if (valid_q[SB_FIRST]) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        bias_inner_q[BIAS_FIRST][pol] <= ring_bias(inner_threshold_q[pol]);
        bias_outer_q[BIAS_FIRST][pol] <= ring_bias(outer_threshold_q[pol]);
        outer_allowed_q[BIAS_FIRST][pol] <= outer_threshold_q[pol] <= MAG_LIMIT;
      end
    end
    for (int stage = BIAS_FIRST + 1; stage <= STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        bias_inner_q[stage] <= bias_inner_q[stage-1];
        bias_outer_q[stage] <= bias_outer_q[stage-1];
        outer_allowed_q[stage] <= outer_allowed_q[stage-1];
      end
    end
  end

  // converters
  logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] phase;
  logic [NUM_POL-1:0][LANES-1:0][MAG_W-1:0] mag;
  ring_e [NUM_POL-1:0][LANES-1:0] ring;
  logic [NUM_POL-1:0][LANES-1:0] zero;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      pcr_cordic_lane #(
          .BIAS_W(BIAS_W)
      ) u_lane (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .advance_i      ({valid_q, valid_i}),
          .sample_i       (sample_i[pol][lane]),
          .bias_inner_i   (bias_inner_q[STAGES][pol]),
          .bias_outer_i   (bias_outer_q[STAGES][pol]),
          .outer_allowed_i(outer_allowed_q[STAGES][pol]),
          .phase_o        (phase[pol][lane]),
          .mag_o          (mag[pol][lane]),
          .ring_o         (ring[pol][lane]),
          .zero_o         (zero[pol][lane])
      );
    end
  end

  // phase steps, lane 0 against the last lane of the previous beat
  logic [NUM_POL-1:0][PHASE_W-1:0] last_phase_q;
  logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      dphi[pol][0] = phase[pol][0] - (sb_q[STAGES].first ? '0 : last_phase_q[pol]);
      for (int lane = 1; lane < LANES; lane++) begin
        dphi[pol][lane] = phase[pol][lane] - phase[pol][lane-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_phase_q <= '0;
    end else if (valid_q[STAGES]) begin
      for (int pol = 0; pol < NUM_POL; pol++) last_phase_q[pol] <= phase[pol][LANES-1];
    end
  end

  // output stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      sb_o <= '0;
    end else begin
      valid_o <= valid_q[STAGES];
      if (valid_q[STAGES]) sb_o <= sb_q[STAGES];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[STAGES]) begin
      dphi_o <= dphi;
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          polar_o[pol][lane].phase <= phase[pol][lane];
          polar_o[pol][lane].mag   <= mag[pol][lane];
          polar_o[pol][lane].ring  <= sat_q[STAGES][pol][lane] ? RING_MIDDLE : ring[pol][lane];
          polar_o[pol][lane].zero  <= zero[pol][lane];
          polar_o[pol][lane].sat   <= sat_q[STAGES][pol][lane];
        end
      end
    end
  end

  // assertions
  logic zero_consistent;
  logic ring_legal;

  always_comb begin
    zero_consistent = 1'b1;
    ring_legal = 1'b1;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (polar_o[pol][lane].zero && (polar_o[pol][lane].phase != '0 || polar_o[pol][lane].mag != '0))
          zero_consistent = 1'b0;
        if (!(polar_o[pol][lane].ring inside {RING_INNER, RING_MIDDLE, RING_OUTER}))
          ring_legal = 1'b0;
      end
    end
  end

  `PCR_ASSERT_KNOWN(ValidKnown, valid_o)
  `PCR_ASSERT_KNOWN(FirstKnown, valid_o && sb_o.first)
  `PCR_ASSERT(LastPhaseOnValid, !valid_q[STAGES] |=> $stable(last_phase_q))
  `PCR_ASSERT(ZeroPolar, valid_o |-> zero_consistent)
  `PCR_ASSERT(
      FirstStepFromZero,
      valid_o && sb_o.first |-> dphi_o[0][0] == polar_o[0][0].phase && dphi_o[1][0] == polar_o[1][0].phase)
  `PCR_ASSERT(RingLegal, valid_o |-> ring_legal)
  `PCR_ASSERT(SidebandJoins, sb_valid_i == valid_q[LAT_SIDEBAND])

endmodule
