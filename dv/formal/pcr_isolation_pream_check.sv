module pcr_isolation_pream_check
  import pcr_pkg::*;
#(
    parameter int unsigned LANES    = 48,
    parameter int unsigned TAIL     = 63,
    parameter int unsigned COUNT_W  = 7,
    parameter int unsigned MARGIN_W = 10
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     valid_i,
    input logic                                     first_i,
    input logic [NUM_POL-1:0][LANES-1:0]            usable_i,
    input logic [NUM_POL-1:0][LANES-1:0]            agree_i,
    input logic                                     valid1_i,
    input logic                                     first1_i,
    input logic                                     close1_i,
    input logic [        5:0]                       close_lane1_i,
    input logic [        7:0]                       threshold1_i,
    input logic [  LANES-1:0][MARGIN_W-1:0]         base_i,
    input logic                                     valid2_i,
    input logic                                     first2_i,
    input logic                                     cut2_i,
    input logic                                     close2_i,
    input logic [        5:0]                       close_lane2_i,
    input logic [       TAIL:1][COUNT_W-1:0]        beat_tail_i,
    input logic                                     search_i,
    input logic                                     found_i,
    input logic [  LANES-1:0]                       earliest_i
);

  // on a first beat the detector reads its carried state as reset leaves it: no step before
  // lane 0, no agreements in the window ahead of the beat, and the search running.
  logic [NUM_POL-1:0] lane0_usable;
  logic [NUM_POL-1:0] lane0_agree;
  logic stage1_clear;
  logic stage2_clear;
  logic stage3_clear;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      lane0_usable[pol] = usable_i[pol][0];
      lane0_agree[pol]  = agree_i[pol][0];
    end
    // lanes after a gate close in the same beat take the largest threshold instead
    stage2_clear = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MARGIN_W-1:0] limit;
      limit = close1_i && lane > int'(close_lane1_i) ? MARGIN_W'((1 << (MARGIN_W - 1)) - 1) :
          MARGIN_W'(threshold1_i);
      if (base_i[lane] != -limit) stage2_clear = 1'b0;
    end
  end

  assign stage1_clear = lane0_usable == '0 && lane0_agree == '0;
  assign stage3_clear = beat_tail_i == '0 && search_i;

  // after a gate close or the cut of a run, nothing is detected up to the next burst start
  logic ended_q;
  logic found_after;
  logic found_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ended_q <= 1'b0;
    else if (cut2_i) ended_q <= 1'b1;
    else if (valid2_i) ended_q <= (ended_q && !first2_i) || close2_i;
  end

  assign found_after = ended_q && !first2_i && found_i;
  assign found_order = !(close2_i && found_i) || (earliest_i >> close_lane2_i) <= LANES'(1);

  // formal form, one expression per clock
  detect_stage1_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && first_i) || stage1_clear);
  detect_stage2_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid1_i && first1_i) || stage2_clear);
  detect_stage3_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid2_i && first2_i) || stage3_clear);

  detect_end_quiet :
  assert property (@(posedge clk_i) !rst_ni || !valid2_i || !found_after);
  detect_close_order :
  assert property (@(posedge clk_i) !rst_ni || !valid2_i || found_order);

  detect_start_reached :
  cover property (@(posedge clk_i) rst_ni && valid2_i && first2_i);
  detect_close_reached :
  cover property (@(posedge clk_i) rst_ni && valid2_i && close2_i && found_i);

`ifndef FORMAL
  // concurrent form
  DetectStage1Clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && first_i |-> stage1_clear);
  DetectStage2Clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid1_i && first1_i |-> stage2_clear);
  DetectStage3Clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid2_i && first2_i |-> stage3_clear);
  DetectEndQuiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid2_i && ended_q && !first2_i |-> !found_i);
  DetectCloseOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid2_i && close2_i |-> found_order);
`endif

endmodule
