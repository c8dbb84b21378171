`include "pcr_assert.svh"

module pcr_regs_fifo
  import pcr_pkg::*;
#(
    parameter int unsigned DEPTH = REPORT_DEPTH
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    push_i,
    input  report_t report_i,
    input  logic    pop_i,
    input  logic    read_i,
    output logic    filled_o,
    output logic    dropped_o,
    output report_t head_o,
    output logic    head_lost_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = ADDR_W + 1;
  localparam int unsigned ENTRY_W = $bits(report_t) + 1;

  function automatic logic [ADDR_W-1:0] next_address(input logic [ADDR_W-1:0] address);
    return address == ADDR_W'(DEPTH - 1) ? '0 : address + 1'b1;
  endfunction

  logic [ ADDR_W-1:0] read_addr_q;
  logic [ ADDR_W-1:0] write_addr_q;
  logic [COUNT_W-1:0] count_q;
  logic               lost_q;
  logic               full;
  logic               pop;
  logic               store;
  logic [ENTRY_W-1:0] read_entry;

  // the pop goes first, so a push into a full FIFO that meets a pop is stored
  assign full = count_q == COUNT_W'(DEPTH);
  assign pop = pop_i && count_q != '0;
  assign store = push_i && (!full || pop);
  assign dropped_o = push_i && !store;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_addr_q  <= '0;
      write_addr_q <= '0;
      count_q      <= '0;
      lost_q       <= 1'b0;
    end else begin
      if (pop) read_addr_q <= next_address(read_addr_q);
      if (store) write_addr_q <= next_address(write_addr_q);
      if (pop != store) count_q <= store ? count_q + 1'b1 : count_q - 1'b1;
      if (dropped_o) lost_q <= 1'b1;
      else if (store) lost_q <= 1'b0;
    end
  end

  // each entry carries the lost flag raised by drops since the previous stored report
  pcr_mem #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_mem (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (store),
      .write_addr_i(write_addr_q),
      .write_data_i({report_i, lost_q}),
      .read_i      (read_i),
      .read_addr_i (read_addr_q),
      .read_data_o (read_entry)
  );

  assign filled_o = count_q != '0;
  assign {head_o, head_lost_o} = read_entry;

`ifndef SYNTHESIS
  logic [COUNT_W-1:0] address_span;

  assign address_span = write_addr_q >= read_addr_q
      ? COUNT_W'(write_addr_q - read_addr_q)
      : COUNT_W'(write_addr_q) + COUNT_W'(DEPTH) - COUNT_W'(read_addr_q);
`endif

  `PCR_ASSERT(NoOverflow, count_q <= COUNT_W'(DEPTH))
  `PCR_ASSERT(NoUnderflow, count_q == '0 && !store |=> count_q == '0)
  `PCR_ASSERT(StoreHasRoom, store |-> !full || pop)
  `PCR_ASSERT(PopHasEntry, pop |-> count_q != '0)
  `PCR_ASSERT(CountMatchesAddresses, count_q == (full ? COUNT_W'(DEPTH) : address_span))
  `PCR_ASSERT(FullAtSameAddress, full |-> write_addr_q == read_addr_q)
  `PCR_ASSERT(LostOnlyAfterDrop, $rose(lost_q) |-> $past(dropped_o))
  `PCR_ASSERT_KNOWN(ControlKnown, {push_i, pop_i, read_i, count_q, lost_q})

endmodule
