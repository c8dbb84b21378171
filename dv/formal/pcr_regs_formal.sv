module pcr_regs_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter bit          BURST = 1'b1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         psel_i,
    input logic                         penable_i,
    input logic                         pwrite_i,
    input logic        [APB_ADDR_W-1:0] paddr_i,
    input logic        [APB_DATA_W-1:0] pwdata_i,
    input logic        [           3:0] pstrb_i,
    input logic        [           2:0] pprot_i,
    input logic                         active_i,
    input logic                         draining_i,
    input logic signed [       W_W-1:0] w_est_i,
    input logic                         count_valid_i,
    input logic        [           7:0] sat_count_i,
    input logic        [           7:0] zero_count_i,
    input logic                         gate_i,
    input logic                         burst_start_i,
    input logic                         report_valid_i,
    input report_t                      report_i,
    input logic                         arm_i
);

  logic                       pready;
  logic      [APB_DATA_W-1:0] prdata;
  logic                       pslverr;
  logic                       enable;
  settings_t                  settings;
  gate_t                      gate;
  logic                       irq;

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
      .pready_o      (pready),
      .prdata_o      (prdata),
      .pslverr_o     (pslverr),
      .enable_o      (enable),
      .settings_o    (settings),
      .active_i      (active_i),
      .draining_i    (draining_i),
      .w_est_i       (w_est_i),
      .count_valid_i (count_valid_i),
      .sat_count_i   (sat_count_i),
      .zero_count_i  (zero_count_i),
      .gate_o        (gate),
      .gate_i        (gate_i),
      .burst_start_i (burst_start_i),
      .report_valid_i(report_valid_i),
      .report_i      (report_i),
      .irq_o         (irq)
  );

  pcr_regs_check #(
      .BURST(BURST)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pready_o      (pready),
      .prdata_o      (prdata),
      .pslverr_o     (pslverr),
      .report_valid_i(report_valid_i),
      .report_i      (report_i),
      .arm_i         (arm_i)
  );

  ready_lemma :
  assert property (@(posedge clk_i) !rst_ni || u_regs.pready_q == u_check.waited_q);

  // induction lemmas on the report FIFO
  if (BURST) begin : g_reports
    localparam int unsigned ADDR_W = $clog2(REPORT_DEPTH);

    logic [  ADDR_W:0] place_sum;
    logic [ADDR_W-1:0] tracked_address;
    logic [  ADDR_W:0] tail_sum;
    logic [ADDR_W-1:0] tail_address;

    assign place_sum = u_regs.g_reports.u_fifo.read_addr_q + u_check.g_reports.place_q;
    assign tracked_address = place_sum >= REPORT_DEPTH ? ADDR_W'(place_sum - REPORT_DEPTH)
        : ADDR_W'(place_sum);
    assign tail_sum = u_regs.g_reports.u_fifo.read_addr_q + u_check.g_reports.count_q;
    assign tail_address = tail_sum >= REPORT_DEPTH ? ADDR_W'(tail_sum - REPORT_DEPTH)
        : ADDR_W'(tail_sum);

    count_lemma :
    assert property (@(posedge clk_i) !rst_ni
        || u_regs.g_reports.u_fifo.count_q == u_check.g_reports.count_q
        && u_check.g_reports.count_q <= REPORT_DEPTH);
    lost_lemma :
    assert property (@(posedge clk_i)
        !rst_ni || u_regs.g_reports.u_fifo.lost_q == u_check.g_reports.lost_pending_q);
    counter_lemma :
    assert property (@(posedge clk_i) !rst_ni
        || u_regs.report_counters_q.lost == u_check.g_reports.lost_count_q
        && u_regs.report_counters_q.nosync == u_check.g_reports.nosync_count_q);
    address_lemma :
    assert property (@(posedge clk_i) !rst_ni || u_regs.g_reports.u_fifo.read_addr_q < REPORT_DEPTH
        && u_regs.g_reports.u_fifo.write_addr_q == tail_address);
    place_lemma :
    assert property (@(posedge clk_i) !rst_ni || !u_check.g_reports.tracking_q
        || u_check.g_reports.place_q < u_check.g_reports.count_q);
    entry_lemma :
    assert property (@(posedge clk_i) !rst_ni || !u_check.g_reports.tracking_q
        || u_regs.g_reports.u_fifo.u_mem.storage_q[tracked_address]
        == {u_check.g_reports.tracked_q, u_check.g_reports.tracked_lost_q});
  end

endmodule
