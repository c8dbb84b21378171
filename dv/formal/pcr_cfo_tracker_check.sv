module pcr_cfo_tracker_check
  import pcr_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     valid_i,
    input logic                     first_i,
    input logic                     bypass_i,
    input logic                     seed_i,
    input logic signed [   W_W-1:0] w_seed_i,
    input logic signed [FREQ_W-1:0] r_seed_i,
    input logic                     restart,
    input logic                     seeded,
    input logic                     detector_live,
    input logic        [FREQ_W-1:0] detector_eps_r,
    input logic        [FREQ_W-1:0] detector_eps_w_next,
    input logic        [FREQ_W-1:0] detector_ndref_next,
    input logic        [FREQ_W-1:0] v_q,
    input logic        [FREQ_W-1:0] r_q,
    input logic        [FREQ_W-1:0] v_step_q,
    input logic        [FREQ_W-1:0] v_shift_w_q,
    input logic        [FREQ_W-1:0] v_shift_r_q,
    input logic        [FREQ_W-1:0] loop_ref_next_q,
    input logic                     w_live_q,
    input logic        [FREQ_W-1:0] ref_q,
    input logic        [FREQ_W-1:0] hold_rate_q,
    input logic        [FREQ_W-1:0] seed_next_q
);

  localparam int unsigned W0_SHIFT = FREQ_W - W_W;

  // every sum of the recursion as a plain modulo 2^28 sum of its operands
  logic [FREQ_W-1:0] v_expected;
  logic [FREQ_W-1:0] r_expected;
  logic [FREQ_W-1:0] step_expected;
  logic [FREQ_W-1:0] ref_loop_next;
  logic [FREQ_W-1:0] ref_ramp_expected;
  logic [FREQ_W-1:0] seed_expected;

  assign v_expected = v_q + v_step_q - v_shift_w_q;
  assign r_expected = r_q + detector_eps_r - v_shift_r_q;
  assign step_expected = r_q + detector_ndref_next + detector_eps_w_next + detector_eps_r
      - v_shift_r_q;
  assign ref_loop_next = loop_ref_next_q + v_q + (r_q << 2) + (r_q << 1) + r_q;
  assign ref_ramp_expected = ref_q + hold_rate_q;
  assign seed_expected = {w_seed_i, W0_SHIFT'(0)} + r_seed_i;

  logic              loop_check_q;
  logic              beat_check_q;
  logic              ref_loop_check_q;
  logic              ref_ramp_check_q;
  logic              seed_check_q;
  logic [FREQ_W-1:0] v_expected_q;
  logic [FREQ_W-1:0] r_expected_q;
  logic [FREQ_W-1:0] step_expected_q;
  logic [FREQ_W-1:0] ref_loop_q;
  logic [FREQ_W-1:0] ref_expected_q;
  logic [FREQ_W-1:0] seed_expected_q;
  logic              ordinary;

  assign ordinary = valid_i && !first_i && !bypass_i && !seeded;

  // the step is formed again on every beat, and after a clear the simulator can see it formed
  // from unknown detector outputs that no live beat reads
  logic step_known;

`ifdef FORMAL
  assign step_known = 1'b1;
`else
  assign step_known = !$isunknown(step_expected);
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_check_q     <= 1'b0;
      beat_check_q     <= 1'b0;
      ref_loop_check_q <= 1'b0;
      ref_ramp_check_q <= 1'b0;
      seed_check_q     <= 1'b0;
    end else begin
      loop_check_q     <= valid_i && !restart && detector_live;
      beat_check_q     <= valid_i && step_known;
      ref_loop_check_q <= ordinary && w_live_q;
      ref_ramp_check_q <= ordinary && !w_live_q;
      seed_check_q     <= valid_i && seed_i;
    end
  end

  // W(n-1) + 7 R(n-1) of the previous valid beat, which the live path loads into REF
  always_ff @(posedge clk_i) begin
    if (valid_i) ref_loop_q <= ref_loop_next;
  end

  always_ff @(posedge clk_i) begin
    v_expected_q    <= v_expected;
    r_expected_q    <= r_expected;
    step_expected_q <= step_expected;
    ref_expected_q  <= w_live_q ? ref_loop_q : ref_ramp_expected;
    seed_expected_q <= seed_expected;
  end

  // formal form, one expression per clock
  v_wraps :
  assert property (@(posedge clk_i) !rst_ni || !loop_check_q || v_q == v_expected_q);
  r_wraps :
  assert property (@(posedge clk_i) !rst_ni || !loop_check_q || r_q == r_expected_q);
  step_wraps :
  assert property (@(posedge clk_i) !rst_ni || !beat_check_q || v_step_q == step_expected_q);
  ref_wraps :
  assert property (@(posedge clk_i)
      !rst_ni || !(ref_loop_check_q || ref_ramp_check_q) || ref_q == ref_expected_q);
  seed_wraps :
  assert property (@(posedge clk_i) !rst_ni || !seed_check_q || seed_next_q == seed_expected_q);

  // a positive rate carries REF from the top of the range to the bottom
  logic [FREQ_W-1:0] ref_before_q;
  logic [FREQ_W-1:0] rate_before_q;

  always_ff @(posedge clk_i) begin
    ref_before_q  <= ref_q;
    rate_before_q <= hold_rate_q;
  end

  ref_wrap_reached :
  cover property (@(posedge clk_i) rst_ni && ref_ramp_check_q && !rate_before_q[FREQ_W-1]
      && !ref_before_q[FREQ_W-1] && ref_q[FREQ_W-1]);

`ifndef FORMAL
  // concurrent form
  LoopWraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && !restart && detector_live |=> v_q == v_expected_q && r_q == r_expected_q);
  StepWraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && step_known |=> v_step_q == step_expected_q);
  ReferenceWraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ordinary |=> ref_q == ref_expected_q);
  SeedWraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && seed_i |=> seed_next_q == seed_expected_q);
`endif

endmodule
