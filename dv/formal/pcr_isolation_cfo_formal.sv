module pcr_isolation_cfo_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4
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

  valid_in_reset :
  assume property (@(posedge clk_i) rst_ni || !valid_i);

  pcr_cfo #(
      .LANES(LANES),
      .BURST(1'b1)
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

endmodule
