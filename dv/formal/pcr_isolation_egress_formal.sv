module pcr_isolation_egress_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             valid_i,
    input logic                                             cut_i,
    input logic      [NUM_POL-1:0][LANES-1:0][NIBBLE_W-1:0] nibble_i,
    input logic      [NUM_POL-1:0][LANES-1:0][   REL_W-1:0] rel_i,
    input logic      [NUM_POL-1:0][LANES-1:0]               sat_i,
    input sideband_t                                        sb_i
);

  logic                  m_tvalid;
  logic    [LANES*8-1:0] m_tdata;
  logic    [  LANES-1:0] m_tkeep;
  logic    [  LANES*6:0] m_tuser;
  logic                  m_tlast;
  logic                  report_valid;
  report_t               report;

  pcr_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  pcr_egress #(
      .LANES(LANES),
      .BURST(1'b1)
  ) u_egress (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (valid_i),
      .nibble_i      (nibble_i),
      .rel_i         (rel_i),
      .sat_i         (sat_i),
      .sb_i          (sb_i),
      .cut_i         (cut_i),
      .m_tvalid_o    (m_tvalid),
      .m_tdata_o     (m_tdata),
      .m_tkeep_o     (m_tkeep),
      .m_tuser_o     (m_tuser),
      .m_tlast_o     (m_tlast),
      .report_valid_o(report_valid),
      .report_o      (report)
  );

endmodule
