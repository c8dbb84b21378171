`include "pcr_assert.svh"

module pcr_cfo
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter bit          BURST = 1'b0
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              valid_i,
    input  polar_t      [NUM_POL-1:0][LANES-1:0]              polar_i,
    input  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    input  sideband_t                                         sb_i,
    output logic                                              valid_o,
    output polar_t      [NUM_POL-1:0][LANES-1:0]              polar_o,
    output sideband_t                                         sb_o,
    output logic signed [    W_W-1:0]                         w_est_o
);

  localparam int unsigned ROT_SHIFT = RAMP_W - PHASE_W;
  localparam logic [RAMP_W-1:0] ROT_ROUND = RAMP_W'(1) << (ROT_SHIFT - 1);
  localparam logic [RAMP_W-1:0] ROT_UNIT = RAMP_W'(1) << ROT_SHIFT;

  // Sums take a Kogge-Stone carry network. Synthesis builds ripple chains from a plain sum
  // wherever its layout estimate allows, and those miss the clock in the netlist report.
  function automatic logic [RAMP_W:0] add_fast(input logic [RAMP_W-1:0] a,
                                               input logic [RAMP_W-1:0] b);
    logic [RAMP_W-1:0] carry_generate;
    logic [RAMP_W-1:0] carry_propagate;
    carry_generate  = a & b;
    carry_propagate = a ^ b;
    for (int span = 1; span < RAMP_W; span *= 2) begin
      for (int position = RAMP_W - 1; position >= span; position--) begin
        carry_generate[position] = carry_generate[position]
            | (carry_propagate[position] & carry_generate[position-span]);
        carry_propagate[position] = carry_propagate[position] & carry_propagate[position-span];
      end
    end
    return {carry_generate[RAMP_W-1], a ^ b ^ {carry_generate[RAMP_W-2:0], 1'b0}};
  endfunction

  function automatic int unsigned count_ones(input int unsigned value);
    int unsigned ones;
    ones = 0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) ones += (value >> bit_index) & 1;
    return ones;
  endfunction

  // position of the set bit with the given rank
  function automatic int unsigned bit_position(input int unsigned value, input int unsigned rank);
    int unsigned seen;
    int unsigned position;
    seen = 0;
    position = 0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      if (((value >> bit_index) & 1) != 0) begin
        if (seen == rank) position = bit_index;
        seen++;
      end
    end
    return position;
  endfunction

  // non-adjacent form of a lane index, value = plus - minus
  function automatic int unsigned naf_plus(input int unsigned value);
    int unsigned half;
    half = value >> 1;
    return (value + half) & (half ^ (value + half));
  endfunction

  function automatic int unsigned naf_minus(input int unsigned value);
    int unsigned half;
    half = value >> 1;
    return half & (half ^ (value + half));
  endfunction

  function automatic int unsigned signed_plus(input int value);
    return value < 0 ? naf_minus(-value) : naf_plus(value);
  endfunction

  function automatic int unsigned signed_minus(input int value);
    return value < 0 ? naf_plus(-value) : naf_minus(value);
  endfunction

  // G[j], the integer nearest to 32 j (j - LANES + 2) / LANES with ties upward, a constant
  function automatic int ramp_weight(input int lane);
    int scaled;
    int twice;
    scaled = 64 * lane * (lane - int'(LANES) + 2) + int'(LANES);
    twice  = 2 * int'(LANES);
    return scaled >= 0 ? scaled / twice : -((twice - 1 - scaled) / twice);
  endfunction

  function automatic logic [RAMP_W-1:0] rate_extend(input logic [RAMP_RATE_W-1:0] rate);
    return {{(RAMP_W - RAMP_RATE_W) {rate[RAMP_RATE_W-1]}}, rate};
  endfunction

  // payload window of the burst build, for the lanes that the tracker may measure
  localparam int unsigned SPAN_W = 7;

  logic [SPAN_W-1:0] end_lane;

  if (BURST) begin : g_window
    localparam int unsigned LEN_W = $bits(sb_i.settings.payload_len);

    typedef enum logic [1:0] {
      WINDOW_IDLE,
      WINDOW_SEARCH,
      WINDOW_PAYLOAD
    } window_e;

    window_e              window_q;
    window_e              window_d;
    window_e              window;
    logic    [ LEN_W-1:0] remaining_q;
    logic    [ LEN_W-1:0] remaining_d;
    logic                 ends_q;
    logic    [SPAN_W-1:0] limit_q;
    logic    [ LEN_W-1:0] payload_len;
    logic    [SPAN_W-1:0] start;
    logic    [SPAN_W-1:0] room;
    logic                 fits;
    logic                 truncate;

    // The egress's payload rules on a state of its own, which only a burst start restarts.
    // The tracker measures a beat for that same beat, so the guard after the last payload
    // symbol and the closing beat of a truncated burst must stay out of the measurement.
    assign window = sb_i.first ? WINDOW_SEARCH : window_q;
    assign payload_len = sb_i.settings.payload_len;
    assign start = SPAN_W'(sb_i.burst.sync_lane) + 1'b1;
    assign room = SPAN_W'(LANES) - start;
    assign fits = payload_len <= LEN_W'(room);
    assign truncate = sb_i.burst.gate_close
        && (!ends_q || SPAN_W'(sb_i.burst.gate_close_lane) + 1'b1 < limit_q);

    always_comb begin
      window_d = window;
      remaining_d = remaining_q;
      end_lane = SPAN_W'(LANES);
      unique case (window)
        WINDOW_SEARCH: begin
          if (sb_i.burst.gate_close || sb_i.burst.nosync) begin
            window_d = WINDOW_IDLE;
          end else if (sb_i.burst.sync) begin
            window_d = fits ? WINDOW_IDLE : WINDOW_PAYLOAD;
            remaining_d = payload_len - LEN_W'(room);
            if (fits) end_lane = start + SPAN_W'(payload_len);
          end
        end

        WINDOW_PAYLOAD: begin
          if (truncate) begin
            window_d = WINDOW_IDLE;
            end_lane = '0;
          end else begin
            window_d = ends_q ? WINDOW_IDLE : WINDOW_PAYLOAD;
            remaining_d = remaining_q - LEN_W'(LANES);
            end_lane = limit_q;
          end
        end

        default: ;
      endcase
    end

    // the end of the payload is decided a beat ahead, off the mask path
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        window_q    <= WINDOW_IDLE;
        remaining_q <= '0;
        ends_q      <= 1'b0;
        limit_q     <= '0;
      end else if (valid_i) begin
        window_q    <= window_d;
        remaining_q <= remaining_d;
        ends_q      <= remaining_d <= LEN_W'(LANES);
        limit_q     <= remaining_d <= LEN_W'(LANES) ? SPAN_W'(remaining_d) : SPAN_W'(LANES);
      end
    end

    `PCR_ASSERT(window_legal_a, window_q inside {WINDOW_IDLE, WINDOW_SEARCH, WINDOW_PAYLOAD})
    `PCR_ASSERT(window_left_a, window_q == WINDOW_PAYLOAD |-> remaining_q != '0)
    `PCR_ASSERT(window_end_a, valid_i |-> end_lane <= SPAN_W'(LANES))
  end else begin : g_window_none
    assign end_lane = SPAN_W'(LANES);
  end

  // tracker, clocks 0 to 10
  localparam int unsigned COPIES = 8;
  localparam int unsigned COPY_LANES = (LANES + COPIES - 1) / COPIES;

  logic                                   track_valid;
  logic [COPIES-1:0][        W_W-1:0]     w_copy;
  logic [COPIES-1:0][RAMP_RATE_W-1:0]     u_copy;

  pcr_cfo_tracker #(
      .LANES (LANES),
      .COPIES(COPIES)
  ) u_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_i),
      .first_i      (sb_i.first),
      .bypass_i     (sb_i.settings.bypass),
      .modulation_i (sb_i.settings.modulation),
      .init_offset_i(sb_i.settings.init_offset),
      .gains_i      (sb_i.settings.gains),
      .apply_gains_i(sb_i.settings.apply_gains),
      .rate_seed_i  (sb_i.settings.rate_seed),
      .open_lane_i  (sb_i.burst.open_lane),
      .end_lane_i   (end_lane),
      .seed_i       (sb_i.burst.seed),
      .w_seed_i     (sb_i.burst.w_seed),
      .r_seed_i     (sb_i.burst.r_seed),
      .polar_i      (polar_i),
      .dphi_i       (dphi_i),
      .valid_o      (track_valid),
      .w_o          (w_copy),
      .u_o          (u_copy)
  );

  // symbols and sideband wait for the frequency of their own beat, in two arrays so that the
  // sideband stays in registers at every lane count
  logic                               line_valid;
  logic                               line_sb_valid;
  polar_t    [NUM_POL-1:0][LANES-1:0] polar1;
  sideband_t                          sb_window;
  sideband_t                          sb1;

  // the detector takes the same payload window with the beat
  always_comb begin
    sb_window = sb_i;
    sb_window.burst.end_lane = end_lane;
  end

  pcr_delay #(
      .WIDTH($bits(polar_i)),
      .DEPTH(LAT_TRACK)
  ) u_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (polar_i),
      .valid_o(line_valid),
      .data_o (polar1)
  );

  pcr_delay #(
      .WIDTH($bits(sideband_t)),
      .DEPTH(LAT_TRACK)
  ) u_sideband_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (sb_window),
      .valid_o(line_sb_valid),
      .data_o (sb1)
  );

  // c1 ramp B(n+1) = B(n) + LANES*w(n) + (u(n) << 6), formed for both values of sb.first so
  // the flag only selects
  localparam int unsigned LANE_TERMS = count_ones(LANES);
  localparam int unsigned RATE_STEP = 6;

  logic [    RAMP_W-1:0]             ramp_q;
  logic [    RAMP_W-1:0]             ramp_lanes_q;
  logic [    RAMP_W-1:0]             ramp_next;
  logic [    RAMP_W-1:0]             ramp_now;
  logic [LANE_TERMS+1:0][RAMP_W-1:0] ramp_operand;
  logic [    RAMP_W-1:0]             ramp_sum;
  logic [    RAMP_W-1:0]             ramp_carry;
  logic [    RAMP_W-1:0]             start_sum;
  logic [    RAMP_W-1:0]             start_carry;

  // the lane trees read a copy, which keeps their fan-out off the one-beat recursion
  assign ramp_now = sb1.first ? '0 : ramp_lanes_q;
  assign ramp_operand[0] = ramp_q;
  assign ramp_operand[LANE_TERMS+1] = rate_extend(u_copy[COPIES-1]) << RATE_STEP;

  for (genvar term = 0; term < LANE_TERMS; term++) begin : g_ramp_term
    assign ramp_operand[term+1] = RAMP_W'(w_copy[COPIES-1]) << bit_position(LANES, term);
  end

  pcr_cfo_csa #(
      .OPERANDS(LANE_TERMS + 2),
      .WIDTH   (RAMP_W)
  ) u_ramp_tree (
      .operand_i(ramp_operand),
      .sum_o    (ramp_sum),
      .carry_o  (ramp_carry)
  );

  pcr_cfo_csa #(
      .OPERANDS(LANE_TERMS + 1),
      .WIDTH   (RAMP_W)
  ) u_start_tree (
      .operand_i(ramp_operand[LANE_TERMS+1:1]),
      .sum_o    (start_sum),
      .carry_o  (start_carry)
  );

  assign ramp_next = sb1.first ? RAMP_W'(add_fast(start_sum, start_carry)) :
      RAMP_W'(add_fast(ramp_sum, ramp_carry));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_q       <= '0;
      ramp_lanes_q <= '0;
    end else if (line_valid) begin
      ramp_q       <= ramp_next;
      ramp_lanes_q <= ramp_next;
    end
  end

  // seed of the burst, or the initial offset until the seed arrives
  logic signed [W_W-1:0] range_ref_q;
  logic signed [W_W-1:0] range_ref;

  assign range_ref = sb1.burst.seed ? sb1.burst.w_seed
      : sb1.first ? sb1.settings.init_offset : range_ref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_ref_q <= '0;
    end else if (line_valid) begin
      range_ref_q <= range_ref;
    end
  end

  // c1 theta per lane, rounded to the rotation, with the upper bits left in carry-save form
  logic                                 valid2_q;
  polar_t    [NUM_POL-1:0][  LANES-1:0] polar2_q;
  sideband_t                            sb2_q;
  logic signed [W_W-1:0]                w2_q;
  logic signed [W_W-1:0]                range_ref2_q;
  logic      [  LANES-1:0][PHASE_W-1:0] rot_sum;
  logic      [  LANES-1:0][PHASE_W-1:0] rot_carry;
  logic      [  LANES-1:0]              rot_low_carry;
  logic      [  LANES-1:0][PHASE_W-1:0] rot_sum2_q;
  logic      [  LANES-1:0][PHASE_W-1:0] rot_carry2_q;
  logic      [  LANES-1:0]              rot_low_carry2_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_theta
    localparam int unsigned PLUS = naf_plus(lane);
    localparam int unsigned MINUS = naf_minus(lane);
    localparam int unsigned TERMS = count_ones(PLUS | MINUS);
    localparam int WEIGHT = ramp_weight(lane);
    localparam int unsigned RATE_PLUS = signed_plus(WEIGHT);
    localparam int unsigned RATE_MINUS = signed_minus(WEIGHT);
    localparam int unsigned RATE_TERMS = count_ones(RATE_PLUS | RATE_MINUS);
    localparam int unsigned OPERANDS = TERMS + RATE_TERMS + 2;
    localparam int unsigned COPY = lane / COPY_LANES;
    localparam int unsigned COMPLEMENTS = count_ones(MINUS) + count_ones(RATE_MINUS);

    logic [OPERANDS-1:0][RAMP_W-1:0] operand;
    logic [  RAMP_W-1:0]             theta_sum;
    logic [  RAMP_W-1:0]             theta_carry;
    logic [ ROT_SHIFT:0]             theta_low;

    // every complemented term needs a +1, added with the rounding constant
    // one rotation unit is taken off here and given back by the complements in c2
    assign operand[0] = ramp_now;
    assign operand[1] = ROT_ROUND - ROT_UNIT + RAMP_W'(COMPLEMENTS);

    // j*w
    for (genvar term = 0; term < TERMS; term++) begin : g_term
      localparam int unsigned POSITION = bit_position(PLUS | MINUS, term);
      if (((MINUS >> POSITION) & 1) != 0) begin : g_minus
        assign operand[term+2] = ~(RAMP_W'(w_copy[COPY]) << POSITION);
      end else begin : g_plus
        assign operand[term+2] = RAMP_W'(w_copy[COPY]) << POSITION;
      end
    end

    // G[j]*u
    for (genvar term = 0; term < RATE_TERMS; term++) begin : g_rate_term
      localparam int unsigned POSITION = bit_position(RATE_PLUS | RATE_MINUS, term);
      if (((RATE_MINUS >> POSITION) & 1) != 0) begin : g_minus
        assign operand[TERMS+term+2] = ~(rate_extend(u_copy[COPY]) << POSITION);
      end else begin : g_plus
        assign operand[TERMS+term+2] = rate_extend(u_copy[COPY]) << POSITION;
      end
    end

    pcr_cfo_csa #(
        .OPERANDS(OPERANDS),
        .WIDTH   (RAMP_W)
    ) u_theta_tree (
        .operand_i(operand),
        .sum_o    (theta_sum),
        .carry_o  (theta_carry)
    );

    assign theta_low = (ROT_SHIFT + 1)'(add_fast(
        RAMP_W'(theta_sum[ROT_SHIFT-1:0]), RAMP_W'(theta_carry[ROT_SHIFT-1:0])
    ));
    assign rot_sum[lane] = theta_sum[RAMP_W-1:ROT_SHIFT];
    assign rot_carry[lane] = theta_carry[RAMP_W-1:ROT_SHIFT];
    assign rot_low_carry[lane] = theta_low[ROT_SHIFT];
  end

  always_ff @(posedge clk_i) begin
    if (line_valid) begin
      polar2_q         <= polar1;
      sb2_q            <= sb1;
      w2_q             <= w_copy[0];
      range_ref2_q     <= range_ref;
      rot_sum2_q       <= rot_sum;
      rot_carry2_q     <= rot_carry;
      rot_low_carry2_q <= rot_low_carry;
    end
  end

  // burst results of the beat, |w - w_seed| >= 2^21 taken without wrap
  localparam int unsigned RANGE_BIT = 21;

  logic signed [W_W:0] distance;
  logic                out_of_range;
  sideband_t           sb_result;

  assign distance = (W_W + 1)'(w2_q) - (W_W + 1)'(range_ref2_q);
  assign out_of_range = !(distance[W_W:RANGE_BIT] == '0
                          || (distance[W_W:RANGE_BIT] == '1 && distance[RANGE_BIT-1:0] != '0));

  always_comb begin
    sb_result = sb2_q;
    if (BURST) begin
      sb_result.burst.w = w2_q;
      sb_result.burst.out_of_range = out_of_range;
    end
  end

  // c2 derotate, psi = phase + ~sum + ~carry + !low_carry, which is phase - rot
  polar_t [NUM_POL-1:0][LANES-1:0] derotated;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic [PHASE_W-1:0] psi_sum;
      logic [PHASE_W-1:0] psi_carry;

      pcr_cfo_csa #(
          .OPERANDS(3),
          .WIDTH   (PHASE_W)
      ) u_psi_tree (
          .operand_i({~rot_carry2_q[lane], ~rot_sum2_q[lane], polar2_q[pol][lane].phase}),
          .sum_o    (psi_sum),
          .carry_o  (psi_carry)
      );

      always_comb begin
        derotated[pol][lane] = polar2_q[pol][lane];
        derotated[pol][lane].phase = psi_sum + (psi_carry | PHASE_W'(!rot_low_carry2_q[lane]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      polar_o <= derotated;
      sb_o    <= sb_result;
    end
  end

  // valid bits and the applied frequency
  // W_EST holds its reset value until the first beat with first has reached this stage,
  // because the burst build runs the tracker on guard from reset without a clear
  logic signed [W_W-1:0] w_est_q;
  logic                  started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q  <= 1'b0;
      valid_o   <= 1'b0;
      w_est_q   <= '0;
      started_q <= 1'b0;
    end else begin
      valid2_q <= line_valid;
      valid_o  <= valid2_q;
      if (line_valid && (started_q || sb1.first)) begin
        w_est_q   <= w_copy[0];
        started_q <= 1'b1;
      end
    end
  end

  assign w_est_o = w_est_q;

  // checks
  `PCR_ASSERT_KNOWN(valid_known_a, {valid_i, line_valid, track_valid, valid2_q, valid_o})
  `PCR_ASSERT(aligned_a, track_valid == line_valid && line_sb_valid == line_valid)
`ifndef SYNTHESIS
  logic ring_legal;

  always_comb begin
    ring_legal = 1'b1;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (polar_i[pol][lane].ring == 2'd3) ring_legal = 1'b0;
      end
    end
  end

  `PCR_ASSERT(input_legal_a, valid_i |-> !$isunknown(polar_i) && !$isunknown(sb_i) && ring_legal)

  // everything but the phase passes through

  localparam int unsigned KEEP_W = $bits(polar_t) - PHASE_W;

  logic [NUM_POL-1:0][LANES-1:0][KEEP_W-1:0] keep_in;
  logic [NUM_POL-1:0][LANES-1:0][KEEP_W-1:0] keep_out;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        keep_in[pol][lane]  = polar1[pol][lane][KEEP_W-1:0];
        keep_out[pol][lane] = polar_o[pol][lane][KEEP_W-1:0];
      end
    end
  end

  // the delay line checks the beat up to c1
  `PCR_ASSERT(magnitude_kept_a, line_valid |-> ##2 valid_o && keep_out == $past(keep_in, 2))
  // the burst build writes the tracker results into the sideband
  function automatic sideband_t without_results(input sideband_t sb);
    sideband_t kept;
    kept = sb;
    if (BURST) begin
      kept.burst.w = '0;
      kept.burst.out_of_range = 1'b0;
    end
    return kept;
  endfunction

  `PCR_ASSERT(first_kept_a, line_valid |-> ##2 without_results(sb_o) == $past
                            (without_results(sb1), 2))

  // the ramp wraps modulo 2^24 and never saturates
  function automatic logic [RAMP_W-1:0] ramp_step(input logic [W_W-1:0] w,
                                                  input logic [RAMP_RATE_W-1:0] u);
    logic [RAMP_W-1:0] step;
    step = rate_extend(u) << RATE_STEP;
    for (int lane = 0; lane < LANES; lane++) step += RAMP_W'(w);
    return step;
  endfunction

  `PCR_ASSERT(ramp_copy_a, ramp_lanes_q == ramp_q)
  `PCR_ASSERT(ramp_wrap_a, line_valid |=> ramp_q == $past(ramp_now + ramp_step(w_copy[0], u_copy[0])))
  `PCR_ASSERT(latency_a, !valid_i |-> ##(LAT_CFO) !valid_o)
  `PCR_ASSERT(result_w_a, line_valid |-> ##2 !BURST || sb_o.burst.w == $past(w_copy[0], 2))
`endif

endmodule
