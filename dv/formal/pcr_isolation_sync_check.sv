module pcr_isolation_sync_check
  import pcr_pkg::*;
#(
    parameter int unsigned LANES   = 48,
    parameter int unsigned HISTORY = 63
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      valid_i,
    input logic                                      first_i,
    input logic [NUM_POL-1:0][HISTORY+LANES-1:0]     one_span_i,
    input logic [NUM_POL-1:0][HISTORY+LANES-1:0]     three_span_i,
    input logic                                      valid7_i,
    input logic                                      first7_i,
    input logic                                      done_i
);

  // the sync correlator sees no quadrant steps ahead of a first beat, and the search is open
  logic history_clear;

  always_comb begin
    history_clear = 1'b1;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      if (one_span_i[pol][HISTORY-1:0] != '0 || three_span_i[pol][HISTORY-1:0] != '0) begin
        history_clear = 1'b0;
      end
    end
  end

  // formal form, one expression per clock
  sync_history_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && first_i) || history_clear);
  sync_search_open :
  assert property (@(posedge clk_i) !rst_ni || !(valid7_i && first7_i) || !done_i);

  sync_start_reached :
  cover property (@(posedge clk_i) rst_ni && valid7_i && first7_i);

`ifndef FORMAL
  // concurrent form
  SyncHistoryClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && first_i |-> history_clear);
  SyncSearchOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid7_i && first7_i |-> !done_i);
`endif

endmodule
