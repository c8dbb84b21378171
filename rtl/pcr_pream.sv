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
  localparam int unsigned STEP_W = PHASE_W + 1;
  localparam int unsigned PARTS = 96 / LANES;
  localparam int unsigned PART_W = PARTS > 1 ? $clog2(PARTS) : 1;
  localparam int unsigned ROTATE_W = $clog2(LANES + 1);
  localparam int unsigned FIT_LAT = 9;

  logic [NUM_POL-1:0][LANES-1:0] zero;
  logic [NUM_POL-1:0][LANES-1:0] sat;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        zero[pol][lane] = polar_i[pol][lane].zero;
        sat[pol][lane]  = polar_i[pol][lane].sat;
      end
    end
  end

  // part A detection, stages 1 to 3
  logic                                       detect_valid;
  logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] detect_dphi;
  logic [NUM_POL-1:0][LANES-1:0]              detect_usable;
  logic                                       detect_first;
  logic [        5:0]                         detect_open_lane;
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
      .sat_i      (sat),
      .open_lane_i(sb_i.burst.open_lane),
      .dphi_i     (dphi_i),
      .first_i    (sb_i.first),
      .threshold_i(sb_i.settings.preamble_th),
      .rate_seed_i(sb_i.settings.rate_seed),
      .sync_th_i  (sb_i.settings.sync_th),
      .timeout_i  (sb_i.settings.sync_timeout),
      .valid_o    (detect_valid),
      .dphi_o     (detect_dphi),
      .usable_o   (detect_usable),
      .first_o    (detect_first),
      .open_lane_o(detect_open_lane),
      .found_o    (detect_found),
      .earliest_o (detect_earliest),
      .rate_seed_o(detect_rate_seed),
      .sync_th_o  (detect_sync_th),
      .timeout_o  (detect_timeout)
  );

  // steps, the 64-symbol mean and the sync offset, stages 4 to 7
  logic                                              seed_valid;
  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] seed_dphi;
  logic        [NUM_POL-1:0][LANES-1:0]              seed_usable;
  logic                                              seed_first;
  logic                                              seed_detected;
  logic signed [  POS_W-1:0]                         seed_pos;
  logic        [PHASE_W-1:0]                         seed_offset;
  logic        [        7:0]                         seed_sync_th;
  logic        [       15:0]                         seed_timeout;
  logic signed [    W_W-1:0]                         w_sync;
  logic                                              fit_valid;
  logic                                              fit_first;
  logic        [  LANES-1:0][ STEP_W-1:0]            fit_step;
  logic                                              fit_turn;
  logic        [ PART_W-1:0]                         fit_part;
  logic        [ROTATE_W-1:0]                        fit_rotate;
  logic        [PHASE_W-1:0]                         fit_zf;
  logic                                              fit_due;
  logic                                              fit_late;
  logic                                              fit_rate_seed;

  pcr_pream_seed #(
      .LANES   (LANES),
      .POS_W   (POS_W),
      .STEP_W  (STEP_W),
      .PARTS   (PARTS),
      .PART_W  (PART_W),
      .ROTATE_W(ROTATE_W)
  ) u_seed (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (detect_valid),
      .dphi_i         (detect_dphi),
      .usable_i       (detect_usable),
      .first_i        (detect_first),
      .open_lane_i    (detect_open_lane),
      .found_i        (detect_found),
      .earliest_i     (detect_earliest),
      .rate_seed_i    (detect_rate_seed),
      .sync_th_i      (detect_sync_th),
      .timeout_i      (detect_timeout),
      .valid_o        (seed_valid),
      .dphi_o         (seed_dphi),
      .usable_o       (seed_usable),
      .first_o        (seed_first),
      .detected_o     (seed_detected),
      .pos_o          (seed_pos),
      .offset_o       (seed_offset),
      .sync_th_o      (seed_sync_th),
      .timeout_o      (seed_timeout),
      .w_sync_o       (w_sync),
      .fit_valid_o    (fit_valid),
      .fit_first_o    (fit_first),
      .fit_step_o     (fit_step),
      .fit_turn_o     (fit_turn),
      .fit_part_o     (fit_part),
      .fit_rotate_o   (fit_rotate),
      .fit_zf_o       (fit_zf),
      .fit_seed_o     (fit_due),
      .fit_late_o     (fit_late),
      .fit_rate_seed_o(fit_rate_seed)
  );

  // sync search and timeout, stages 7 and 8
  burst_sb_t sync_event;

  pcr_pream_sync #(
      .LANES(LANES),
      .POS_W(POS_W)
  ) u_sync (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (seed_valid),
      .dphi_i    (seed_dphi),
      .usable_i  (seed_usable),
      .first_i   (seed_first),
      .detected_i(seed_detected),
      .pos_i     (seed_pos),
      .offset_i  (seed_offset),
      .sync_th_i (seed_sync_th),
      .timeout_i (seed_timeout),
      .event_o   (sync_event)
  );

  // quadratic fit over g+33 .. g+128, stages 5 to 9
  logic                     fit_seed;
  logic signed [   W_W-1:0] fit_w;
  logic signed [FREQ_W-1:0] fit_r;

  pcr_pream_fit #(
      .LANES   (LANES),
      .STEP_W  (STEP_W),
      .PARTS   (PARTS),
      .PART_W  (PART_W),
      .ROTATE_W(ROTATE_W)
  ) u_fit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (fit_valid),
      .first_i (fit_first),
      .step_i  (fit_step),
      .turn_i  (fit_turn),
      .part_i  (fit_part),
      .rotate_i(fit_rotate),
      .zf_i    (fit_zf),
      .seed_i  (fit_due),
      .seed_o  (fit_seed),
      .w_seed_o(fit_w),
      .r_seed_o(fit_r)
  );

  // the beat's own flags and w_sync meet the fit in stage 9
  logic [FIT_LAT:5]                valid_line_q;
  logic [FIT_LAT:5]                first_line_q;
  logic [FIT_LAT:5]                rate_seed_line_q;
  logic [FIT_LAT:5]                late_line_q;
  logic [FIT_LAT:8][W_W-1:0]       w_sync_line_q;
  burst_sb_t                       sync_event9_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_line_q  <= '0;
      sync_event9_q <= '0;
    end else begin
      valid_line_q  <= {valid_line_q[FIT_LAT-1:5], fit_valid};
      sync_event9_q <= sync_event;
    end
  end

  always_ff @(posedge clk_i) begin
    first_line_q     <= {first_line_q[FIT_LAT-1:5], fit_first};
    rate_seed_line_q <= {rate_seed_line_q[FIT_LAT-1:5], fit_rate_seed};
    late_line_q      <= {late_line_q[FIT_LAT-1:5], fit_late};
    w_sync_line_q    <= {w_sync_line_q[FIT_LAT-1:8], w_sync};
  end

  // a late seed is dropped after a no-sync in its burst up to its own beat
  logic nosync_seen_q;
  logic nosync_before;
  logic seed_kept;

  assign nosync_before = (nosync_seen_q && !first_line_q[FIT_LAT]) || sync_event9_q.nosync;
  assign seed_kept = fit_seed && !(late_line_q[FIT_LAT] && nosync_before);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nosync_seen_q <= 1'b0;
    end else if (valid_line_q[FIT_LAT]) begin
      nosync_seen_q <= (nosync_seen_q && !first_line_q[FIT_LAT]) || sync_event9_q.nosync;
    end
  end

  // stage 10: events of the beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_o <= '0;
    end else begin
      event_o        <= sync_event9_q;
      event_o.seed   <= seed_kept;
      event_o.w_seed <= !seed_kept ? '0 : rate_seed_line_q[FIT_LAT] ? fit_w :
          w_sync_line_q[FIT_LAT];
      event_o.r_seed <= seed_kept && rate_seed_line_q[FIT_LAT] ? fit_r : '0;
    end
  end

  if (PREAM_LAT != FIT_LAT + 1) begin : g_latency_check
    $error("the seed must leave the preamble unit PREAM_LAT clocks after its beat");
  end

  // checks
  logic [PREAM_LAT:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[PREAM_LAT-1:1], valid_i};
  end

  `PCR_ASSERT_KNOWN(valid_known_a, valid_i)
  `PCR_ASSERT(event_on_beat_a, event_o != '0 |-> valid_q[PREAM_LAT])
  `PCR_ASSERT(seed_on_beat_a, fit_seed |-> valid_line_q[FIT_LAT])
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
