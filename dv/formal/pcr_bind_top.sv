`default_nettype none

bind pcr_top pcr_latency_check #(
    .BURST(BURST)
) u_latency_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .s_tvalid_i    (s_tvalid_i),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pready_o      (pready_o),
    .egress_valid_i(slice_valid),
    .m_tvalid_o    (m_tvalid_o),
    .report_valid_i(report_valid)
);

bind pcr_egress pcr_egress_check #(
    .CUT_DELAY(BURST ? pcr_pkg::LATENCY_BURST - pcr_pkg::LAT_INGRESS - pcr_pkg::LAT_EGRESS : 0)
) u_egress_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (valid_i),
    .cut_i         (cut_i),
    .m_tvalid_o    (m_tvalid_o),
    .report_valid_o(report_valid_o)
);

bind pcr_top pcr_msdd_check #(
    .BURST(BURST)
) u_msdd_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(cfo_valid),
    .first_i(cfo_sb.first)
);

`default_nettype wire
