module pcr_isolation_seed_event_check (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic first_i,
    input logic nosync_i,
    input logic nosync_before_i
);

  // no-sync events of the burst up to and with this beat, kept apart from the design
  logic nosync_burst_q;
  logic nosync_burst;

  assign nosync_burst = (!first_i && nosync_burst_q) || nosync_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) nosync_burst_q <= 1'b0;
    else if (valid_i) nosync_burst_q <= nosync_burst;
  end

  // formal form, one expression per clock
  seed_cancel_current :
  assert property (@(posedge clk_i) !rst_ni || !valid_i || nosync_before_i == nosync_burst);

  seed_cancel_reached :
  cover property (@(posedge clk_i) rst_ni && valid_i && first_i && nosync_burst_q);

`ifndef FORMAL
  // concurrent form
  SeedCancelCurrent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i |-> nosync_before_i == nosync_burst);
`endif

endmodule
