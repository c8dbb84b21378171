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
    input logic                     seeded,
    input logic        [FREQ_W-1:0] base_next_q,
    input logic        [FREQ_W-1:0] base_rate_q,
    input logic        [FREQ_W-1:0] seed_ref_q,
    input logic        [FREQ_W-1:0] seed_after_q,
    input logic                     valid10_q,
    input logic        [SLOT_W-1:0] slot10_q,
    input logic        [FREQ_W-1:0] ref_next10_q,
    input logic        [FREQ_W-1:0] reference_v,
    input logic        [FREQ_W-1:0] reference_r,
    input logic        [ (1 << SLOT_W)-1:0][FREQ_W-1:0] history_q,
    input logic        [7:0][W_W-1:0] w_copy_q,
    input logic        [7:0][RAMP_RATE_W-1:0] u_copy_q
);

  localparam int unsigned W0_SHIFT = FREQ_W - W_W;

  // every sum as a plain modulo 2^28 sum of its operands
  logic [FREQ_W-1:0] ramp_expected;
  logic [FREQ_W-1:0] history_expected;
  logic [FREQ_W-1:0] seed_expected;
  logic [FREQ_W-1:0] seed_after_expected;

  assign ramp_expected = base_next_q + base_rate_q;
  assign history_expected = ref_next10_q + reference_v + (reference_r << 3) + (reference_r << 2);
  assign seed_expected = {w_seed_i, W0_SHIFT'(0)} + r_seed_i;
  assign seed_after_expected = {w_seed_i, W0_SHIFT'(0)} + (r_seed_i << 1) + r_seed_i;

  logic              ramp_check_q;
  logic              history_check_q;
  logic              seed_check_q;
  logic [FREQ_W-1:0] ramp_expected_q;
  logic [FREQ_W-1:0] history_expected_q;
  logic [SLOT_W-1:0] slot_q;
  logic [FREQ_W-1:0] seed_expected_q;
  logic [FREQ_W-1:0] seed_after_expected_q;
  logic              ordinary;

  assign ordinary = valid_i && !first_i && !seeded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_check_q    <= 1'b0;
      history_check_q <= 1'b0;
      seed_check_q    <= 1'b0;
    end else begin
      ramp_check_q    <= ordinary;
      history_check_q <= valid10_q;
      seed_check_q    <= valid_i && seed_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ramp_expected_q       <= ramp_expected;
    history_expected_q    <= history_expected;
    slot_q                <= slot10_q;
    seed_expected_q       <= seed_expected;
    seed_after_expected_q <= seed_after_expected;
  end

  // formal form, one expression per clock
  ref_wraps :
  assert property (@(posedge clk_i) !rst_ni || !ramp_check_q || base_next_q == ramp_expected_q);
  history_wraps :
  assert property (@(posedge clk_i)
      !rst_ni || !history_check_q || history_q[slot_q] == history_expected_q);
  seed_wraps :
  assert property (@(posedge clk_i) !rst_ni || !seed_check_q || seed_ref_q == seed_expected_q
      && seed_after_q == seed_after_expected_q);

  // induction lemma: the copies of w and u for the ramp trees are loaded together
  copies_lemma :
  assert property (@(posedge clk_i)
      !rst_ni || w_copy_q == {8{w_copy_q[0]}} && u_copy_q == {8{u_copy_q[0]}});

  // a positive rate carries the restart ramp from the top of the range to the bottom
  logic [FREQ_W-1:0] base_before_q;
  logic [FREQ_W-1:0] rate_before_q;

  always_ff @(posedge clk_i) begin
    base_before_q <= base_next_q;
    rate_before_q <= base_rate_q;
  end

  ref_wrap_reached :
  cover property (@(posedge clk_i) rst_ni && ramp_check_q && !rate_before_q[FREQ_W-1]
      && !base_before_q[FREQ_W-1] && base_next_q[FREQ_W-1]);

`ifndef FORMAL
  // concurrent form
  ReferenceWraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ordinary |=> base_next_q == ramp_expected_q);
  HistoryWraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid10_q |=> history_q[$past(slot10_q)] == $past(history_expected));
  SeedWraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && seed_i |=> seed_ref_q == seed_expected_q && seed_after_q == seed_after_expected_q);
`endif

  logic unused_bypass;
  assign unused_bypass = bypass_i;

endmodule
