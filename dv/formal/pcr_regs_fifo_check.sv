module pcr_regs_fifo_check
  import pcr_pkg::*;
#(
    parameter int unsigned DEPTH = REPORT_DEPTH
) (
    input logic    clk_i,
    input logic    rst_ni,
    input logic    push_i,
    input report_t report_i,
    input logic    pop_i,
    input logic    read_i,
    input logic    filled_o,
    input logic    dropped_o,
    input report_t head_o,
    input logic    head_lost_o,
    input logic    arm_i
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // reference queue, counted from the ports
  logic [COUNT_W-1:0] count_q;
  logic               lost_pending_q;
  logic               pop;
  logic               full;
  logic               store;
  logic               drop;

  assign full  = count_q == COUNT_W'(DEPTH);
  assign pop   = pop_i && count_q != '0;
  assign store = push_i && (!full || pop);
  assign drop  = push_i && !store;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      lost_pending_q <= 1'b0;
    end else begin
      count_q <= count_q + COUNT_W'(store) - COUNT_W'(pop);
      if (drop) lost_pending_q <= 1'b1;
      else if (store) lost_pending_q <= 1'b0;
    end
  end

  // tracked report, its place in the queue and the head it must give
  logic                  tracking_q;
  logic    [COUNT_W-1:0] place_q;
  report_t               tracked_q;
  logic                  tracked_lost_q;
  logic                  head_check_q;
  report_t               head_expected_q;
  logic                  head_lost_expected_q;
  logic                  at_head;

  assign at_head = tracking_q && place_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q   <= 1'b0;
      place_q      <= '0;
      head_check_q <= 1'b0;
    end else begin
      if (!tracking_q) begin
        if (arm_i && store) begin
          tracking_q <= 1'b1;
          place_q    <= count_q - COUNT_W'(pop);
        end
      end else if (pop) begin
        if (place_q == '0) tracking_q <= 1'b0;
        else place_q <= place_q - 1'b1;
      end
      head_check_q <= read_i && at_head;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tracking_q && arm_i && store) begin
      tracked_q      <= report_i;
      tracked_lost_q <= lost_pending_q;
    end
    if (read_i) begin
      head_expected_q      <= tracked_q;
      head_lost_expected_q <= tracked_lost_q;
    end
  end

  // formal form, one expression per clock
  fill_matches :
  assert property (@(posedge clk_i) !rst_ni || filled_o == (count_q != '0));
  drop_only_when_full :
  assert property (@(posedge clk_i) !rst_ni || dropped_o == drop);
  head_in_order :
  assert property (@(posedge clk_i) !rst_ni || !head_check_q || head_o == head_expected_q);
  lost_flag_follows_drop :
  assert property (@(posedge clk_i)
      !rst_ni || !head_check_q || head_lost_o == head_lost_expected_q);

  wrap_reached :
  cover property (@(posedge clk_i) rst_ni && full && pop && push_i);
  drop_reached :
  cover property (@(posedge clk_i) rst_ni && head_check_q && head_lost_expected_q);

`ifndef FORMAL
  // concurrent form
  FillMatches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) filled_o == (count_q != '0));
  DropOnlyWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dropped_o |-> push_i && full && !pop);
  FullDrops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && full && !pop |-> dropped_o);
  HeadInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_i && at_head |=> head_o == head_expected_q && head_lost_o == head_lost_expected_q);
`endif

endmodule
