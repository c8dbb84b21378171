module pcr_isolation_seed_check
  import pcr_pkg::*;
#(
    parameter int unsigned LANES     = 48,
    parameter int unsigned PARTS     = 2,
    parameter int unsigned PART_W    = 1,
    parameter int unsigned BEAT_W    = 3,
    parameter int unsigned LANE_W    = 7,
    parameter int unsigned ACC_W     = 18,
    parameter int unsigned SUM_WORDS = 6
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                valid_i,
    input logic                                first_i,
    input logic                                cut_i,
    input logic [          5:0]                open_lane_i,
    input logic                                found_i,
    input logic [        LANES-1:0]            earliest_i,
    input logic [       BEAT_W-1:0]            beat_i,
    input logic [       BEAT_W-1:0]            anchor_beat_i,
    input logic [       LANE_W-1:0]            anchor_lane_i,
    input logic                                at_anchor_i,
    input logic                                turn_i,
    input logic [       PART_W-1:0]            part_i,
    input logic                                detected_i,
    input logic                                seed_pending_i,
    input logic                                mean_done_i,
    input logic                                fit_done_i,
    input logic                                seed_i,
    input logic [          5:0]                seed_lane_i,
    input logic                                detected_held_i,
    input logic                                pending_held_i,
    input logic                                valid5_i,
    input logic                                found5_i,
    input logic [    SUM_WORDS-1:0][ACC_W-1:0] mean_words5_i,
    input logic [        ACC_W-1:0]            mean_sum_i,
    input logic [        ACC_W-1:0]            mean_carry_i
);

  localparam int unsigned FIT_START = 32;
  localparam int unsigned COUNT_END = 128 / LANES + 4;
  localparam int unsigned COUNT_W = $clog2(COUNT_END + 1);
  localparam int unsigned WINDOW = 64;
  localparam int unsigned SINCE_END = WINDOW / LANES + 2;
  localparam int unsigned SINCE_W = $clog2(SINCE_END + 1);

  // beats since the burst start and the anchor of the burst, kept apart from the design
  logic                 started_q;
  logic [  COUNT_W-1:0] count_q;
  logic [  COUNT_W-1:0] anchor_count_q;
  logic [          6:0] anchor_position_q;
  logic                 found_seen_q;
  logic [  COUNT_W-1:0] count;
  logic [  COUNT_W-1:0] anchor_count;
  logic [          6:0] anchor_position;
  logic                 found_seen;

  assign count = first_i ? '0 : count_q;
  assign anchor_position = first_i ? 7'(open_lane_i) + 7'(FIT_START % LANES) : anchor_position_q;
  assign anchor_count = first_i ? COUNT_W'(FIT_START / LANES + int'(anchor_position) / LANES) :
      anchor_count_q;
  assign found_seen = !first_i && found_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q         <= 1'b0;
      count_q           <= '0;
      anchor_count_q    <= '0;
      anchor_position_q <= '0;
      found_seen_q      <= 1'b0;
    end else if (valid_i) begin
      started_q         <= started_q || first_i;
      count_q           <= count == COUNT_W'(COUNT_END) ? count : count + COUNT_W'(1);
      anchor_count_q    <= anchor_count;
      anchor_position_q <= anchor_position;
      found_seen_q      <= found_i || found_seen;
    end
  end

`ifndef FORMAL
  // Beats since the detection and the lane of kd, for the lane of e = max(kd + 64, g + 128). The
  // check runs in simulation only, because the prover has to relate this count to the 18 bit
  // position of the design and had not done so after 11 minutes.
  logic [SINCE_W-1:0] since_q;
  logic [        6:0] found_lane_q;
  logic [SINCE_W-1:0] since;
  logic [        6:0] found_lane;
  logic [        6:0] mean_position;
  logic [        6:0] mean_lane;
  logic [        6:0] fit_lane;
  logic               mean_end_here;
  logic               fit_end_here;
  logic [        6:0] expected_lane;

  always_comb begin
    found_lane = found_lane_q;
    if (found_i) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (earliest_i[lane]) found_lane = 7'(lane);
      end
    end
  end

  assign since = found_i ? '0 : since_q;
  assign mean_position = found_lane + 7'(WINDOW % LANES);
  assign mean_lane = mean_position >= 7'(LANES) ? mean_position - 7'(LANES) : mean_position;
  assign fit_lane = 7'(int'(anchor_position) % LANES);
  assign mean_end_here = (found_i || found_seen) &&
      since == SINCE_W'(WINDOW / LANES + int'(mean_position >= 7'(LANES)));
  assign fit_end_here = (started_q || first_i) && count == anchor_count + COUNT_W'(PARTS);
  assign expected_lane = mean_end_here && (!fit_end_here || mean_lane > fit_lane) ? mean_lane :
      fit_lane;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q      <= '0;
      found_lane_q <= '0;
    end else if (valid_i) begin
      since_q      <= since == SINCE_W'(SINCE_END) ? since : since + SINCE_W'(1);
      found_lane_q <= found_lane;
    end
  end

  logic lane_current;

  assign lane_current = !seed_i || ((mean_end_here || fit_end_here) &&
      7'(seed_lane_i) == expected_lane);
`endif

  // the first beat after the cut of a run finds the detection and the pending seed cleared
  logic cut_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cut_seen_q <= 1'b0;
    else if (cut_i) cut_seen_q <= 1'b1;
    else if (valid_i) cut_seen_q <= 1'b0;
  end

  logic cut_clear;

  assign cut_clear = !cut_seen_q || (!detected_held_i && !pending_held_i);

  // a first beat starts from its own values only
  logic start_clear;
  logic anchor_current;
  logic turn_current;
  logic detection_current;
  logic seed_current;

  assign start_clear = beat_i == '0 && anchor_beat_i == BEAT_W'(anchor_count) &&
      detected_i == found_i && seed_pending_i == found_i && !mean_done_i && !fit_done_i &&
      !turn_i;
  assign anchor_current = anchor_lane_i == LANE_W'(int'(anchor_position) % LANES);
  assign turn_current = turn_i == ((started_q || first_i) && count > anchor_count &&
      count <= anchor_count + COUNT_W'(PARTS)) &&
      (!(started_q || first_i) || at_anchor_i == (count == anchor_count)) &&
      (!turn_i || part_i == PART_W'(count - anchor_count - COUNT_W'(1)));
  assign detection_current = !(detected_i || seed_pending_i || mean_done_i) ||
      found_i || found_seen;
  assign seed_current = !seed_i || (count >= anchor_count + COUNT_W'(PARTS) && !first_i &&
      (found_i || found_seen));

  // the window sum restarts on the detection beat, with the same adder as reference
  logic [ACC_W-1:0] start_sum;
  logic [ACC_W-1:0] start_carry;
  logic [ACC_W-1:0] start_sum_q;
  logic [ACC_W-1:0] start_carry_q;
  logic             restart_check_q;

  pcr_cfo_csa #(
      .OPERANDS(SUM_WORDS + 2),
      .WIDTH   (ACC_W)
  ) u_mean_start (
      .operand_i({mean_words5_i, ACC_W'(0), ACC_W'(0)}),
      .sum_o    (start_sum),
      .carry_o  (start_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_check_q <= 1'b0;
      start_sum_q     <= '0;
      start_carry_q   <= '0;
    end else begin
      restart_check_q <= valid5_i && found5_i;
      start_sum_q     <= start_sum;
      start_carry_q   <= start_carry;
    end
  end

  logic mean_restart;

  assign mean_restart = mean_sum_i == start_sum_q && mean_carry_i == start_carry_q;

  // formal form, one expression per clock
  seed_start_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && first_i) || start_clear);
  seed_anchor_current :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && started_q) || anchor_current);
  seed_turn_current :
  assert property (@(posedge clk_i) !rst_ni || !valid_i || turn_current);
  seed_detection_current :
  assert property (@(posedge clk_i) !rst_ni || !valid_i || detection_current);
  seed_event_current :
  assert property (@(posedge clk_i) !rst_ni || !valid_i || seed_current);
  seed_mean_restart :
  assert property (@(posedge clk_i) !rst_ni || !restart_check_q || mean_restart);
  seed_cut_clear :
  assert property (@(posedge clk_i) !rst_ni || !valid_i || cut_clear);

  seed_start_reached :
  cover property (@(posedge clk_i) rst_ni && valid_i && first_i && !found_i);
  seed_event_reached :
  cover property (@(posedge clk_i) rst_ni && valid_i && seed_i);
  seed_restart_reached :
  cover property (@(posedge clk_i) rst_ni && valid_i && first_i && found_seen_q);
  seed_cut_reached :
  cover property (@(posedge clk_i) rst_ni && valid_i && cut_seen_q && found_seen_q);

`ifndef FORMAL
  // concurrent form
  SeedStartClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && first_i |-> start_clear);
  SeedAnchorCurrent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && started_q |-> anchor_current);
  SeedTurnCurrent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> turn_current);
  SeedDetectionCurrent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> detection_current);
  SeedEventCurrent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> seed_current);
  SeedMeanRestart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_check_q |-> mean_restart);
  SeedCutClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && cut_seen_q |-> cut_clear);
  SeedLaneCurrent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && seed_i |-> lane_current);
`endif

endmodule
