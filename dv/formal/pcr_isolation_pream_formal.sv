module pcr_isolation_pream_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned POS_W = 18
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              detect_valid_i,
    input logic        [NUM_POL-1:0][LANES-1:0]              zero_i,
    input logic        [NUM_POL-1:0][LANES-1:0]              sat_i,
    input logic        [        5:0]                         open_lane_i,
    input logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] detect_dphi_i,
    input logic                                              detect_first_i,
    input logic                                              detect_cut_i,
    input logic                                              detect_close_i,
    input logic        [        5:0]                         detect_close_lane_i,
    input logic        [        7:0]                         threshold_i,
    input logic                                              rate_seed_i,
    input logic        [        7:0]                         sync_th_i,
    input logic        [       15:0]                         timeout_i,
    input logic                                              sync_valid_i,
    input logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] sync_dphi_i,
    input logic        [NUM_POL-1:0][LANES-1:0]              sync_usable_i,
    input logic                                              sync_first_i,
    input logic                                              sync_close_i,
    input logic        [        5:0]                         sync_close_lane_i,
    input logic                                              detected_i,
    input logic signed [  POS_W-1:0]                         pos_i,
    input logic        [PHASE_W-1:0]                         offset_i
);

  // the detector and the sync search each take free inputs, so the seed and the fit between
  // them, which hold no state of their own into the search, are left out
  logic                                       valid;
  logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi;
  logic [NUM_POL-1:0][LANES-1:0]              usable;
  logic                                       first;
  logic                                       cut;
  logic                                       close;
  logic [        5:0]                         close_lane;
  logic [        5:0]                         open_lane;
  logic                                       found;
  logic [  LANES-1:0]                         earliest;
  logic                                       rate_seed;
  logic [        7:0]                         sync_th;
  logic [       15:0]                         timeout;
  burst_sb_t                                  event_sb;
  logic                                       stop;
  logic [        5:0]                         stop_lane;

  pcr_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // the cut of a run comes in a slot without a beat
  cut_between_beats :
  assume property (@(posedge clk_i) !rst_ni || !(detect_cut_i && detect_valid_i));

  pcr_pream_detect #(
      .LANES(LANES)
  ) u_detect (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (detect_valid_i),
      .zero_i      (zero_i),
      .sat_i       (sat_i),
      .open_lane_i (open_lane_i),
      .dphi_i      (detect_dphi_i),
      .first_i     (detect_first_i),
      .cut_i       (detect_cut_i),
      .close_i     (detect_close_i),
      .close_lane_i(detect_close_lane_i),
      .threshold_i (threshold_i),
      .rate_seed_i (rate_seed_i),
      .sync_th_i   (sync_th_i),
      .timeout_i   (timeout_i),
      .valid_o     (valid),
      .dphi_o      (dphi),
      .usable_o    (usable),
      .first_o     (first),
      .cut_o       (cut),
      .close_o     (close),
      .close_lane_o(close_lane),
      .open_lane_o (open_lane),
      .found_o     (found),
      .earliest_o  (earliest),
      .rate_seed_o (rate_seed),
      .sync_th_o   (sync_th),
      .timeout_o   (timeout)
  );

  pcr_pream_sync #(
      .LANES(LANES),
      .POS_W(POS_W)
  ) u_sync (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (sync_valid_i),
      .dphi_i      (sync_dphi_i),
      .usable_i    (sync_usable_i),
      .first_i     (sync_first_i),
      .close_i     (sync_close_i),
      .close_lane_i(sync_close_lane_i),
      .detected_i  (detected_i),
      .pos_i       (pos_i),
      .offset_i    (offset_i),
      .sync_th_i   (sync_th_i),
      .timeout_i   (timeout_i),
      .event_o     (event_sb),
      .stop_o      (stop),
      .stop_lane_o (stop_lane)
  );

endmodule
