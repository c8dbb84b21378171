module pcr_formal_reset (
    input logic clk_i,
    input logic rst_ni
);

  // every proof starts in reset, and the registers without reset start free
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);

endmodule
