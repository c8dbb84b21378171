module pcr_top_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter bit          BURST = 1'b0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  s_tvalid_i,
    input logic [  LANES*40-1:0] s_tdata_i,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic [           2:0] pprot_i
);

  logic                  m_tvalid;
  logic [   LANES*8-1:0] m_tdata;
  logic [     LANES-1:0] m_tkeep;
  logic [     LANES*6:0] m_tuser;
  logic                  m_tlast;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;
  logic                  irq;

  pcr_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  pcr_apb_assume u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pready_o (pready)
  );

  pcr_top #(
      .LANES(LANES),
      .BURST(BURST)
  ) u_top (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .s_tvalid_i(s_tvalid_i),
      .s_tdata_i (s_tdata_i),
      .m_tvalid_o(m_tvalid),
      .m_tdata_o (m_tdata),
      .m_tkeep_o (m_tkeep),
      .m_tuser_o (m_tuser),
      .m_tlast_o (m_tlast),
      .psel_i    (psel_i),
      .penable_i (penable_i),
      .pwrite_i  (pwrite_i),
      .paddr_i   (paddr_i),
      .pwdata_i  (pwdata_i),
      .pstrb_i   (pstrb_i),
      .pprot_i   (pprot_i),
      .pready_o  (pready),
      .prdata_o  (prdata),
      .pslverr_o (pslverr),
      .irq_o     (irq)
  );

endmodule
