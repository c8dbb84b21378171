`include "pcr_assert.svh"

module pcr_msdd_thresholds
  import pcr_pkg::*;
#(
    localparam int unsigned THRESHOLD_W = 13
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  logic [    ENV_W-1:0]                  env_i,
    output logic [RING_BINS-1:0][THRESHOLD_W-1:0] inner_o,
    output logic [RING_BINS-1:0][THRESHOLD_W-1:0] outer_o
);

  localparam int unsigned SCALE_W = 22;
  localparam int unsigned SCALE_SHIFT = 9;

  typedef struct packed {
    logic [SCALE_W-1:0] sum;
    logic [SCALE_W-1:0] carry;
  } scaled_t;

  // env * factor as a carry-save pair, one shifted copy of env per set bit
  function automatic scaled_t scale_env(input logic [ENV_W-1:0] env, input int unsigned factor);
    scaled_t               acc;
    logic    [SCALE_W-1:0] term;
    acc = '0;
    for (int bit_index = 0; bit_index < RING_FACTOR_W; bit_index++) begin
      if (((factor >> bit_index) & 1) != 0) begin
        term = SCALE_W'(env) << bit_index;
        acc = '{
            sum: acc.sum ^ acc.carry ^ term,
            carry: ((acc.sum & acc.carry) | (acc.sum & term) | (acc.carry & term)) << 1
        };
      end
    end
    return acc;
  endfunction

  logic                                     valid_q;
  logic    [    ENV_W-1:0]                  env_q;
  scaled_t [RING_BINS-1:0]                  inner_scaled_d;
  scaled_t [RING_BINS-1:0]                  inner_scaled_q;
  scaled_t [RING_BINS-1:0]                  outer_scaled_d;
  scaled_t [RING_BINS-1:0]                  outer_scaled_q;
  logic    [RING_BINS-1:0][THRESHOLD_W-1:0] inner_d;
  logic    [RING_BINS-1:0][THRESHOLD_W-1:0] outer_d;

  always_comb begin
    for (int bin = 0; bin < RING_BINS; bin++) begin
      inner_scaled_d[bin] = scale_env(env_i, RING_CIN[bin]);
      outer_scaled_d[bin] = scale_env(env_i, RING_COUT[bin]);
      inner_d[bin] = THRESHOLD_W'((inner_scaled_q[bin].sum + inner_scaled_q[bin].carry)
                                  >> SCALE_SHIFT);
      outer_d[bin] = THRESHOLD_W'((outer_scaled_q[bin].sum + outer_scaled_q[bin].carry)
                                  >> SCALE_SHIFT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      inner_scaled_q <= inner_scaled_d;
      outer_scaled_q <= outer_scaled_d;
      env_q <= env_i;
    end
    if (valid_q) begin
      inner_o <= inner_d;
      outer_o <= outer_d;
    end
  end

`ifndef SYNTHESIS
  logic [ENV_W-1:0] env_out_q;

  always_ff @(posedge clk_i) begin
    if (valid_q) env_out_q <= env_q;
  end

  logic valid_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_out_q <= 1'b0;
    else valid_out_q <= valid_q;
  end

  for (genvar bin = 0; bin < RING_BINS; bin++) begin : g_check
    `PCR_ASSERT(InnerMatches, valid_out_q |-> inner_o[bin] == threshold_inner(env_out_q, 3'(bin)))
    `PCR_ASSERT(OuterMatches, valid_out_q |-> outer_o[bin] == threshold_outer(env_out_q, 3'(bin)))
  end
`endif

endmodule
