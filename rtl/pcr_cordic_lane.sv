`include "pcr_assert.svh"

module pcr_cordic_lane
  import pcr_pkg::*;
#(
    parameter int unsigned BIAS_W = 20
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic        [        7:0] advance_i,
    input  sample_t                   sample_i,
    input  logic signed [ BIAS_W-1:0] bias_inner_i,
    input  logic signed [ BIAS_W-1:0] bias_outer_i,
    input  logic                      outer_allowed_i,
    output logic        [PHASE_W-1:0] phase_o,
    output logic        [  MAG_W-1:0] mag_o,
    output ring_e                     ring_o,
    output logic                      zero_o
);

  localparam int unsigned XY_W = 15;
  localparam int unsigned ANGLE_W = 14;
  localparam int unsigned ROUND_BITS = ANGLE_W - PHASE_W;
  localparam int unsigned SCALED_W = XY_W + 4;
  localparam int unsigned MAG_SHIFT = 7;
  localparam int unsigned ITERATIONS = 12;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(2 ** (ANGLE_W - 1));
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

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
      result.z = value.z + arctangent(step);
    end else begin
      result.x = value.x - (value.y >>> step);
      result.y = value.y + (value.x >>> step);
      result.z = value.z - arctangent(step);
    end
    return result;
  endfunction

  // stage 1: pre-rotation into the right half plane, on 11 bits so -512 negates
  vector_t start;
  logic signed [XY_W-1:0] wide_i;
  logic signed [XY_W-1:0] wide_q;

  assign wide_i = XY_W'(sample_i.i);
  assign wide_q = XY_W'(sample_i.q);

  always_comb begin
    if (sample_i.i[IQ_W-1]) begin
      start.x = (-wide_i) <<< 2;
      start.y = (-wide_q) <<< 2;
      start.z = HALF_TURN;
    end else begin
      start.x = wide_i <<< 2;
      start.y = wide_q <<< 2;
      start.z = '0;
    end
  end

  // stages 2 to 7: two micro-rotations each
  vector_t stage_q[1:6];
  logic signed [XY_W-1:0] last_x_q;
  logic [ANGLE_W-1:0] last_z_q;
  logic [7:1] zero_q;
  vector_t last;

  assign last = rotate(rotate(stage_q[6], ITERATIONS - 2), ITERATIONS - 1);

  always_ff @(posedge clk_i) begin
    if (advance_i[0]) begin
      stage_q[1] <= start;
      zero_q[1]  <= sample_i == '0;
    end
    for (int stage = 2; stage <= 6; stage++) begin
      if (advance_i[stage-1]) begin
        stage_q[stage] <= rotate(rotate(stage_q[stage-1], 2 * stage - 4), 2 * stage - 3);
        zero_q[stage]  <= zero_q[stage-1];
      end
    end
    if (advance_i[6]) begin
      last_x_q  <= last.x;
      last_z_q  <= last.z;
      zero_q[7] <= zero_q[6];
    end
  end

  // output stage, registered by the parent when advance_i[7] is set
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

  always_comb begin
    phase_o = last_z_q[ANGLE_W-1:ROUND_BITS] + PHASE_W'(last_z_q[ROUND_BITS-1]);
    if (rounded > (SCALED_W - MAG_SHIFT)'(MAG_MAX)) mag_o = MAG_MAX;
    else mag_o = rounded[MAG_W-1:0];
    if (inner_margin < 0) ring_o = RING_INNER;
    else if (outer_margin >= 0 && outer_allowed_i) ring_o = RING_OUTER;
    else ring_o = RING_MIDDLE;
    zero_o = zero_q[7];
    if (zero_q[7]) begin
      phase_o = '0;
      mag_o   = '0;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{last_z_q[ROUND_BITS-2:0], last.y};

  // assertions
  `PCR_ASSERT(RightHalfPlane, advance_i[1] |-> !stage_q[1].x[XY_W-1])
  `PCR_ASSERT(MagnitudeNonNegative, advance_i[7] |-> !last_x_q[XY_W-1])
  `PCR_ASSERT(ZeroStaysZero, advance_i[7] && zero_q[7] |-> last_x_q == '0)
  `PCR_ASSERT(ZeroOutput, advance_i[7] && zero_o |-> phase_o == '0 && mag_o == '0)

endmodule
