`include "pcr_assert.svh"

module pcr_ingress
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter bit          BURST = 1'b0
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   s_tvalid_i,
    input  logic      [LANES*40-1:0]               s_tdata_i,
    input  logic                                   enable_i,
    input  settings_t                              settings_i,
    input  gate_t                                  gate_i,
    output logic                                   active_o,
    output logic                                   draining_o,
    output logic                                   gate_o,
    output logic                                   burst_start_o,
    output logic                                   count_valid_o,
    output logic      [         7:0]               sat_count_o,
    output logic      [         7:0]               zero_count_o,
    output logic                                   valid_o,
    output sample_t   [ NUM_POL-1:0][   LANES-1:0] sample_o,
    output logic      [ NUM_POL-1:0][   LANES-1:0] sat_o,
    output logic                                   sb_valid_o,
    output sideband_t                              sb_o,
    output logic                                   cut_o,
    input  logic                                   dd_valid_i,
    input  logic      [ NUM_POL-1:0][SAMPLE_W-1:0] dd_sample_i,
    input  logic      [ NUM_POL-1:0]               dd_present_i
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
  localparam int unsigned BURST_SAT_W = 16;
  localparam int unsigned LAST = LAT_INGRESS + LAT_SIDEBAND;
  localparam int unsigned GATE_STAGE = 9;

  localparam logic signed [IQ_W-1:0] IQ_MIN = -(2 ** (IQ_W - 1));
  localparam logic signed [IQ_W-1:0] IQ_MAX = 2 ** (IQ_W - 1) - 1;

  if (LAST - 1 < GATE_STAGE) begin : g_bad_gate
    $error("the envelope update comes before the burst gate decides");
  end

  if (LANES < 2 || 48 % LANES != 0) begin : g_bad_lanes
    $error("pcr_ingress supports lane counts that divide 48");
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
  logic [LAST:1] valid_q;
  logic [LAST:1] first_q;
  sample_t [NUM_POL-1:0][LANES-1:0] input_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST-1:1], accept};
      first_q <= {first_q[LAST-1:1], beat_first};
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
  logic [NUM_POL-1:0][LANES-1:0] usable_d;
  logic [NUM_POL-1:0][LANES-1:0] stage3_sat_q;
  logic [NUM_POL-1:0][LANES-1:0] stage3_usable_q;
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
        usable_d[pol][lane] = !sat_d[pol][lane] && aligned_q[pol][lane] != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      estimate_q <= estimate_d;
      stage3_sat_q <= sat_d;
      stage3_usable_q <= usable_d;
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

  // stages 4 and 5: the aligned beat leaves the unit
  logic [NUM_POL-1:0][LANES-1:0] stage4_sat_q;
  sample_t [NUM_POL-1:0][LANES-1:0] stage4_sample_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      stage4_sample_q <= stage3_sample_q;
      stage4_sat_q <= stage3_sat_q;
    end
    if (valid_q[4]) begin
      sample_o <= stage4_sample_q;
      sat_o <= stage4_sat_q;
    end
  end

  assign valid_o = valid_q[LAT_INGRESS];

  // a disable ends a burst on the slot after the last accepted beat, which is the slot of a
  // beat at the edge where the state goes draining
  logic [LAT_INGRESS:1] cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cut_q <= '0;
    else cut_q <= {cut_q[LAT_INGRESS-1:1], BURST && run_q == RUN_ACTIVE && !enable_i};
  end

  assign cut_o = cut_q[LAT_INGRESS];

  // burst gate, burst settings and the saturation count of the burst
  logic burst_open;
  logic burst_guard;
  logic burst_first_q;
  logic burst_start_q;
  logic gate_close_q;
  logic [5:0] gate_close_lane_q;
  logic [5:0] burst_open_lane_q;
  logic gate_q;
  logic [BURST_SAT_W-1:0] burst_sat_q;
  settings_t burst_settings_q;
  mod_e beat_modulation;

  if (BURST) begin : g_burst
    settings_t [LAST-1:1] beat_settings_q;
    gate_t [3:1] beat_gate_q;
    logic [LAST-1:4][7:0] beat_sat_q;
    logic [BURST_SAT_W:0] sat_total;
    logic gate_close;
    logic [5:0] gate_close_lane;
    logic gate_open;
    logic opening;
    logic closing;
    logic [5:0] closing_lane;
    logic [5:0] opening_lane;
    logic [5:0] open_lane;

    // settings and gate controls as they were when the beat was accepted
    always_ff @(posedge clk_i) begin
      if (accept) begin
        beat_settings_q[1] <= settings_i;
        beat_gate_q[1] <= gate_i;
      end
      for (int stage = 2; stage < LAST; stage++) begin
        if (valid_q[stage-1]) beat_settings_q[stage] <= beat_settings_q[stage-1];
      end
      for (int stage = 2; stage <= 3; stage++) begin
        if (valid_q[stage-1]) beat_gate_q[stage] <= beat_gate_q[stage-1];
      end
      if (valid_q[3]) beat_sat_q[4] <= sat_count_o;
      for (int stage = 5; stage < LAST; stage++) begin
        if (valid_q[stage-1]) beat_sat_q[stage] <= beat_sat_q[stage-1];
      end
    end

    pcr_ingress_gate #(
        .LANES(LANES),
        .EST_W(EST_W)
    ) u_gate (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .valid_i     (valid_q[3]),
        .clear_i     (activate),
        .restart_i   (first_q[3]),
        .estimate_i  (estimate_q),
        .gate_i      (beat_gate_q[3]),
        .open_o      (opening),
        .close_o     (closing),
        .close_lane_o(closing_lane),
        .open_lane_o (opening_lane),
        .gate_open_o (gate_open)
    );

    // the gate decides in stage GATE_STAGE, and its events travel with their beat to the
    // envelope update; the burst count and the gate status keep the gate's own timing
    if (LAST - 1 > GATE_STAGE) begin : g_late
      logic [LAST-1:GATE_STAGE+1] open_q;
      logic [LAST-1:GATE_STAGE+1] close_q;
      logic [5:0] close_lane_q[GATE_STAGE+1:LAST-1];
      logic [5:0] open_lane_q[GATE_STAGE+1:LAST-1];

      always_ff @(posedge clk_i) begin
        if (valid_q[GATE_STAGE]) begin
          open_q[GATE_STAGE+1] <= opening;
          close_q[GATE_STAGE+1] <= closing;
          close_lane_q[GATE_STAGE+1] <= closing_lane;
          open_lane_q[GATE_STAGE+1] <= opening_lane;
        end
        for (int stage = GATE_STAGE + 2; stage < LAST; stage++) begin
          if (valid_q[stage-1]) begin
            open_q[stage] <= open_q[stage-1];
            close_q[stage] <= close_q[stage-1];
            close_lane_q[stage] <= close_lane_q[stage-1];
            open_lane_q[stage] <= open_lane_q[stage-1];
          end
        end
      end

      assign burst_open = valid_q[LAST-1] && open_q[LAST-1];
      assign gate_close = valid_q[LAST-1] && close_q[LAST-1];
      assign gate_close_lane = close_lane_q[LAST-1];
      assign open_lane = open_lane_q[LAST-1];
    end else begin : g_now
      assign burst_open = opening;
      assign gate_close = closing;
      assign gate_close_lane = closing_lane;
      assign open_lane = opening_lane;
    end

    // the guard ahead of an opening above lane 0 sits in the samples of the start beat
    assign burst_guard = burst_open && open_lane != '0;

    assign sat_total = (BURST_SAT_W + 1)'(burst_sat_q) + (BURST_SAT_W + 1)'(beat_sat_q[LAST-1]);
    assign beat_modulation = burst_open ? beat_settings_q[LAST-1].modulation :
        burst_settings_q.modulation;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        burst_first_q <= 1'b0;
        burst_start_q <= 1'b0;
        gate_close_q <= 1'b0;
        gate_close_lane_q <= '0;
        burst_open_lane_q <= '0;
        gate_q <= 1'b0;
        burst_sat_q <= '0;
        burst_settings_q <= '0;
      end else begin
        burst_first_q <= burst_open;
        burst_start_q <= opening;
        gate_close_q <= gate_close;
        gate_close_lane_q <= gate_close_lane;
        burst_open_lane_q <= burst_open ? open_lane : '0;
        gate_q <= gate_open;
        if (valid_q[LAST-1]) begin
          if (burst_open) begin
            burst_sat_q <= BURST_SAT_W'(beat_sat_q[LAST-1]);
            burst_settings_q <= beat_settings_q[LAST-1];
          end else begin
            burst_sat_q <= sat_total[BURST_SAT_W] ? '1 : sat_total[BURST_SAT_W-1:0];
          end
        end
      end
    end
  end else begin : g_continuous
    assign burst_open = 1'b0;
    assign burst_guard = 1'b0;
    assign burst_first_q = 1'b0;
    assign burst_start_q = 1'b0;
    assign gate_close_q = 1'b0;
    assign gate_close_lane_q = '0;
    assign burst_open_lane_q = '0;
    assign gate_q = 1'b0;
    assign burst_sat_q = '0;
    assign burst_settings_q = '0;
    assign beat_modulation = active_q.modulation;

    logic unused_gate;
    assign unused_gate = ^gate_i;
  end

  assign gate_o = gate_q;
  assign burst_start_o = burst_start_q;

  // envelope, updated in the last stage with the gate events of the beat
  logic [NUM_POL-1:0][ENV_W-1:0] env;

  pcr_ingress_envelope #(
      .LANES(LANES),
      .BURST(BURST),
      .EST_W(EST_W)
  ) u_envelope (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_q[3]),
      .estimate_i  (estimate_q),
      .usable_i    (stage3_usable_q),
      .sat_i       (stage3_sat_q),
      .update_i    (valid_q[LAST-1]),
      .clear_i     (first_q[LAST-1] || burst_open),
      .burst_i     (burst_open),
      .guard_i     (burst_guard),
      .qpsk_i      (beat_modulation == MOD_QPSK),
      .dd_valid_i  (dd_valid_i),
      .dd_sample_i (dd_sample_i),
      .dd_present_i(dd_present_i),
      .env_o       (env)
  );

  // the sideband follows its beat by LAT_SIDEBAND clocks; the burst build takes ALIGN from
  // the run and the rest from the burst
  assign sb_valid_o = valid_q[LAST];

  always_comb begin
    sb_o = '0;
    sb_o.env = env;
    if (BURST) begin
      sb_o.first = burst_first_q;
      sb_o.settings = burst_settings_q;
      sb_o.settings.delay0 = active_q.delay0;
      sb_o.settings.delay1 = active_q.delay1;
      sb_o.burst.gate_close = gate_close_q;
      sb_o.burst.gate_close_lane = gate_close_lane_q;
      sb_o.burst.open_lane = burst_open_lane_q;
      sb_o.burst.sat_count = burst_sat_q;
    end else begin
      sb_o.first = first_q[LAST];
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
`endif

  `PCR_ASSERT_KNOWN(ValidKnown, {valid_o, sb_valid_o, cut_o})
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
  `PCR_ASSERT(EstimateExact, valid_q[2] |-> estimate_d == estimate_plain)
  `PCR_ASSERT(CutFollowsBeats, cut_o |-> !valid_o && $past(run_q) == RUN_DRAINING)
  `PCR_ASSERT(OpenIsValid, burst_open |-> valid_q[LAST-1])
  `PCR_ASSERT(BurstStartIsValid, burst_first_q |-> sb_valid_o)
  `PCR_ASSERT(CloseIsValid, gate_close_q |-> sb_valid_o)
  `PCR_ASSERT(BurstSettingsOnStart, !(valid_q[LAST-1] && burst_open) |=> $stable(burst_settings_q))
  `PCR_ASSERT(BurstSatOnValid, !valid_q[LAST-1] |=> $stable(burst_sat_q))

  if (!BURST) begin : g_continuous_checks
    `PCR_ASSERT(ContinuousNoBurst, sb_o.burst == '0)
    `PCR_ASSERT(ContinuousNoCut, !cut_o)
  end

endmodule
