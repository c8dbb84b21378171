module pcr_isolation_ingress_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    s_tvalid_i,
    input logic      [LANES*40-1:0]                s_tdata_i,
    input logic                                    enable_i,
    input settings_t                               settings_i,
    input gate_t                                   gate_i,
    input logic                                    dd_valid_i,
    input logic      [NUM_POL-1:0][SAMPLE_W-1:0]   dd_sample_i,
    input logic      [NUM_POL-1:0]                 dd_present_i
);

  logic                                   active;
  logic                                   draining;
  logic                                   gate;
  logic                                   burst_start;
  logic                                   count_valid;
  logic      [                 7:0]       sat_count;
  logic      [                 7:0]       zero_count;
  logic                                   valid;
  sample_t   [         NUM_POL-1:0][LANES-1:0] sample;
  logic      [         NUM_POL-1:0][LANES-1:0] sat;
  logic                                   sb_valid;
  sideband_t                              sb;
  logic                                   cut;

  pcr_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  pcr_ingress #(
      .LANES(LANES),
      .BURST(1'b1)
  ) u_ingress (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .s_tvalid_i   (s_tvalid_i),
      .s_tdata_i    (s_tdata_i),
      .enable_i     (enable_i),
      .settings_i   (settings_i),
      .gate_i       (gate_i),
      .active_o     (active),
      .draining_o   (draining),
      .gate_o       (gate),
      .burst_start_o(burst_start),
      .count_valid_o(count_valid),
      .sat_count_o  (sat_count),
      .zero_count_o (zero_count),
      .valid_o      (valid),
      .sample_o     (sample),
      .sat_o        (sat),
      .sb_valid_o   (sb_valid),
      .sb_o         (sb),
      .cut_o        (cut),
      .dd_valid_i   (dd_valid_i),
      .dd_sample_i  (dd_sample_i),
      .dd_present_i (dd_present_i)
  );

endmodule
