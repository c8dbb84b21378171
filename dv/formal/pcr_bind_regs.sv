`default_nettype none

bind pcr_regs_fifo pcr_regs_fifo_check #(
    .DEPTH(DEPTH)
) u_fifo_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (push_i),
    .report_i   (report_i),
    .pop_i      (pop_i),
    .read_i     (read_i),
    .filled_o   (filled_o),
    .dropped_o  (dropped_o),
    .head_o     (head_o),
    .head_lost_o(head_lost_o),
    .arm_i      (1'b1)
);

bind pcr_regs pcr_regs_check #(
    .BURST(BURST)
) u_regs_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pready_o      (pready_o),
    .prdata_o      (prdata_o),
    .pslverr_o     (pslverr_o),
    .report_valid_i(report_valid_i),
    .report_i      (report_i),
    .arm_i         (1'b1)
);

`default_nettype wire
