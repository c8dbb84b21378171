`include "pcr_assert.svh"

module pcr_pream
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
    output burst_sb_t                                       event_o
);

  localparam int unsigned POS_W = 18;

  logic [NUM_POL-1:0][LANES-1:0] zero;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) zero[pol][lane] = polar_i[pol][lane].zero;
    end
  end

  // part A detection, stages 1 to 3
  logic                                       detect_valid;
  logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] detect_dphi;
  logic                                       detect_first;
  logic                                       detect_found;
  logic [  LANES-1:0]                         detect_earliest;
  logic                                       detect_rate_seed;
  logic [        7:0]                         detect_sync_th;
  logic [       15:0]                         detect_timeout;

  pcr_pream_detect #(
      .LANES(LANES)
  ) u_detect (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .zero_i     (zero),
      .dphi_i     (dphi_i),
      .first_i    (sb_i.first),
      .threshold_i(sb_i.settings.preamble_th),
      .rate_seed_i(sb_i.settings.rate_seed),
      .sync_th_i  (sb_i.settings.sync_th),
      .timeout_i  (sb_i.settings.sync_timeout),
      .valid_o    (detect_valid),
      .dphi_o     (detect_dphi),
      .first_o    (detect_first),
      .found_o    (detect_found),
      .earliest_o (detect_earliest),
      .rate_seed_o(detect_rate_seed),
      .sync_th_o  (detect_sync_th),
      .timeout_o  (detect_timeout)
  );

  // seed window, stages 4 to 7
  logic                                              seed_valid;
  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] seed_dphi;
  logic                                              seed_first;
  logic                                              seed_detected;
  logic signed [  POS_W-1:0]                         seed_pos;
  logic                                              seed_end;
  logic signed [    W_W-1:0]                         seed_w;
  logic signed [ FREQ_W-1:0]                         seed_r;
  logic        [PHASE_W-1:0]                         seed_offset;
  logic        [        7:0]                         seed_sync_th;
  logic        [       15:0]                         seed_timeout;

  pcr_pream_seed #(
      .LANES(LANES),
      .POS_W(POS_W)
  ) u_seed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (detect_valid),
      .dphi_i     (detect_dphi),
      .first_i    (detect_first),
      .found_i    (detect_found),
      .earliest_i (detect_earliest),
      .rate_seed_i(detect_rate_seed),
      .sync_th_i  (detect_sync_th),
      .timeout_i  (detect_timeout),
      .valid_o    (seed_valid),
      .dphi_o     (seed_dphi),
      .first_o    (seed_first),
      .detected_o (seed_detected),
      .pos_o      (seed_pos),
      .offset_o   (seed_offset),
      .sync_th_o  (seed_sync_th),
      .timeout_o  (seed_timeout),
      .seed_o     (seed_end),
      .w_seed_o   (seed_w),
      .r_seed_o   (seed_r)
  );

  // sync search and timeout, stages 7 and 8
  localparam int unsigned SYNC_LAT = 8;

  burst_sb_t sync_event;

  pcr_pream_sync #(
      .LANES(LANES),
      .POS_W(POS_W)
  ) u_sync (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (seed_valid),
      .dphi_i    (seed_dphi),
      .first_i   (seed_first),
      .detected_i(seed_detected),
      .pos_i     (seed_pos),
      .seed_i    (seed_end),
      .w_seed_i  (seed_w),
      .r_seed_i  (seed_r),
      .offset_i  (seed_offset),
      .sync_th_i (seed_sync_th),
      .timeout_i (seed_timeout),
      .event_o   (sync_event)
  );

  // the events wait for the seed fit, stages 9 and 10
  burst_sb_t [PREAM_LAT:SYNC_LAT+1] event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q[SYNC_LAT+1] <= sync_event;
      for (int stage = SYNC_LAT + 2; stage <= PREAM_LAT; stage++) event_q[stage] <= event_q[stage-1];
    end
  end

  assign event_o = event_q[PREAM_LAT];

  // checks
  logic [PREAM_LAT:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[PREAM_LAT-1:1], valid_i};
  end

  `PCR_ASSERT_KNOWN(valid_known_a, valid_i)
  `PCR_ASSERT(event_on_beat_a, event_o != '0 |-> valid_q[PREAM_LAT])
  burst_sb_t other_fields;

  always_comb begin
    other_fields           = event_o;
    other_fields.seed      = 1'b0;
    other_fields.w_seed    = '0;
    other_fields.r_seed    = '0;
    other_fields.sync      = 1'b0;
    other_fields.sync_lane = '0;
    other_fields.nosync    = 1'b0;
  end

  `PCR_ASSERT(event_fields_a, other_fields == '0)
  `PCR_ASSERT(input_legal_a, valid_i |-> !$isunknown({polar_i, dphi_i, sb_i}))

endmodule
