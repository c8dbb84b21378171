module pcr_top_burst
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  s_tvalid_i,
    input  logic [  LANES*40-1:0] s_tdata_i,
    output logic                  m_tvalid_o,
    output logic [   LANES*8-1:0] m_tdata_o,
    output logic [     LANES-1:0] m_tkeep_o,
    output logic [     LANES*6:0] m_tuser_o,
    output logic                  m_tlast_o,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,
    output logic                  irq_o
);

  // the synthesis lint and synthesis take no parameter, so this wrapper fixes the burst build
  pcr_top #(
      .LANES(LANES),
      .BURST(1'b1)
  ) u_top (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .s_tvalid_i(s_tvalid_i),
      .s_tdata_i (s_tdata_i),
      .m_tvalid_o(m_tvalid_o),
      .m_tdata_o (m_tdata_o),
      .m_tkeep_o (m_tkeep_o),
      .m_tuser_o (m_tuser_o),
      .m_tlast_o (m_tlast_o),
      .psel_i    (psel_i),
      .penable_i (penable_i),
      .pwrite_i  (pwrite_i),
      .paddr_i   (paddr_i),
      .pwdata_i  (pwdata_i),
      .pstrb_i   (pstrb_i),
      .pprot_i   (pprot_i),
      .pready_o  (pready_o),
      .prdata_o  (prdata_o),
      .pslverr_o (pslverr_o),
      .irq_o     (irq_o)
  );

endmodule
