`include "pcr_assert.svh"

module pcr_ingress_compress #(
    parameter int unsigned OPERANDS = 3,
    parameter int unsigned WIDTH    = 8,
    parameter int unsigned ROWS     = 2
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic [OPERANDS-1:0][WIDTH-1:0] operand_i,
    output logic [    ROWS-1:0][WIDTH-1:0] row_o
);

  // rows left after each level of 3:2 counters
  function automatic int unsigned row_count(input int unsigned level);
    int unsigned rows;
    rows = OPERANDS;
    for (int unsigned step = 0; step < level; step++) rows = rows - rows / 3;
    return rows;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 0;
    while (row_count(levels) > ROWS) levels++;
    return levels;
  endfunction

  function automatic int unsigned row_base(input int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned step = 0; step < level; step++) base += row_count(step);
    return base;
  endfunction

  localparam int unsigned LEVELS = level_count();
  localparam int unsigned LAST = row_base(LEVELS);
  localparam int unsigned NODES = LAST + ROWS;

  if (OPERANDS < ROWS || ROWS < 2 || WIDTH < 2) begin : g_bad_size
    $error("pcr_ingress_compress needs at least ROWS operands of two bits");
  end

  logic [NODES-1:0][WIDTH-1:0] node;

  assign node[OPERANDS-1:0] = operand_i;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned LEVEL_ROWS = row_count(level);
    localparam int unsigned GROUPS = LEVEL_ROWS / 3;
    localparam int unsigned BASE = row_base(level);
    localparam int unsigned NEXT = row_base(level + 1);

    for (genvar group = 0; group < GROUPS; group++) begin : g_counter
      localparam int unsigned A = BASE + 3 * group;
      assign node[NEXT+2*group] = node[A] ^ node[A+1] ^ node[A+2];
      assign node[NEXT+2*group+1] = {
        (node[A][WIDTH-2:0] & node[A+1][WIDTH-2:0])
            | (node[A][WIDTH-2:0] & node[A+2][WIDTH-2:0])
            | (node[A+1][WIDTH-2:0] & node[A+2][WIDTH-2:0]),
        1'b0
      };
    end

    for (genvar row = 3 * GROUPS; row < LEVEL_ROWS; row++) begin : g_pass
      assign node[NEXT+2*GROUPS+row-3*GROUPS] = node[BASE+row];
    end
  end

  assign row_o = node[LAST+:ROWS];

  // assertions, valid_i marks operands that come from a valid beat
  logic [WIDTH-1:0] operand_total;
  logic [WIDTH-1:0] row_total;

  always_comb begin
    operand_total = '0;
    row_total = '0;
    for (int row = 0; row < OPERANDS; row++) operand_total += operand_i[row];
    for (int row = 0; row < ROWS; row++) row_total += row_o[row];
  end

  `PCR_ASSERT(TotalKept, valid_i |-> row_total == operand_total)

endmodule
