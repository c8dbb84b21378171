module pcr_pream_popcount #(
    parameter int unsigned BITS  = 128,
    parameter int unsigned WIDTH = $clog2(BITS + 1)
) (
    input  logic [ BITS-1:0] bits_i,
    output logic [WIDTH-1:0] sum_o,
    output logic [WIDTH-1:0] carry_o
);

  // levels of 3:2 compressors until two words remain
  always_comb begin
    logic        [WIDTH-1:0] node  [BITS];
    int unsigned             count;
    int unsigned             next;

    for (int unsigned index = 0; index < BITS; index++) node[index] = WIDTH'(bits_i[index]);
    count = BITS;
    while (count > 2) begin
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
    sum_o   = node[0];
    carry_o = count > 1 ? node[1] : '0;
  end

`ifndef SYNTHESIS
  // tree against a plain count
  always_comb begin
    logic [WIDTH-1:0] total;
    total = '0;
    for (int unsigned index = 0; index < BITS; index++) total += WIDTH'(bits_i[index]);
    if (!$isunknown(bits_i)) begin
      count_sum :
      assert final (WIDTH'(sum_o + carry_o) == total)
      else $error("%m: popcount tree disagrees with the plain count");
    end
  end
`endif

endmodule
