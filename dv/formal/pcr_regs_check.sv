module pcr_regs_check
  import pcr_pkg::*;
#(
    parameter bit BURST = 1'b0
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     psel_i,
    input logic                     penable_i,
    input logic                     pwrite_i,
    input logic    [APB_ADDR_W-1:0] paddr_i,
    input logic                     pready_o,
    input logic    [APB_DATA_W-1:0] prdata_o,
    input logic                     pslverr_o,
    input logic                     report_valid_i,
    input report_t                  report_i,
    input logic                     arm_i
);

  localparam int unsigned COUNT_W = $clog2(REPORT_DEPTH + 1);

  function automatic logic [APB_DATA_W-1:0] bump(input logic [APB_DATA_W-1:0] count);
    return count == '1 ? count : count + 1'b1;
  endfunction

  // words of the report at the head, as the burst chapter lays them out
  function automatic logic [APB_DATA_W-1:0] report_field(input report_t report, input logic lost,
                                                         input logic [APB_ADDR_W-1:0] address);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    if (address == ADDR_REPORT_OFFSET) word = APB_DATA_W'(report.offset);
    if (address == ADDR_REPORT_LOCK) word[15:0] = report.lock;
    if (address == ADDR_REPORT_SAT) word[15:0] = report.sat;
    if (address == ADDR_REPORT_FLAGS) begin
      word[0] = 1'b1;
      word[1] = report.nosync;
      word[2] = report.truncated;
      word[3] = report.out_of_range;
      word[4] = lost;
    end
    return word;
  endfunction

  // access phases seen at the ports
  logic setup_q;
  logic waited_q;
  logic first_clock;
  logic second_clock;

  assign first_clock  = psel_i && penable_i && !waited_q && setup_q;
  assign second_clock = psel_i && penable_i && waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q  <= 1'b0;
      waited_q <= 1'b0;
    end else begin
      setup_q  <= psel_i && !penable_i;
      waited_q <= psel_i && penable_i && !waited_q;
    end
  end

  // formal form, one expression per clock
  ready_in_second_clock :
  assert property (@(posedge clk_i) !rst_ni || pready_o == second_clock);
  no_ready_in_reset :
  assert property (@(posedge clk_i) rst_ni || !pready_o);
  quiet_without_ready :
  assert property (@(posedge clk_i) !rst_ni || pready_o || (prdata_o == '0 && !pslverr_o));

  error_reached :
  cover property (@(posedge clk_i) rst_ni && pready_o && pslverr_o);

`ifndef FORMAL
  // concurrent form
  OneResponse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i ##1 psel_i && penable_i |-> !pready_o ##1 pready_o);
  ReadyOnlyInSecondClock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> second_clock);
  QuietWithoutReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pready_o |-> prdata_o == '0 && !pslverr_o);
  NoReadyInReset :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o);
`endif

  if (BURST) begin : g_reports
    // report queue, counted from the ports
    logic [   COUNT_W-1:0] count_q;
    logic                  lost_pending_q;
    logic [APB_DATA_W-1:0] lost_count_q;
    logic [APB_DATA_W-1:0] nosync_count_q;
    logic                  pop;
    logic                  full;
    logic                  store;
    logic                  drop;
    logic                  lost_clear;
    logic                  nosync_clear;

    assign full = count_q == COUNT_W'(REPORT_DEPTH);
    assign pop = first_clock && pwrite_i && paddr_i == ADDR_REPORT_POP && count_q != '0;
    assign store = report_valid_i && (!full || pop);
    assign drop = report_valid_i && !store;
    assign lost_clear = first_clock && pwrite_i && paddr_i == ADDR_LOST_COUNT;
    assign nosync_clear = first_clock && pwrite_i && paddr_i == ADDR_NOSYNC_COUNT;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q        <= '0;
        lost_pending_q <= 1'b0;
        lost_count_q   <= '0;
        nosync_count_q <= '0;
      end else begin
        count_q <= count_q + COUNT_W'(store) - COUNT_W'(pop);
        if (drop) lost_pending_q <= 1'b1;
        else if (store) lost_pending_q <= 1'b0;
        if (lost_clear) lost_count_q <= '0;
        else if (drop) lost_count_q <= bump(lost_count_q);
        if (nosync_clear) nosync_count_q <= '0;
        else if (report_valid_i && report_i.nosync) nosync_count_q <= bump(nosync_count_q);
      end
    end

    // one stored report followed to the head
    logic                  tracking_q;
    logic    [COUNT_W-1:0] place_q;
    report_t               tracked_q;
    logic                  tracked_lost_q;
    logic                  at_head;

    assign at_head = tracking_q && place_q == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tracking_q <= 1'b0;
        place_q    <= '0;
      end else if (!tracking_q) begin
        if (arm_i && store) begin
          tracking_q <= 1'b1;
          place_q    <= count_q - COUNT_W'(pop);
        end
      end else if (pop) begin
        if (place_q == '0) tracking_q <= 1'b0;
        else place_q <= place_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!tracking_q && arm_i && store) begin
        tracked_q      <= report_i;
        tracked_lost_q <= lost_pending_q;
      end
    end

    // reads are sampled in the first access clock and answered in the second
    logic                  report_address;
    logic                  read_known;
    logic [APB_DATA_W-1:0] read_expected;
    logic                  read_check_q;
    logic [APB_DATA_W-1:0] read_expected_q;

    assign report_address = paddr_i inside {ADDR_REPORT_OFFSET, ADDR_REPORT_LOCK, ADDR_REPORT_SAT,
                                            ADDR_REPORT_FLAGS};

    always_comb begin
      read_known = 1'b1;
      read_expected = '0;
      if (report_address) begin
        read_known = count_q == '0 || at_head;
        if (count_q != '0) read_expected = report_field(tracked_q, tracked_lost_q, paddr_i);
      end else if (paddr_i == ADDR_IRQ_STATUS) begin
        read_expected[0] = count_q != '0;
      end else if (paddr_i == ADDR_LOST_COUNT) begin
        read_expected = lost_count_q;
      end else if (paddr_i == ADDR_NOSYNC_COUNT) begin
        read_expected = nosync_count_q;
      end else begin
        read_known = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_check_q    <= 1'b0;
        read_expected_q <= '0;
      end else begin
        read_check_q    <= first_clock && !pwrite_i && read_known;
        read_expected_q <= read_expected;
      end
    end

    read_outcome :
    assert property (@(posedge clk_i)
        !rst_ni || !read_check_q || pready_o && !pslverr_o && prdata_o == read_expected_q);

    lost_read_reached :
    cover property (@(posedge clk_i) rst_ni && first_clock && !pwrite_i
        && paddr_i == ADDR_LOST_COUNT && lost_count_q != '0);
    pop_meets_full_push :
    cover property (@(posedge clk_i) rst_ni && pop && full && report_valid_i);
    read_meets_push :
    cover property (@(posedge clk_i) rst_ni && first_clock && !pwrite_i && report_address
        && count_q == '0 && report_valid_i);

`ifndef FORMAL
    ReadOutcome :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        first_clock && !pwrite_i && read_known |=> !pslverr_o && prdata_o == read_expected_q);
`endif
  end

endmodule
