module tb_pcr_cfo;
  import pcr_pkg::*;

  parameter int LANES = 48;

  localparam int SYMBOLS = NUM_POL * LANES;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MAX_REPORTS = 10;

  // constellation angles in phase LSB, quadrant 0
  localparam int ANGLE_DIAGONAL = 128;
  localparam int ANGLE_MIDDLE_PLUS = 204;
  localparam int ANGLE_MIDDLE_MINUS = 52;

  typedef polar_t [NUM_POL-1:0][LANES-1:0] polar_beat_t;
  typedef logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] phase_beat_t;

  typedef struct packed {
    int          due;
    int          index;
    polar_beat_t polar;
    sideband_t   sb;
    phase_beat_t psi;
    int          w;
  } expected_t;

  typedef struct packed {
    int edge_in;
    int edge_out;
    int w;
  } frequency_entry_t;

  typedef polar_beat_t record_t;

  import "DPI-C" function chandle pcr_cfo_model_new(input int lanes);
  import "DPI-C" function void pcr_cfo_model_clear(
    input chandle handle,
    input int bypass,
    input int init_offset,
    input int gain,
    input int apply_gain
  );
  import "DPI-C" function void pcr_cfo_model_seed(
    input chandle handle,
    input int w_seed,
    input int r_seed,
    input int rate_seed
  );
  import "DPI-C" function void pcr_cfo_model_beat(
    input chandle handle,
    input int phase[SYMBOLS],
    input int dphi[SYMBOLS],
    input int zero[SYMBOLS],
    input int sat[SYMBOLS],
    input int ring[SYMBOLS],
    input int modulation,
    input int first_lane,
    input int end_lane,
    output int psi[SYMBOLS],
    output int w
  );

  logic clk_i;
  logic rst_ni;
  logic valid_i;
  polar_beat_t polar_i;
  phase_beat_t dphi_i;
  sideband_t sb_i;
  logic valid_o;
  polar_beat_t polar_o;
  sideband_t sb_o;
  logic signed [W_W-1:0] w_est_o;

  pcr_cfo #(
      .LANES(LANES)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .polar_i(polar_i),
      .dphi_i (dphi_i),
      .sb_i   (sb_i),
      .valid_o(valid_o),
      .polar_o(polar_o),
      .sb_o   (sb_o),
      .w_est_o(w_est_o)
  );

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
  longint carrier_phase[NUM_POL];
  longint carrier_frequency;
  longint carrier_sweep;
  int phase_noise;
  int zero_percent;
  int zero_beat_percent;
  int middle_percent;
  int previous_phase[NUM_POL];
  bit seed_pending;
  int seed_w;
  int seed_r;
  polar_beat_t stimulus_polar[$];
  phase_beat_t stimulus_dphi[$];
  sideband_t stimulus_sb[$];

  function automatic longint frequency_of(real cycles_per_symbol);
    return longint'(cycles_per_symbol * 4294967296.0);
  endfunction

  function automatic int offset_of(real cycles_per_symbol);
    return int'(cycles_per_symbol * 16777216.0);
  endfunction

  function automatic settings_t default_settings(mod_e modulation);
    settings_t settings;
    settings = '0;
    settings.modulation = modulation;
    settings.lsel = 2'(random_range(0, 3));
    settings.delay0 = 6'(random_range(0, 47));
    settings.delay1 = 6'(random_range(0, 47));
    settings.gains.acq_kw = GAIN_RESET[3:0];
    settings.gains.acq_kr = GAIN_RESET[7:4];
    settings.gains.trk_kw = GAIN_RESET[11:8];
    settings.gains.trk_kr = GAIN_RESET[15:12];
    settings.gains.gear_len = GAIN_RESET[31:16];
    settings.apply_gains.acq_kw = APPLY_GAIN_RESET_CONT[3:0];
    settings.apply_gains.acq_kr = APPLY_GAIN_RESET_CONT[7:4];
    settings.apply_gains.trk_kw = APPLY_GAIN_RESET_CONT[11:8];
    settings.apply_gains.trk_kr = APPLY_GAIN_RESET_CONT[16:12];
    settings.apply_gains.gear_len = APPLY_GAIN_RESET_CONT[31:20];
    settings.rate_seed = 1'(random_range(0, 1));
    return settings;
  endfunction

  function automatic void start_carrier(real frequency, real sweep_per_beat);
    carrier_frequency = frequency_of(frequency);
    carrier_sweep = frequency_of(sweep_per_beat / LANES);
    for (int pol = 0; pol < NUM_POL; pol++) carrier_phase[pol] = longint'(random_word());
    phase_noise = 0;
    zero_percent = 0;
    zero_beat_percent = 0;
    middle_percent = 0;
    seed_pending = 1'b0;
  endfunction

  // the beat added next carries the seed, which acts from the beat after it
  function automatic void add_seeded_beat(int w_seed, int r_seed);
    seed_pending = 1'b1;
    seed_w = w_seed;
    seed_r = r_seed;
    add_beat(1'b0);
  endfunction

  function automatic void add_beat(bit first);
    polar_beat_t polar;
    phase_beat_t dphi;
    sideband_t sb;
    bit zero_beat;
    zero_beat = random_percent(zero_beat_percent);
    if (first) for (int pol = 0; pol < NUM_POL; pol++) previous_phase[pol] = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        int angle;
        int phase;
        int magnitude;
        ring_e ring;
        int point;
        point = random_range(0, 3);
        if (random_percent(middle_percent)) point = random_range(1, 2);
        if (run_settings.modulation == MOD_QPSK) begin
          angle = ANGLE_DIAGONAL;
          magnitude = random_range(60, 200);
          ring = ring_e'(random_range(0, 2));
        end else begin
          unique case (point)
            0: begin
              angle = ANGLE_DIAGONAL;
              magnitude = 57;
              ring = RING_INNER;
            end
            1: begin
              angle = ANGLE_MIDDLE_PLUS;
              magnitude = 126;
              ring = RING_MIDDLE;
            end
            2: begin
              angle = ANGLE_MIDDLE_MINUS;
              magnitude = 126;
              ring = RING_MIDDLE;
            end
            default: begin
              angle = ANGLE_DIAGONAL;
              magnitude = 170;
              ring = RING_OUTER;
            end
          endcase
        end
        phase = int'((carrier_phase[pol] + 64'sd2097152) >>> 22);
        phase = phase + angle + 256 * random_range(0, 3);
        if (phase_noise > 0) phase = phase + random_range(-phase_noise, phase_noise);
        polar[pol][lane].sat = random_percent(3);
        if (zero_beat || random_percent(zero_percent)) begin
          phase = 0;
          magnitude = 0;
          ring = RING_INNER;
          polar[pol][lane].zero = 1'b1;
        end else begin
          polar[pol][lane].zero = 1'b0;
        end
        polar[pol][lane].phase = PHASE_W'(phase);
        polar[pol][lane].mag = MAG_W'(magnitude);
        polar[pol][lane].ring = ring;
        dphi[pol][lane] = PHASE_W'(phase - previous_phase[pol]);
        previous_phase[pol] = phase;
        carrier_phase[pol] = (carrier_phase[pol] + carrier_frequency) & 64'hFFFF_FFFF;
      end
      carrier_frequency = carrier_frequency + carrier_sweep;
    end
    sb = '0;
    sb.first = first;
    if (first && random_percent(50)) sb.burst.open_lane = 6'(random_range(0, LANES - 1));
    sb.env[0] = ENV_W'(random_word());
    sb.env[1] = ENV_W'(random_word());
    sb.settings = run_settings;
    if (seed_pending) begin
      sb.burst.seed = 1'b1;
      sb.burst.w_seed = W_W'(seed_w);
      sb.burst.r_seed = FREQ_W'(seed_r);
      seed_pending = 1'b0;
    end
    stimulus_polar.push_back(polar);
    stimulus_dphi.push_back(dphi);
    stimulus_sb.push_back(sb);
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
    phase_beat_t dphi;
    logic [31:0] junk;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        junk[31:0] = random_word();
        polar[pol][lane] = junk[$bits(polar_t)-1:0];
        dphi[pol][lane] = junk[31:32-PHASE_W];
      end
    end
    valid_i <= 1'b0;
    polar_i <= polar;
    dphi_i <= dphi;
    sb_i <= random_sideband();
    @(posedge clk_i);
  endtask

  // valid_i stays high after the last beat, since Verilator commits two nonblocking
  // assignments of one time step in statement order, not in the order they ran
  task automatic drive_stimulus();
    while (stimulus_polar.size() > 0) begin
      if (random_percent(long_gap_percent)) begin
        repeat (random_range(LAT_CFO, 3 * TRACK_LAG)) drive_idle();
      end
      while (random_percent(bubble_percent)) drive_idle();
      valid_i <= 1'b1;
      polar_i <= stimulus_polar.pop_front();
      dphi_i <= stimulus_dphi.pop_front();
      sb_i <= stimulus_sb.pop_front();
      @(posedge clk_i);
    end
  endtask

  // scoreboard
  chandle model;
  int cycle;
  int beat_count;
  expected_t expected[$];
  frequency_entry_t frequency_window[$];
  string test_name;
  int test_errors;
  int test_compares;
  int failed_tests;
  int passed_tests;
  bit recording;
  record_t recorded[$];
  bit convergence_check;
  int convergence_start;
  int convergence_target;
  int convergence_tolerance;

  function automatic void report_error(string message);
    test_errors++;
    if (test_errors <= MAX_REPORTS) $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic void reset_scoreboard();
    frequency_entry_t reset_entry;
    expected.delete();
    frequency_window.delete();
    reset_entry.edge_in = -1000;
    reset_entry.edge_out = -1000;
    reset_entry.w = 0;
    frequency_window.push_back(reset_entry);
  endfunction

  // register words as the model takes them
  function automatic logic [31:0] gain_word(gains_t gains);
    return {gains.gear_len, gains.trk_kr, gains.trk_kw, gains.acq_kr, gains.acq_kw};
  endfunction

  function automatic logic [31:0] apply_gain_word(apply_gains_t gains);
    return {gains.gear_len, 3'b000, gains.trk_kr, gains.trk_kw, gains.acq_kr, gains.acq_kw};
  endfunction

  function automatic void model_beat();
    int phase[SYMBOLS];
    int dphi[SYMBOLS];
    int zero[SYMBOLS];
    int sat[SYMBOLS];
    int ring[SYMBOLS];
    int psi[SYMBOLS];
    int w;
    expected_t entry;
    frequency_entry_t frequency;

    if (sb_i.first) begin
      beat_count = 0;
      pcr_cfo_model_clear(model, int'(sb_i.settings.bypass), int'(sb_i.settings.init_offset),
                          int'(gain_word(sb_i.settings.gains)),
                          int'(apply_gain_word(sb_i.settings.apply_gains)));
    end
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        phase[pol*LANES+lane] = int'(polar_i[pol][lane].phase);
        dphi[pol*LANES+lane]  = int'(dphi_i[pol][lane]);
        zero[pol*LANES+lane]  = int'(polar_i[pol][lane].zero);
        sat[pol*LANES+lane]   = int'(polar_i[pol][lane].sat);
        ring[pol*LANES+lane]  = int'(polar_i[pol][lane].ring);
      end
    end
    pcr_cfo_model_beat(model, phase, dphi, zero, sat, ring, int'(sb_i.settings.modulation),
                       int'(sb_i.burst.open_lane), LANES, psi, w);
    if (sb_i.burst.seed) begin
      pcr_cfo_model_seed(model, int'(sb_i.burst.w_seed), int'(sb_i.burst.r_seed),
                         int'(sb_i.settings.rate_seed));
    end

    entry.due = cycle + LAT_CFO;
    entry.index = beat_count;
    entry.polar = polar_i;
    entry.sb = sb_i;
    entry.sb.burst.end_lane = 7'(LANES);
    entry.w = w;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        entry.psi[pol][lane] = PHASE_W'(psi[pol*LANES+lane]);
      end
    end
    expected.push_back(entry);

    frequency.edge_in = cycle;
    frequency.edge_out = cycle + LAT_CFO;
    frequency.w = w;
    frequency_window.push_back(frequency);

    if (convergence_check && beat_count >= convergence_start) begin
      int error;
      error = w - convergence_target;
      if (error > convergence_tolerance || error < -convergence_tolerance) begin
        report_error($sformatf(
                     "beat %0d: w %0d is not within %0d of the offset %0d",
                     beat_count,
                     w,
                     convergence_tolerance,
                     convergence_target
                     ));
      end
    end
    beat_count++;
  endfunction

  function automatic void check_output(expected_t entry);
    test_compares++;
    if (sb_o !== entry.sb) report_error($sformatf("beat %0d: sideband changed", entry.index));
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        polar_t seen;
        polar_t sent;
        seen = polar_o[pol][lane];
        sent = entry.polar[pol][lane];
        if (seen.phase !== entry.psi[pol][lane]) begin
          report_error($sformatf(
                       "beat %0d pol %0d lane %0d: psi %0d, expected %0d (phase %0d)",
                       entry.index,
                       pol,
                       lane,
                       seen.phase,
                       entry.psi[pol][lane],
                       sent.phase
                       ));
        end
        if (seen.mag !== sent.mag || seen.ring !== sent.ring || seen.zero !== sent.zero ||
            seen.sat !== sent.sat) begin
          report_error($sformatf(
                       "beat %0d pol %0d lane %0d: mag/ring/zero/sat %0h, sent %0h",
                       entry.index,
                       pol,
                       lane,
                       {
                         seen.mag, seen.ring, seen.zero, seen.sat
                       },
                       {
                         sent.mag, sent.ring, sent.zero, sent.sat
                       }
                       ));
        end
      end
    end
    if (recording) recorded.push_back(polar_o);
  endfunction

  // w_est_o may show any beat from the one on the output to the newest one registered
  function automatic void check_frequency();
    bit found;
    while (frequency_window.size() > 1 && frequency_window[1].edge_out <= cycle) begin
      void'(frequency_window.pop_front());
    end
    found = 1'b0;
    foreach (frequency_window[entry]) begin
      frequency_entry_t candidate;
      candidate = frequency_window[entry];
      if (candidate.edge_in < cycle && w_est_o === W_W'(candidate.w)) found = 1'b1;
    end
    if (!found) begin
      report_error(
          $sformatf(
          "w_est_o %0d matches no beat in flight (oldest %0d)", w_est_o, frequency_window[0].w));
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_scoreboard();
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
        if (valid_o !== 1'b1) report_error($sformatf("beat %0d missing", expected[0].index));
        else check_output(expected[0]);
        void'(expected.pop_front());
      end else if (valid_o) begin
        report_error("valid_o without a beat");
      end
      if (expected.size() > 0 && expected[0].due < cycle) begin
        report_error("scoreboard out of step");
        void'(expected.pop_front());
      end
      check_frequency();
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
    random_state = 32'h9E37_79B9 ^ unsigned'(seed) ^ unsigned'(run_seed << 16);
    bubble_percent = 0;
    long_gap_percent = 0;
    convergence_check = 1'b0;
    recording = 1'b0;
    apply_reset();
  endtask

  task automatic drain();
    int waited;

    // the last beat driven is sampled at the next edge, so wait for it first
    drive_idle();
    waited = 0;
    while ((expected.size() > 0 || frequency_window.size() > 1) && waited < 1000) begin
      drive_idle();
      waited++;
    end
    repeat (2) drive_idle();
    if (expected.size() > 0) report_error($sformatf("%0d beats never left", expected.size()));
  endtask

  task automatic end_test();
    drain();
    if (test_compares == 0) report_error("no beat was compared");
    if (test_errors == 0) begin
      passed_tests++;
      $display("TEST %s PASSED (%0d beats compared)", test_name, test_compares);
    end else begin
      failed_tests++;
      $display("TEST %s FAILED (%0d errors, %0d beats compared)", test_name, test_errors,
               test_compares);
    end
  endtask

  task automatic run_static(string name, int seed, mod_e modulation, real frequency);
    if (!wanted(name)) return;
    begin_test(name, seed);
    run_settings = default_settings(modulation);
    start_carrier(frequency, 0.0);
    add_run(260);
    convergence_check = 1'b1;
    convergence_start = 200;
    convergence_target = offset_of(frequency);
    convergence_tolerance = 1 << 14;
    bubble_percent = 20;
    drive_stimulus();
    end_test();
  endtask

  task automatic run_gear();
    if (!wanted("cfo_gear")) return;
    begin_test("cfo_gear", 3);
    run_settings = default_settings(MOD_QAM16);
    run_settings.gains = '{
        acq_kw: 4'd2,
        acq_kr: 4'd6,
        trk_kw: 4'd6,
        trk_kr: 4'd12,
        gear_len: 16'd9
    };
    start_carrier(0.02, 0.0);
    phase_noise = 40;
    add_run(60);
    run_settings.gains = '{
        acq_kw: 4'd1,
        acq_kr: 4'd3,
        trk_kw: 4'd3,
        trk_kr: 4'd7,
        gear_len: 16'd0
    };
    start_carrier(-0.04, 0.0);
    phase_noise = 40;
    add_run(30);
    run_settings.gains = '{
        acq_kw: 4'd3,
        acq_kr: 4'd4,
        trk_kw: 4'd0,
        trk_kr: 4'd15,
        gear_len: 16'd1
    };
    start_carrier(0.01, 0.0);
    phase_noise = 40;
    add_run(30);
    bubble_percent = 30;
    drive_stimulus();
    end_test();
  endtask

  // short gear steps, so the gains pass through every gear of the run
  task automatic run_gear_steps();
    if (!wanted("cfo_gear_steps")) return;
    begin_test("cfo_gear_steps", 16);
    run_settings = default_settings(MOD_QAM16);
    run_settings.gains = '{
        acq_kw: 4'd1,
        acq_kr: 4'd3,
        trk_kw: 4'd9,
        trk_kr: 4'd15,
        gear_len: 16'd3
    };
    start_carrier(0.03, 0.0006);
    phase_noise = 30;
    add_run(420);
    run_settings = default_settings(MOD_QPSK);
    run_settings.gains = '{
        acq_kw: 4'd5,
        acq_kr: 4'd9,
        trk_kw: 4'd3,
        trk_kr: 4'd7,
        gear_len: 16'd2
    };
    start_carrier(-0.05, -0.0004);
    phase_noise = 30;
    add_run(60);
    bubble_percent = 20;
    drive_stimulus();
    end_test();
  endtask

  // 80 GHz/us at 28.8 GBd moves the frequency by 0.0046 Rs per beat, so the ramp rate is large
  task automatic run_chirp();
    if (!wanted("cfo_chirp")) return;
    begin_test("cfo_chirp", 17);
    run_settings = default_settings(MOD_QPSK);
    start_carrier(0.0, 0.0046);
    phase_noise = 20;
    add_run(300);
    run_settings = default_settings(MOD_QAM16);
    start_carrier(0.1, -0.0046);
    phase_noise = 12;
    add_run(300);
    bubble_percent = 15;
    drive_stimulus();
    end_test();
  endtask

  // seeds of both signs, a seed cancelled by a clear, one in bypass and two in a row
  task automatic run_seeded();
    if (!wanted("cfo_seed")) return;
    begin_test("cfo_seed", 18);
    run_settings = default_settings(MOD_QAM16);
    start_carrier(0.15, 0.0046);
    phase_noise = 12;
    add_run(20);
    add_seeded_beat(offset_of(0.16), 1200000);
    for (int beat = 0; beat < 120; beat++) add_beat(1'b0);
    run_settings = default_settings(MOD_QPSK);
    start_carrier(-0.2, -0.003);
    phase_noise = 20;
    add_run(6);
    add_seeded_beat(offset_of(-0.21), -900000);
    add_run(10);
    add_seeded_beat(offset_of(0.3), 123457);
    add_seeded_beat(offset_of(-0.22), -811111);
    for (int beat = 0; beat < 40; beat++) add_beat(1'b0);
    run_settings.bypass = 1'b1;
    add_run(4);
    add_seeded_beat(offset_of(0.1), 500000);
    for (int beat = 0; beat < 10; beat++) add_beat(1'b0);
    bubble_percent = 25;
    drive_stimulus();
    end_test();
  endtask

  task automatic run_bypass();
    if (!wanted("cfo_bypass")) return;
    begin_test("cfo_bypass", 4);
    run_settings = default_settings(MOD_QAM16);
    run_settings.bypass = 1'b1;
    run_settings.init_offset = W_W'(offset_of(0.1));
    start_carrier(0.07, 0.0);
    add_run(40);
    run_settings = default_settings(MOD_QPSK);
    run_settings.bypass = 1'b1;
    start_carrier(-0.02, 0.0);
    phase_noise = 20;
    add_run(40);
    bubble_percent = 20;
    drive_stimulus();
    end_test();
  endtask

  task automatic run_init_offset();
    if (!wanted("cfo_init_offset")) return;
    begin_test("cfo_init_offset", 5);
    run_settings = default_settings(MOD_QPSK);
    run_settings.init_offset = W_W'(offset_of(0.3));
    start_carrier(0.33, 0.0);
    add_run(200);
    convergence_check = 1'b1;
    convergence_start = 150;
    convergence_target = offset_of(0.33);
    convergence_tolerance = 1 << 14;
    bubble_percent = 10;
    drive_stimulus();
    end_test();
  endtask

  task automatic run_init_offset_negative();
    if (!wanted("cfo_init_offset_negative")) return;

    begin_test("cfo_init_offset_negative", 6);
    run_settings = default_settings(MOD_QAM16);
    run_settings.init_offset = W_W'(offset_of(-0.42));
    start_carrier(-0.38, 0.0);
    add_run(200);
    convergence_check = 1'b1;
    convergence_start = 150;
    convergence_target = offset_of(-0.38);
    convergence_tolerance = 1 << 14;
    bubble_percent = 10;
    drive_stimulus();
    end_test();
  endtask

  // clear on beat 37 of the stream, with every setting changed
  task automatic run_clear();
    if (!wanted("cfo_clear_beat37")) return;
    begin_test("cfo_clear_beat37", 7);
    run_settings = default_settings(MOD_QAM16);
    run_settings.init_offset = W_W'(offset_of(0.05));
    start_carrier(0.06, 0.0);
    phase_noise = 10;
    add_run(37);
    run_settings = default_settings(MOD_QPSK);
    run_settings.gains = '{
        acq_kw: 4'd2,
        acq_kr: 4'd4,
        trk_kw: 4'd4,
        trk_kr: 4'd8,
        gear_len: 16'd20
    };
    run_settings.init_offset = W_W'(offset_of(-0.2));
    start_carrier(-0.23, 0.0);
    phase_noise = 10;
    add_run(50);
    run_settings = default_settings(MOD_QAM16);
    start_carrier(0.0, 0.0);
    add_run(1);
    add_run(2);
    add_run(12);
    bubble_percent = 15;
    drive_stimulus();
    end_test();
  endtask

  task automatic run_sweep();
    if (!wanted("cfo_residual_slope")) return;
    begin_test("cfo_residual_slope", 8);
    run_settings = default_settings(MOD_QAM16);
    start_carrier(-0.03, 0.0005);
    phase_noise = 8;
    add_run(300);
    bubble_percent = 10;
    drive_stimulus();
    end_test();
  endtask

  task automatic send_twice();
    polar_beat_t polar[$];
    phase_beat_t dphi[$];
    sideband_t sb[$];
    polar = stimulus_polar;
    dphi = stimulus_dphi;
    sb = stimulus_sb;
    recording = 1'b1;
    bubble_percent = 0;
    long_gap_percent = 0;
    drive_stimulus();
    drain();
    stimulus_polar = polar;
    stimulus_dphi = dphi;
    stimulus_sb = sb;
    bubble_percent = 40;
    long_gap_percent = 5;
    drive_stimulus();
    drain();
  endtask

  task automatic run_bubbles();
    if (!wanted("cfo_bubbles")) return;
    begin_test("cfo_bubbles", 9);
    run_settings = default_settings(MOD_QAM16);
    start_carrier(0.04, 0.0);
    phase_noise  = 30;
    zero_percent = 5;
    add_run(120);
    send_twice();
    if (recorded.size() != 240) report_error($sformatf("%0d beats recorded", recorded.size()));
    else begin
      for (int beat = 0; beat < 120; beat++) begin
        if (recorded[beat] != recorded[beat+120]) begin
          report_error($sformatf("beat %0d differs with bubbles", beat));
        end
      end
    end
    recorded.delete();
    end_test();
  endtask

  task automatic run_zero();
    if (!wanted("cfo_zero_magnitude")) return;
    begin_test("cfo_zero_magnitude", 10);
    run_settings = default_settings(MOD_QAM16);
    start_carrier(0.05, 0.0);
    phase_noise = 6;
    zero_percent = 30;
    zero_beat_percent = 15;
    add_run(60);
    zero_percent = 0;
    zero_beat_percent = 100;
    for (int beat = 0; beat < 12; beat++) add_beat(1'b0);
    zero_beat_percent = 0;
    for (int beat = 0; beat < 40; beat++) add_beat(1'b0);
    run_settings = default_settings(MOD_QPSK);
    zero_beat_percent = 100;
    add_run(3);
    zero_beat_percent = 0;
    zero_percent = 50;
    for (int beat = 0; beat < 30; beat++) add_beat(1'b0);
    bubble_percent = 20;
    drive_stimulus();
    end_test();
  endtask

  // middle-ring symbols alone after a short lead-in, so the tracker holds the offset on pairs
  // of the same sub-point
  task automatic run_middle();
    if (!wanted("cfo_middle_pairs")) return;
    begin_test("cfo_middle_pairs", 16);
    run_settings = default_settings(MOD_QAM16);
    start_carrier(0.04, 0.0);
    phase_noise = 6;
    add_beat(1'b1);
    for (int beat = 1; beat < 10; beat++) add_beat(1'b0);
    middle_percent = 100;
    for (int beat = 10; beat < 300; beat++) add_beat(1'b0);
    convergence_check = 1'b1;
    convergence_start = 150;
    convergence_target = offset_of(0.04);
    convergence_tolerance = 1 << 14;
    bubble_percent = 15;
    drive_stimulus();
    end_test();
  endtask

  // rare diagonal pairs, middle pairs from the first beat, clipped symbols and noise that
  // reaches past the window
  task automatic run_middle_mix();
    if (!wanted("cfo_middle_mix")) return;
    begin_test("cfo_middle_mix", 17);
    run_settings = default_settings(MOD_QAM16);
    start_carrier(-0.07, 0.0);
    phase_noise = 20;
    middle_percent = 97;
    add_run(120);
    run_settings = default_settings(MOD_QAM16);
    run_settings.init_offset = W_W'(offset_of(0.01));
    start_carrier(0.03, 0.00002);
    phase_noise = 40;
    middle_percent = 100;
    zero_percent = 5;
    add_run(120);
    run_settings = default_settings(MOD_QPSK);
    start_carrier(0.02, 0.0);
    middle_percent = 100;
    add_run(40);
    bubble_percent = 10;
    drive_stimulus();
    end_test();
  endtask

  task automatic run_wrap();
    if (!wanted("cfo_wrap")) return;
    begin_test("cfo_wrap", 11);
    run_settings = default_settings(MOD_QPSK);
    run_settings.init_offset = W_W'(offset_of(0.495));
    start_carrier(0.495, 0.00005);
    phase_noise = 4;
    add_run(200);
    run_settings = default_settings(MOD_QAM16);
    run_settings.init_offset = W_W'(24'h80_0000);
    start_carrier(-0.5, 0.0);
    add_run(60);
    run_settings = default_settings(MOD_QPSK);
    run_settings.init_offset = W_W'(24'h7F_FFFF);
    start_carrier(0.4999, 0.0);
    add_run(60);
    bubble_percent = 10;
    drive_stimulus();
    end_test();
  endtask

  // phase noise beyond the fold limit, so many pairs wrap in the detector
  task automatic run_fold();
    if (!wanted("cfo_detector_fold")) return;
    begin_test("cfo_detector_fold", 13);
    run_settings = default_settings(MOD_QPSK);
    start_carrier(0.08, 0.0);
    phase_noise = 150;
    add_run(80);
    run_settings = default_settings(MOD_QAM16);
    start_carrier(-0.11, 0.0);
    phase_noise = 100;
    add_run(80);
    bubble_percent = 10;
    drive_stimulus();
    end_test();
  endtask

  task automatic run_random_gains();
    if (!wanted("cfo_random_gains")) return;
    begin_test("cfo_random_gains", 14);
    for (int run = 0; run < 8; run++) begin
      run_settings = default_settings(run % 2 == 0 ? MOD_QAM16 : MOD_QPSK);
      run_settings.gains.acq_kw = 4'(random_range(0, 15));
      run_settings.gains.acq_kr = 4'(random_range(0, 15));
      run_settings.gains.trk_kw = 4'(random_range(0, 15));
      run_settings.gains.trk_kr = 4'(random_range(0, 15));
      run_settings.gains.gear_len = 16'(random_range(0, 40));
      run_settings.init_offset = W_W'(random_word());
      start_carrier(0.2 * (real'(random_range(-1000, 1000)) / 1000.0), 0.0);
      phase_noise  = random_range(0, 60);
      zero_percent = random_range(0, 10);
      add_run(random_range(20, 60));
    end
    bubble_percent = 15;
    drive_stimulus();
    end_test();
  endtask

  // past 2^16 beats, so a wrapping beat counter would bring back the acquisition gains
  task automatic run_long();
    if (!wanted("cfo_long_run")) return;
    begin_test("cfo_long_run", 15);
    run_settings = default_settings(MOD_QPSK);
    run_settings.gains = '{
        acq_kw: 4'd2,
        acq_kr: 4'd6,
        trk_kw: 4'd5,
        trk_kr: 4'd11,
        gear_len: 16'd40
    };
    start_carrier(0.01, 0.0);
    phase_noise = 30;
    add_beat(1'b1);
    for (int chunk = 0; chunk < 66; chunk++) begin
      for (int beat = 0; beat < 1000; beat++) add_beat(1'b0);
      drive_stimulus();
    end
    end_test();
  endtask

  task automatic run_reset();
    if (!wanted("cfo_reset_in_flight")) return;
    begin_test("cfo_reset_in_flight", 12);
    run_settings = default_settings(MOD_QPSK);
    start_carrier(0.02, 0.0);
    add_run(20);
    drive_stimulus();

    // upstream valid registers are reset too, so no beat arrives during reset
    valid_i <= 1'b0;
    rst_ni  <= 1'b0;
    @(posedge clk_i);
    rst_ni <= 1'b1;

    // first beat of the new run in the first clock after reset
    bubble_percent = 0;
    run_settings   = default_settings(MOD_QAM16);
    start_carrier(-0.02, 0.0);
    add_run(30);
    drive_stimulus();
    end_test();
  endtask

  initial begin
    rst_ni = 1'b0;
    valid_i = 1'b0;
    cycle = 0;
    failed_tests = 0;
    passed_tests = 0;
    test_name = "startup";
    matched_tests = 0;
    if (!$value$plusargs("TEST=%s", selected_test)) selected_test = "all";
    if (!$value$plusargs("SEED=%d", run_seed)) run_seed = 1;
    $display("tb_pcr_cfo: LANES %0d TEST %s SEED %0d", LANES, selected_test, run_seed);
    model = pcr_cfo_model_new(LANES);
    reset_scoreboard();

    run_static("cfo_static_qpsk", 1, MOD_QPSK, 0.03);
    run_static("cfo_static_qam16", 2, MOD_QAM16, -0.05);
    run_gear();
    run_bypass();
    run_init_offset();
    run_init_offset_negative();
    run_clear();
    run_sweep();
    run_bubbles();
    run_zero();
    run_wrap();
    run_reset();
    run_fold();
    run_random_gains();
    run_long();
    run_gear_steps();
    run_chirp();
    run_seeded();
    run_middle();
    run_middle_mix();

    if (matched_tests == 0) begin
      failed_tests++;
      $display("TEST %s FAILED (no such test)", selected_test);
    end
    $display("%0d passed, %0d failed", passed_tests, failed_tests);
    if (failed_tests > 0) $fatal(1, "%0d cfo tests failed", failed_tests);
    $finish;
  end

endmodule
