module pcr_isolation_refine_check
  import pcr_pkg::*;
#(
    parameter int unsigned TAPS       = 8,
    parameter int unsigned ENTRY_W    = PHASE_W + 3,
    parameter int unsigned USABLE_BIT = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          valid_i,
    input logic                          clear_i,
    input logic [TAPS-1:0][ENTRY_W-1:0]  history_window
);

  // a decided symbol of the burst before is no tap of the first beat
  logic history_clear;

  always_comb begin
    history_clear = 1'b1;
    for (int tap = 0; tap < TAPS; tap++) begin
      if (history_window[tap][USABLE_BIT]) history_clear = 1'b0;
    end
  end

  // formal form, one expression per clock
  refine_window_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && clear_i) || history_clear);

  refine_start_reached :
  cover property (@(posedge clk_i) rst_ni && valid_i && clear_i);

`ifndef FORMAL
  // concurrent form
  RefineWindowClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && clear_i |-> history_clear);
`endif

endmodule
