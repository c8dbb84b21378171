module pcr_isolation_msdd_check
  import pcr_pkg::*;
#(
    parameter int unsigned LANES    = 48,
    parameter int unsigned TAPS_OUT = 8,
    parameter int unsigned ENTRY_W  = PHASE_W + 1
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 valid_i,
    input logic                                 first_i,
    input logic [            5:0]               open_lane_i,
    input logic [      LANES-1:0]               absent_in,
    input logic                                 valid_last_i,
    input logic                                 first_last_i,
    input logic [   TAPS_OUT-1:0][ENTRY_W-1:0]  history_window
);

  // lanes ahead of the opening lane are no symbols of the burst
  logic ahead_absent;
  logic history_clear;

  always_comb begin
    ahead_absent = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (6'(lane) < open_lane_i && !absent_in[lane]) ahead_absent = 1'b0;
    end
    history_clear = 1'b1;
    for (int tap = 0; tap < TAPS_OUT; tap++) begin
      if (history_window[tap][0]) history_clear = 1'b0;
    end
  end

  // formal form, one expression per clock
  msdd_ahead_absent :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && first_i) || ahead_absent);
  msdd_output_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_last_i && first_last_i) || history_clear);

  msdd_start_reached :
  cover property (@(posedge clk_i) rst_ni && valid_last_i && first_last_i);

`ifndef FORMAL
  // concurrent form
  MsddAheadAbsent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && first_i |-> ahead_absent);
  MsddOutputClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_last_i && first_last_i |-> history_clear);
`endif

endmodule
