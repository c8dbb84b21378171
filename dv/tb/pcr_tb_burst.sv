module tb_burst;

  import pcr_pkg::*;
  import pcr_tb_pkg::*;
  import pcr_tb_burst_pkg::*;

  localparam int LANES = TB_LANES;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  pcr_tb_if #(.LANES(LANES)) bus (.clk(clk));

  pcr_top #(
      .LANES(LANES),
      .BURST(1)
  ) dut (
      .clk_i(clk),
      .rst_ni(bus.rst_n),
      .s_tvalid_i(bus.s_tvalid),
      .s_tdata_i(bus.s_tdata),
      .m_tvalid_o(bus.m_tvalid),
      .m_tdata_o(bus.m_tdata),
      .m_tkeep_o(bus.m_tkeep),
      .m_tuser_o(bus.m_tuser),
      .m_tlast_o(bus.m_tlast),
      .psel_i(bus.psel),
      .penable_i(bus.penable),
      .pwrite_i(bus.pwrite),
      .paddr_i(bus.paddr),
      .pwdata_i(bus.pwdata),
      .pstrb_i(bus.pstrb),
      .pprot_i(bus.pprot),
      .pready_o(bus.pready),
      .prdata_o(bus.prdata),
      .pslverr_o(bus.pslverr),
      .irq_o(bus.irq)
  );

  pcr_burst_env env;
  pcr_burst_test test;
  string test_name;
  int seed;
  bit reported;

  // sampled before the design's registers update at this edge
  always @(posedge clk) begin
    if (env != null) env.burst_scoreboard.burst_tick();
  end

  task automatic finish_test();
    test.summary();
    reported = 1;
    if (env.scoreboard.errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED", test_name);
      $fatal(1, "%0d errors", env.scoreboard.errors);
    end
  endtask

  initial begin
    // a falling edge on the reset, so that registers that start from a random state see it
    bus.rst_n = 1'b1;
    #1 bus.rst_n = 1'b0;
    bus.s_tvalid = 1'b0;
    bus.s_tdata = '0;
    bus.psel = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite = 1'b0;
    bus.paddr = '0;
    bus.pwdata = '0;
    bus.pstrb = '0;
    bus.pprot = '0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "burst_basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("test %s seed %0d", test_name, seed);

    env  = new(bus, test_name, seed);
    test = make_burst_test(test_name, env, seed);
    if (test == null) test = pcr_tb_burst_cov_pkg::make_cov_test(test_name, env, seed);
    if (test == null) begin
      $display("TEST %s FAILED", test_name);
      reported = 1;
      $fatal(1, "unknown test %s", test_name);
    end

    repeat (6) @(negedge clk);
    bus.rst_n = 1'b1;
    @(negedge clk);

    test.body();
    env.wait_burst_quiet();
    finish_test();
  end

  // cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("CLOCKS=%d", limit)) limit = 400000;
    repeat (limit) @(posedge clk);
    $display("ERROR watchdog: test still running after %0d clocks", limit);
    $display("TEST %s FAILED", test_name);
    reported = 1;
    $fatal(1, "watchdog");
  end

  final begin
    if (!reported) $display("TEST %s FAILED", test_name);
  end

endmodule
