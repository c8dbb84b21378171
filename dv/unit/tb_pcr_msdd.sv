module tb_pcr_msdd;
  import pcr_pkg::*;

  parameter int LANES = 48;

  localparam int WATCHDOG_CYCLES = 400000;

  // exact decoding of 16-QAM starts L + 32 symbols after the first diagonal symbol
  localparam int DECODE_START = 32;
  localparam int MAX_REPORTS = 10;

  // constellation angles in phase LSB, quadrant 0
  localparam int ANGLE_DIAGONAL = 128;
  localparam int ANGLE_MIDDLE_PLUS = 204;
  localparam int ANGLE_MIDDLE_MINUS = 52;

  // point classes of the transmitter
  localparam int POINT_INNER = 0;
  localparam int POINT_MIDDLE_PLUS = 1;
  localparam int POINT_MIDDLE_MINUS = 2;
  localparam int POINT_OUTER = 3;

  // class patterns
  localparam int PATTERN_RANDOM = 0;
  localparam int PATTERN_DR02 = 1;
  localparam int PATTERN_MIDDLE_RUNS = 2;
  localparam int PATTERN_OUTER_RUNS = 3;

  typedef polar_t [NUM_POL-1:0][LANES-1:0] polar_beat_t;
  typedef logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] phase_beat_t;
  typedef ring_e [NUM_POL-1:0][LANES-1:0] ring_beat_t;

  // what the noise-free transmitter lets the testbench predict on its own
  typedef struct packed {
    logic ring_known;
    logic step_known;
    ring_e ring;
    logic [1:0] step;
    logic [1:0] point;
  } truth_t;

  typedef truth_t [NUM_POL-1:0][LANES-1:0] truth_beat_t;

  typedef struct packed {
    int          due;
    int          index;
    polar_beat_t polar;
    sideband_t   sb;
    truth_beat_t truth;
    phase_beat_t d;
    ring_beat_t  ring;
  } expected_t;

  import "DPI-C" function chandle pcr_msdd_model_new(input int lanes);
  import "DPI-C" function void pcr_msdd_model_clear(input chandle handle);
  import "DPI-C" function void pcr_msdd_model_beat(
    input chandle handle,
    input int modulation,
    input int lsel,
    input int env,
    input int psi[LANES],
    input int mag[LANES],
    input int zero[LANES],
    input int sat[LANES],
    input int ring[LANES],
    input int end_lane,
    output int d[LANES],
    output int decided[LANES]
  );

  logic clk_i;
  logic rst_ni;
  logic valid_i;
  polar_beat_t polar_i;
  sideband_t sb_i;
  truth_beat_t truth_i;
  logic [NUM_POL-1:0] valid_o;
  polar_beat_t polar_o;
  sideband_t [NUM_POL-1:0] sb_o;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
    pcr_msdd #(
        .LANES(LANES),
        .POL  (pol)
    ) dut (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_i),
        .polar_i(polar_i[pol]),
        .sb_i   (sb_i),
        .valid_o(valid_o[pol]),
        .polar_o(polar_o[pol]),
        .sb_o   (sb_o[pol])
    );
  end

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // random numbers, identical on every simulator
  int unsigned random_state;

  function automatic int unsigned random_word();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_word() % unsigned'(high - low + 1));
  endfunction

  function automatic bit random_percent(int percent);
    return random_range(0, 99) < percent;
  endfunction

  // stimulus generator state
  settings_t run_settings;
  bit random_symbols;
  int pattern;
  int phase_noise;
  int magnitude_noise;
  int zero_percent;
  int zero_beat_percent;
  int start_percent;
  int end_percent;
  int sat_percent;
  int point_scale[NUM_POL];
  int env_value[NUM_POL];
  longint carrier_phase[NUM_POL];
  longint carrier_slope;
  int symbol_index[NUM_POL];
  int first_diagonal[NUM_POL];
  int previous_quadrant[NUM_POL];
  bit previous_zero[NUM_POL];
  int middle_left[NUM_POL];
  polar_beat_t stimulus_polar[$];
  sideband_t stimulus_sb[$];
  truth_beat_t stimulus_truth[$];

  function automatic settings_t make_settings(mod_e modulation, int lsel);
    settings_t settings;
    settings = '0;
    settings.modulation = modulation;
    settings.lsel = 2'(lsel);
    settings.bypass = 1'(random_range(0, 1));
    settings.delay0 = 6'(random_range(0, 47));
    settings.delay1 = 6'(random_range(0, 47));
    settings.gains = gains_t'(random_word());
    settings.init_offset = W_W'(random_word());
    return settings;
  endfunction

  // envelope of the noise-free constellation, 2.9954 d with 3 fraction bits
  function automatic int envelope_of(int scale);
    return (scale * 23963 + 500) / 1000;
  endfunction

  function automatic void set_scale(int scale0, int scale1);
    point_scale[0] = scale0;
    point_scale[1] = scale1;
    for (int pol = 0; pol < NUM_POL; pol++) env_value[pol] = envelope_of(point_scale[pol]);
  endfunction

  function automatic void start_stream(bit uniform, int class_pattern, real slope);
    random_symbols = uniform;
    pattern = class_pattern;
    carrier_slope = longint'(slope * 4194304.0);
    phase_noise = 0;
    magnitude_noise = 0;
    zero_percent = 0;
    zero_beat_percent = 0;
    start_percent = 0;
    end_percent = 0;
    sat_percent = 3;
    set_scale(40, 50);
    for (int pol = 0; pol < NUM_POL; pol++) carrier_phase[pol] = longint'(random_word());
  endfunction

  function automatic int next_point(int pol);
    if (pattern == PATTERN_DR02) begin
      unique case (symbol_index[pol] % 4)
        0, 3: return POINT_INNER;
        1: return POINT_MIDDLE_PLUS;
        default: return POINT_MIDDLE_MINUS;
      endcase
    end
    if (pattern == PATTERN_MIDDLE_RUNS) begin
      if (middle_left[pol] > 0) begin
        middle_left[pol]--;
        return random_range(POINT_MIDDLE_PLUS, POINT_MIDDLE_MINUS);
      end
      middle_left[pol] = random_range(LANES / 2, 3 * LANES + 10);
      return random_percent(50) ? POINT_INNER : POINT_OUTER;
    end
    if (pattern == PATTERN_OUTER_RUNS) begin
      return random_percent(90) ? POINT_OUTER : random_range(POINT_INNER, POINT_OUTER);
    end
    if (symbol_index[pol] == 0) return random_percent(50) ? POINT_INNER : POINT_OUTER;
    return random_range(POINT_INNER, POINT_OUTER);
  endfunction

  function automatic void add_beat(bit first);
    polar_beat_t polar;
    sideband_t sb;
    truth_beat_t truth;
    bit zero_beat;
    int start_lane;
    int end_lane;
    zero_beat  = random_percent(zero_beat_percent);

    // a burst may start on any lane, and the lanes ahead of it carry no symbol of the run
    start_lane = first && random_percent(start_percent) ? random_range(1, LANES - 1) : 0;
    end_lane = random_percent(end_percent) ? random_range(start_lane, LANES - 1) : LANES;
    if (first) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        symbol_index[pol] = 0;
        first_diagonal[pol] = -1;
        previous_quadrant[pol] = 0;
        previous_zero[pol] = 1'b1;
        middle_left[pol] = 0;
      end
    end
    if (random_symbols) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        env_value[pol] = random_range(40, 4000);
        if (random_percent(5)) env_value[pol] = 0;
        if (random_percent(5)) env_value[pol] = (1 << ENV_W) - 1;
      end
    end

    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int point;
        int quadrant;
        int angle;
        int magnitude;
        int psi;
        ring_e ring;
        bit zero;
        bit absent;
        bit diagonal;

        point = next_point(pol);
        quadrant = random_range(0, 3);
        zero = zero_beat || random_percent(zero_percent);
        if (run_settings.modulation == MOD_QPSK) point = POINT_INNER;
        unique case (point)
          POINT_INNER: begin
            angle = ANGLE_DIAGONAL;
            magnitude = point_scale[pol] * 1414 / 1000;
            ring = RING_INNER;
          end
          POINT_MIDDLE_PLUS: begin
            angle = ANGLE_MIDDLE_PLUS;
            magnitude = point_scale[pol] * 3162 / 1000;
            ring = RING_MIDDLE;
          end
          POINT_MIDDLE_MINUS: begin
            angle = ANGLE_MIDDLE_MINUS;
            magnitude = point_scale[pol] * 3162 / 1000;
            ring = RING_MIDDLE;
          end
          default: begin
            angle = ANGLE_DIAGONAL;
            magnitude = point_scale[pol] * 4243 / 1000;
            ring = RING_OUTER;
          end
        endcase
        psi = int'((carrier_phase[pol] + 64'sd2097152) >>> 22) + angle + 256 * quadrant;
        if (phase_noise > 0) psi = psi + random_range(-phase_noise, phase_noise);
        if (magnitude_noise > 0) begin
          magnitude = magnitude + random_range(-magnitude_noise, magnitude_noise);
        end
        if (random_symbols) begin
          psi = random_range(0, 1023);
          magnitude = random_range(1, 511);
          ring = ring_e'(random_range(0, 2));
        end
        if (zero) begin
          magnitude = 0;
          ring = RING_INNER;
        end
        absent = zero || lane < start_lane || lane >= end_lane;
        diagonal = !absent && (ring != RING_MIDDLE || run_settings.modulation == MOD_QPSK);

        truth[pol][lane].point = 2'(point);
        truth[pol][lane].ring = ring;
        truth[pol][lane].ring_known = !random_symbols && !absent && phase_noise == 0 &&
            magnitude_noise == 0 && carrier_slope == 0 && run_settings.modulation == MOD_QAM16 &&
            first_diagonal[pol] >= 0 &&
            symbol_index[pol] - (1 << run_settings.lsel) - DECODE_START >= first_diagonal[pol];
        truth[pol][lane].step = 2'(quadrant - previous_quadrant[pol]);
        truth[pol][lane].step_known = !random_symbols && !absent && !previous_zero[pol] &&
            phase_noise == 0 && magnitude_noise == 0 && carrier_slope == 0 &&
            first_diagonal[pol] >= 0 &&
            symbol_index[pol] - (1 << run_settings.lsel) - DECODE_START >= first_diagonal[pol];

        if (diagonal && first_diagonal[pol] < 0) first_diagonal[pol] = symbol_index[pol];
        previous_quadrant[pol] = quadrant;
        previous_zero[pol] = absent;
        symbol_index[pol]++;

        polar[pol][lane].phase = PHASE_W'(psi);
        polar[pol][lane].mag = MAG_W'(magnitude);
        polar[pol][lane].ring = ring;
        polar[pol][lane].zero = zero;
        polar[pol][lane].sat = random_percent(sat_percent);
        carrier_phase[pol] = (carrier_phase[pol] + carrier_slope) & 64'hFFFF_FFFF;
      end
    end

    sb = '0;
    sb.first = first;
    sb.burst.open_lane = 6'(start_lane);
    sb.burst.end_lane = 7'(end_lane);
    sb.env[0] = ENV_W'(env_value[0]);
    sb.env[1] = ENV_W'(env_value[1]);
    sb.settings = run_settings;
    stimulus_polar.push_back(polar);
    stimulus_sb.push_back(sb);
    stimulus_truth.push_back(truth);
  endfunction

  function automatic void add_run(int beats);
    for (int beat = 0; beat < beats; beat++) add_beat(beat == 0);
  endfunction

  // driver
  int bubble_percent;
  int long_gap_percent;

  function automatic sideband_t random_sideband();
    logic [$bits(sideband_t)+31:0] bits;
    for (int index = 0; index < $bits(sideband_t); index += 32) bits[index+:32] = random_word();
    return bits[$bits(sideband_t)-1:0];
  endfunction

  // bubbles carry junk, including a first flag, which the unit must ignore
  task automatic drive_idle();
    polar_beat_t polar;
    logic [31:0] junk;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        junk[31:0] = random_word();
        polar[pol][lane] = junk[$bits(polar_t)-1:0];
      end
    end
    valid_i <= 1'b0;
    polar_i <= polar;
    sb_i <= random_sideband();
    truth_i <= '0;
    @(posedge clk_i);
  endtask

  // valid_i stays high after the last beat, since Verilator commits two nonblocking
  // assignments of one time step in statement order, not in the order they ran
  task automatic drive_stimulus();
    while (stimulus_polar.size() > 0) begin
      if (random_percent(long_gap_percent)) begin
        repeat (random_range(LAT_MSDD, 3 * LAT_MSDD)) drive_idle();
      end
      while (random_percent(bubble_percent)) drive_idle();
      valid_i <= 1'b1;
      polar_i <= stimulus_polar.pop_front();
      sb_i <= stimulus_sb.pop_front();
      truth_i <= stimulus_truth.pop_front();
      @(posedge clk_i);
    end
  endtask

  // scoreboard
  chandle model[NUM_POL];
  int cycle;
  int beat_count;
  expected_t expected[$];
  string test_name;
  int test_errors;
  int test_compares;
  int truth_compares;
  int failed_tests;
  int passed_tests;
  bit recording;
  polar_beat_t recorded[$];

  function automatic void report_error(string message);
    test_errors++;
    if (test_errors <= MAX_REPORTS) $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic void model_beat();
    int psi[LANES];
    int mag[LANES];
    int zero[LANES];
    int sat[LANES];
    int ring[LANES];
    int d[LANES];
    int decided[LANES];
    expected_t entry;

    if (sb_i.first) beat_count = 0;
    entry.due = cycle + LAT_MSDD;
    entry.index = beat_count;
    entry.polar = polar_i;
    entry.sb = sb_i;
    entry.truth = truth_i;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      if (sb_i.first) pcr_msdd_model_clear(model[pol]);
      for (int lane = 0; lane < LANES; lane++) begin
        psi[lane] = int'(polar_i[pol][lane].phase);
        mag[lane] = int'(polar_i[pol][lane].mag);
        zero[lane] = int'(polar_i[pol][lane].zero ||
                          (sb_i.first && lane < int'(sb_i.burst.open_lane)));
        sat[lane] = int'(polar_i[pol][lane].sat);
        ring[lane] = int'(polar_i[pol][lane].ring);
      end
      pcr_msdd_model_beat(model[pol], int'(sb_i.settings.modulation), int'(sb_i.settings.lsel),
                          int'(sb_i.env[pol]), psi, mag, zero, sat, ring,
                          int'(sb_i.burst.end_lane), d, decided);
      for (int lane = 0; lane < LANES; lane++) begin
        entry.d[pol][lane] = PHASE_W'(d[lane]);
        entry.ring[pol][lane] = ring_e'(decided[lane]);
      end
    end
    expected.push_back(entry);
    beat_count++;
  endfunction

  // quadrant step of the slicer, with the sub-point offset of the sent point
  function automatic logic [1:0] step_of(logic [PHASE_W-1:0] d, int point);
    int offset;
    logic [PHASE_W-1:0] centred;
    offset = 0;
    if (point == POINT_MIDDLE_PLUS) offset = MIDDLE_OFFSET;
    if (point == POINT_MIDDLE_MINUS) offset = -MIDDLE_OFFSET;
    centred = PHASE_W'(int'(d) - offset + 128);
    return centred[PHASE_W-1:PHASE_W-2];
  endfunction

  function automatic void check_output(expected_t entry);
    test_compares++;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      if (sb_o[pol] !== entry.sb) begin
        report_error($sformatf("beat %0d pol %0d: sideband changed", entry.index, pol));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        polar_t seen;
        polar_t sent;
        truth_t truth;
        seen  = polar_o[pol][lane];
        sent  = entry.polar[pol][lane];
        truth = entry.truth[pol][lane];
        if (seen.phase !== entry.d[pol][lane]) begin
          report_error($sformatf(
                       "beat %0d pol %0d lane %0d: d %0d, expected %0d (psi %0d)",
                       entry.index,
                       pol,
                       lane,
                       seen.phase,
                       entry.d[pol][lane],
                       sent.phase
                       ));
        end
        if (seen.ring !== entry.ring[pol][lane]) begin
          report_error($sformatf(
                       "beat %0d pol %0d lane %0d: ring %0d, expected %0d",
                       entry.index,
                       pol,
                       lane,
                       seen.ring,
                       entry.ring[pol][lane]
                       ));
        end
        if (seen.mag !== sent.mag || seen.zero !== sent.zero || seen.sat !== sent.sat) begin
          report_error($sformatf(
                       "beat %0d pol %0d lane %0d: mag/zero/sat %0h, sent %0h",
                       entry.index,
                       pol,
                       lane,
                       {
                         seen.mag, seen.zero, seen.sat
                       },
                       {
                         sent.mag, sent.zero, sent.sat
                       }
                       ));
        end
        if (truth.ring_known) begin
          truth_compares++;
          if (seen.ring !== truth.ring) begin
            report_error($sformatf(
                         "beat %0d pol %0d lane %0d: ring %0d, sent ring %0d",
                         entry.index,
                         pol,
                         lane,
                         seen.ring,
                         truth.ring
                         ));
          end
        end
        if (truth.step_known) begin
          truth_compares++;
          if (step_of(seen.phase, int'(truth.point)) !== truth.step) begin
            report_error($sformatf(
                         "beat %0d pol %0d lane %0d: d %0d decodes to step %0d, sent %0d",
                         entry.index,
                         pol,
                         lane,
                         seen.phase,
                         step_of(
                             seen.phase, int'(truth.point)
                         ),
                         truth.step
                         ));
          end
        end
      end
    end
    if (recording) recorded.push_back(polar_o);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      expected.delete();
    end else begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST %s FAILED (watchdog at cycle %0d)", test_name, cycle);
        $fatal(1, "watchdog");
      end
      if ($isunknown(valid_i)) report_error("valid_i unknown");
      if (valid_i === 1'b1) model_beat();
      if ($isunknown(valid_o)) begin
        report_error("valid_o unknown");
      end else if (expected.size() > 0 && expected[0].due == cycle) begin
        if (valid_o !== '1) report_error($sformatf("beat %0d missing", expected[0].index));
        else check_output(expected[0]);
        void'(expected.pop_front());
      end else if (valid_o != '0) begin
        report_error("valid_o without a beat");
      end
      if (expected.size() > 0 && expected[0].due < cycle) begin
        report_error("scoreboard out of step");
        void'(expected.pop_front());
      end
    end
  end

  // test sequencing
  task automatic apply_reset();
    valid_i <= 1'b0;
    rst_ni  <= 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
  endtask

  string selected_test;
  int run_seed;
  int matched_tests;

  function automatic bit wanted(string name);
    if (selected_test != "all" && selected_test != name) return 1'b0;
    matched_tests++;
    return 1'b1;
  endfunction

  task automatic begin_test(string name, int seed);
    test_name = name;
    test_errors = 0;
    test_compares = 0;
    truth_compares = 0;
    random_state = 32'h9E37_79B9 ^ unsigned'(seed) ^ unsigned'(run_seed << 16);
    bubble_percent = 20;
    long_gap_percent = 0;
    recording = 1'b0;
    apply_reset();
  endtask

  task automatic drain();
    int waited;

    // the last beat driven is sampled at the next edge, so wait for it first
    drive_idle();
    waited = 0;
    while (expected.size() > 0 && waited < 1000) begin
      drive_idle();
      waited++;
    end
    repeat (2) drive_idle();
    if (expected.size() > 0) report_error($sformatf("%0d beats never left", expected.size()));
  endtask

  task automatic end_test(bit needs_truth);
    drain();
    if (test_compares == 0) report_error("no beat was compared");
    if (needs_truth && truth_compares == 0)
      report_error("no symbol was checked against the sent data");
    if (test_errors == 0) begin
      passed_tests++;
      $display("TEST %s PASSED (%0d beats compared, %0d symbols checked against the sent data)",
               test_name, test_compares, truth_compares);
    end else begin
      failed_tests++;
      $display("TEST %s FAILED (%0d errors, %0d beats compared)", test_name, test_errors,
               test_compares);
    end
  endtask

  task automatic run_random(mod_e modulation, int lsel, int seed);
    string name;
    string suffix;

    // a conditional of two literals pads the shorter one on some simulators
    if (modulation == MOD_QPSK) suffix = "qpsk";
    else suffix = "qam16";
    name = $sformatf("msdd_random_L%0d_%s", 1 << lsel, suffix);
    if (!wanted(name)) return;
    begin_test(name, seed);
    run_settings = make_settings(modulation, lsel);
    start_stream(1'b1, PATTERN_RANDOM, 0.0);
    zero_percent = 10;
    add_run(40);
    drive_stimulus();
    end_test(1'b0);
  endtask

  task automatic run_dr02();
    if (!wanted("msdd_dr02")) return;
    begin_test("msdd_dr02", 20);
    run_settings = make_settings(MOD_QAM16, 0);
    start_stream(1'b0, PATTERN_DR02, 0.0);
    add_run(30);
    drive_stimulus();
    end_test(1'b1);
  endtask

  task automatic run_constellation();
    if (!wanted("msdd_noise_free")) return;
    begin_test("msdd_noise_free", 21);
    for (int lsel = 0; lsel < 4; lsel++) begin
      run_settings = make_settings(MOD_QAM16, lsel);
      start_stream(1'b0, PATTERN_RANDOM, 0.0);
      add_run(12);
      run_settings = make_settings(MOD_QPSK, lsel);
      start_stream(1'b0, PATTERN_RANDOM, 0.0);
      add_run(12);
    end
    drive_stimulus();
    end_test(1'b1);
  endtask

  task automatic run_zero_taps();
    if (!wanted("msdd_zero_taps")) return;
    begin_test("msdd_zero_taps", 22);
    run_settings = make_settings(MOD_QAM16, 2);
    start_stream(1'b0, PATTERN_RANDOM, 0.0);
    zero_percent = 20;
    zero_beat_percent = 10;
    add_run(40);
    run_settings = make_settings(MOD_QAM16, 3);
    start_stream(1'b0, PATTERN_RANDOM, 0.0);
    zero_percent = 40;
    add_run(30);
    run_settings = make_settings(MOD_QPSK, 1);
    start_stream(1'b0, PATTERN_RANDOM, 0.0);
    zero_percent = 25;
    zero_beat_percent = 10;
    add_run(30);
    run_settings = make_settings(MOD_QAM16, 0);
    start_stream(1'b1, PATTERN_RANDOM, 0.0);
    zero_percent = 30;
    add_run(30);
    drive_stimulus();
    end_test(1'b1);
  endtask

  // clear on beat 23 of the stream, with modulation, L and envelope changed
  task automatic run_clear();
    if (!wanted("msdd_clear_beat23")) return;
    begin_test("msdd_clear_beat23", 23);
    run_settings = make_settings(MOD_QAM16, 2);
    start_stream(1'b0, PATTERN_RANDOM, 0.0);
    add_run(23);
    run_settings = make_settings(MOD_QPSK, 0);
    start_stream(1'b0, PATTERN_RANDOM, 0.0);
    set_scale(60, 30);
    add_run(20);
    run_settings = make_settings(MOD_QAM16, 3);
    start_stream(1'b0, PATTERN_MIDDLE_RUNS, 0.0);
    add_run(1);
    add_run(2);
    add_run(15);
    run_settings = make_settings(MOD_QAM16, 1);
    start_stream(1'b1, PATTERN_RANDOM, 0.0);
    add_run(10);
    drive_stimulus();
    end_test(1'b1);
  endtask

  task automatic run_bubbles();
    polar_beat_t polar[$];
    sideband_t sb[$];
    truth_beat_t truth[$];
    int beats;
    if (!wanted("msdd_bubbles")) return;
    begin_test("msdd_bubbles", 24);
    run_settings = make_settings(MOD_QAM16, 3);
    start_stream(1'b1, PATTERN_RANDOM, 0.0);
    zero_percent = 10;
    add_run(50);
    run_settings = make_settings(MOD_QAM16, 2);
    start_stream(1'b0, PATTERN_MIDDLE_RUNS, 0.0);
    add_run(30);
    beats = stimulus_polar.size();
    polar = stimulus_polar;
    sb = stimulus_sb;
    truth = stimulus_truth;
    recording = 1'b1;
    bubble_percent = 0;
    drive_stimulus();
    drain();
    stimulus_polar = polar;
    stimulus_sb = sb;
    stimulus_truth = truth;
    bubble_percent = 40;
    long_gap_percent = 5;
    drive_stimulus();
    drain();
    if (recorded.size() != 2 * beats) begin
      report_error($sformatf("%0d beats recorded", recorded.size()));
    end else begin
      for (int beat = 0; beat < beats; beat++) begin
        if (recorded[beat] != recorded[beat+beats]) begin
          report_error($sformatf("beat %0d differs with bubbles", beat));
        end
      end
    end
    recorded.delete();
    end_test(1'b1);
  endtask

  task automatic run_middle_runs();
    if (!wanted("msdd_middle_runs")) return;
    begin_test("msdd_middle_runs", 25);
    for (int lsel = 0; lsel < 4; lsel++) begin
      run_settings = make_settings(MOD_QAM16, lsel);
      start_stream(1'b0, PATTERN_MIDDLE_RUNS, 0.0);
      add_run(20);
    end
    drive_stimulus();
    end_test(1'b1);
  endtask

  task automatic run_slope();
    if (!wanted("msdd_residual_slope")) return;
    begin_test("msdd_residual_slope", 26);
    run_settings = make_settings(MOD_QAM16, 3);
    start_stream(1'b0, PATTERN_RANDOM, 3.0);
    add_run(25);
    run_settings = make_settings(MOD_QPSK, 1);
    start_stream(1'b0, PATTERN_RANDOM, -2.0);
    add_run(25);
    run_settings = make_settings(MOD_QAM16, 0);
    start_stream(1'b0, PATTERN_MIDDLE_RUNS, 0.5);
    phase_noise = 3;
    add_run(25);
    drive_stimulus();
    end_test(1'b0);
  endtask

  task automatic run_noisy(mod_e modulation, int lsel, int seed);
    string name;
    string suffix;
    if (modulation == MOD_QPSK) suffix = "qpsk";
    else suffix = "qam16";
    name = $sformatf("msdd_noisy_L%0d_%s", 1 << lsel, suffix);
    if (!wanted(name)) return;
    begin_test(name, seed);
    run_settings = make_settings(modulation, lsel);
    start_stream(1'b0, PATTERN_RANDOM, 0.7);
    phase_noise = 24;
    magnitude_noise = 12;
    zero_percent = 3;
    add_run(40);
    drive_stimulus();
    end_test(1'b0);
  endtask

  // sixteen outer taps give the largest pass-1 weight, 128
  task automatic run_outer_runs();
    if (!wanted("msdd_outer_runs")) return;
    begin_test("msdd_outer_runs", 28);
    run_settings = make_settings(MOD_QAM16, 3);
    start_stream(1'b0, PATTERN_OUTER_RUNS, 0.0);
    add_run(15);
    run_settings = make_settings(MOD_QAM16, 1);
    start_stream(1'b0, PATTERN_OUTER_RUNS, 0.0);
    phase_noise = 12;
    add_run(15);
    run_settings = make_settings(MOD_QAM16, 0);
    start_stream(1'b0, PATTERN_OUTER_RUNS, 1.5);
    phase_noise = 20;
    magnitude_noise = 10;
    add_run(15);
    drive_stimulus();
    end_test(1'b1);
  endtask

  // bursts that start on a late lane, and saturated symbols in every role
  task automatic run_start_lane();
    if (!wanted("msdd_start_lane")) return;
    begin_test("msdd_start_lane", 29);
    for (int lsel = 0; lsel < 4; lsel++) begin
      run_settings = make_settings(MOD_QAM16, lsel);
      start_stream(1'b0, PATTERN_RANDOM, 0.0);
      start_percent = 100;
      add_run(6);
      run_settings = make_settings(MOD_QPSK, lsel);
      start_stream(1'b0, PATTERN_RANDOM, 0.0);
      start_percent = 100;
      add_run(6);
    end
    drive_stimulus();
    end_test(1'b1);
  endtask

  // payloads that end inside a beat, with the guard after them at full amplitude
  task automatic run_end_lane();
    if (!wanted("msdd_end_lane")) return;
    begin_test("msdd_end_lane", 34);
    for (int lsel = 0; lsel < 4; lsel++) begin
      run_settings = make_settings(MOD_QAM16, lsel);
      start_stream(1'b0, PATTERN_RANDOM, 0.0);
      start_percent = 50;
      end_percent = 30;
      add_run(8);
      run_settings = make_settings(MOD_QPSK, lsel);
      start_stream(1'b0, PATTERN_RANDOM, 0.0);
      end_percent = 30;
      add_run(8);
    end
    drive_stimulus();
    end_test(1'b1);
  endtask

  task automatic run_saturated();
    if (!wanted("msdd_saturated")) return;
    begin_test("msdd_saturated", 33);
    run_settings = make_settings(MOD_QAM16, 3);
    start_stream(1'b0, PATTERN_RANDOM, 0.0);
    sat_percent = 30;
    add_run(20);
    run_settings = make_settings(MOD_QPSK, 1);
    start_stream(1'b0, PATTERN_RANDOM, 0.0);
    sat_percent = 30;
    add_run(20);
    run_settings = make_settings(MOD_QAM16, 1);
    start_stream(1'b0, PATTERN_MIDDLE_RUNS, 0.0);
    sat_percent = 10;
    add_run(20);
    drive_stimulus();
    end_test(1'b1);
  endtask

  task automatic run_reset();
    if (!wanted("msdd_reset_in_flight")) return;
    begin_test("msdd_reset_in_flight", 27);
    run_settings = make_settings(MOD_QAM16, 3);
    start_stream(1'b1, PATTERN_RANDOM, 0.0);
    add_run(15);
    drive_stimulus();

    // upstream valid registers are reset too, so no beat arrives during reset
    valid_i <= 1'b0;
    rst_ni  <= 1'b0;
    @(posedge clk_i);
    rst_ni <= 1'b1;

    // first beat of the new run in the first clock after reset
    bubble_percent = 0;
    run_settings   = make_settings(MOD_QAM16, 1);
    start_stream(1'b0, PATTERN_RANDOM, 0.0);
    add_run(15);
    drive_stimulus();
    end_test(1'b1);
  endtask

  initial begin
    rst_ni = 1'b0;
    valid_i = 1'b0;
    truth_i = '0;
    cycle = 0;
    failed_tests = 0;
    passed_tests = 0;
    test_name = "startup";
    matched_tests = 0;
    if (!$value$plusargs("TEST=%s", selected_test)) selected_test = "all";
    if (!$value$plusargs("SEED=%d", run_seed)) run_seed = 1;
    $display("tb_pcr_msdd: LANES %0d TEST %s SEED %0d", LANES, selected_test, run_seed);
    for (int pol = 0; pol < NUM_POL; pol++) model[pol] = pcr_msdd_model_new(LANES);

    for (int lsel = 0; lsel < 4; lsel++) begin
      run_random(MOD_QAM16, lsel, 10 + lsel);
      run_random(MOD_QPSK, lsel, 14 + lsel);
    end
    run_dr02();
    run_constellation();
    run_zero_taps();
    run_clear();
    run_bubbles();
    run_middle_runs();
    run_slope();
    run_reset();
    run_outer_runs();
    run_start_lane();
    run_end_lane();
    run_saturated();
    run_noisy(MOD_QAM16, 3, 30);
    run_noisy(MOD_QAM16, 1, 31);
    run_noisy(MOD_QPSK, 2, 32);

    if (matched_tests == 0) begin
      failed_tests++;
      $display("TEST %s FAILED (no such test)", selected_test);
    end
    $display("%0d passed, %0d failed", passed_tests, failed_tests);
    if (failed_tests > 0) $fatal(1, "%0d msdd tests failed", failed_tests);
    $finish;
  end

endmodule
