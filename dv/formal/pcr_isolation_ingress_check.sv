module pcr_isolation_ingress_check
  import pcr_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      start_i,
    input logic [7:0] beat_sat_i,
    input settings_t beat_settings_i,
    input logic      sb_valid_i,
    input sideband_t sb_i
);

  // the burst settings and saturation count as the opening beat alone gives them, the lane
  // alignment coming from the run
  logic      start_q;
  logic [7:0] sat_q;
  settings_t settings_q;
  settings_t expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_q <= 1'b0;
    else start_q <= start_i;
  end

  always_ff @(posedge clk_i) begin
    sat_q <= beat_sat_i;
    settings_q <= beat_settings_i;
  end

  always_comb begin
    expected = settings_q;
    expected.delay0 = sb_i.settings.delay0;
    expected.delay1 = sb_i.settings.delay1;
  end

  // formal form, one expression per clock
  start_clear :
  assert property (@(posedge clk_i) !rst_ni || !(sb_valid_i && sb_i.first)
      || start_q && sb_i.burst.sat_count == 16'(sat_q) && sb_i.settings == expected);

  start_reached :
  cover property (@(posedge clk_i) rst_ni && sb_valid_i && sb_i.first && sat_q != '0);

`ifndef FORMAL
  // concurrent form
  StartClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sb_valid_i && sb_i.first |-> $past(start_i) && sb_i.burst.sat_count == 16'($past(beat_sat_i))
      && sb_i.settings == expected);
`endif

endmodule
