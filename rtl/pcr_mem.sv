`include "pcr_assert.svh"

module pcr_mem #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] write_addr_i,
    input  logic [ WIDTH-1:0] write_data_i,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] read_addr_i,
    output logic [ WIDTH-1:0] read_data_o
);

  logic [DEPTH-1:0][WIDTH-1:0] storage_q;

  // a read of the word written at the same edge returns the old contents, as a macro would
  always_ff @(posedge clk_i) begin
    if (write_i) storage_q[write_addr_i] <= write_data_i;
    if (read_i) read_data_o <= storage_q[read_addr_i];
  end

  `PCR_ASSERT_KNOWN(ControlKnown, {write_i, read_i})
  `PCR_ASSERT(WriteInRange, write_i |-> int'(write_addr_i) < DEPTH)
  `PCR_ASSERT(ReadInRange, read_i |-> int'(read_addr_i) < DEPTH)

endmodule
