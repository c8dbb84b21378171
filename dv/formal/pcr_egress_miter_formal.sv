module pcr_egress_miter_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  join_i,
    input logic      [1:0]                                       valid_i,
    input logic      [1:0]                                       cut_i,
    input logic      [1:0][NUM_POL-1:0][LANES-1:0][NIBBLE_W-1:0] nibble_i,
    input logic      [1:0][NUM_POL-1:0][LANES-1:0][   REL_W-1:0] rel_i,
    input logic      [1:0][NUM_POL-1:0][LANES-1:0]               sat_i,
    input sideband_t [1:0]                                       sb_i
);

  logic    [1:0]              m_tvalid;
  logic    [1:0][LANES*8-1:0] m_tdata;
  logic    [1:0][  LANES-1:0] m_tkeep;
  logic    [1:0][  LANES*6:0] m_tuser;
  logic    [1:0]              m_tlast;
  logic    [1:0]              report_valid;
  report_t [1:0]              report;

  // both copies start from any state and never see a reset
  no_reset :
  assume property (@(posedge clk_i) rst_ni);

  // the copies share every input from a burst-start beat on
  logic joined_q = 1'b0;
  logic joined;

  assign joined = joined_q || join_i;

  always_ff @(posedge clk_i) if (join_i) joined_q <= 1'b1;

  // the second copy is driven from the first once they are joined, so the logic after the
  // join is shared structurally
  logic                                             valid_second;
  logic                                             cut_second;
  logic      [NUM_POL-1:0][LANES-1:0][NIBBLE_W-1:0] nibble_second;
  logic      [NUM_POL-1:0][LANES-1:0][   REL_W-1:0] rel_second;
  logic      [NUM_POL-1:0][LANES-1:0]               sat_second;
  sideband_t                                        sb_second;

  assign valid_second = joined ? valid_i[0] : valid_i[1];
  assign cut_second = joined ? cut_i[0] : cut_i[1];
  assign nibble_second = joined ? nibble_i[0] : nibble_i[1];
  assign rel_second = joined ? rel_i[0] : rel_i[1];
  assign sat_second = joined ? sat_i[0] : sat_i[1];
  assign sb_second = joined ? sb_i[0] : sb_i[1];

  start_beat :
  assume property (@(posedge clk_i) joined_q || !join_i || valid_i[0] && sb_i[0].first);

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    pcr_egress #(
        .LANES(LANES),
        .BURST(1'b1)
    ) u_egress (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .valid_i       (copy == 0 ? valid_i[0] : valid_second),
        .cut_i         (copy == 0 ? cut_i[0] : cut_second),
        .nibble_i      (copy == 0 ? nibble_i[0] : nibble_second),
        .rel_i         (copy == 0 ? rel_i[0] : rel_second),
        .sat_i         (copy == 0 ? sat_i[0] : sat_second),
        .sb_i          (copy == 0 ? sb_i[0] : sb_second),
        .m_tvalid_o    (m_tvalid[copy]),
        .m_tdata_o     (m_tdata[copy]),
        .m_tkeep_o     (m_tkeep[copy]),
        .m_tuser_o     (m_tuser[copy]),
        .m_tlast_o     (m_tlast[copy]),
        .report_valid_o(report_valid[copy]),
        .report_o      (report[copy])
    );
  end

  // a cut still on its way at the burst-start beat was issued after that beat was accepted,
  // since a cut never shares a slot with a beat (isolation_cut), so it belongs to this burst
  // and both copies hold it.
  same_cuts_at_start :
  assume property (@(posedge clk_i) !join_i
      || g_copy[0].u_egress.g_burst.cut_q == g_copy[1].u_egress.g_burst.cut_q);

  // from the clock after the burst-start beat, when its output leaves
  logic entered_q = 1'b0;

  always_ff @(posedge clk_i) if (joined) entered_q <= 1'b1;

  same_outputs :
  assert property (@(posedge clk_i) !entered_q || m_tvalid[0] == m_tvalid[1]
      && m_tdata[0] == m_tdata[1] && m_tkeep[0] == m_tkeep[1] && m_tuser[0] == m_tuser[1]
      && m_tlast[0] == m_tlast[1] && report_valid[0] == report_valid[1]
      && (!report_valid[0] || report[0] == report[1]));

  report_reached :
  cover property (@(posedge clk_i) entered_q && joined_q && report_valid[0]);

endmodule
