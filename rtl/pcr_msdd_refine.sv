`include "pcr_assert.svh"

module pcr_msdd_refine
  import pcr_pkg::*;
#(
    parameter  int unsigned LANES              = 48,
    parameter  int unsigned TAPS               = 8,
    parameter  int unsigned WEIGHT [NUM_RINGS] = '{1, 5, 9},
    localparam int unsigned DIFF_W             = 8,
    localparam int unsigned TOTAL_W            = 8
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic                           clear_i,
    input  logic                           qpsk_i,
    input  logic  [ TAPS-1:0]              limit_i,
    input  logic  [LANES-1:0][PHASE_W-1:0] x_i,
    input  logic  [LANES-1:0]              usable_i,
    input  ring_e [LANES-1:0]              ring_i,
    input  logic  [LANES-1:0][ DIFF_W-1:0] negated_estimate_i,
    input  logic  [LANES-1:0][PHASE_W-1:0] error_i,
    output logic                           valid_o,
    output logic  [LANES-1:0][PHASE_W-1:0] phase_o
);

  localparam int unsigned WINDOW = TAPS + LANES;

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic               usable;
    ring_e              ring;
  } decided_entry_t;

  // |e| <= 64, the limit on the distance of a 16-QAM tap from the estimate
  function automatic logic near(input logic [DIFF_W-1:0] diff);
    return diff[DIFF_W-1] == diff[DIFF_W-2] || diff == DIFF_W'(64);
  endfunction

  function automatic logic [TOTAL_W-1:0] decided_weight(input ring_e ring);
    unique case (ring)
      RING_MIDDLE: return TOTAL_W'(WEIGHT[RING_MIDDLE]);
      RING_OUTER:  return TOTAL_W'(WEIGHT[RING_OUTER]);
      default:     return TOTAL_W'(WEIGHT[RING_INNER]);
    endcase
  endfunction

  logic                                                  valid_q;
  decided_entry_t [  TAPS-1:0]                           decided_history_q;
  decided_entry_t [WINDOW-1:0]                           decided_window;
  logic           [ LANES-1:0][   TAPS-1:0][ DIFF_W-1:0] diff_d;
  logic           [ LANES-1:0][   TAPS-1:0][ DIFF_W-1:0] diff_q;
  logic           [ LANES-1:0][   TAPS-1:0]              tap_d;
  logic           [ LANES-1:0][   TAPS-1:0]              tap_q;
  ring_e          [ LANES-1:0][   TAPS-1:0]              ring_d;
  ring_e          [ LANES-1:0][   TAPS-1:0]              ring_q;
  logic           [ LANES-1:0][   TAPS-1:0][TOTAL_W-1:0] weight_d;
  logic           [ LANES-1:0][TOTAL_W-1:0]              total_sum_d;
  logic           [ LANES-1:0][TOTAL_W-1:0]              total_carry_d;
  logic           [ LANES-1:0][TOTAL_W-1:0]              total_sum_q;
  logic           [ LANES-1:0][TOTAL_W-1:0]              total_carry_q;
  logic           [ LANES-1:0][PHASE_W-1:0]              offset_d;
  logic           [ LANES-1:0][PHASE_W-1:0]              offset_q;

  // window of the decided symbols, each tap folded about the lane's own estimate
  always_comb begin
    // a cleared entry is never a tap, so the clear masks its usable flag only
    for (int tap = 0; tap < TAPS; tap++) begin
      decided_window[tap] = decided_history_q[tap];
      decided_window[tap].usable = decided_history_q[tap].usable && !clear_i;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      decided_window[TAPS+lane].phase  = x_i[lane];
      decided_window[TAPS+lane].usable = usable_i[lane];
      decided_window[TAPS+lane].ring   = ring_i[lane];
    end

    // x - C with -C = e - psi of the pass before, in the low eight bits that fold8 keeps
    for (int lane = 0; lane < LANES; lane++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        decided_entry_t entry;
        entry = decided_window[TAPS+lane-tap-1];
        ring_d[lane][tap] = entry.ring;
        diff_d[lane][tap] = DIFF_W'(entry.phase) + negated_estimate_i[lane];
        tap_d[lane][tap] = entry.usable && limit_i[tap] && (qpsk_i || near(diff_d[lane][tap]));
        weight_d[lane][tap] = tap_d[lane][tap] ? decided_weight(entry.ring) : '0;
      end
      offset_d[lane] = error_i[lane];
    end
  end

  // the total weight leaves in carry-save form, and the normalization adds it
  for (genvar lane = 0; lane < LANES; lane++) begin : g_total
    pcr_cfo_csa #(
        .OPERANDS(TAPS),
        .WIDTH   (TOTAL_W)
    ) u_total (
        .operand_i(weight_d[lane]),
        .sum_o    (total_sum_d[lane]),
        .carry_o  (total_carry_d[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_history_q <= '0;
    end else if (valid_i) begin
      decided_history_q <= decided_window[LANES+:TAPS];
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
      diff_q   <= diff_d;
      tap_q    <= tap_d;
      ring_q   <= ring_d;
      total_sum_q   <= total_sum_d;
      total_carry_q <= total_carry_d;
      offset_q <= offset_d;
    end
  end

  // weighted sum and total, scaling and e - corr in four stages
  pcr_msdd_norm #(
      .LANES      (LANES),
      .TAPS       (TAPS),
      .WEIGHT     (WEIGHT),
      .SPLIT_TABLE(1'b1)
  ) u_norm (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_q),
      .diff_i  (diff_q),
      .tap_i   (tap_q),
      .ring_i  (ring_q),
      .total_sum_i  (total_sum_q),
      .total_carry_i(total_carry_q),
      .offset_i(offset_q),
      .valid_o (valid_o),
      .phase_o (phase_o)
  );

  `PCR_ASSERT(InputKnown, valid_i |-> !$isunknown({clear_i, qpsk_i, limit_i, x_i, usable_i, ring_i,
                                                   negated_estimate_i, error_i}))
  `PCR_ASSERT(HistoryHolds, !valid_i |=> $stable(decided_history_q))

  // history entries older than the clear beat must come out unusable
  if (LANES < TAPS) begin : g_clear_check
    logic [TAPS-LANES-1:0] kept_usable;

    always_comb begin
      for (int tap = 0; tap < TAPS - LANES; tap++) kept_usable[tap] = decided_history_q[tap].usable;
    end

    `PCR_ASSERT(HistoryClears, valid_i && clear_i |=> kept_usable == '0)
  end

endmodule
