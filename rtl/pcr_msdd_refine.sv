`include "pcr_assert.svh"

module pcr_msdd_refine
  import pcr_pkg::*;
#(
    parameter  int unsigned LANES             = 48,
    parameter  int unsigned TAPS              = 8,
    parameter  int unsigned AHEAD             = 0,
    parameter  int unsigned WEIGHT[NUM_RINGS] = '{1, 5, 9},
    localparam int unsigned DIFF_W            = 8
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic                           clear_i,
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
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUP_W = 6;

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic               usable;
    ring_e              ring;
  } decided_entry_t;

  // window entry of a tap: the first taps of a lane reach up to AHEAD lanes ahead in the beat,
  // the rest reach back from the symbol before the lane
  function automatic int tap_entry(input int lane, input int tap);
    int ahead;
    ahead = LANES - 1 - lane;
    if (ahead > int'(AHEAD)) ahead = AHEAD;
    if (tap < ahead) return TAPS + lane + tap + 1;
    return TAPS + lane + ahead - tap - 1;
  endfunction

  if (AHEAD >= TAPS) begin : g_bad_ahead
    $error("a refinement window needs at least one tap behind the lane");
  end

  logic                                                 valid_q;
  decided_entry_t [  TAPS-1:0]                          decided_history_q;
  decided_entry_t [WINDOW-1:0]                          decided_window;
  logic           [ LANES-1:0][   TAPS-1:0][DIFF_W-1:0] diff_d;
  logic           [ LANES-1:0][   TAPS-1:0][DIFF_W-1:0] diff_q;
  logic           [ LANES-1:0][   TAPS-1:0][NUM_RINGS-1:0] tap_ring_d;
  logic           [ LANES-1:0][   TAPS-1:0][NUM_RINGS-1:0] tap_ring_q;
  logic           [ LANES-1:0][TAPS/GROUP-1:0][GROUP_W-1:0] group_weight_d;
  logic           [ LANES-1:0][TAPS/GROUP-1:0][GROUP_W-1:0] group_weight_q;
  logic           [ LANES-1:0][PHASE_W-1:0]             offset_d;
  logic           [ LANES-1:0][PHASE_W-1:0]             offset_q;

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
    // The ring of each tap is decoded here, ahead of the weight tree, because the decode and its
    // fan-out to every term missed the clock in the stage after.
    for (int lane = 0; lane < LANES; lane++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        decided_entry_t entry;
        entry = decided_window[tap_entry(lane, tap)];
        diff_d[lane][tap] = DIFF_W'(entry.phase) + negated_estimate_i[lane];
        for (int ring = 0; ring < NUM_RINGS; ring++) begin
          tap_ring_d[lane][tap][ring] = entry.usable && limit_i[tap] && entry.ring == ring_e'(ring);
        end
      end

      // tap weights summed in groups of four, which keeps the total out of the tree stage
      group_weight_d[lane] = '0;
      for (int tap = 0; tap < TAPS; tap++) begin
        for (int ring = 0; ring < NUM_RINGS; ring++) begin
          if (tap_ring_d[lane][tap][ring]) begin
            group_weight_d[lane][tap/GROUP] += GROUP_W'(WEIGHT[ring]);
          end
        end
      end
      offset_d[lane] = error_i[lane];
    end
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
      tap_ring_q <= tap_ring_d;
      group_weight_q <= group_weight_d;
      offset_q <= offset_d;
    end
  end

  // total weight, weighted sum, scaling and e - corr in four stages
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
      .tap_ring_i(tap_ring_q),
      .group_weight_i(group_weight_q),
      .total_i ('0),
      .offset_i(offset_q),
      .valid_o (valid_o),
      .phase_o (phase_o)
  );

  `PCR_ASSERT(InputKnown, valid_i |-> !$isunknown({clear_i, limit_i, x_i, usable_i, ring_i,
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
