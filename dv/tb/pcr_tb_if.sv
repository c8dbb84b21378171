// a gate-level run sets PCR_TB_LANES to the size of its netlist
interface pcr_tb_if #(
`ifdef PCR_TB_LANES
    parameter int unsigned LANES = `PCR_TB_LANES
`else
    parameter int unsigned LANES = 48
`endif
) (
    input logic clk
);

  logic                rst_n;

  logic                s_tvalid;
  logic [LANES*40-1:0] s_tdata;
  logic                m_tvalid;
  logic [ LANES*8-1:0] m_tdata;
  logic [   LANES-1:0] m_tkeep;
  logic [   LANES*6:0] m_tuser;
  logic                m_tlast;

  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [        11:0] paddr;
  logic [        31:0] pwdata;
  logic [         3:0] pstrb;
  logic [         2:0] pprot;
  logic                pready;
  logic [        31:0] prdata;
  logic                pslverr;
  logic                irq;

endinterface
