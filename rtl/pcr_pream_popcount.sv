module pcr_pream_popcount #(
    parameter int unsigned BITS  = 128,
    parameter int unsigned WIDTH = $clog2(BITS + 1),
    parameter int unsigned WORDS = 2
) (
    input  logic [ BITS-1:0]            bits_i,
    output logic [WORDS-1:0][WIDTH-1:0] partial_o
);

  // levels of 3:2 compressors until WORDS words remain
  always_comb begin
    logic        [WIDTH-1:0] node  [BITS];
    int unsigned             count;
    int unsigned             next;

    for (int unsigned index = 0; index < BITS; index++) node[index] = WIDTH'(bits_i[index]);
    count = BITS;
    while (count > WORDS) begin
      next = 0;
      for (int unsigned index = 0; index + 2 < count; index += 3) begin
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;
        a = node[index];
        b = node[index+1];
        c = node[index+2];
        node[next] = a ^ b ^ c;
        node[next+1] = ((a & b) | (a & c) | (b & c)) << 1;
        next += 2;
      end
      for (int unsigned index = count - count % 3; index < count; index++) begin
        node[next] = node[index];
        next++;
      end
      count = next;
    end
    for (int unsigned index = 0; index < WORDS; index++) begin
      partial_o[index] = index < count ? node[index] : '0;
    end
  end

`ifndef SYNTHESIS
  // tree against a plain count
  always_comb begin
    logic [WIDTH-1:0] total;
    logic [WIDTH-1:0] tree;
    total = '0;
    tree  = '0;
    for (int unsigned index = 0; index < BITS; index++) total += WIDTH'(bits_i[index]);
    for (int unsigned index = 0; index < WORDS; index++) tree += partial_o[index];
    if (!$isunknown(bits_i)) begin
      count_sum :
      assert final (tree == total)
      else $error("%m: popcount tree disagrees with the plain count");
    end
  end
`endif

endmodule
