module pcr_msdd_check #(
    parameter bit BURST = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic first_i
);

  // the burst build passes beats to the detector before the first gate opening, and none of
  // them carries first, so the rule holds in the continuous build only
  if (!BURST) begin : g_cont
    logic entered_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) entered_q <= 1'b0;
      else if (valid_i) entered_q <= 1'b1;
    end

    // formal form, one expression per clock
    first_after_reset :
    assert property (@(posedge clk_i) !rst_ni || entered_q || !valid_i || first_i);

`ifndef FORMAL
    // concurrent form
    FirstAfterReset :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !entered_q |-> first_i);
`endif
  end else begin : g_burst
    logic unused;

    assign unused = valid_i ^ first_i;
  end

endmodule
