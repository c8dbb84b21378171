module pcr_cfo_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter bit          BURST = 1'b1
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            valid_i,
    input polar_t    [NUM_POL-1:0][LANES-1:0]              polar_i,
    input logic      [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    input sideband_t                                       sb_i
);

  logic                                 valid;
  polar_t      [NUM_POL-1:0][LANES-1:0] polar;
  sideband_t                            sb;
  logic signed [    W_W-1:0]            w_est;

  pcr_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // valid is low in reset, as it is behind the reset valid registers upstream
  valid_in_reset :
  assume property (@(posedge clk_i) rst_ni || !valid_i);

  pcr_cfo #(
      .LANES(LANES),
      .BURST(BURST)
  ) u_cfo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .polar_i(polar_i),
      .dphi_i (dphi_i),
      .sb_i   (sb_i),
      .valid_o(valid),
      .polar_o(polar),
      .sb_o   (sb),
      .w_est_o(w_est)
  );

  // induction lemma: the ramp copy of the lane trees is loaded with the ramp register
  ramp_copy_lemma :
  assert property (@(posedge clk_i) !rst_ni || u_cfo.ramp_lanes_q == u_cfo.ramp_q);

endmodule
