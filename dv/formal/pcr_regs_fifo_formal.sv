module pcr_regs_fifo_formal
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
    input logic    arm_i
);

  logic    filled;
  logic    dropped;
  report_t head;
  logic    head_lost;

  pcr_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  pcr_regs_fifo #(
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .report_i   (report_i),
      .pop_i      (pop_i),
      .read_i     (read_i),
      .filled_o   (filled),
      .dropped_o  (dropped),
      .head_o     (head),
      .head_lost_o(head_lost)
  );

  // the solver picks the report to follow
  pcr_regs_fifo_check #(
      .DEPTH(DEPTH)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .report_i   (report_i),
      .pop_i      (pop_i),
      .read_i     (read_i),
      .filled_o   (filled),
      .dropped_o  (dropped),
      .head_o     (head),
      .head_lost_o(head_lost),
      .arm_i      (arm_i)
  );

  // induction lemmas on the internal state
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic [ADDR_W-1:0] tracked_address;
  logic [  ADDR_W:0] address_sum;
  logic [ADDR_W-1:0] tail_address;
  logic [ADDR_W+1:0] tail_sum;

  assign address_sum = u_fifo.read_addr_q + u_check.place_q;
  assign tracked_address = address_sum >= DEPTH ? ADDR_W'(address_sum - DEPTH) : ADDR_W'(address_sum);

  assign tail_sum = u_fifo.read_addr_q + u_check.count_q;
  assign tail_address = tail_sum >= DEPTH ? ADDR_W'(tail_sum - DEPTH) : ADDR_W'(tail_sum);

  count_lemma :
  assert property (@(posedge clk_i)
      !rst_ni || u_fifo.count_q == u_check.count_q && u_check.count_q <= DEPTH);
  lost_lemma :
  assert property (@(posedge clk_i) !rst_ni || u_fifo.lost_q == u_check.lost_pending_q);
  address_lemma :
  assert property (@(posedge clk_i) !rst_ni || u_fifo.read_addr_q < DEPTH && u_fifo.write_addr_q < DEPTH);
  tail_lemma :
  assert property (@(posedge clk_i) !rst_ni || u_fifo.write_addr_q == tail_address);
  place_lemma :
  assert property (@(posedge clk_i) !rst_ni || !u_check.tracking_q || u_check.place_q < u_check.count_q);
  entry_lemma :
  assert property (@(posedge clk_i) !rst_ni || !u_check.tracking_q
      || u_fifo.u_mem.storage_q[tracked_address] == {u_check.tracked_q, u_check.tracked_lost_q});

endmodule
