module pcr_pream_compress #(
    parameter int unsigned OPERANDS = 128,
    parameter int unsigned WIDTH    = 8,
    parameter int unsigned WORDS    = 2
) (
    input  logic [OPERANDS-1:0][WIDTH-1:0] operand_i,
    output logic [   WORDS-1:0][WIDTH-1:0] word_o
);

  // levels of 3:2 compressors until WORDS words remain
  always_comb begin
    logic        [WIDTH-1:0] node  [OPERANDS];
    int unsigned             count;
    int unsigned             next;

    for (int unsigned index = 0; index < OPERANDS; index++) node[index] = operand_i[index];
    count = OPERANDS;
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
      word_o[index] = index < count ? node[index] : '0;
    end
  end

`ifndef SYNTHESIS
  // words against a plain sum
  always_comb begin
    logic [WIDTH-1:0] total;
    logic [WIDTH-1:0] words;
    total = '0;
    words = '0;
    for (int unsigned index = 0; index < OPERANDS; index++) total += operand_i[index];
    for (int unsigned index = 0; index < WORDS; index++) words += word_o[index];
    if (!$isunknown(operand_i)) begin
      word_sum :
      assert final (words == total)
      else $error("%m: compressed words disagree with the plain sum");
    end
  end
`endif

endmodule
