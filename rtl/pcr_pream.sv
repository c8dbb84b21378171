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
    input  logic                                            cut_i,
    output burst_sb_t                                       event_o
);

  localparam int unsigned POS_W = 18;
  localparam int unsigned STEP_W = PHASE_W + 1;
  localparam int unsigned PARTS = 96 / LANES;
  localparam int unsigned PART_W = PARTS > 1 ? $clog2(PARTS) : 1;
  localparam int unsigned ROTATE_W = $clog2(LANES + 1);
  localparam int unsigned FIT_LAT = 9;
  localparam int unsigned CUT_DELAY = LAT_CORDIC;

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

  // The cut leaves the ingress in the slot after the last beat of a run, and the converters
  // delay that slot by their own latency.
  logic [CUT_DELAY:1] cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cut_q <= '0;
    else cut_q <= {cut_q[CUT_DELAY-1:1], cut_i};
  end

  // part A detection, stages 1 to 3
  logic                                       detect_valid;
  logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] detect_dphi;
  logic [NUM_POL-1:0][LANES-1:0]              detect_usable;
  logic                                       detect_first;
  logic                                       detect_cut;
  logic                                       detect_close;
  logic [        5:0]                         detect_close_lane;
  logic [        5:0]                         detect_open_lane;
  logic                                       detect_found;
  logic [  LANES-1:0]                         detect_earliest;
  logic                                       detect_rate_seed;
  logic [        7:0]                         detect_sync_th;
  logic [       15:0]                         detect_timeout;

  pcr_pream_detect #(
      .LANES(LANES)
  ) u_detect (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_i),
      .zero_i      (zero),
      .sat_i       (sat),
      .open_lane_i (sb_i.burst.open_lane),
      .dphi_i      (dphi_i),
      .first_i     (sb_i.first),
      .cut_i       (cut_q[CUT_DELAY]),
      .close_i     (sb_i.burst.gate_close),
      .close_lane_i(sb_i.burst.gate_close_lane),
      .threshold_i (sb_i.settings.preamble_th),
      .rate_seed_i (sb_i.settings.rate_seed),
      .sync_th_i   (sb_i.settings.sync_th),
      .timeout_i   (sb_i.settings.sync_timeout),
      .valid_o     (detect_valid),
      .dphi_o      (detect_dphi),
      .usable_o    (detect_usable),
      .first_o     (detect_first),
      .cut_o       (detect_cut),
      .close_o     (detect_close),
      .close_lane_o(detect_close_lane),
      .open_lane_o (detect_open_lane),
      .found_o     (detect_found),
      .earliest_o  (detect_earliest),
      .rate_seed_o (detect_rate_seed),
      .sync_th_o   (detect_sync_th),
      .timeout_o   (detect_timeout)
  );

  // steps, the 64-symbol mean and the sync offset, stages 4 to 7
  logic                                              seed_valid;
  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] seed_dphi;
  logic        [NUM_POL-1:0][LANES-1:0]              seed_usable;
  logic                                              seed_first;
  logic                                              seed_close;
  logic        [        5:0]                         seed_close_lane;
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
  logic                                              fit_rate_seed;
  logic        [        5:0]                         seed_lane;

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
      .cut_i          (detect_cut),
      .close_i        (detect_close),
      .close_lane_i   (detect_close_lane),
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
      .close_o        (seed_close),
      .close_lane_o   (seed_close_lane),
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
      .fit_rate_seed_o(fit_rate_seed),
      .seed_lane_o    (seed_lane)
  );

  // sync search and timeout, stages 7 and 8
  burst_sb_t       sync_event;
  logic            sync_stop;
  logic      [5:0] sync_stop_lane;

  pcr_pream_sync #(
      .LANES(LANES),
      .POS_W(POS_W)
  ) u_sync (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (seed_valid),
      .dphi_i      (seed_dphi),
      .usable_i    (seed_usable),
      .first_i     (seed_first),
      .close_i     (seed_close),
      .close_lane_i(seed_close_lane),
      .detected_i  (seed_detected),
      .pos_i       (seed_pos),
      .offset_i    (seed_offset),
      .sync_th_i   (seed_sync_th),
      .timeout_i   (seed_timeout),
      .event_o     (sync_event),
      .stop_o      (sync_stop),
      .stop_lane_o (sync_stop_lane)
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
  logic [FIT_LAT-1:5][5:0]         seed_lane_line_q;
  logic [FIT_LAT:8][W_W-1:0]       w_sync_line_q;
  burst_sb_t                       sync_event9_q;
  logic                            stop9_q;
  logic                            early_stop9_q;

  // stage 9: an end of the search on a lane before e in the seed beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_line_q  <= '0;
      sync_event9_q <= '0;
      stop9_q       <= 1'b0;
      early_stop9_q <= 1'b0;
    end else begin
      valid_line_q  <= {valid_line_q[FIT_LAT-1:5], fit_valid};
      sync_event9_q <= sync_event;
      stop9_q       <= sync_stop;
      early_stop9_q <= sync_stop && sync_stop_lane < seed_lane_line_q[FIT_LAT-1];
    end
  end

  always_ff @(posedge clk_i) begin
    first_line_q     <= {first_line_q[FIT_LAT-1:5], fit_first};
    rate_seed_line_q <= {rate_seed_line_q[FIT_LAT-1:5], fit_rate_seed};
    seed_lane_line_q <= {seed_lane_line_q[FIT_LAT-2:5], seed_lane};
    w_sync_line_q    <= {w_sync_line_q[FIT_LAT-1:8], w_sync};
  end

  // A seed is dropped when the search of its burst ended without sync in an earlier beat, or on a
  // lane before e in its own beat.
  logic stopped_q;
  logic stopped_before;
  logic seed_kept;

  assign stopped_before = stopped_q && !first_line_q[FIT_LAT];
  assign seed_kept = fit_seed && !stopped_before && !early_stop9_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else if (valid_line_q[FIT_LAT]) begin
      stopped_q <= stopped_before || stop9_q;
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
  `PCR_ASSERT(stop_on_beat_a, stop9_q |-> valid_line_q[FIT_LAT])
  `PCR_ASSERT_KNOWN(cut_known_a, cut_i)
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
