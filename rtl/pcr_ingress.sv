`include "pcr_assert.svh"

module pcr_ingress
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter bit          BURST = 1'b0
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                s_tvalid_i,
    input  logic      [LANES*40-1:0]            s_tdata_i,
    input  logic                                enable_i,
    input  settings_t                           settings_i,
    input  gate_t                               gate_i,
    output logic                                active_o,
    output logic                                draining_o,
    output logic                                gate_o,
    output logic                                burst_start_o,
    output logic                                count_valid_o,
    output logic      [         7:0]            sat_count_o,
    output logic      [         7:0]            zero_count_o,
    output logic                                valid_o,
    output sample_t   [ NUM_POL-1:0][LANES-1:0] sample_o,
    output logic      [ NUM_POL-1:0][LANES-1:0] sat_o,
    output sideband_t                           sb_o
);

  localparam int unsigned SYMBOLS = NUM_POL * LANES;
  localparam int unsigned DELAY_MAX = (MAX_ALIGN < LANES - 1) ? MAX_ALIGN : LANES - 1;
  localparam int unsigned DELAY_W = 6;
  localparam int unsigned SELECT_W = DELAY_MAX + 1;
  localparam int unsigned DRAIN_TOTAL = BURST ? LATENCY_BURST + 2 : DRAIN_CLOCKS;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_TOTAL);
  localparam int unsigned COUNT_W = $clog2(SYMBOLS + 1);
  localparam int unsigned ABS_W = IQ_W + 1;
  localparam int unsigned EST_W = 10;
  localparam int unsigned PRODUCT_W = 16;
  localparam int unsigned COMPARE_W = 15;
  localparam int unsigned PAIR_W = EST_W + 1;
  localparam int unsigned ENV_SCALE = 57 * 48 / LANES;
  localparam int unsigned SCALE_BITS = $clog2(ENV_SCALE + 1) + 1;
  localparam int unsigned AVERAGE_W = ENV_W + 7;
  localparam int unsigned SCALED_W = AVERAGE_W + 7;
  localparam int unsigned X_ROWS = 3;
  localparam int unsigned UPPER_W = AVERAGE_W - 2;
  localparam int unsigned FAST_BEATS = 5;
  localparam int unsigned BEAT_W = 3;
  localparam int unsigned BURST_SAT_W = 16;

  localparam logic signed [IQ_W-1:0] IQ_MIN = -(2 ** (IQ_W - 1));
  localparam logic signed [IQ_W-1:0] IQ_MAX = 2 ** (IQ_W - 1) - 1;

  if (LANES < 2 || 48 % LANES != 0) begin : g_bad_lanes
    $error("pcr_ingress supports lane counts that divide 48");
  end

  // the envelope scale in non-adjacent form, digits -1, 0 or 1
  function automatic int scale_digit(input int unsigned position);
    int remaining;
    int digit;
    remaining = ENV_SCALE;
    digit = 0;
    for (int unsigned step = 0; step <= position; step++) begin
      digit = (remaining % 2 == 0) ? 0 : 2 - remaining % 4;
      remaining = (remaining - digit) / 2;
    end
    return digit;
  endfunction

  function automatic int unsigned terms_below(input int unsigned below);
    int unsigned terms;
    terms = 0;
    for (int unsigned position = 0; position < below; position++) begin
      if (scale_digit(position) != 0) terms++;
    end
    return terms;
  endfunction

  function automatic int unsigned top_term();
    int unsigned top;
    top = 0;
    for (int unsigned position = 0; position < SCALE_BITS; position++) begin
      if (scale_digit(position) != 0) top = position;
    end
    return top;
  endfunction

  function automatic int unsigned negative_terms();
    int unsigned count;
    count = 0;
    for (int unsigned position = 0; position < SCALE_BITS; position++) begin
      if (scale_digit(position) < 0) count++;
    end
    return count;
  endfunction

  localparam int unsigned SCALE_TERMS = terms_below(SCALE_BITS);
  localparam int unsigned SCALE_TOP = top_term();
  localparam int unsigned SCALE_BIAS = 2 * negative_terms();

  if (SCALE_BIAS >= 2 ** SCALE_TOP) begin : g_bad_scale
    $error("pcr_ingress cannot place the scale correction");
  end

  function automatic logic [ABS_W-1:0] magnitude(input logic signed [IQ_W-1:0] value);
    logic signed [ABS_W-1:0] wide;
    wide = ABS_W'(value);
    return value[IQ_W-1] ? -wide : wide;
  endfunction

  function automatic logic is_full_scale(input logic signed [IQ_W-1:0] value);
    return value == IQ_MIN || value == IQ_MAX;
  endfunction

  typedef enum logic [1:0] {
    RUN_IDLE     = 2'd0,
    RUN_ACTIVE   = 2'd1,
    RUN_DRAINING = 2'd2
  } run_e;


  // run control
  run_e run_q;
  run_e run_d;
  logic [DRAIN_W-1:0] drain_q;
  logic [DRAIN_W-1:0] drain_d;
  logic waiting_q;
  logic waiting_d;
  logic activate;
  logic accept;
  logic beat_first;

  assign activate = run_q == RUN_IDLE && enable_i;
  assign accept = s_tvalid_i && enable_i && run_q != RUN_DRAINING;
  assign beat_first = accept && (activate || waiting_q);

  always_comb begin
    run_d = run_q;
    drain_d = drain_q;
    waiting_d = waiting_q;
    unique case (run_q)
      RUN_IDLE: begin
        if (enable_i) begin
          run_d = RUN_ACTIVE;
          waiting_d = !s_tvalid_i;
        end
      end
      RUN_ACTIVE: begin
        if (!enable_i) begin
          run_d = RUN_DRAINING;
          drain_d = DRAIN_W'(DRAIN_TOTAL - 2);
          waiting_d = 1'b0;
        end else if (s_tvalid_i) begin
          waiting_d = 1'b0;
        end
      end
      RUN_DRAINING: begin
        if (drain_q == '0) run_d = RUN_IDLE;
        else drain_d = drain_q - 1'b1;
      end
      default: run_d = RUN_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= RUN_IDLE;
      drain_q <= '0;
      waiting_q <= 1'b0;
    end else begin
      run_q <= run_d;
      drain_q <= drain_d;
      waiting_q <= waiting_d;
    end
  end

  // draining covers the coming edge, so it also holds in the clock after a disable
  assign active_o   = run_q == RUN_ACTIVE;
  assign draining_o = run_q == RUN_DRAINING || (run_q == RUN_ACTIVE && !enable_i);

  // active copy of the settings and the rotator select
  settings_t active_q;
  logic [NUM_POL-1:0][SELECT_W-1:0] delay_select_q;
  logic [NUM_POL-1:0][DELAY_W-1:0] delay_clamped;

  always_comb begin
    delay_clamped[0] = settings_i.delay0;
    delay_clamped[1] = settings_i.delay1;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      if (delay_clamped[pol] > DELAY_W'(DELAY_MAX)) delay_clamped[pol] = DELAY_W'(DELAY_MAX);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      delay_select_q <= {NUM_POL{SELECT_W'(1)}};
    end else if (activate) begin
      active_q <= settings_i;
      for (int pol = 0; pol < NUM_POL; pol++) begin
        delay_select_q[pol] <= SELECT_W'(1) << delay_clamped[pol];
      end
    end
  end

  // stage 1: input register
  logic [5:1] valid_q;
  logic [5:1] first_q;
  sample_t [NUM_POL-1:0][LANES-1:0] input_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
    end else begin
      valid_q <= {valid_q[4:1], accept};
      first_q <= {first_q[4:1], beat_first};
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) input_q <= s_tdata_i;
  end

  // stage 2: lane alignment, then magnitudes of the aligned symbols
  sample_t [NUM_POL-1:0][LANES-1:LANES-DELAY_MAX] history_q;
  sample_t [NUM_POL-1:0][LANES-1:LANES-DELAY_MAX] history;
  sample_t [NUM_POL-1:0][2*LANES-1:LANES-DELAY_MAX] window;
  sample_t [NUM_POL-1:0][LANES-1:0] aligned_d;
  sample_t [NUM_POL-1:0][LANES-1:0] aligned_q;
  logic [NUM_POL-1:0][LANES-1:0][ABS_W-1:0] larger_d;
  logic [NUM_POL-1:0][LANES-1:0][ABS_W-1:0] smaller_d;
  logic [NUM_POL-1:0][LANES-1:0][ABS_W-1:0] larger_q;
  logic [NUM_POL-1:0][LANES-1:0][ABS_W-1:0] smaller_q;
  logic [SYMBOLS-1:0] raw_sat_d;
  logic [SYMBOLS-1:0] raw_zero_d;
  logic [SYMBOLS-1:0] raw_sat_q;
  logic [SYMBOLS-1:0] raw_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (valid_q[1]) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        history_q[pol] <= input_q[pol][LANES-1:LANES-DELAY_MAX];
      end
    end
  end

  // a run starts from an all-zero previous beat
  assign history = first_q[1] ? '0 : history_q;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_align
    assign window[pol] = {input_q[pol], history[pol]};

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      always_comb begin
        aligned_d[pol][lane] = '0;
        for (int delay = 0; delay <= DELAY_MAX; delay++) begin
          if (delay_select_q[pol][delay]) begin
            aligned_d[pol][lane] |= window[pol][LANES+lane-delay];
          end
        end
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [ABS_W-1:0] abs_i;
        logic [ABS_W-1:0] abs_q;
        abs_i = magnitude(aligned_d[pol][lane].i);
        abs_q = magnitude(aligned_d[pol][lane].q);
        larger_d[pol][lane] = (abs_i >= abs_q) ? abs_i : abs_q;
        smaller_d[pol][lane] = (abs_i >= abs_q) ? abs_q : abs_i;
        raw_sat_d[pol*LANES+lane] = is_full_scale(input_q[pol][lane].i) ||
            is_full_scale(input_q[pol][lane].q);
        raw_zero_d[pol*LANES+lane] = input_q[pol][lane] == '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      aligned_q  <= aligned_d;
      larger_q   <= larger_d;
      smaller_q  <= smaller_d;
      raw_sat_q  <= raw_sat_d;
      raw_zero_q <= raw_zero_d;
    end
  end

  // stage 3: magnitude estimate, saturation flags, beat counts
  logic [NUM_POL-1:0][LANES-1:0][EST_W-1:0] estimate_d;
  logic [NUM_POL-1:0][LANES-1:0][EST_W-1:0] estimate_q;
  logic [NUM_POL-1:0][LANES-1:0] sat_d;
  logic [NUM_POL-1:0][LANES-1:0] stage3_sat_q;
  sample_t [NUM_POL-1:0][LANES-1:0] stage3_sample_q;
  logic [1:0][COUNT_W-1:0] sat_count_rows;
  logic [1:0][COUNT_W-1:0] zero_count_rows;
  logic [SYMBOLS-1:0][COUNT_W-1:0] sat_ones;
  logic [SYMBOLS-1:0][COUNT_W-1:0] zero_ones;

  always_comb begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      sat_ones[symbol]  = COUNT_W'(raw_sat_q[symbol]);
      zero_ones[symbol] = COUNT_W'(raw_zero_q[symbol]);
    end
  end

  pcr_ingress_compress #(
      .OPERANDS(SYMBOLS),
      .WIDTH   (COUNT_W)
  ) u_sat_count (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q[2]),
      .operand_i(sat_ones),
      .row_o    (sat_count_rows)
  );

  pcr_ingress_compress #(
      .OPERANDS(SYMBOLS),
      .WIDTH   (COUNT_W)
  ) u_zero_count (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q[2]),
      .operand_i(zero_ones),
      .row_o    (zero_count_rows)
  );

  // sign of left + right + carry, with a prefix carry into the top bit, since synthesis
  // left the compares of the estimate as ripple chains on the critical path of stage 3
  function automatic logic sum_negative(input logic [COMPARE_W-1:0] left,
                                        input logic [COMPARE_W-1:0] right, input logic carry);
    logic [COMPARE_W-2:0] carry_generate;
    logic [COMPARE_W-2:0] carry_propagate;
    carry_generate = left[COMPARE_W-2:0] & right[COMPARE_W-2:0];
    carry_propagate = left[COMPARE_W-2:0] | right[COMPARE_W-2:0];
    carry_generate[0] = carry_generate[0] || (carry_propagate[0] && carry);
    for (int span = 1; span < COMPARE_W - 1; span *= 2) begin
      for (int position = COMPARE_W - 2; position >= span; position--) begin
        carry_generate[position] = carry_generate[position] ||
            (carry_propagate[position] && carry_generate[position-span]);
        carry_propagate[position] = carry_propagate[position] && carry_propagate[position-span];
      end
    end
    return left[COMPARE_W-1] ^ right[COMPARE_W-1] ^ carry_generate[COMPARE_W-2];
  endfunction

  // sum of two estimates with a prefix carry, to stay inside stage 3
  function automatic logic [PAIR_W-1:0] pair_sum(input logic [EST_W-1:0] left,
                                                 input logic [EST_W-1:0] right);
    logic [EST_W-1:0] carry_generate;
    logic [EST_W-1:0] carry_propagate;
    carry_generate  = left & right;
    carry_propagate = left ^ right;
    for (int span = 1; span < EST_W; span *= 2) begin
      for (int position = EST_W - 1; position >= span; position--) begin
        carry_generate[position] = carry_generate[position] ||
            (carry_propagate[position] && carry_generate[position-span]);
        carry_propagate[position] = carry_propagate[position] && carry_propagate[position-span];
      end
    end
    return {carry_generate[EST_W-1], (left ^ right) ^ {carry_generate[EST_W-2:0], 1'b0}};
  endfunction

  // the larger of 30*mx + 12*mn and 25*mx + 20*mn wins once 8*mn >= 5*mx,
  // and either beats 32*mx once 6*mn >= mx, so the estimate is one mux deep
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [PRODUCT_W-1:0] larger;
        logic [PRODUCT_W-1:0] smaller;
        logic [PRODUCT_W-1:0] edge_sum;
        logic [PRODUCT_W-1:0] diagonal_sum;
        logic [2:0][COMPARE_W-1:0] edge_rows;
        logic [2:0][COMPARE_W-1:0] diagonal_rows;
        logic larger_wins;
        logic diagonal_wins;
        larger = PRODUCT_W'(larger_q[pol][lane]);
        smaller = PRODUCT_W'(smaller_q[pol][lane]);
        edge_sum = (larger << 5) - (larger << 1) + (smaller << 3) + (smaller << 2);
        diagonal_sum = (larger << 4) + (larger << 3) + larger + (smaller << 4) + (smaller << 2);

        // mx - 6*mn - 1 and 8*mn - 5*mx, one 3:2 level and a sign each
        edge_rows[0] = COMPARE_W'(larger);
        edge_rows[1] = ~COMPARE_W'(smaller << 2);
        edge_rows[2] = ~COMPARE_W'(smaller << 1);
        diagonal_rows[0] = COMPARE_W'(smaller << 3) | COMPARE_W'(2);
        diagonal_rows[1] = ~COMPARE_W'(larger << 2);
        diagonal_rows[2] = ~COMPARE_W'(larger);
        larger_wins = !sum_negative(
          edge_rows[0] ^ edge_rows[1] ^ edge_rows[2],
          {
            (edge_rows[0][COMPARE_W-2:0] & edge_rows[1][COMPARE_W-2:0]) |
             (edge_rows[0][COMPARE_W-2:0] & edge_rows[2][COMPARE_W-2:0]) |
             (edge_rows[1][COMPARE_W-2:0] & edge_rows[2][COMPARE_W-2:0]),
            1'b0
          },
          1'b1
        );
        diagonal_wins = !sum_negative(
          diagonal_rows[0] ^ diagonal_rows[1] ^ diagonal_rows[2],
          {
            (diagonal_rows[0][COMPARE_W-2:0] & diagonal_rows[1][COMPARE_W-2:0]) |
             (diagonal_rows[0][COMPARE_W-2:0] & diagonal_rows[2][COMPARE_W-2:0]) |
             (diagonal_rows[1][COMPARE_W-2:0] & diagonal_rows[2][COMPARE_W-2:0]),
            1'b0
          },
          1'b0
        );

        if (larger_wins) estimate_d[pol][lane] = EST_W'(larger);
        else if (diagonal_wins) estimate_d[pol][lane] = EST_W'(diagonal_sum >> 5);
        else estimate_d[pol][lane] = EST_W'(edge_sum >> 5);
        sat_d[pol][lane] = is_full_scale(aligned_q[pol][lane].i) ||
            is_full_scale(aligned_q[pol][lane].q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      estimate_q <= estimate_d;
      stage3_sat_q <= sat_d;
      stage3_sample_q <= aligned_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_o <= 1'b0;
      sat_count_o   <= '0;
      zero_count_o  <= '0;
    end else begin
      count_valid_o <= valid_q[2];
      sat_count_o   <= valid_q[2] ? 8'(sat_count_rows[0] + sat_count_rows[1]) : '0;
      zero_count_o  <= valid_q[2] ? 8'(zero_count_rows[0] + zero_count_rows[1]) : '0;
    end
  end

  // stage 4: lane sum times the envelope scale, left as three rows
  logic [NUM_POL-1:0][X_ROWS-1:0][SCALED_W-1:0] scaled_d;
  logic [NUM_POL-1:0][X_ROWS-1:0][SCALED_W-1:0] scaled_q;
  logic [NUM_POL-1:0][LANES-1:0] stage4_sat_q;
  sample_t [NUM_POL-1:0][LANES-1:0] stage4_sample_q;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_lane_sum
    logic [LANES-1:0][SCALED_W-1:0] lane_terms;
    logic [1:0][SCALED_W-1:0] lane_rows;
    logic [2*SCALE_TERMS-1:0][SCALED_W-1:0] scaled_terms;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) lane_terms[lane] = SCALED_W'(estimate_q[pol][lane]);
    end

    pcr_ingress_compress #(
        .OPERANDS(LANES),
        .WIDTH   (SCALED_W)
    ) u_lanes (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[3]),
        .operand_i(lane_terms),
        .row_o    (lane_rows)
    );

    // subtracted terms are inverted, and their +1 corrections ride in the
    // empty low bits of the highest term
    for (genvar position = 0; position < SCALE_BITS; position++) begin : g_scale
      if (scale_digit(position) > 0) begin : g_add
        localparam int unsigned TERM = terms_below(position);
        localparam logic [SCALED_W-1:0] BIAS = (position == SCALE_TOP) ? SCALED_W'(SCALE_BIAS) : '0;
        assign scaled_terms[2*TERM]   = (lane_rows[0] << position) | BIAS;
        assign scaled_terms[2*TERM+1] = lane_rows[1] << position;
      end else if (scale_digit(position) < 0) begin : g_subtract
        localparam int unsigned TERM = terms_below(position);
        assign scaled_terms[2*TERM]   = ~(lane_rows[0] << position);
        assign scaled_terms[2*TERM+1] = ~(lane_rows[1] << position);
      end
    end

    // the last reduction to two rows happens in stage 5, beside the envelope state
    pcr_ingress_compress #(
        .OPERANDS(2 * SCALE_TERMS),
        .WIDTH   (SCALED_W),
        .ROWS    (X_ROWS)
    ) u_scale (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[3]),
        .operand_i(scaled_terms),
        .row_o    (scaled_d[pol])
    );
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      scaled_q <= scaled_d;
      stage4_sample_q <= stage3_sample_q;
      stage4_sat_q <= stage3_sat_q;
    end
  end

  // envelope gain of the beat
  typedef struct packed {
    logic start;
    logic fast;
    logic slow;
  } gain_t;

  localparam gain_t GAIN_START = '{start: 1'b1, fast: 1'b0, slow: 1'b0};

  logic [BEAT_W-1:0] beat_q;
  logic [BEAT_W-1:0] beat_d;
  logic [BEAT_W-1:0] beat_counted;
  logic [BEAT_W-1:0] beat_before;
  logic twice_q;
  logic twice_d;
  logic twice_before;
  gain_t gain_d;
  gain_t [NUM_POL-1:0] gain_q;
  logic burst_open;

  // beats of the run or burst that have left stage 5, saturating, and whether the start
  // was a burst start, whose next beat loads the envelope again
  assign beat_counted = beat_q != '1 ? beat_q + 1'b1 : beat_q;
  assign beat_d = first_q[4] || burst_open ? BEAT_W'(1) : beat_counted;
  assign twice_d = burst_open || (twice_q && !first_q[4]);
  assign beat_before = valid_q[4] ? beat_d : beat_q;
  assign twice_before = valid_q[4] ? twice_d : twice_q;

  always_comb begin
    gain_d.start = first_q[3] || (twice_before && beat_before == BEAT_W'(1));
    gain_d.slow = !gain_d.start &&
        beat_before > BEAT_W'(twice_before ? FAST_BEATS + 1 : FAST_BEATS);
    gain_d.fast = !gain_d.start && !gain_d.slow;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q  <= '0;
      twice_q <= 1'b0;
      gain_q  <= {NUM_POL{GAIN_START}};
    end else begin
      if (valid_q[4]) begin
        beat_q  <= beat_d;
        twice_q <= twice_d;
      end
      if (valid_q[3]) gain_q <= {NUM_POL{gain_d}};
    end
  end

  // carry out of a six bit sum, as a prefix of generate and propagate bits
  function automatic logic carry_out(input logic [5:0] left, input logic [5:0] right);
    logic [5:0] carry_generate;
    logic [5:0] carry_propagate;
    carry_generate  = left & right;
    carry_propagate = left | right;
    for (int span = 1; span < 6; span *= 2) begin
      for (int position = 5; position >= span; position--) begin
        carry_generate[position] = carry_generate[position] ||
            (carry_propagate[position] && carry_generate[position-span]);
        carry_propagate[position] = carry_propagate[position] && carry_propagate[position-span];
      end
    end
    return carry_generate[5];
  endfunction

  // the adder that closes the envelope loop, written as a parallel prefix because synthesis
  // built a ripple chain there
  function automatic logic [AVERAGE_W-1:0] prefix_sum(
      input logic [AVERAGE_W-1:0] left, input logic [AVERAGE_W-1:0] right, input logic carry);
    logic [AVERAGE_W-1:0] half_sum;
    logic [AVERAGE_W-1:0] carry_generate;
    logic [AVERAGE_W-1:0] carry_propagate;
    half_sum = left ^ right;
    carry_generate = left & right;
    carry_propagate = half_sum;
    carry_generate[0] = carry_generate[0] || (carry_propagate[0] && carry);
    for (int span = 1; span < AVERAGE_W; span *= 2) begin
      for (int position = AVERAGE_W - 1; position >= span; position--) begin
        carry_generate[position] = carry_generate[position] ||
            (carry_propagate[position] && carry_generate[position-span]);
        carry_propagate[position] = carry_propagate[position] && carry_propagate[position-span];
      end
    end
    return half_sum ^ {carry_generate[AVERAGE_W-2:0], carry};
  endfunction

  // stage 5: envelope average, E + ((U - E) >>> g) with U = (X >> 6) << 4 and X the sum of
  // the three scaled rows, split so that one adder closes the loop
  logic [NUM_POL-1:0][AVERAGE_W-1:0] average_q;
  logic [NUM_POL-1:0][AVERAGE_W-1:0] average_d;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_average
    logic [X_ROWS-1:0][SCALED_W-1:0] rows;
    logic [AVERAGE_W-1:0] average;
    logic [6:0] low_sum;
    logic [6:0] low_majority;
    logic into_bit6;
    logic out_of_bit6;
    logic bit6;
    logic [X_ROWS:0][UPPER_W-1:0] load_terms;
    logic [X_ROWS+2:0][UPPER_W-1:0] fast_terms;
    logic [X_ROWS+2:0][AVERAGE_W-1:0] slow_terms;
    logic [1:0][UPPER_W-1:0] load_total;
    logic [1:0][UPPER_W-1:0] fast_total;
    logic [1:0][AVERAGE_W-1:0] slow_total;
    logic fast_carry;
    logic slow_carry;
    logic [2:0] fast_low;
    logic [UPPER_W-1:0] load_upper;
    logic [UPPER_W-1:0] fast_upper;
    logic [AVERAGE_W-1:0] average_load;
    logic [AVERAGE_W-1:0] average_fast;
    logic [AVERAGE_W-1:0] average_slow;

    assign rows = scaled_q[pol];
    assign average = average_q[pol];

    // floor((x0 + x1 + x2) / 2^k) is the sum of each row shifted by k plus the carry out of
    // the low k bits, 0 to 2, which one 3:2 level splits into an early bit (the majority at
    // bit k - 1) and a late one (the carry of a short prefix)
    assign low_sum = rows[0][6:0] ^ rows[1][6:0] ^ rows[2][6:0];
    assign low_majority = (rows[0][6:0] & rows[1][6:0]) | (rows[0][6:0] & rows[2][6:0]) |
        (rows[1][6:0] & rows[2][6:0]);
    assign into_bit6 = carry_out(low_sum[5:0], {low_majority[4:0], 1'b0});
    assign out_of_bit6 = (low_sum[6] && low_majority[5]) ||
        ((low_sum[6] || low_majority[5]) && into_bit6);
    assign bit6 = low_sum[6] ^ low_majority[5] ^ into_bit6;

    // each gain has its own reduction and adder, and the gain selects among the results, so
    // no select sits in front of the loop; the late carry bits enter only the final adders,
    // in the empty low bit of the carry row and as carry-in
    always_comb begin
      for (int row = 0; row < X_ROWS; row++) begin
        load_terms[row]   = UPPER_W'(rows[row] >> 6);
        fast_terms[2+row] = UPPER_W'(rows[row] >> 6);
        slow_terms[2+row] = AVERAGE_W'(rows[row] >> 7);
      end
      load_terms[X_ROWS] = UPPER_W'(low_majority[5]);
      fast_terms[0] = UPPER_W'(average >> 2);
      fast_terms[1] = UPPER_W'(~(average >> 2) >> 2);
      fast_terms[X_ROWS+2] = UPPER_W'(low_majority[5]);
      slow_terms[0] = average;
      slow_terms[1] = ~(average >> 5);
      slow_terms[X_ROWS+2] = AVERAGE_W'(low_majority[6]);
    end

    // the fast gain leaves bits 1:0 to the envelope state alone
    assign fast_carry = average[1:0] == '0;
    assign fast_low   = 3'(average[1:0]) + {1'b0, ~average[3:2]} + 3'(fast_carry);
    assign slow_carry = bit6 ? average[4:0] <= 5'd16 : average[4:0] == '0;

    pcr_ingress_compress #(
        .OPERANDS(X_ROWS + 1),
        .WIDTH   (UPPER_W)
    ) u_load (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[4]),
        .operand_i(load_terms),
        .row_o    (load_total)
    );

    pcr_ingress_compress #(
        .OPERANDS(X_ROWS + 3),
        .WIDTH   (UPPER_W)
    ) u_fast (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[4]),
        .operand_i(fast_terms),
        .row_o    (fast_total)
    );

    pcr_ingress_compress #(
        .OPERANDS(X_ROWS + 3),
        .WIDTH   (AVERAGE_W)
    ) u_slow (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[4]),
        .operand_i(slow_terms),
        .row_o    (slow_total)
    );

    assign load_upper = UPPER_W'(prefix_sum(
        AVERAGE_W'(load_total[0]), AVERAGE_W'(load_total[1] | UPPER_W'(into_bit6)), 1'b0
    ));
    assign fast_upper = UPPER_W'(prefix_sum(
        AVERAGE_W'(fast_total[0]), AVERAGE_W'(fast_total[1] | UPPER_W'(fast_low[2])), into_bit6
    ));
    assign average_load = AVERAGE_W'({load_upper, 4'b0000});
    assign average_fast = {fast_upper[AVERAGE_W-3:0], fast_low[1:0]};
    assign average_slow = prefix_sum(
        slow_total[0], slow_total[1] | AVERAGE_W'(out_of_bit6), slow_carry
    );

    // a burst start found in this stage loads the envelope like beat 0 of a run
    always_comb begin
      if (gain_q[pol].start || burst_open) average_d[pol] = average_load;
      else if (gain_q[pol].slow) average_d[pol] = average_slow;
      else average_d[pol] = average_fast;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_q <= '0;
    end else if (valid_q[4]) begin
      average_q <= average_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      sample_o <= stage4_sample_q;
      sat_o <= stage4_sat_q;
    end
  end

  // burst gate, burst settings and the saturation count of the burst
  logic burst_first_q;
  logic gate_close;
  logic [5:0] gate_close_lane;
  logic [BURST_SAT_W-1:0] burst_sat_q;
  settings_t burst_settings_q;

  if (BURST) begin : g_burst
    settings_t [4:1] beat_settings_q;
    gate_t [3:1] beat_gate_q;
    logic [LANES-1:0][PAIR_W-1:0] pair_d;
    logic [LANES-1:0][PAIR_W-1:0] pair_q;
    logic [7:0] beat_sat_q;
    logic [BURST_SAT_W:0] sat_total;

    // settings and gate controls as they were when the beat was accepted
    always_ff @(posedge clk_i) begin
      if (accept) begin
        beat_settings_q[1] <= settings_i;
        beat_gate_q[1] <= gate_i;
      end
      for (int stage = 2; stage <= 4; stage++) begin
        if (valid_q[stage-1]) beat_settings_q[stage] <= beat_settings_q[stage-1];
      end
      for (int stage = 2; stage <= 3; stage++) begin
        if (valid_q[stage-1]) beat_gate_q[stage] <= beat_gate_q[stage-1];
      end
      if (valid_q[3]) beat_sat_q <= sat_count_o;
    end

    // the gate sums the estimates of both polarizations per symbol, added in stage 3 so the
    // energy trees have half the rows and load registers of their own
    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        pair_d[lane] = pair_sum(estimate_d[0][lane], estimate_d[1][lane]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[2]) pair_q <= pair_d;
    end

    pcr_ingress_gate #(
        .LANES (LANES),
        .PAIR_W(PAIR_W)
    ) u_gate (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .valid_i     (valid_q[3]),
        .clear_i     (activate),
        .restart_i   (first_q[3]),
        .pair_i      (pair_q),
        .gate_i      (beat_gate_q[3]),
        .open_o      (burst_open),
        .close_o     (gate_close),
        .close_lane_o(gate_close_lane),
        .gate_open_o (gate_o)
    );

    assign sat_total = (BURST_SAT_W + 1)'(burst_sat_q) + (BURST_SAT_W + 1)'(beat_sat_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        burst_first_q <= 1'b0;
        burst_sat_q <= '0;
        burst_settings_q <= '0;
      end else begin
        burst_first_q <= burst_open;
        if (valid_q[4]) begin
          if (burst_open) begin
            burst_sat_q <= BURST_SAT_W'(beat_sat_q);
            burst_settings_q <= beat_settings_q[4];
          end else begin
            burst_sat_q <= sat_total[BURST_SAT_W] ? '1 : sat_total[BURST_SAT_W-1:0];
          end
        end
      end
    end
  end else begin : g_continuous
    assign burst_open = 1'b0;
    assign gate_close = 1'b0;
    assign gate_close_lane = '0;
    assign gate_o = 1'b0;
    assign burst_first_q = 1'b0;
    assign burst_sat_q = '0;
    assign burst_settings_q = '0;

    logic unused_gate;
    assign unused_gate = ^gate_i;
  end

  assign burst_start_o = burst_first_q;
  assign valid_o = valid_q[5];

  // the burst build takes ALIGN from the run and the rest from the burst
  always_comb begin
    sb_o = '0;
    for (int pol = 0; pol < NUM_POL; pol++) sb_o.env[pol] = average_q[pol][AVERAGE_W-1-:ENV_W];
    if (BURST) begin
      sb_o.first = burst_first_q;
      sb_o.settings = burst_settings_q;
      sb_o.settings.delay0 = active_q.delay0;
      sb_o.settings.delay1 = active_q.delay1;
      sb_o.burst.gate_close = gate_close;
      sb_o.burst.gate_close_lane = gate_close_lane;
      sb_o.burst.sat_count = burst_sat_q;
    end else begin
      sb_o.first = first_q[5];
      sb_o.settings = active_q;
    end
  end

  // assertions
`ifndef SYNTHESIS
  // the magnitude estimate as the algorithm chapter writes it
  logic [NUM_POL-1:0][LANES-1:0][EST_W-1:0] estimate_plain;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int larger;
        int smaller;
        int best;
        larger = int'(larger_q[pol][lane]);
        smaller = int'(smaller_q[pol][lane]);
        best = larger;
        if ((30 * larger + 12 * smaller) >> 5 > best) best = (30 * larger + 12 * smaller) >> 5;
        if ((25 * larger + 20 * smaller) >> 5 > best) best = (25 * larger + 20 * smaller) >> 5;
        estimate_plain[pol][lane] = EST_W'(best);
      end
    end
  end

  // the envelope update as the algorithm chapter writes it
  logic [NUM_POL-1:0][AVERAGE_W-1:0] average_plain;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      logic [SCALED_W-1:0] scaled;
      logic signed [AVERAGE_W+1:0] target;
      logic signed [AVERAGE_W+1:0] state;
      scaled = scaled_q[pol][0] + scaled_q[pol][1] + scaled_q[pol][2];
      target = (AVERAGE_W + 2)'((scaled >> 6) << 4);
      state  = (AVERAGE_W + 2)'(average_q[pol]);
      if (gain_q[pol].start || burst_open) average_plain[pol] = AVERAGE_W'(target);
      else if (gain_q[pol].slow) average_plain[pol] = AVERAGE_W'(state + ((target - state) >>> 5));
      else average_plain[pol] = AVERAGE_W'(state + ((target - state) >>> 2));
    end
  end
`endif

  `PCR_ASSERT_KNOWN(ValidKnown, valid_o)
  `PCR_ASSERT_KNOWN(RunKnown, {run_q, drain_q, waiting_q, count_valid_o, gate_o, burst_start_o})
  `PCR_ASSERT(RunLegal, run_q inside {RUN_IDLE, RUN_ACTIVE, RUN_DRAINING})
  `PCR_ASSERT(IdleNeverDrains, run_q == RUN_IDLE |=> run_q != RUN_DRAINING)
  `PCR_ASSERT(DrainNeverActivates, run_q == RUN_DRAINING |=> run_q != RUN_ACTIVE)
  `PCR_ASSERT(ActiveNeverIdles, run_q == RUN_ACTIVE |=> run_q != RUN_IDLE)
  `PCR_ASSERT(DrainLoad, $rose(run_q == RUN_DRAINING) |-> drain_q == DRAIN_W'(DRAIN_TOTAL - 2))
  `PCR_ASSERT(DrainCount,
              run_q == RUN_DRAINING && drain_q != '0 |=> run_q == RUN_DRAINING && drain_q == $past
              (drain_q) - 1'b1)
  `PCR_ASSERT(DrainEnd, run_q == RUN_DRAINING && drain_q == '0 |=> run_q == RUN_IDLE)
  `PCR_ASSERT(AcceptUnlessDraining, s_tvalid_i && enable_i && !draining_o |=> valid_q[1])
  `PCR_ASSERT(DisableDrains, run_q == RUN_ACTIVE && !enable_i |=> run_q == RUN_DRAINING)
  `PCR_ASSERT(AcceptOnlyWhenEnabled, valid_q[1] |-> $past(enable_i) && $past(run_q) != RUN_DRAINING)
  `PCR_ASSERT(FirstIsValid, (first_q & ~valid_q) == '0)
  `PCR_ASSERT(CountsInRange,
              count_valid_o |-> sat_count_o <= 8'(SYMBOLS) && zero_count_o <= 8'(SYMBOLS))
  `PCR_ASSERT(CountsOnlyForBeats, !count_valid_o |-> sat_count_o == '0 && zero_count_o == '0)
  `PCR_ASSERT(SettingsHeldInRun, (|valid_q) |=> $stable(active_q) && $stable(delay_select_q))
  `PCR_ASSERT(OneDelaySelected, $onehot(delay_select_q[0]) && $onehot(delay_select_q[1]))
  `PCR_ASSERT(HistoryOnValid, !valid_q[1] |=> $stable(history_q))
  `PCR_ASSERT(AverageOnValid, !valid_q[4] |=> $stable(average_q))
  `PCR_ASSERT(EstimateExact, valid_q[2] |-> estimate_d == estimate_plain)
  `PCR_ASSERT(AverageExact, valid_q[4] |-> average_d == average_plain)
  `PCR_ASSERT(BeatIndexOnValid, !valid_q[4] |=> $stable(beat_q) && $stable(twice_q))
  `PCR_ASSERT(GainOnValid, !valid_q[3] |=> $stable(gain_q))
  `PCR_ASSERT(GainCopiesAgree, gain_q == {NUM_POL{gain_q[0]}})
  `PCR_ASSERT(GainOneHot, $onehot(gain_q[0]))
  `PCR_ASSERT(BurstStartIsValid, burst_first_q |-> valid_o)
  `PCR_ASSERT(CloseIsValid, gate_close |-> valid_o)
  `PCR_ASSERT(BurstSettingsOnStart, !(valid_q[4] && burst_open) |=> $stable(burst_settings_q))
  `PCR_ASSERT(BurstSatOnValid, !valid_q[4] |=> $stable(burst_sat_q))

  if (!BURST) begin : g_continuous_checks
    `PCR_ASSERT(ContinuousNoBurst, sb_o.burst == '0)
  end

endmodule
