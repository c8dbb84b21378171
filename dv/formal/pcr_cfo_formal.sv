module pcr_cfo_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter bit          BURST = 1'b1
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            valid_i,
    input polar_t    [NUM_POL-1:0][LANES-1:0]              polar_i,
    input logic      [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    input sideband_t                                       sb_i
);

  logic                                 valid;
  polar_t      [NUM_POL-1:0][LANES-1:0] polar;
  sideband_t                            sb;
  logic signed [    W_W-1:0]            w_est;

  pcr_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // valid is low in reset, as it is behind the reset valid registers upstream
  valid_in_reset :
  assume property (@(posedge clk_i) rst_ni || !valid_i);

  pcr_cfo #(
      .LANES(LANES),
      .BURST(BURST)
  ) u_cfo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .polar_i(polar_i),
      .dphi_i (dphi_i),
      .sb_i   (sb_i),
      .valid_o(valid),
      .polar_o(polar),
      .sb_o   (sb),
      .w_est_o(w_est)
  );

  // induction lemma: the live REF stage holds the sum of the previous valid beat
  logic seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seen_q <= 1'b0;
    else if (valid_i) seen_q <= 1'b1;
  end

  live_after_beat_lemma :
  assert property (@(posedge clk_i) !rst_ni || seen_q || !u_cfo.u_tracker.w_live_q);
  reference_stage_lemma :
  assert property (@(posedge clk_i) !rst_ni || !seen_q
      || FREQ_W'(u_cfo.u_tracker.ref_sum_q + u_cfo.u_tracker.ref_carry_q + 1'b1)
      == u_cfo.u_tracker.u_tracker_check.ref_loop_q);

endmodule
