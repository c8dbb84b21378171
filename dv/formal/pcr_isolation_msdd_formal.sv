module pcr_isolation_msdd_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  valid_i,
    input polar_t    [LANES-1:0] polar_i,
    input sideband_t             sb_i
);

  logic                  valid;
  polar_t    [LANES-1:0] polar;
  sideband_t             sb;

  pcr_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  pcr_msdd #(
      .LANES(LANES)
  ) u_msdd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .polar_i(polar_i),
      .sb_i   (sb_i),
      .valid_o(valid),
      .polar_o(polar),
      .sb_o   (sb)
  );

endmodule
