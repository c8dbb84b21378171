module pcr_isolation_envelope_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned EST_W = 10
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        valid_i,
    input logic [NUM_POL-1:0][   LANES-1:0][EST_W-1:0] estimate_i,
    input logic [NUM_POL-1:0][   LANES-1:0]            usable_i,
    input logic [NUM_POL-1:0][   LANES-1:0]            sat_i,
    input logic                                        update_i,
    input logic                                        clear_i,
    input logic                                        burst_i,
    input logic                                        guard_i,
    input logic                                        qpsk_i,
    input logic                                        dd_valid_i,
    input logic [NUM_POL-1:0][SAMPLE_W-1:0]            dd_sample_i,
    input logic [NUM_POL-1:0]                          dd_present_i
);

  localparam int unsigned RETURN = LAT_CORDIC + LAT_DELAY + LAT_CFO + LAT_MSDD + LAT_SLICE
      + LAT_AMP + 1 - LAT_SIDEBAND;

  logic [NUM_POL-1:0][ENV_W-1:0] env;

  pcr_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // every update returns its decided sample RETURN clocks later, and no other sample returns
  sample_return :
  assume property (@(posedge clk_i) !rst_ni
                   || dd_valid_i == u_envelope.u_isolation_check.update_line_q[RETURN]);

  pcr_ingress_envelope #(
      .LANES(LANES),
      .BURST(1'b1),
      .EST_W(EST_W)
  ) u_envelope (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_i),
      .estimate_i  (estimate_i),
      .usable_i    (usable_i),
      .sat_i       (sat_i),
      .update_i    (update_i),
      .clear_i     (clear_i),
      .burst_i     (burst_i),
      .guard_i     (guard_i),
      .qpsk_i      (qpsk_i),
      .dd_valid_i  (dd_valid_i),
      .dd_sample_i (dd_sample_i),
      .dd_present_i(dd_present_i),
      .env_o       (env)
  );

endmodule
