module pcr_msdd_harness
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  polar_t    [LANES-1:0] polar_i,
    input  sideband_t             sb_i,
    output logic                  valid_o,
    output polar_t    [LANES-1:0] polar_o,
    output sideband_t             sb_o
);

  // the ingress opens the first run after a reset with a first beat
  logic      started_q;
  sideband_t sb;

  always_comb begin
    sb = sb_i;
    sb.first = sb_i.first || !started_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (valid_i) begin
      started_q <= 1'b1;
    end
  end

  pcr_msdd #(
      .LANES(LANES)
  ) u_msdd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .polar_i(polar_i),
      .sb_i   (sb),
      .valid_o(valid_o),
      .polar_o(polar_o),
      .sb_o   (sb_o)
  );

endmodule
