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

  // registers and run control
  logic                                                  enable;
  settings_t                                             settings;
  logic                                                  active;
  logic                                                  draining;
  logic signed [    W_W-1:0]                             w_est;
  logic                                                  count_valid;
  logic        [        7:0]                             sat_count;
  logic        [        7:0]                             zero_count;
  gate_t                                                 gate_controls;
  logic                                                  gate_open;
  logic                                                  burst_start;
  logic                                                  report_valid;
  report_t                                               report;

  // ingress to converter
  logic                                                  ingress_valid;
  sample_t     [NUM_POL-1:0][   LANES-1:0]               ingress_sample;
  logic        [NUM_POL-1:0][   LANES-1:0]               ingress_sat;
  logic                                                  ingress_sb_valid;
  sideband_t                                             ingress_sb;
  logic                                                  ingress_cut;

  // converter to tracker, through the delay line in the burst build
  logic                                                  cordic_valid;
  polar_t      [NUM_POL-1:0][   LANES-1:0]               cordic_polar;
  logic        [NUM_POL-1:0][   LANES-1:0][ PHASE_W-1:0] cordic_dphi;
  sideband_t                                             cordic_sb;
  logic                                                  track_valid;
  polar_t      [NUM_POL-1:0][   LANES-1:0]               track_polar;
  logic        [NUM_POL-1:0][   LANES-1:0][ PHASE_W-1:0] track_dphi;
  sideband_t                                             track_sb;

  // tracker to detectors
  logic                                                  cfo_valid;
  polar_t      [NUM_POL-1:0][   LANES-1:0]               cfo_polar;
  sideband_t                                             cfo_sb;

  // detectors to slicer
  logic        [NUM_POL-1:0]                             msdd_valid;
  polar_t      [NUM_POL-1:0][   LANES-1:0]               msdd_polar;
  sideband_t   [NUM_POL-1:0]                             msdd_sb;

  // slicer to output
  logic                                                  slice_valid;
  logic        [NUM_POL-1:0][   LANES-1:0][NIBBLE_W-1:0] slice_nibble;
  logic        [NUM_POL-1:0][   LANES-1:0][   REL_W-1:0] slice_rel;
  sideband_t                                             slice_sb;

  // decided envelope samples back to the ingress
  logic        [NUM_POL-1:0][   LANES-1:0]               slice_sat;
  logic                                                  amp_valid;
  logic        [NUM_POL-1:0][SAMPLE_W-1:0]               amp_sample;
  logic        [NUM_POL-1:0]                             amp_present;
  logic                                                  amp_guard;

  pcr_regs #(
      .LANES(LANES),
      .BURST(BURST)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .pready_o      (pready_o),
      .prdata_o      (prdata_o),
      .pslverr_o     (pslverr_o),
      .enable_o      (enable),
      .settings_o    (settings),
      .active_i      (active),
      .draining_i    (draining),
      .w_est_i       (w_est),
      .count_valid_i (count_valid),
      .sat_count_i   (sat_count),
      .zero_count_i  (zero_count),
      .gate_o        (gate_controls),
      .gate_i        (gate_open),
      .burst_start_i (burst_start),
      .report_valid_i(report_valid),
      .report_i      (report),
      .irq_o         (irq_o)
  );

  pcr_ingress #(
      .LANES(LANES),
      .BURST(BURST)
  ) u_ingress (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .s_tvalid_i   (s_tvalid_i),
      .s_tdata_i    (s_tdata_i),
      .enable_i     (enable),
      .settings_i   (settings),
      .gate_i       (gate_controls),
      .active_o     (active),
      .draining_o   (draining),
      .gate_o       (gate_open),
      .burst_start_o(burst_start),
      .count_valid_o(count_valid),
      .sat_count_o  (sat_count),
      .zero_count_o (zero_count),
      .valid_o      (ingress_valid),
      .sample_o     (ingress_sample),
      .sat_o        (ingress_sat),
      .sb_valid_o   (ingress_sb_valid),
      .sb_o         (ingress_sb),
      .cut_o        (ingress_cut),
      .dd_valid_i   (amp_valid),
      .dd_sample_i  (amp_sample),
      .dd_present_i (amp_present)
  );

  pcr_cordic #(
      .LANES(LANES)
  ) u_cordic (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (ingress_valid),
      .sample_i  (ingress_sample),
      .sat_i     (ingress_sat),
      .sb_valid_i(ingress_sb_valid),
      .sb_i      (ingress_sb),
      .valid_o   (cordic_valid),
      .polar_o   (cordic_polar),
      .dphi_o    (cordic_dphi),
      .sb_o      (cordic_sb)
  );

  if (BURST) begin : g_preamble
    burst_sb_t preamble_event;

    pcr_pream #(
        .LANES(LANES)
    ) u_pream (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(cordic_valid),
        .polar_i(cordic_polar),
        .dphi_i (cordic_dphi),
        .sb_i   (cordic_sb),
        .cut_i  (ingress_cut),
        .event_o(preamble_event)
    );

    // the beat waits in the delay line for the preamble events of its own beat
    logic      line_sb_valid;
    sideband_t line_sb;

    pcr_delay #(
        .WIDTH($bits(cordic_polar) + $bits(cordic_dphi)),
        .DEPTH(LAT_DELAY)
    ) u_delay (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(cordic_valid),
        .data_i ({cordic_polar, cordic_dphi}),
        .valid_o(track_valid),
        .data_o ({track_polar, track_dphi})
    );

    pcr_delay #(
        .WIDTH($bits(sideband_t)),
        .DEPTH(LAT_DELAY)
    ) u_sideband_delay (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(cordic_valid),
        .data_i (cordic_sb),
        .valid_o(line_sb_valid),
        .data_o (line_sb)
    );

    logic unused_line;
    assign unused_line = line_sb_valid;

    // the preamble unit owns these fields and leaves every other one zero
    always_comb begin
      track_sb                 = line_sb;
      track_sb.burst.seed      = 1'b0;
      track_sb.burst.w_seed    = '0;
      track_sb.burst.r_seed    = '0;
      track_sb.burst.sync      = 1'b0;
      track_sb.burst.sync_lane = '0;
      track_sb.burst.nosync    = 1'b0;
      track_sb.burst           = track_sb.burst | preamble_event;
    end

    if (PREAM_LAT != LAT_DELAY) begin : g_latency_check
      $error("the preamble events must meet their beat at the end of the delay line");
    end
  end else begin : g_direct
    assign track_valid = cordic_valid;
    assign track_polar = cordic_polar;
    assign track_dphi  = cordic_dphi;
    assign track_sb    = cordic_sb;
  end

  pcr_cfo #(
      .LANES(LANES),
      .BURST(BURST)
  ) u_cfo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(track_valid),
      .polar_i(track_polar),
      .dphi_i (track_dphi),
      .sb_i   (track_sb),
      .valid_o(cfo_valid),
      .polar_o(cfo_polar),
      .sb_o   (cfo_sb),
      .w_est_o(w_est)
  );

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_msdd
    pcr_msdd #(
        .LANES(LANES),
        .POL  (pol)
    ) u_msdd (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(cfo_valid),
        .polar_i(cfo_polar[pol]),
        .sb_i   (cfo_sb),
        .valid_o(msdd_valid[pol]),
        .polar_o(msdd_polar[pol]),
        .sb_o   (msdd_sb[pol])
    );
  end

  pcr_slice #(
      .LANES(LANES)
  ) u_slice (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (msdd_valid[0]),
      .polar_i (msdd_polar),
      .sb_i    (msdd_sb[0]),
      .valid_o (slice_valid),
      .nibble_o(slice_nibble),
      .rel_o   (slice_rel),
      .sb_o    (slice_sb)
  );

  // a burst that opens above lane 0 gives its start beat no decided sample
  assign amp_guard = BURST && slice_sb.first && slice_sb.burst.open_lane != '0;

  pcr_amp #(
      .LANES(LANES)
  ) u_amp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (msdd_valid[0]),
      .polar_i      (msdd_polar),
      .slice_valid_i(slice_valid),
      .nibble_i     (slice_nibble),
      .guard_i      (amp_guard),
      .sat_o        (slice_sat),
      .valid_o      (amp_valid),
      .sample_o     (amp_sample),
      .present_o    (amp_present)
  );

  pcr_egress #(
      .LANES(LANES),
      .BURST(BURST)
  ) u_egress (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (slice_valid),
      .nibble_i      (slice_nibble),
      .rel_i         (slice_rel),
      .sat_i         (slice_sat),
      .sb_i          (slice_sb),
      .cut_i         (ingress_cut),
      .m_tvalid_o    (m_tvalid_o),
      .m_tdata_o     (m_tdata_o),
      .m_tkeep_o     (m_tkeep_o),
      .m_tuser_o     (m_tuser_o),
      .m_tlast_o     (m_tlast_o),
      .report_valid_o(report_valid),
      .report_o      (report)
  );

`ifndef SYNTHESIS
  // shadow of the accepted beats for the latency check only
  localparam int unsigned LATENCY = BURST ? LATENCY_BURST : LATENCY_CONT;

  logic               accepted;
  logic [LATENCY-1:0] accepted_q;
  logic               cut;
  logic [LATENCY-1:0] cut_q;
  logic               unused_cut;

  // the slot after the last beat of a run, where a cut burst ends
  assign accepted = s_tvalid_i && enable && !draining;
  assign cut = BURST && active && !enable;
  assign unused_cut = ^cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      cut_q <= '0;
    end else begin
      accepted_q <= {accepted_q[LATENCY-2:0], accepted};
      cut_q <= {cut_q[LATENCY-2:0], cut};
    end
  end

  // the burst build delivers a subset of the beats and the closing beat of a cut burst, each
  // at the same distance
  if (BURST) begin : g_burst_latency
    `PCR_ASSERT(DeliveredLatency, m_tvalid_o |-> accepted_q[LATENCY-1] || cut_q[LATENCY-1])
    `PCR_ASSERT(CutBeatEmpty, m_tvalid_o && cut_q[LATENCY-1] |-> m_tkeep_o == '0 && m_tlast_o)
  end else begin : g_continuous_latency
    `PCR_ASSERT(FixedLatency, m_tvalid_o == accepted_q[LATENCY-1])
  end

  logic                  access_waiting;
  logic [  APB_ADDR_W:0] apb_control;
  logic [APB_DATA_W+3:0] apb_write_data;

  assign access_waiting = psel_i && penable_i && !pready_o;
  assign apb_control = {pwrite_i, paddr_i};
  assign apb_write_data = {pwdata_i, pstrb_i};
`endif

  // apb protocol
  `PCR_ASSERT(EnableNeedsSelect, penable_i |-> psel_i)
  `PCR_ASSERT(SetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `PCR_ASSERT(AccessAfterSetup, $rose(penable_i) |-> $past(psel_i && !penable_i))
  `PCR_ASSERT(AccessHeld, access_waiting |=> psel_i && penable_i && $stable(apb_control))
  `PCR_ASSERT(WriteDataHeld, access_waiting && pwrite_i |=> $stable(apb_write_data))
  `PCR_ASSERT(AccessEnds, psel_i && penable_i && pready_o |=> !penable_i)
  `PCR_ASSERT(ReadyOnlyInAccess, pready_o |-> psel_i && penable_i)
  `PCR_ASSERT_KNOWN(ApbControlKnown, {psel_i, penable_i})
  `PCR_ASSERT_KNOWN(ApbRequestKnown, psel_i ? {pwrite_i, paddr_i} : '0)
  `PCR_ASSERT_KNOWN(ApbWriteKnown, psel_i && pwrite_i ? {pwdata_i, pstrb_i} : '0)
  `PCR_ASSERT_KNOWN(ApbResponseKnown, {pready_o, prdata_o, pslverr_o})

  // output stream
  `PCR_ASSERT_KNOWN(OutputValidKnown, m_tvalid_o)
  `PCR_ASSERT_KNOWN(OutputBeatKnown, m_tvalid_o ? {m_tdata_o, m_tkeep_o, m_tuser_o, m_tlast_o} : '0)
  if (!BURST) begin : g_continuous_output
    `PCR_ASSERT(ContinuousKeep, m_tvalid_o |-> &m_tkeep_o && !m_tlast_o)
  end
  `PCR_ASSERT_KNOWN(InputValidKnown, s_tvalid_i)
  `PCR_ASSERT_KNOWN(IrqKnown, irq_o)

  // both detectors run in lock step
  `PCR_ASSERT(DetectorsAligned, msdd_valid[0] == msdd_valid[NUM_POL-1])
  `PCR_ASSERT(DetectorsSameFirst, msdd_valid[0] |-> msdd_sb[0].first == msdd_sb[NUM_POL-1].first)

endmodule
