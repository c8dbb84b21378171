`include "pcr_assert.svh"

module pcr_top
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter bit          BURST = 1'b0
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

  // the netlist is built for one size and one build, named by the file list
  if (LANES != `PCR_TB_LANES || BURST != `PCR_GATE_BURST) begin : g_bad_build
    $error("netlist of LANES %0d BURST %0d, testbench asks for LANES %0d BURST %0d",
           `PCR_TB_LANES, `PCR_GATE_BURST, LANES, BURST);
  end

  pcr_top_netlist u_netlist (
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

  // control outputs known from the first edge after reset
  logic [LANES*7+5:0] control;
  assign control = {m_tvalid_o, m_tlast_o, m_tkeep_o, m_tuser_o, pready_o, pslverr_o, irq_o};

  `PCR_ASSERT_KNOWN(ControlKnown, control)

  // the check must have run, or an X start that never left reset would pass
  longint unsigned checked_edges = 0;
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) checked_edges <= checked_edges + 1;
  end

  final begin
    if (checked_edges == 0) $error("no clock edge out of reset, so the outputs were never checked");
    else $display("control outputs known on %0d edges out of reset", checked_edges);
  end

endmodule
