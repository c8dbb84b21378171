module pcr_cfo_csa #(
    parameter int unsigned OPERANDS = 3,
    parameter int unsigned WIDTH    = 8
) (
    input  logic [OPERANDS-1:0][WIDTH-1:0] operand_i,
    output logic [   WIDTH-1:0]            sum_o,
    output logic [   WIDTH-1:0]            carry_o
);

  // operand count after each level of 3:2 compressors
  function automatic int unsigned level_count(input int unsigned level);
    int unsigned count;
    count = OPERANDS;
    for (int unsigned step = 0; step < level; step++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_total();
    int unsigned levels;
    levels = 0;
    while (level_count(levels) > 2) levels++;
    return levels;
  endfunction

  function automatic int unsigned level_offset(input int unsigned level);
    int unsigned offset;
    offset = 0;
    for (int unsigned step = 0; step < level; step++) begin
      offset += level_count(step);
    end
    return offset;
  endfunction

  localparam int unsigned LEVELS = level_total();
  localparam int unsigned REMAIN = level_count(LEVELS);
  localparam int unsigned NODES = level_offset(LEVELS) + REMAIN;
  localparam int unsigned LAST = level_offset(LEVELS);

  // every level is placed after the previous one in a flat node list
  logic [NODES-1:0][WIDTH-1:0] node;

  assign node[OPERANDS-1:0] = operand_i;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned IN = level_offset(level);
    localparam int unsigned OUT = level_offset(level + 1);
    localparam int unsigned COUNT = level_count(level);
    localparam int unsigned TRIPLES = COUNT / 3;

    for (genvar triple = 0; triple < TRIPLES; triple++) begin : g_triple
      logic [WIDTH-1:0] a;
      logic [WIDTH-1:0] b;
      logic [WIDTH-1:0] c;
      logic [WIDTH-2:0] majority;

      assign a = node[IN+3*triple];
      assign b = node[IN+3*triple+1];
      assign c = node[IN+3*triple+2];
      assign majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0])
          | (b[WIDTH-2:0] & c[WIDTH-2:0]);
      assign node[OUT+2*triple] = a ^ b ^ c;
      assign node[OUT+2*triple+1] = {majority, 1'b0};
    end

    for (genvar rest = 0; rest < COUNT - 3 * TRIPLES; rest++) begin : g_rest
      assign node[OUT+2*TRIPLES+rest] = node[IN+3*TRIPLES+rest];
    end
  end

  assign sum_o = node[LAST];
  if (REMAIN == 2) begin : g_pair
    assign carry_o = node[LAST+1];
  end else begin : g_single
    assign carry_o = '0;
  end

`ifndef SYNTHESIS
  // tree against a plain sum
  always_comb begin
    logic [WIDTH-1:0] total;
    total = '0;
    for (int unsigned index = 0; index < OPERANDS; index++) total += operand_i[index];
    if (!$isunknown(operand_i)) begin
      tree_sum :
      assert final (WIDTH'(sum_o + carry_o) == total)
      else $error("%m: carry-save tree disagrees with the plain sum");
    end
  end
`endif

endmodule
