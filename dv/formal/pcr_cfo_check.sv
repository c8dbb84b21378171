module pcr_cfo_check
  import pcr_pkg::*;
#(
    parameter int unsigned LANES   = 48,
    parameter int unsigned LATENCY = LAT_CFO
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                valid_i,
    input logic                                first_i,
    input polar_t [    NUM_POL-1:0][LANES-1:0] polar_i,
    input logic   [     RAMP_W-1:0]            ramp_q,
    input logic   [        W_W-1:0]            w_i,
    input logic   [RAMP_RATE_W-1:0]            u_i,
    input logic                                valid_o,
    input polar_t [    NUM_POL-1:0][LANES-1:0] polar_o
);

  localparam int unsigned ROT_SHIFT = RAMP_W - PHASE_W;

  // G[j], the nearest integer to 32 j (j - LANES + 2) / LANES with ties taken upward
  function automatic int rate_weight(input int lane);
    int numerator;
    int denominator;
    int quotient;
    numerator = 64 * lane * (lane - int'(LANES) + 2) + int'(LANES);
    denominator = 2 * int'(LANES);
    quotient = numerator / denominator;
    if (numerator < 0 && quotient * denominator != numerator) quotient = quotient - 1;
    return quotient;
  endfunction

  function automatic logic [RAMP_W-1:0] phase_at(input logic [RAMP_W-1:0] base,
                                                 input logic [W_W-1:0] w,
                                                 input logic [RAMP_RATE_W-1:0] u, input int lane);
    logic [RAMP_W-1:0] w_wide;
    logic [RAMP_W-1:0] u_wide;
    w_wide = RAMP_W'($signed(w));
    u_wide = RAMP_W'($signed(u));
    return base + RAMP_W'(lane) * w_wide + RAMP_W'(rate_weight(lane)) * u_wide;
  endfunction

  // psi = wrap10(phase - rot), everything but the phase passes through
  function automatic polar_t derotate(input polar_t symbol, input logic [RAMP_W-1:0] theta);
    logic [RAMP_W-1:0] rounded;
    polar_t result;
    rounded = theta + (RAMP_W'(1) << (ROT_SHIFT - 1));
    result = symbol;
    result.phase = symbol.phase - rounded[RAMP_W-1:ROT_SHIFT];
    return result;
  endfunction

  // B(n), cleared on the first beat of a run or burst
  logic [RAMP_W-1:0] base;
  logic [RAMP_W-1:0] base_next;

  assign base = first_i ? '0 : ramp_q;
  assign base_next = phase_at(base, w_i, u_i, int'(LANES));

  logic              ramp_check_q;
  logic              rising_q;
  logic [RAMP_W-1:0] ramp_expected_q;
  logic [RAMP_W-1:0] base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ramp_check_q <= 1'b0;
    else ramp_check_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      ramp_expected_q <= base_next;
      base_q          <= base;
      rising_q        <= !w_i[W_W-1] && !u_i[RAMP_RATE_W-1];
    end
  end

  // expected output beat, carried for LATENCY clocks
  polar_t [NUM_POL-1:0][  LANES-1:0]            expected;
  polar_t [LATENCY-1:0][NUM_POL-1:0][LANES-1:0] expected_q;
  logic   [LATENCY-1:0]                         valid_q;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        expected[pol][lane] = derotate(polar_i[pol][lane], phase_at(base, w_i, u_i, lane));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], valid_i};
  end

  always_ff @(posedge clk_i) expected_q <= {expected_q[LATENCY-2:0], expected};

  // formal form, one expression per clock
  ramp_wraps :
  assert property (@(posedge clk_i) !rst_ni || !ramp_check_q || ramp_q == ramp_expected_q);
  output_in_step :
  assert property (@(posedge clk_i) !rst_ni || valid_o == valid_q[LATENCY-1]);

  // one assertion per lane, so that each can be proved apart
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    polar_t [NUM_POL-1:0] lane_out;
    polar_t [NUM_POL-1:0] lane_expected;

    for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
      assign lane_out[pol] = polar_o[pol][lane];
      assign lane_expected[pol] = expected_q[LATENCY-1][pol][lane];
    end

    derotation_wraps :
    assert property (@(posedge clk_i) !rst_ni || !valid_o || lane_out == lane_expected);
  end

  ramp_wrap_reached :
  cover property (@(posedge clk_i) rst_ni && ramp_check_q && rising_q && ramp_q < base_q);

`ifndef FORMAL
  // concurrent form
  RampWraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |=> ramp_q == ramp_expected_q);
  Derotation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> ##LATENCY valid_o && polar_o == expected_q[LATENCY-1]);
`endif

endmodule
