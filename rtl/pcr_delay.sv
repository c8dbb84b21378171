`include "pcr_assert.svh"

module pcr_delay
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            valid_i,
    input  polar_t    [NUM_POL-1:0][LANES-1:0]              polar_i,
    input  logic      [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    input  sideband_t                                       sb_i,
    input  burst_sb_t                                       event_i,
    output logic                                            valid_o,
    output polar_t    [NUM_POL-1:0][LANES-1:0]              polar_o,
    output logic      [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_o,
    output sideband_t                                       sb_o
);

  if (PREAM_LAT > LAT_DELAY || PREAM_LAT == 0) begin : g_latency_check
    $error("pcr_delay needs 0 < PREAM_LAT <= LAT_DELAY");
  end

  logic      [LAT_DELAY:1]                                      valid_q;
  polar_t    [LAT_DELAY:1][NUM_POL-1:0][LANES-1:0]              polar_q;
  logic      [LAT_DELAY:1][NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_q;
  sideband_t [LAT_DELAY:1]                                      sb_q;
  sideband_t                                                    merged;

  // preamble events of the beat at depth PREAM_LAT
  always_comb begin
    merged                 = sb_q[PREAM_LAT];
    merged.burst.seed      = event_i.seed;
    merged.burst.w_seed    = event_i.w_seed;
    merged.burst.r_seed    = event_i.r_seed;
    merged.burst.sync      = event_i.sync;
    merged.burst.sync_lane = event_i.sync_lane;
    merged.burst.nosync    = event_i.nosync;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAT_DELAY-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      polar_q[1] <= polar_i;
      dphi_q[1]  <= dphi_i;
      sb_q[1]    <= sb_i;
    end
    for (int stage = 2; stage <= LAT_DELAY; stage++) begin
      if (valid_q[stage-1]) begin
        polar_q[stage] <= polar_q[stage-1];
        dphi_q[stage]  <= dphi_q[stage-1];
        sb_q[stage]    <= stage == PREAM_LAT + 1 ? merged : sb_q[stage-1];
      end
    end
  end

  assign valid_o = valid_q[LAT_DELAY];
  assign polar_o = polar_q[LAT_DELAY];
  assign dphi_o  = dphi_q[LAT_DELAY];

  // at the last stage the merge is wiring from the output register of the preamble unit
  assign sb_o    = PREAM_LAT == LAT_DELAY ? merged : sb_q[LAT_DELAY];

  // checks
  `PCR_ASSERT_KNOWN(valid_known_a, {valid_i, valid_q})
  `PCR_ASSERT(event_on_beat_a, event_i != '0 |-> valid_q[PREAM_LAT])
  `PCR_ASSERT(beat_kept_a, valid_i |-> ##(LAT_DELAY) valid_o && polar_o == $past
                           (polar_i, LAT_DELAY) && dphi_o == $past(dphi_i, LAT_DELAY))
  `PCR_ASSERT(first_kept_a, valid_i |-> ##(LAT_DELAY) sb_o.first == $past(sb_i.first, LAT_DELAY)
                            && sb_o.settings == $past(sb_i.settings, LAT_DELAY)
                            && sb_o.burst.gate_close == $past(sb_i.burst.gate_close, LAT_DELAY))
  // a merge at the output is wiring, so only an earlier merge is checked
  if (PREAM_LAT < LAT_DELAY) begin : g_merge_stage
    burst_sb_t event_fields;

    always_comb begin
      event_fields           = '0;
      event_fields.seed      = sb_o.burst.seed;
      event_fields.w_seed    = sb_o.burst.w_seed;
      event_fields.r_seed    = sb_o.burst.r_seed;
      event_fields.sync      = sb_o.burst.sync;
      event_fields.sync_lane = sb_o.burst.sync_lane;
      event_fields.nosync    = sb_o.burst.nosync;
    end

    `PCR_ASSERT(event_merged_a,
                valid_i |-> ##(LAT_DELAY) event_fields == $past(event_i, LAT_DELAY - PREAM_LAT))
  end

endmodule
