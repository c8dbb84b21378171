module pcr_cfo_loop_check
  import pcr_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              valid_i,
    input logic              restart_i,
    input logic [FREQ_W-1:0] rate_i,
    input logic [FREQ_W-1:0] ndref_i,
    input logic [FREQ_W-1:0] eps_w,
    input logic              valid9_q,
    input logic [FREQ_W-1:0] v_q,
    input logic [FREQ_W-1:0] r_q,
    input logic [FREQ_W-1:0] v_step_q,
    input logic [FREQ_W-1:0] eps_r_q,
    input logic [FREQ_W-1:0] v_shift_w_q,
    input logic [FREQ_W-1:0] v_shift_r_q
);

  // every sum of the recursion as a plain modulo 2^28 sum of its operands
  logic [FREQ_W-1:0] v_expected;
  logic [FREQ_W-1:0] r_expected;
  logic [FREQ_W-1:0] step_expected;

  assign v_expected = v_q + v_step_q - v_shift_w_q;
  assign r_expected = r_q + eps_r_q - v_shift_r_q;
  assign step_expected = (restart_i ? rate_i : r_expected) + ndref_i + eps_w;

  logic              loop_check_q;
  logic              step_check_q;
  logic [FREQ_W-1:0] v_expected_q;
  logic [FREQ_W-1:0] r_expected_q;
  logic [FREQ_W-1:0] step_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_check_q <= 1'b0;
      step_check_q <= 1'b0;
    end else begin
      loop_check_q <= valid9_q;
      step_check_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    v_expected_q    <= v_expected;
    r_expected_q    <= r_expected;
    step_expected_q <= step_expected;
  end

  // formal form, one expression per clock
  v_wraps :
  assert property (@(posedge clk_i) !rst_ni || !loop_check_q || v_q == v_expected_q);
  r_wraps :
  assert property (@(posedge clk_i) !rst_ni || !loop_check_q || r_q == r_expected_q);
  step_wraps :
  assert property (@(posedge clk_i) !rst_ni || !step_check_q || v_step_q == step_expected_q);

`ifndef FORMAL
  // concurrent form
  LoopWraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid9_q |=> v_q == v_expected_q && r_q == r_expected_q);
  StepWraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |=> v_step_q == step_expected_q);
`endif

endmodule
