module pcr_isolation_anchor_check
  import pcr_pkg::*;
#(
    parameter int unsigned HISTORY_W = 16
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 valid_i,
    input logic                 first_i,
    input logic [HISTORY_W-1:0] history_window,
    input logic                 valid_q,
    input logic                 first_q,
    input logic [  PHASE_W-1:0] anchor_start
);

  // formal form, one expression per clock
  anchor_window_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && first_i) || history_window == '0);
  anchor_start_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_q && first_q) || anchor_start == '0);

  anchor_start_reached :
  cover property (@(posedge clk_i) rst_ni && valid_q && first_q);

`ifndef FORMAL
  // concurrent form
  AnchorWindowClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && first_i |-> history_window == '0);
  AnchorStartClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q && first_q |-> anchor_start == '0);
`endif

endmodule
