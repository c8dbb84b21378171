module pcr_egress_check (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic m_tvalid_o,
    input logic report_valid_o
);

  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= valid_i;
  end

  // formal form, one expression per clock
  output_follows_beat :
  assert property (@(posedge clk_i) !rst_ni || !(m_tvalid_o || report_valid_o) || valid_q);

  delivered_reached :
  cover property (@(posedge clk_i) rst_ni && m_tvalid_o);
  report_reached :
  cover property (@(posedge clk_i) rst_ni && report_valid_o);

`ifndef FORMAL
  // concurrent form
  OutputFollowsBeat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !valid_i |=> !m_tvalid_o && !report_valid_o);
`endif

endmodule
