module pcr_isolation_seed_event_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            valid_i,
    input polar_t    [NUM_POL-1:0][LANES-1:0]              polar_i,
    input logic      [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    input sideband_t                                       sb_i,
    input logic                                            cut_i
);

  burst_sb_t event_sb;

  pcr_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // the cut reaches the unit's beats after the converters, in a slot without a beat
  logic [LAT_CORDIC:1] cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cut_q <= '0;
    else cut_q <= {cut_q[LAT_CORDIC-1:1], cut_i};
  end

  cut_between_beats :
  assume property (@(posedge clk_i) !rst_ni || !(cut_q[LAT_CORDIC] && valid_i));

  pcr_pream #(
      .LANES(LANES)
  ) u_pream (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .polar_i(polar_i),
      .dphi_i (dphi_i),
      .sb_i   (sb_i),
      .cut_i  (cut_i),
      .event_o(event_sb)
  );

endmodule
