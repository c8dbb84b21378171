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
    output logic                                active_o,
    output logic                                draining_o,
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
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CLOCKS);
  localparam int unsigned COUNT_W = $clog2(SYMBOLS + 1);
  localparam int unsigned ABS_W = IQ_W + 1;
  localparam int unsigned EST_W = 10;
  localparam int unsigned PRODUCT_W = 16;
  localparam int unsigned ENV_SCALE = 57 * 48 / LANES;
  localparam int unsigned SCALE_BITS = $clog2(ENV_SCALE + 1) + 1;
  localparam int unsigned AVERAGE_W = ENV_W + 7;
  localparam int unsigned SCALED_W = AVERAGE_W + 7;
  localparam int unsigned FAST_BEATS = 5;
  localparam int unsigned BEAT_W = 3;

  localparam logic signed [IQ_W-1:0] IQ_MIN = -(2 ** (IQ_W - 1));
  localparam logic signed [IQ_W-1:0] IQ_MAX = 2 ** (IQ_W - 1) - 1;

  if (LANES < 2 || 48 % LANES != 0) begin : g_bad_lanes
    $error("pcr_ingress supports lane counts that divide 48");
  end

  // burst gate and preamble timing arrive with the burst build
  if (BURST) begin : g_burst
    $error("pcr_ingress has no burst build yet");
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

  typedef enum logic [1:0] {
    AVERAGE_START = 2'd0,
    AVERAGE_FAST  = 2'd1,
    AVERAGE_SLOW  = 2'd2
  } average_e;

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
          drain_d = DRAIN_W'(DRAIN_CLOCKS - 2);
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

  // active copy of the settings
  settings_t active_q;
  logic [NUM_POL-1:0][LANES-1:0] head_mask_q;
  logic [NUM_POL-1:0][SELECT_W-1:0] delay_select;
  logic [NUM_POL-1:0][DELAY_W-1:0] delay_clamped;

  always_comb begin
    delay_clamped[0] = settings_i.delay0;
    delay_clamped[1] = settings_i.delay1;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      if (delay_clamped[pol] > DELAY_W'(DELAY_MAX)) delay_clamped[pol] = DELAY_W'(DELAY_MAX);
    end
  end

  // the head mask marks input lanes that stay in their own beat after alignment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      head_mask_q <= '1;
    end else if (activate) begin
      active_q <= settings_i;
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          head_mask_q[pol][lane] <= lane + int'(delay_clamped[pol]) < LANES;
        end
      end
    end
  end

  // decode the rotator select from the mask, since a select register of its own let
  // synthesis rebuild the mask from it in front of the lane sums
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      delay_select[pol][0] = head_mask_q[pol][LANES-1];
      for (int delay = 1; delay <= DELAY_MAX; delay++) begin
        delay_select[pol][delay] = head_mask_q[pol][LANES-1-delay] && !head_mask_q[pol][LANES-delay];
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

  // stage 2: lane alignment, magnitudes and raw flags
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
          if (delay_select[pol][delay]) begin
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
        abs_i = magnitude(input_q[pol][lane].i);
        abs_q = magnitude(input_q[pol][lane].q);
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
  logic [NUM_POL-1:0][LANES-1:0][EST_W-1:0] head_estimate_d;
  logic [NUM_POL-1:0][LANES-1:0][EST_W-1:0] tail_estimate_d;
  logic [NUM_POL-1:0][LANES-1:0][EST_W-1:0] head_estimate_q;
  logic [NUM_POL-1:0][LANES-1:0][EST_W-1:0] tail_estimate_q;
  logic [NUM_POL-1:0][LANES-1:0] sat_d;
  logic [NUM_POL-1:0][LANES-1:0] stage3_sat_q;
  sample_t [NUM_POL-1:0][LANES-1:0] stage3_sample_q;
  logic [COUNT_W-1:0] sat_count_sum;
  logic [COUNT_W-1:0] sat_count_carry;
  logic [COUNT_W-1:0] zero_count_sum;
  logic [COUNT_W-1:0] zero_count_carry;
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
      .sum_o    (sat_count_sum),
      .carry_o  (sat_count_carry)
  );

  pcr_ingress_compress #(
      .OPERANDS(SYMBOLS),
      .WIDTH   (COUNT_W)
  ) u_zero_count (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q[2]),
      .operand_i(zero_ones),
      .sum_o    (zero_count_sum),
      .carry_o  (zero_count_carry)
  );

  // the larger of 30*mx + 12*mn and 25*mx + 20*mn wins once 8*mn >= 5*mx,
  // and either beats 32*mx once 6*mn >= mx, so the estimate is one mux deep
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [PRODUCT_W-1:0] larger;
        logic [PRODUCT_W-1:0] smaller;
        logic [PRODUCT_W-1:0] edge_sum;
        logic [PRODUCT_W-1:0] diagonal_sum;
        logic [EST_W-1:0] estimate;
        larger = PRODUCT_W'(larger_q[pol][lane]);
        smaller = PRODUCT_W'(smaller_q[pol][lane]);
        edge_sum = (larger << 5) - (larger << 1) + (smaller << 3) + (smaller << 2);
        diagonal_sum = (larger << 4) + (larger << 3) + larger + (smaller << 4) + (smaller << 2);
        if ((smaller << 2) + (smaller << 1) < larger) begin
          estimate = EST_W'(larger);
        end else if ((smaller << 3) >= (larger << 2) + larger) begin
          estimate = EST_W'(diagonal_sum >> 5);
        end else begin
          estimate = EST_W'(edge_sum >> 5);
        end
        head_estimate_d[pol][lane] = head_mask_q[pol][lane] ? estimate : '0;
        tail_estimate_d[pol][lane] = head_mask_q[pol][lane] ? '0 : estimate;
        sat_d[pol][lane] = is_full_scale(aligned_q[pol][lane].i) ||
            is_full_scale(aligned_q[pol][lane].q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      head_estimate_q <= head_estimate_d;
      tail_estimate_q <= tail_estimate_d;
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
      sat_count_o   <= valid_q[2] ? 8'(sat_count_sum + sat_count_carry) : '0;
      zero_count_o  <= valid_q[2] ? 8'(zero_count_sum + zero_count_carry) : '0;
    end
  end

  // stage 4: aligned lane sum times the envelope scale, in carry-save form
  logic [NUM_POL-1:0][SCALED_W-1:0] scaled_sum_q;
  logic [NUM_POL-1:0][SCALED_W-1:0] scaled_carry_q;
  logic [NUM_POL-1:0][SCALED_W-1:0] tail_sum_q;
  logic [NUM_POL-1:0][SCALED_W-1:0] tail_carry_q;
  logic [NUM_POL-1:0][SCALED_W-1:0] tail_sum_d;
  logic [NUM_POL-1:0][SCALED_W-1:0] tail_carry_d;
  logic [NUM_POL-1:0][SCALED_W-1:0] scaled_sum_d;
  logic [NUM_POL-1:0][SCALED_W-1:0] scaled_carry_d;
  logic [NUM_POL-1:0][LANES-1:0] stage4_sat_q;
  logic tail_clear;
  logic [BEAT_W-1:0] beat_q;
  average_e average_mode_d;
  average_e average_mode_q;
  sample_t [NUM_POL-1:0][LANES-1:0] stage4_sample_q;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_lane_sum
    logic [LANES+1:0][SCALED_W-1:0] head_terms;
    logic [LANES-1:0][SCALED_W-1:0] tail_terms;
    logic [2*SCALE_TERMS-1:0][SCALED_W-1:0] scaled_terms;
    logic [SCALED_W-1:0] lane_sum;
    logic [SCALED_W-1:0] lane_carry;

    // the tail of the previous beat opens this aligned beat
    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        head_terms[lane] = SCALED_W'(head_estimate_q[pol][lane]);
        tail_terms[lane] = SCALED_W'(tail_estimate_q[pol][lane]);
      end
      head_terms[LANES]   = tail_sum_q[pol];
      head_terms[LANES+1] = tail_carry_q[pol];
    end

    pcr_ingress_compress #(
        .OPERANDS(LANES + 2),
        .WIDTH   (SCALED_W)
    ) u_head (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[3]),
        .operand_i(head_terms),
        .sum_o    (lane_sum),
        .carry_o  (lane_carry)
    );

    pcr_ingress_compress #(
        .OPERANDS(LANES),
        .WIDTH   (SCALED_W)
    ) u_tail (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[3]),
        .operand_i(tail_terms),
        .sum_o    (tail_sum_d[pol]),
        .carry_o  (tail_carry_d[pol])
    );

    // subtracted terms are inverted, and their +1 corrections ride in the
    // empty low bits of the highest term
    for (genvar position = 0; position < SCALE_BITS; position++) begin : g_scale
      if (scale_digit(position) > 0) begin : g_add
        localparam int unsigned TERM = terms_below(position);
        localparam logic [SCALED_W-1:0] BIAS = (position == SCALE_TOP) ? SCALED_W'(SCALE_BIAS) : '0;
        assign scaled_terms[2*TERM]   = (lane_sum << position) | BIAS;
        assign scaled_terms[2*TERM+1] = lane_carry << position;
      end else if (scale_digit(position) < 0) begin : g_subtract
        localparam int unsigned TERM = terms_below(position);
        assign scaled_terms[2*TERM]   = ~(lane_sum << position);
        assign scaled_terms[2*TERM+1] = ~(lane_carry << position);
      end
    end

    pcr_ingress_compress #(
        .OPERANDS(2 * SCALE_TERMS),
        .WIDTH   (SCALED_W)
    ) u_scale (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[3]),
        .operand_i(scaled_terms),
        .sum_o    (scaled_sum_d[pol]),
        .carry_o  (scaled_carry_d[pol])
    );
  end

  // clear the tail as the first beat enters stage 3, to keep the clear out of the sum
  assign tail_clear = valid_q[2] && first_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_sum_q   <= '0;
      tail_carry_q <= '0;
    end else if (tail_clear) begin
      tail_sum_q   <= '0;
      tail_carry_q <= '0;
    end else if (valid_q[3]) begin
      tail_sum_q   <= tail_sum_d;
      tail_carry_q <= tail_carry_d;
    end
  end

  // envelope gain of the beat, decided a stage ahead
  always_comb begin
    if (first_q[3]) average_mode_d = AVERAGE_START;
    else if (beat_q <= BEAT_W'(FAST_BEATS)) average_mode_d = AVERAGE_FAST;
    else average_mode_d = AVERAGE_SLOW;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      average_mode_q <= AVERAGE_START;
    end else if (valid_q[3]) begin
      average_mode_q <= average_mode_d;
      if (first_q[3]) beat_q <= BEAT_W'(1);
      else if (beat_q <= BEAT_W'(FAST_BEATS)) beat_q <= beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      scaled_sum_q <= scaled_sum_d;
      scaled_carry_q <= scaled_carry_d;
      stage4_sample_q <= stage3_sample_q;
      stage4_sat_q <= stage3_sat_q;
    end
  end

  // stage 5: envelope average, E + ((U - E) >>> g) with U = (X >> 6) << 4
  // and X = scaled_sum + scaled_carry, split so that one adder closes the loop
  logic [NUM_POL-1:0][AVERAGE_W-1:0] average_q;
  logic [NUM_POL-1:0][AVERAGE_W-1:0] average_d;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_average
    logic [SCALED_W-1:0] sum;
    logic [SCALED_W-1:0] carry;
    logic [AVERAGE_W-1:0] average;
    logic low_carry;
    logic [1:0] low_top;
    logic [4:0][AVERAGE_W-1:0] terms;
    logic carry_in;
    logic [AVERAGE_W-1:0] total_sum;
    logic [AVERAGE_W-1:0] total_carry;

    assign sum = scaled_sum_q[pol];
    assign carry = scaled_carry_q[pol];
    assign average = average_q[pol];
    assign low_carry = 7'(sum[5:0]) + 7'(carry[5:0]) >= 7'd64;
    assign low_top = 2'((8'(sum[6:0]) + 8'(carry[6:0])) >> 6);

    // floor((s + c) / 2^k) is (s >> k) + (c >> k) plus the carry out of the low k bits
    always_comb begin
      unique case (average_mode_q)
        AVERAGE_START: begin
          terms[0] = '0;
          terms[1] = '0;
          terms[2] = AVERAGE_W'((sum >> 6) << 4);
          terms[3] = AVERAGE_W'((carry >> 6) << 4);
          terms[4] = AVERAGE_W'(low_carry) << 4;
          carry_in = 1'b0;
        end
        AVERAGE_FAST: begin
          terms[0] = average;
          terms[1] = ~(average >> 2);
          terms[2] = AVERAGE_W'((sum >> 6) << 2);
          terms[3] = AVERAGE_W'((carry >> 6) << 2);
          terms[4] = AVERAGE_W'(low_carry) << 2;
          carry_in = average[1:0] == '0;
        end
        default: begin
          terms[0] = average;
          terms[1] = ~(average >> 5);
          terms[2] = AVERAGE_W'(sum >> 7);
          terms[3] = AVERAGE_W'(carry >> 7);
          terms[4] = AVERAGE_W'(low_top[1]);
          carry_in = low_top[0] ? (average[4:0] <= 5'd16) : (average[4:0] == '0);
        end
      endcase
    end

    pcr_ingress_compress #(
        .OPERANDS(5),
        .WIDTH   (AVERAGE_W)
    ) u_average (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[4]),
        .operand_i(terms),
        .sum_o    (total_sum),
        .carry_o  (total_carry)
    );

    assign average_d[pol] = total_sum + total_carry + AVERAGE_W'(carry_in);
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

  assign valid_o = valid_q[5];
  always_comb begin
    sb_o = '0;
    sb_o.first = first_q[5];
    sb_o.settings = active_q;
    for (int pol = 0; pol < NUM_POL; pol++) sb_o.env[pol] = average_q[pol][AVERAGE_W-1-:ENV_W];
  end

  // assertions
  `PCR_ASSERT_KNOWN(ValidKnown, valid_o)
  `PCR_ASSERT_KNOWN(RunKnown, {run_q, drain_q, waiting_q, count_valid_o})
  `PCR_ASSERT(RunLegal, run_q inside {RUN_IDLE, RUN_ACTIVE, RUN_DRAINING})
  `PCR_ASSERT(IdleNeverDrains, run_q == RUN_IDLE |=> run_q != RUN_DRAINING)
  `PCR_ASSERT(DrainNeverActivates, run_q == RUN_DRAINING |=> run_q != RUN_ACTIVE)
  `PCR_ASSERT(ActiveNeverIdles, run_q == RUN_ACTIVE |=> run_q != RUN_IDLE)
  `PCR_ASSERT(DrainLoad, $rose(run_q == RUN_DRAINING) |-> drain_q == DRAIN_W'(DRAIN_CLOCKS - 2))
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
  `PCR_ASSERT(SettingsHeldInRun, (|valid_q) |=> $stable(active_q) && $stable(head_mask_q))
  `PCR_ASSERT(OneDelaySelected, $onehot(delay_select[0]) && $onehot(delay_select[1]))
  `PCR_ASSERT(HistoryOnValid, !valid_q[1] |=> $stable(history_q))
  `PCR_ASSERT(TailOnValid, !valid_q[3] && !tail_clear |=> $stable(tail_sum_q) && $stable
                           (tail_carry_q))
  `PCR_ASSERT(TailClearedForFirst,
              valid_q[3] && first_q[3] |-> tail_sum_q == '0 && tail_carry_q == '0)
  `PCR_ASSERT(AverageOnValid, !valid_q[4] |=> $stable(average_q))
  `PCR_ASSERT(BeatIndexOnValid, !valid_q[3] |=> $stable(beat_q) && $stable(average_mode_q))
  `PCR_ASSERT(BeatIndexCounted, valid_q[3] && !first_q[3] |-> beat_q != '0)

endmodule
