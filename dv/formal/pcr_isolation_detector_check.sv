module pcr_isolation_detector_check
  import pcr_pkg::*;
#(
    parameter int unsigned LANES   = 48,
    parameter int unsigned LOOPS   = 2,
    parameter int unsigned GEAR_W  = 16,
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned GEARS   = 15
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 valid_i,
    input logic                                 first_i,
    input logic                                 restart_i,
    input logic [NUM_POL-1:0][LANES-1:0]        diagonal_pair,
    input logic [NUM_POL-1:0][LANES-1:0]        middle_pair,
    input logic [  LOOPS-1:0][ GEAR_W-1:0]      gear_len_i,
    input logic [ GEAR_W-1:0]                   beat_index,
    input logic [  LOOPS-1:0][COUNT_W-1:0]      gear
);

  // on a first beat lane 0 pairs with nothing, and both loops start in their first gear
  logic lane0_clear;
  logic gear_clear;

  always_comb begin
    lane0_clear = 1'b1;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      if (diagonal_pair[pol][0] || middle_pair[pol][0]) lane0_clear = 1'b0;
    end
    gear_clear = 1'b1;
    for (int loop = 0; loop < LOOPS; loop++) begin
      if (gear[loop] != (gear_len_i[loop] == '0 ? COUNT_W'(GEARS) : '0)) gear_clear = 1'b0;
    end
  end

  // formal form, one expression per clock
  detector_lane0_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && first_i) || lane0_clear);
  detector_gear_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && first_i) || gear_clear);
  detector_beat_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && restart_i) || beat_index == '0);

  detector_start_reached :
  cover property (@(posedge clk_i) rst_ni && valid_i && first_i && beat_index == '0
                  && gear_len_i[0] != '0);

`ifndef FORMAL
  // concurrent form
  DetectorLane0Clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && first_i |-> lane0_clear);
  DetectorGearClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && first_i |-> gear_clear);
  DetectorBeatClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && restart_i |-> beat_index == '0);
`endif

endmodule
