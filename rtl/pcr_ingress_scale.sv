`include "pcr_assert.svh"

module pcr_ingress_scale #(
    parameter int unsigned FACTOR = 57,
    parameter int unsigned ROWS   = 2,
    parameter int unsigned WIDTH  = 24
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic [ROWS-1:0][WIDTH-1:0] row_i,
    output logic [     1:0][WIDTH-1:0] row_o
);

  localparam int unsigned DIGITS = $clog2(FACTOR + 1) + 1;

  // the factor in non-adjacent form, digits -1, 0 or 1
  function automatic int digit(input int unsigned position);
    int remaining;
    int value;
    remaining = FACTOR;
    value = 0;
    for (int unsigned step = 0; step <= position; step++) begin
      value = (remaining % 2 == 0) ? 0 : 2 - remaining % 4;
      remaining = (remaining - value) / 2;
    end
    return value;
  endfunction

  function automatic int unsigned digits_below(input int unsigned below);
    int unsigned count;
    count = 0;
    for (int unsigned position = 0; position < below; position++) begin
      if (digit(position) != 0) count++;
    end
    return count;
  endfunction

  function automatic int unsigned negative_digits();
    int unsigned count;
    count = 0;
    for (int unsigned position = 0; position < DIGITS; position++) begin
      if (digit(position) < 0) count++;
    end
    return count;
  endfunction

  localparam int unsigned TERMS = digits_below(DIGITS);
  localparam int unsigned OPERANDS = ROWS * TERMS + 1;
  localparam logic [WIDTH-1:0] CORRECTION = WIDTH'(ROWS * negative_digits());

  if (FACTOR == 0 || OPERANDS < 3) begin : g_bad_factor
    $error("pcr_ingress_scale needs a factor with at least one digit");
  end

  logic [OPERANDS-1:0][WIDTH-1:0] terms;

  // a subtracted row enters inverted, and the +1 of every inverted row is one constant operand
  for (genvar position = 0; position < DIGITS; position++) begin : g_digit
    if (digit(position) != 0) begin : g_term
      localparam int unsigned TERM = digits_below(position);
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        if (digit(position) > 0) begin : g_add
          assign terms[ROWS*TERM+row] = row_i[row] << position;
        end else begin : g_subtract
          assign terms[ROWS*TERM+row] = ~(row_i[row] << position);
        end
      end
    end
  end

  assign terms[OPERANDS-1] = CORRECTION;

  pcr_ingress_compress #(
      .OPERANDS(OPERANDS),
      .WIDTH   (WIDTH)
  ) u_compress (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_i),
      .operand_i(terms),
      .row_o    (row_o)
  );

`ifndef SYNTHESIS
  logic [WIDTH-1:0] input_total;
  logic [WIDTH-1:0] scaled_plain;

  always_comb begin
    input_total = '0;
    for (int row = 0; row < ROWS; row++) input_total += row_i[row];
    scaled_plain = WIDTH'(input_total * FACTOR);
  end
`endif

  `PCR_ASSERT(ScaleExact, valid_i |-> WIDTH'(row_o[0] + row_o[1]) == scaled_plain)

endmodule
