`include "pcr_assert.svh"

module pcr_msdd_anchor
  import pcr_pkg::*;
#(
    parameter  int unsigned LANES              = 48,
    parameter  int unsigned TAPS               = 16,
    parameter  int unsigned WEIGHT [NUM_RINGS] = '{1, 4, 8},
    localparam int unsigned DIFF_W             = 8,
    localparam int unsigned TOTAL_W            = 8
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       valid_i,
    input  logic  [LANES-1:0][PHASE_W-1:0]             phase_i,
    input  logic  [LANES-1:0]                          tap_i,
    input  ring_e [LANES-1:0]                          class_i,
    input  logic                                       first_i,
    input  logic                                       qpsk_i,
    output logic                                       valid_o,
    output logic  [LANES-1:0][   TAPS-1:0][DIFF_W-1:0] diff_o,
    output logic  [LANES-1:0][   TAPS-1:0][NUM_RINGS-1:0] tap_ring_o,
    output logic  [LANES-1:0][TOTAL_W-1:0]             total_o,
    output logic  [LANES-1:0][PHASE_W-1:0]             offset_o
);

  localparam int unsigned WINDOW = TAPS + LANES;
  localparam int unsigned PREFIX_LEVELS = $clog2(LANES + 1);
  localparam int unsigned PREFIX_SPLIT = PREFIX_LEVELS - 1;  // levels done in stage 1

  // a pass-1 tap is middle only in sub-point mode, so its total is the inner count plus the
  // shifted outer count
  localparam int unsigned OUTER_WEIGHT_SHIFT = $clog2(WEIGHT[RING_OUTER]);

  if (WEIGHT[RING_INNER] != 1 || WEIGHT[RING_OUTER] != 1 << OUTER_WEIGHT_SHIFT) begin : g_bad_weight
    $error("the pass-1 total needs an inner weight of 1 and an outer weight of a power of two");
  end

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic               tap;
    logic               diagonal;
    ring_e              ring;
  } anchor_entry_t;

  typedef struct packed {
    logic               found;
    logic [PHASE_W-1:0] phase;
  } prefix_entry_t;

  // parallel prefix levels first .. last - 1, each entry takes the latest diagonal phase at or
  // before it
  function automatic prefix_entry_t [LANES:0] select_latest(input prefix_entry_t [LANES:0] entries,
                                                            input int first, input int last);
    prefix_entry_t [LANES:0] result;
    result = entries;
    for (int level = first; level < last; level++) begin
      for (int index = LANES; index >= (1 << level); index--) begin
        if (!result[index].found) result[index] = result[index-(1<<level)];
      end
    end
    return result;
  endfunction

  // each entry takes the latest outer phase among itself and the TAPS - 1 entries before it
  function automatic prefix_entry_t [WINDOW-1:0] select_outer(
      input prefix_entry_t [WINDOW-1:0] entries);
    prefix_entry_t [WINDOW-1:0] result;
    result = entries;
    for (int level = 0; level < $clog2(TAPS); level++) begin
      for (int index = WINDOW - 1; index >= (1 << level); index--) begin
        if (!result[index].found) result[index] = result[index-(1<<level)];
      end
    end
    return result;
  endfunction

  function automatic logic [TOTAL_W-1:0] count_taps(input logic [TAPS-1:0] taps);
    logic [TOTAL_W-1:0] count;
    count = '0;
    for (int tap = 0; tap < TAPS; tap++) count += TOTAL_W'(taps[tap]);
    return count;
  endfunction

  logic                                                 valid_q;
  logic                                                 first_q;
  logic                                                 qpsk_q;
  prefix_entry_t                                        last_tap_d;
  prefix_entry_t                                        last_tap_q;
  logic          [  LANES-1:0]                          subpoint;
  anchor_entry_t [   TAPS-1:0]                          anchor_history_q;
  anchor_entry_t [ WINDOW-1:0]                          anchor_window;
  anchor_entry_t [ WINDOW-1:0]                          window_q;
  logic          [  LANES-1:0][PHASE_W-1:0]             psi_q;
  prefix_entry_t [    LANES:0]                          prefix_d;
  prefix_entry_t [    LANES:0]                          prefix_q;
  prefix_entry_t [  LANES-1:0]                          outer_d;
  prefix_entry_t [  LANES-1:0]                          outer_q;
  logic          [PHASE_W-1:0]                          anchor_d;
  logic          [PHASE_W-1:0]                          anchor_start;
  logic          [PHASE_W-1:0]                          anchor_q;
  logic          [  LANES-1:0][   TAPS-1:0][DIFF_W-1:0] diff_d;
  logic          [  LANES-1:0][   TAPS-1:0][NUM_RINGS-1:0] tap_ring_d;
  logic          [  LANES-1:0][TOTAL_W-1:0]             total_d;
  logic          [  LANES-1:0][PHASE_W-1:0]             offset_d;

  // stage 1: window and all but the last level of the prefix within the beat
  // The modulation reaches every lane late, so each prefix is formed for both modulations and
  // the modulation selects behind it. A QPSK tap symbol is always diagonal and never outer.
  always_comb begin
    prefix_entry_t [LANES:0] diagonal_entries;
    prefix_entry_t [LANES:0] tap_entries;
    prefix_entry_t [LANES:0] qam_prefix;
    prefix_entry_t [LANES:0] tap_prefix;
    prefix_entry_t [LANES:0] tap_latest;
    prefix_entry_t [WINDOW-1:0] qam_outer_entries;
    prefix_entry_t [WINDOW-1:0] qpsk_outer_entries;

    for (int tap = 0; tap < TAPS; tap++) begin
      anchor_window[tap] = first_i ? '0 : anchor_history_q[tap];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      anchor_window[TAPS+lane].phase = phase_i[lane];
      anchor_window[TAPS+lane].tap = tap_i[lane];
      anchor_window[TAPS+lane].diagonal = tap_i[lane] && (qpsk_i || class_i[lane] != RING_MIDDLE);
      anchor_window[TAPS+lane].ring = qpsk_i ? RING_INNER : class_i[lane];
    end

    // entry n + 1 is lane n, and entry 0 stands for the anchor, which joins in stage 2
    diagonal_entries[0] = '0;
    tap_entries[0] = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      diagonal_entries[lane+1] = '{
          found: tap_i[lane] && class_i[lane] != RING_MIDDLE,
          phase: phase_i[lane]
      };
      tap_entries[lane+1] = '{found: tap_i[lane], phase: phase_i[lane]};
    end
    qam_prefix = select_latest(diagonal_entries, 0, PREFIX_SPLIT);
    tap_prefix = select_latest(tap_entries, 0, PREFIX_SPLIT);
    prefix_d = qpsk_i ? tap_prefix : qam_prefix;

    // last tap symbol of the beat, which is middle when the beat has no diagonal one
    tap_latest = select_latest(tap_prefix, PREFIX_SPLIT, PREFIX_LEVELS);
    last_tap_d = tap_latest[LANES];

    // latest outer symbol among the taps before each lane, four prefix levels over the window
    for (int index = 0; index < TAPS; index++) begin
      qam_outer_entries[index] = '{
          found: anchor_window[index].tap && anchor_window[index].ring == RING_OUTER,
          phase: anchor_window[index].phase
      };
      qpsk_outer_entries[index] = qam_outer_entries[index];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      qam_outer_entries[TAPS+lane] = '{
          found: tap_i[lane] && class_i[lane] == RING_OUTER,
          phase: phase_i[lane]
      };
      qpsk_outer_entries[TAPS+lane] = '{found: 1'b0, phase: phase_i[lane]};
    end
    qam_outer_entries  = select_outer(qam_outer_entries);
    qpsk_outer_entries = select_outer(qpsk_outer_entries);
    for (int lane = 0; lane < LANES; lane++) begin
      outer_d[lane] = qpsk_i ? qpsk_outer_entries[TAPS+lane-1] : qam_outer_entries[TAPS+lane-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_history_q <= '0;
    end else if (valid_i) begin
      anchor_history_q <= anchor_window[LANES+:TAPS];
    end
  end

  // stage 2: outer base, or last prefix level and anchor, give base1, then differences and weight
  always_comb begin
    prefix_entry_t [LANES:0] latest;
    logic [PHASE_W-1:0] middle_anchor;

    anchor_start = first_q ? '0 : anchor_q;
    latest = select_latest(prefix_q, PREFIX_SPLIT, PREFIX_LEVELS);

    // a beat without a diagonal tap symbol moves the anchor to the sub-point of its last middle
    // symbol that lies nearest the anchor
    middle_anchor = fold8(last_tap_q.phase - anchor_start) >= 0 ?
        last_tap_q.phase - PHASE_W'(MIDDLE_OFFSET) : last_tap_q.phase + PHASE_W'(MIDDLE_OFFSET);
    if (latest[LANES].found) anchor_d = latest[LANES].phase;
    else if (last_tap_q.found) anchor_d = middle_anchor;
    else anchor_d = anchor_start;

    for (int lane = 0; lane < LANES; lane++) begin
      logic [PHASE_W-1:0] base;
      logic [   TAPS-1:0] inner;
      logic [   TAPS-1:0] outer;
      logic [   TAPS-1:0] middle;

      if (outer_q[lane].found) base = outer_q[lane].phase;
      else if (latest[lane].found) base = latest[lane].phase;
      else base = anchor_start;
      offset_d[lane] = psi_q[lane] - base;
      for (int tap = 0; tap < TAPS; tap++) begin
        inner[tap] = window_q[TAPS+lane-tap-1].diagonal
            && window_q[TAPS+lane-tap-1].ring != RING_OUTER;
        outer[tap] = window_q[TAPS+lane-tap-1].diagonal
            && window_q[TAPS+lane-tap-1].ring == RING_OUTER;
        middle[tap] = window_q[TAPS+lane-tap-1].tap;
      end

      // With no diagonal tap in its window a 16-QAM lane averages its middle taps at the
      // sub-point nearest base1, weight 1 each. Each such tap is enabled on the middle ring,
      // which marks it for the normalization, because a lane-wide mode flag fanned out to every
      // tap term missed the clock there.
      subpoint[lane] = !qpsk_q && (inner | outer) == '0;
      for (int tap = 0; tap < TAPS; tap++) begin
        diff_d[lane][tap] = DIFF_W'(window_q[TAPS+lane-tap-1].phase - base);
        tap_ring_d[lane][tap][RING_INNER]  = inner[tap];
        tap_ring_d[lane][tap][RING_MIDDLE] = subpoint[lane] && middle[tap];
        tap_ring_d[lane][tap][RING_OUTER]  = outer[tap];
      end
      total_d[lane] = subpoint[lane] ? count_taps(middle) :
          count_taps(inner) + (count_taps(outer) << OUTER_WEIGHT_SHIFT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      valid_o  <= 1'b0;
      anchor_q <= '0;
    end else begin
      valid_q <= valid_i;
      valid_o <= valid_q;
      if (valid_q) anchor_q <= anchor_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      first_q  <= first_i;
      qpsk_q   <= qpsk_i;
      last_tap_q <= last_tap_d;
      window_q <= anchor_window;
      prefix_q <= prefix_d;
      outer_q  <= outer_d;
      psi_q    <= phase_i;
    end
    if (valid_q) begin
      diff_o   <= diff_d;
      tap_ring_o <= tap_ring_d;
      total_o  <= total_d;
      offset_o <= offset_d;
    end
  end

  `PCR_ASSERT(AnchorHistoryHolds, !valid_i |=> $stable(anchor_history_q))
  `PCR_ASSERT(AnchorHolds, !valid_q |=> $stable(anchor_q))

endmodule
