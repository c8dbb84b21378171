module pcr_isolation_cfo_check
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          valid_i,
    input sideband_t                     sb_i,
    input logic        [     W_W-1:0]    w_i,
    input logic        [     W_W-1:0]    w_applied_i,
    input logic        [RAMP_RATE_W-1:0] u_i,
    input logic        [  RAMP_W-1:0]    ramp_now,
    input logic        [  RAMP_W-1:0]    ramp_next,
    input logic signed [     W_W-1:0]    range_ref,
    input logic signed [     W_W-1:0]    w_est_o
);

  // on a first beat the lanes and the next ramp value start from B = 0
  logic [RAMP_W-1:0] ramp_start;
  logic signed [W_W-1:0] range_start;
  logic start_clear;

  always_comb begin
    ramp_start = {{(RAMP_W - RAMP_RATE_W) {u_i[RAMP_RATE_W-1]}}, u_i} << 6;
    for (int lane = 0; lane < LANES; lane++) ramp_start += RAMP_W'(w_i);
  end

  assign range_start = sb_i.burst.seed ? sb_i.burst.w_seed : sb_i.settings.init_offset;
  assign start_clear = ramp_now == '0 && ramp_next == ramp_start && range_ref == range_start;

  // W_EST takes w of a first beat whether or not a burst has started since reset
  logic start_seen_q;
  logic [W_W-1:0] w_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_seen_q <= 1'b0;
    else start_seen_q <= valid_i && sb_i.first;
  end

  always_ff @(posedge clk_i) w_seen_q <= w_applied_i;

  // formal form, one expression per clock
  cfo_start_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && sb_i.first) || start_clear);
  cfo_estimate_follows :
  assert property (@(posedge clk_i) !rst_ni || !start_seen_q || w_est_o == w_seen_q);

  cfo_start_reached :
  cover property (@(posedge clk_i) rst_ni && start_seen_q && w_seen_q != '0);

`ifndef FORMAL
  // concurrent form
  CfoStartClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && sb_i.first |-> start_clear);
  CfoEstimateFollows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && sb_i.first |=> w_est_o == $past(w_applied_i));
`endif

endmodule
