`include "pcr_assert.svh"

module pcr_egress
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter bit          BURST = 1'b0
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             valid_i,
    input  logic      [NUM_POL-1:0][LANES-1:0][NIBBLE_W-1:0] nibble_i,
    input  logic      [NUM_POL-1:0][LANES-1:0][   REL_W-1:0] rel_i,
    input  sideband_t                                        sb_i,
    output logic                                             m_tvalid_o,
    output logic      [LANES*8-1:0]                          m_tdata_o,
    output logic      [  LANES-1:0]                          m_tkeep_o,
    output logic      [  LANES*6:0]                          m_tuser_o,
    output logic                                             m_tlast_o
);

  localparam int unsigned BYTE_W = NUM_POL * NIBBLE_W;
  localparam int unsigned LANE_USER_W = NUM_POL * REL_W;
  localparam int unsigned START_BIT = LANES * LANE_USER_W;

  logic [   LANES*BYTE_W-1:0] tdata_d;
  logic [LANES*LANE_USER_W:0] tuser_d;

  // byte j holds both polarizations of lane j, pol 0 in the low nibble
  always_comb begin
    tdata_d = '0;
    tuser_d = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        tdata_d[BYTE_W*lane+NIBBLE_W*pol+:NIBBLE_W] = nibble_i[pol][lane];
        tuser_d[REL_W*(NUM_POL*lane+pol)+:REL_W] = rel_i[pol][lane];
      end
    end
    tuser_d[START_BIT] = sb_i.first;
  end

  // outputs are zero between beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_tvalid_o <= 1'b0;
      m_tdata_o  <= '0;
      m_tkeep_o  <= '0;
      m_tuser_o  <= '0;
      m_tlast_o  <= 1'b0;
    end else begin
      m_tvalid_o <= valid_i;
      m_tdata_o  <= valid_i ? tdata_d : '0;
      m_tkeep_o  <= valid_i ? '1 : '0;
      m_tuser_o  <= valid_i ? tuser_d : '0;
      m_tlast_o  <= 1'b0;
    end
  end

  logic unused_sideband;
  assign unused_sideband = ^sb_i;

  `PCR_ASSERT_KNOWN(ValidKnown, m_tvalid_o)
  `PCR_ASSERT_KNOWN(BeatKnown, {m_tdata_o, m_tkeep_o, m_tuser_o, m_tlast_o})
  `PCR_ASSERT(IdleIsZero,
              !m_tvalid_o |-> m_tdata_o == '0 && m_tkeep_o == '0 && m_tuser_o == '0 && !m_tlast_o)
  `PCR_ASSERT(KeepAllLanes, !BURST && m_tvalid_o |-> &m_tkeep_o)
  `PCR_ASSERT(NoLast, !m_tlast_o)

endmodule
