`include "pcr_assert.svh"

module pcr_msdd_decide
  import pcr_pkg::*;
#(
    parameter  int unsigned LANES       = 48,
    localparam int unsigned THRESHOLD_W = 13
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   valid_i,
    input  logic                                   qpsk_i,
    input  logic  [    LANES-1:0][    PHASE_W-1:0] error_i,
    input  logic  [    LANES-1:0][    PHASE_W-1:0] psi_i,
    input  logic  [    LANES-1:0][      MAG_W-1:0] mag_i,
    input  logic  [    LANES-1:0]                  zero_i,
    input  logic  [RING_BINS-1:0][THRESHOLD_W-1:0] inner_i,
    input  logic  [RING_BINS-1:0][THRESHOLD_W-1:0] outer_i,
    output logic  [    LANES-1:0][    PHASE_W-1:0] x_o,
    output ring_e [    LANES-1:0]                  ring_o
);

  localparam int unsigned DIFF_W = 8;
  localparam int unsigned BIN_W = $clog2(RING_BINS);
  localparam logic [PHASE_W-1:0] OFFSET = PHASE_W'(MIDDLE_OFFSET);

  logic  [LANES-1:0][PHASE_W-1:0] x_d;
  ring_e [LANES-1:0]              ring_d;

  // ring rule on the error, then the sub-point offset removed from psi
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [     DIFF_W-1:0] folded;
      logic        [      BIN_W-1:0] bin;
      logic        [THRESHOLD_W-1:0] mag;
      logic        [    PHASE_W-1:0] plus;
      logic        [    PHASE_W-1:0] minus;

      folded = fold8(error_i[lane]);
      bin = angle_bin(folded);
      mag = THRESHOLD_W'(mag_i[lane]);
      plus = psi_i[lane] + OFFSET;
      minus = psi_i[lane] - OFFSET;

      if (qpsk_i || zero_i[lane]) ring_d[lane] = RING_INNER;
      else if (mag < inner_i[bin]) ring_d[lane] = RING_INNER;
      else if (mag >= outer_i[bin]) ring_d[lane] = RING_OUTER;
      else ring_d[lane] = RING_MIDDLE;

      if (ring_d[lane] != RING_MIDDLE) x_d[lane] = psi_i[lane];
      else if (folded[DIFF_W-1]) x_d[lane] = plus;
      else x_d[lane] = minus;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      x_o    <= x_d;
      ring_o <= ring_d;
    end
  end

  `PCR_ASSERT(InputKnown, valid_i |-> !$isunknown({qpsk_i, error_i, psi_i, mag_i, zero_i}))
  `PCR_ASSERT(QpskInner, $past(valid_i && qpsk_i) |-> ring_o == '0)

endmodule
