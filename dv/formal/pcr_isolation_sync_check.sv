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
    input logic                                      close7_i,
    input logic                                      done_i,
    input logic                                      sync_i,
    input logic                                      nosync_i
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

  // after a gate close the search gives no event up to the next burst start
  logic closed_q;
  logic event_after;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) closed_q <= 1'b0;
    else if (valid7_i) closed_q <= (closed_q && !first7_i) || close7_i;
  end

  assign event_after = closed_q && !first7_i && (sync_i || nosync_i);

  // formal form, one expression per clock
  sync_history_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && first_i) || history_clear);
  sync_search_open :
  assert property (@(posedge clk_i) !rst_ni || !(valid7_i && first7_i) || !done_i);

  sync_close_quiet :
  assert property (@(posedge clk_i) !rst_ni || !valid7_i || !event_after);

  sync_start_reached :
  cover property (@(posedge clk_i) rst_ni && valid7_i && first7_i);

`ifndef FORMAL
  // concurrent form
  SyncHistoryClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && first_i |-> history_clear);
  SyncSearchOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid7_i && first7_i |-> !done_i);
  SyncCloseQuiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid7_i && closed_q && !first7_i |-> !sync_i && !nosync_i);
`endif

endmodule
