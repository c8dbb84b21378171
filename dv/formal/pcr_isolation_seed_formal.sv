module pcr_isolation_seed_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned POS_W = 18
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       valid_i,
    input logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    input logic [NUM_POL-1:0][LANES-1:0]              usable_i,
    input logic                                       first_i,
    input logic                                       cut_i,
    input logic                                       close_i,
    input logic [        5:0]                         close_lane_i,
    input logic [        5:0]                         open_lane_i,
    input logic                                       found_i,
    input logic [  LANES-1:0]                         earliest_i,
    input logic                                       rate_seed_i,
    input logic [        7:0]                         sync_th_i,
    input logic [       15:0]                         timeout_i
);

  localparam int unsigned STEP_W = PHASE_W + 1;
  localparam int unsigned PARTS = 96 / LANES;
  localparam int unsigned PART_W = PARTS > 1 ? $clog2(PARTS) : 1;
  localparam int unsigned ROTATE_W = $clog2(LANES + 1);

  pcr_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // the detector gives one earliest lane with a detection and an opening lane inside the beat
  logic one_earliest;

  assign one_earliest = earliest_i != '0 && (earliest_i & (earliest_i - LANES'(1))) == '0;

  input_legal :
  assume property (@(posedge clk_i) !valid_i || ((!found_i || one_earliest) &&
                                                 open_lane_i < 6'(LANES)));

  // the cut of a run comes in a slot without a beat
  cut_between_beats :
  assume property (@(posedge clk_i) !rst_ni || !(cut_i && valid_i));

  // as the detector gives it, a detection comes at most once in a burst and never after a cut
  logic armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) armed_q <= 1'b0;
    else if (cut_i) armed_q <= 1'b0;
    else if (valid_i) armed_q <= (first_i || armed_q) && !found_i;
  end

  found_once :
  assume property (@(posedge clk_i) !rst_ni || !(valid_i && found_i) || first_i || armed_q);

  // seed and fit wired as in the preamble unit, with the detector's outputs free
  logic                                              valid;
  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi;
  logic        [NUM_POL-1:0][LANES-1:0]              usable;
  logic                                              first;
  logic                                              close;
  logic        [        5:0]                         close_lane;
  logic                                              detected;
  logic signed [  POS_W-1:0]                         pos;
  logic        [PHASE_W-1:0]                         offset;
  logic        [        7:0]                         sync_th;
  logic        [       15:0]                         timeout;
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
  logic                                              seed;
  logic signed [    W_W-1:0]                         w_seed;
  logic signed [ FREQ_W-1:0]                         r_seed;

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
      .valid_i        (valid_i),
      .dphi_i         (dphi_i),
      .usable_i       (usable_i),
      .first_i        (first_i),
      .cut_i          (cut_i),
      .close_i        (close_i),
      .close_lane_i   (close_lane_i),
      .open_lane_i    (open_lane_i),
      .found_i        (found_i),
      .earliest_i     (earliest_i),
      .rate_seed_i    (rate_seed_i),
      .sync_th_i      (sync_th_i),
      .timeout_i      (timeout_i),
      .valid_o        (valid),
      .dphi_o         (dphi),
      .usable_o       (usable),
      .first_o        (first),
      .close_o        (close),
      .close_lane_o   (close_lane),
      .detected_o     (detected),
      .pos_o          (pos),
      .offset_o       (offset),
      .sync_th_o      (sync_th),
      .timeout_o      (timeout),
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
      .seed_o  (seed),
      .w_seed_o(w_seed),
      .r_seed_o(r_seed)
  );

endmodule
