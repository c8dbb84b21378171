`include "pcr_assert.svh"

module pcr_cordic_lane
  import pcr_pkg::*;
#(
    parameter int unsigned BIAS_W = 20
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [LAT_CORDIC-1:0] advance_i,
    input  sample_t                      sample_i,
    input  logic signed [    BIAS_W-1:0] bias_inner_i,
    input  logic signed [    BIAS_W-1:0] bias_outer_i,
    input  logic                         outer_allowed_i,
    output logic        [   PHASE_W-1:0] phase_o,
    output logic        [     MAG_W-1:0] mag_o,
    output ring_e                        ring_o,
    output logic                         zero_o
);

  localparam int unsigned XY_W = 15;
  localparam int unsigned ANGLE_W = 14;
  localparam int unsigned ROUND_BITS = ANGLE_W - PHASE_W;
  localparam int unsigned SCALED_W = XY_W + 4;
  localparam int unsigned MAG_SHIFT = 7;
  localparam int unsigned ITERATIONS = 12;
  localparam int unsigned LAST = ITERATIONS - 1;
  localparam int unsigned PAIR_W = IQ_W + 2;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(2 ** (ANGLE_W - 1));
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  // one stage per iteration, then the output stage
  if (LAT_CORDIC != ITERATIONS + 1) begin : g_latency_check
    $error("LAT_CORDIC must be ITERATIONS + 1");
  end

  typedef struct packed {
    logic signed [XY_W-1:0] x;
    logic signed [XY_W-1:0] y;
    logic [ANGLE_W-1:0]     z;
  } vector_t;

  // atan(2^-i) in units of 2*pi/16384
  function automatic logic [ANGLE_W-1:0] arctangent(input int unsigned step);
    unique case (step)
      0: return ANGLE_W'(2048);
      1: return ANGLE_W'(1209);
      2: return ANGLE_W'(639);
      3: return ANGLE_W'(324);
      4: return ANGLE_W'(163);
      5: return ANGLE_W'(81);
      6: return ANGLE_W'(41);
      7: return ANGLE_W'(20);
      8: return ANGLE_W'(10);
      9: return ANGLE_W'(5);
      10: return ANGLE_W'(3);
      default: return ANGLE_W'(1);
    endcase
  endfunction

  function automatic vector_t rotate(input vector_t value, input int unsigned step);
    vector_t result;
    if (!value.y[XY_W-1]) begin
      result.x = value.x + (value.y >>> step);
      result.y = value.y - (value.x >>> step);
    end else begin
      result.x = value.x - (value.y >>> step);
      result.y = value.y + (value.x >>> step);
    end
    result.z = value.z;
    return result;
  endfunction

  function automatic logic [ANGLE_W-1:0] turn(input logic [ANGLE_W-1:0] angle, input logic negative,
                                              input int unsigned step);
    return negative ? angle - arctangent(step) : angle + arctangent(step);
  endfunction

  // stage 1: pre-rotation and iteration 0 together
  //
  // After the pre-rotation by s = sign(I), iteration 0 gives X = 4*s*(I + c*Q) and
  // Y = 4*s*(Q - c*I) with c = +1 when s*Q >= 0. Each is one of I + Q, I - Q and their
  // negatives, so the four sums run side by side on 12 bits and the signs only select.
  logic i_negative;
  logic y_nonnegative;
  logic signed [PAIR_W-1:0] wide_i;
  logic signed [PAIR_W-1:0] wide_q;
  logic signed [PAIR_W-1:0] sum;
  logic signed [PAIR_W-1:0] difference;
  logic signed [PAIR_W-1:0] negative_sum;
  logic signed [PAIR_W-1:0] negative_difference;
  logic signed [PAIR_W-1:0] pair_x;
  logic signed [PAIR_W-1:0] pair_y;
  vector_t start;

  assign wide_i = PAIR_W'(sample_i.i);
  assign wide_q = PAIR_W'(sample_i.q);
  assign sum = wide_i + wide_q;
  assign difference = wide_i - wide_q;
  assign negative_sum = -wide_i - wide_q;
  assign negative_difference = wide_q - wide_i;

  assign i_negative = sample_i.i[IQ_W-1];
  assign y_nonnegative = i_negative ? (sample_i.q[IQ_W-1] || sample_i.q == '0) :
      !sample_i.q[IQ_W-1];

  always_comb begin
    unique case ({
      i_negative, y_nonnegative
    })
      2'b01: begin
        pair_x = sum;
        pair_y = negative_difference;
      end
      2'b00: begin
        pair_x = difference;
        pair_y = sum;
      end
      2'b11: begin
        pair_x = negative_sum;
        pair_y = difference;
      end
      default: begin
        pair_x = negative_difference;
        pair_y = negative_sum;
      end
    endcase
    start.x = XY_W'(pair_x) <<< 2;
    start.y = XY_W'(pair_y) <<< 2;
    start.z = (i_negative ? HALF_TURN : '0) + (y_nonnegative ? arctangent(0) : -arctangent(0));
  end

  // stages 2 to 12: iterations 1 to 11 on X and Y, the last one on X only
  //
  // Z follows one stage behind, turned by a copy of the sign of Y taken a clock later, so
  // that the sign bit of Y drives only the X and Y adders. Synthesis merges a plain
  // duplicate of the sign flop. Iteration 11 reaches Z in the phase rounding.
  vector_t stage_q[1:LAST];
  vector_t last;
  logic [ITERATIONS:2] turn_q;
  logic signed [XY_W-1:0] last_x_q;
  logic [ANGLE_W-1:0] last_z_q;
  logic [ITERATIONS:1] zero_q;

  assign last = rotate(stage_q[LAST], LAST);

  always_ff @(posedge clk_i) begin
    if (advance_i[0]) begin
      stage_q[1] <= start;
      zero_q[1]  <= sample_i == '0;
    end
    if (advance_i[1]) begin
      stage_q[2] <= rotate(stage_q[1], 1);
      turn_q[2]  <= stage_q[1].y[XY_W-1];
      zero_q[2]  <= zero_q[1];
    end
    for (int stage = 3; stage <= LAST; stage++) begin
      if (advance_i[stage-1]) begin
        stage_q[stage]   <= rotate(stage_q[stage-1], stage - 1);
        stage_q[stage].z <= turn(stage_q[stage-1].z, turn_q[stage-1], stage - 2);
        turn_q[stage]    <= stage_q[stage-1].y[XY_W-1];
        zero_q[stage]    <= zero_q[stage-1];
      end
    end
    if (advance_i[LAST]) begin
      last_x_q <= last.x;
      last_z_q <= turn(stage_q[LAST].z, turn_q[LAST], LAST - 1);
      turn_q[ITERATIONS] <= stage_q[LAST].y[XY_W-1];
      zero_q[ITERATIONS] <= zero_q[LAST];
    end
  end

  // output stage, registered by the parent when advance_i[ITERATIONS] is set
  logic [SCALED_W-1:0] magnitude;
  logic [BIAS_W-1:0] wide_magnitude;
  logic [SCALED_W-MAG_SHIFT-1:0] rounded;
  logic signed [BIAS_W-1:0] inner_margin;
  logic signed [BIAS_W-1:0] outer_margin;

  assign magnitude = SCALED_W'($unsigned(last_x_q));
  assign wide_magnitude = BIAS_W'(magnitude);
  assign rounded = (SCALED_W - MAG_SHIFT)'(((magnitude << 3) + (magnitude << 2) + magnitude
      + SCALED_W'(64)) >> MAG_SHIFT);

  // the ring compares run beside the magnitude adder rather than after it
  assign inner_margin = (wide_magnitude << 3) + (wide_magnitude << 2) + wide_magnitude + bias_inner_i;
  assign outer_margin = (wide_magnitude << 3) + (wide_magnitude << 2) + wide_magnitude + bias_outer_i;

  // (Z +- 1 + 8) >> 4 rounds up when the low bits reach 7 or 9
  logic [ROUND_BITS-1:0] round_limit;

  assign round_limit = turn_q[ITERATIONS] ? ROUND_BITS'(9) : ROUND_BITS'(7);

  always_comb begin
    phase_o = last_z_q[ANGLE_W-1:ROUND_BITS] + PHASE_W'(last_z_q[ROUND_BITS-1:0] >= round_limit);
    if (rounded > (SCALED_W - MAG_SHIFT)'(MAG_MAX)) mag_o = MAG_MAX;
    else mag_o = rounded[MAG_W-1:0];
    if (inner_margin < 0) ring_o = RING_INNER;
    else if (outer_margin >= 0 && outer_allowed_i) ring_o = RING_OUTER;
    else ring_o = RING_MIDDLE;
    zero_o = zero_q[ITERATIONS];
    if (zero_q[ITERATIONS]) begin
      phase_o = '0;
      mag_o   = '0;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{last.y, last.z};

  // assertions
  `PCR_ASSERT(RightHalfPlane, advance_i[1] |-> !stage_q[1].x[XY_W-1])
  `PCR_ASSERT(MagnitudeNonNegative, advance_i[ITERATIONS] |-> !last_x_q[XY_W-1])
  `PCR_ASSERT(ZeroStaysZero, advance_i[ITERATIONS] && zero_q[ITERATIONS] |-> last_x_q == '0)
  `PCR_ASSERT(ZeroOutput, advance_i[ITERATIONS] && zero_o |-> phase_o == '0 && mag_o == '0)

endmodule
