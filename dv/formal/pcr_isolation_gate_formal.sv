module pcr_isolation_gate_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned EST_W = 10
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      valid_i,
    input logic                                      clear_i,
    input logic                                      restart_i,
    input logic  [NUM_POL-1:0][LANES-1:0][EST_W-1:0] estimate_i,
    input gate_t                                     gate_i
);

  logic       open;
  logic       close;
  logic [5:0] close_lane;
  logic [5:0] open_lane;
  logic       gate_open;

  pcr_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  pcr_ingress_gate #(
      .LANES(LANES),
      .EST_W(EST_W)
  ) u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_i),
      .clear_i     (clear_i),
      .restart_i   (restart_i),
      .estimate_i  (estimate_i),
      .gate_i      (gate_i),
      .open_o      (open),
      .close_o     (close),
      .close_lane_o(close_lane),
      .open_lane_o (open_lane),
      .gate_open_o (gate_open)
  );

endmodule
