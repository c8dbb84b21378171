module pcr_egress_check #(
    parameter int unsigned CUT_DELAY = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic cut_i,
    input logic m_tvalid_o,
    input logic report_valid_o
);

  logic valid_q;
  logic slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= valid_i;
  end

  // the closing beat of a burst cut by a disable takes the slot after the run's last beat
  if (CUT_DELAY > 0) begin : g_cut
    logic [CUT_DELAY:0] cut_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) cut_q <= '0;
      else cut_q <= {cut_q[CUT_DELAY-1:0], cut_i};
    end

    assign slot = valid_q || cut_q[CUT_DELAY];
  end else begin : g_no_cut
    logic unused_cut;

    assign unused_cut = cut_i;
    assign slot = valid_q;
  end

  // formal form, one expression per clock
  output_follows_beat :
  assert property (@(posedge clk_i) !rst_ni || !(m_tvalid_o || report_valid_o) || slot);

  delivered_reached :
  cover property (@(posedge clk_i) rst_ni && m_tvalid_o);
  report_reached :
  cover property (@(posedge clk_i) rst_ni && report_valid_o);

`ifndef FORMAL
  // concurrent form
  OutputFollowsBeat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !slot |-> !m_tvalid_o && !report_valid_o);
`endif

endmodule
