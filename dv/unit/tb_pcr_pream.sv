module tb_pcr_pream_bench #(
    parameter int LANES = 48,
    parameter string SUFFIX = ""
) (
    input  logic start_i,
    output logic done_o,
    output int   matched_o,
    output int   passed_o,
    output int   failed_o
);
  import pcr_pkg::*;

  // both bench widths share one import, so its arrays are sized for the widest bus
  localparam int SYMBOLS = NUM_POL * 64;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MAX_REPORTS = 10;
  localparam longint unsigned SYNC_WORD = 64'h7D59_BB49_C5E5_1841;

  // symbol kinds of the stimulus
  localparam int KIND_NOISE = 0;
  localparam int KIND_ZERO = 1;
  localparam int KIND_PART_A = 2;
  localparam int KIND_PART_B = 3;
  localparam int KIND_DATA = 4;
  localparam int KIND_STEADY = 5;

  typedef polar_t [NUM_POL-1:0][LANES-1:0] polar_beat_t;
  typedef logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] phase_beat_t;

  typedef struct packed {
    int        due;
    int        index;
    burst_sb_t event_value;
  } expected_t;

  import "DPI-C" function chandle pcr_pream_model_new(input int lanes);
  import "DPI-C" function void pcr_pream_model_clear(
    input chandle handle,
    input int preamble_th,
    input int sync_th,
    input int sync_timeout,
    input int rate_seed
  );
  import "DPI-C" function void pcr_pream_model_beat_close(
    input chandle handle,
    input int dphi[SYMBOLS],
    input int zero[SYMBOLS],
    input int sat[SYMBOLS],
    input int first_lane,
    input int close_lane,
    output int seed,
    output int w_seed,
    output int r_seed,
    output int sync,
    output int sync_lane,
    output int nosync
  );
  import "DPI-C" function void pcr_pream_model_cut(input chandle handle);

  logic clk_i;
  logic rst_ni;
  logic valid_i;
  polar_beat_t polar_i;
  phase_beat_t dphi_i;
  sideband_t sb_i;
  logic cut_i;
  burst_sb_t event_o;

  pcr_pream #(
      .LANES(LANES)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .polar_i(polar_i),
      .dphi_i (dphi_i),
      .sb_i   (sb_i),
      .cut_i  (cut_i),
      .event_o(event_o)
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

  function automatic int sync_step(int index);
    return SYNC_WORD[index] ? 3 : 1;
  endfunction

  // symbol stream: carrier in phase LSB per symbol with 16 fraction bits
  longint carrier_phase[NUM_POL];
  longint carrier_step;
  longint carrier_sweep;
  int phase_noise;
  int zero_percent;
  int quadrant[NUM_POL];
  int previous_phase[NUM_POL];
  int steady_step;
  int symbol_dphi[NUM_POL][$];
  bit symbol_zero[NUM_POL][$];
  bit symbol_sat[NUM_POL][$];
  int sat_percent[NUM_POL];
  int clip_error;
  int burst_marks[$];
  int burst_open_lanes[$];
  settings_t burst_settings[$];
  int close_marks[$];
  int cut_marks[$];
  int beats_built;

  function automatic void start_carrier(real offset_rs, real sweep_rs_per_beat);
    carrier_step  = longint'(offset_rs * 1024.0 * 65536.0);
    carrier_sweep = longint'(sweep_rs_per_beat * 1024.0 * 65536.0 / LANES);
    for (int pol = 0; pol < NUM_POL; pol++) begin
      carrier_phase[pol]  = longint'(random_range(0, 1023)) <<< 16;
      previous_phase[pol] = 0;
      quadrant[pol]       = 0;
    end
    phase_noise  = 0;
    zero_percent = 0;
    sat_percent  = '{default: 0};
    clip_error   = 0;
  endfunction

  function automatic int sub_point();
    case (random_range(
        0, 3
    ))
      0: return 76;
      1: return -76;
      default: return 0;
    endcase
  endfunction

  // one symbol on both polarizations, with dphi formed as the converter forms it
  function automatic void push_symbol(int kind, int index);
    for (int pol = 0; pol < NUM_POL; pol++) begin
      int phase;
      int step;
      bit zero;
      bit sat;
      zero = (kind == KIND_ZERO) || random_percent(zero_percent);
      sat = !zero && random_percent(sat_percent[pol]);
      unique case (kind)
        KIND_PART_A: step = 2;
        KIND_PART_B: step = sync_step(index);
        default: step = random_range(0, 3);
      endcase
      quadrant[pol] = (quadrant[pol] + step) % 4;
      phase = int'(carrier_phase[pol] >>> 16) + 256 * quadrant[pol] + 128;
      if (kind == KIND_DATA) phase += sub_point();
      if (kind == KIND_NOISE) phase = random_range(0, 1023);
      if (kind == KIND_STEADY) phase = previous_phase[pol] + steady_step;
      if (phase_noise > 0) phase += random_range(-phase_noise, phase_noise);
      if (sat && clip_error > 0) phase += random_range(-clip_error, clip_error);
      phase = phase & 1023;
      if (zero) phase = 0;
      symbol_dphi[pol].push_back((phase - previous_phase[pol]) & 1023);
      symbol_zero[pol].push_back(zero);
      symbol_sat[pol].push_back(sat);
      previous_phase[pol] = phase;
      carrier_phase[pol] += carrier_step;
    end
    carrier_step += carrier_sweep;
  endfunction

  function automatic void push_run(int kind, int count);
    for (int index = 0; index < count; index++) push_symbol(kind, index);
  endfunction

  function automatic void push_preamble(bit with_sync);
    push_run(KIND_PART_A, 192);
    if (with_sync) push_run(KIND_PART_B, 64);
    else push_run(KIND_DATA, 64);
  endfunction

  function automatic settings_t burst_setup(int preamble_th, int sync_th, int sync_timeout,
                                            bit rate_seed);
    settings_t settings;
    for (int index = 0; index < $bits(settings_t); index += 32) begin
      logic [31:0] bits;
      bits = random_word();
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (index + bit_index < $bits(settings_t)) settings[index+bit_index] = bits[bit_index];
      end
    end
    settings.preamble_th = 8'(preamble_th);
    settings.sync_th = 8'(sync_th);
    settings.sync_timeout = 16'(sync_timeout);
    settings.rate_seed = rate_seed;
    return settings;
  endfunction

  // the beat that holds the next symbol starts a burst
  function automatic void mark_burst(settings_t settings);
    int beat;
    beat = beats_built + symbol_dphi[0].size() / LANES;
    if (burst_marks.size() > 0 && burst_marks[$] >= beat)
      $fatal(1, "two burst starts in beat %0d", beat);
    burst_marks.push_back(beat);
    burst_open_lanes.push_back(symbol_dphi[0].size() % LANES);
    burst_settings.push_back(settings);
  endfunction

  // the next symbol closes the gate
  function automatic void mark_close();
    int position;
    position = beats_built * LANES + symbol_dphi[0].size();
    if (close_marks.size() > 0 && close_marks[$] / LANES >= position / LANES)
      $fatal(1, "two gate closes in beat %0d", position / LANES);
    close_marks.push_back(position);
  endfunction

  // the run ends with the beat that holds the next symbol
  function automatic void mark_cut();
    cut_marks.push_back(beats_built + symbol_dphi[0].size() / LANES);
  endfunction

  // guard up to lane, so the next symbol falls on that lane
  function automatic void pad_to_lane(int lane, int kind);
    while (symbol_dphi[0].size() % LANES != lane) push_symbol(kind, 0);
  endfunction

  // beats from the symbol stream, the sideband carrying the settings of the burst in flight
  polar_beat_t stimulus_polar[$];
  phase_beat_t stimulus_dphi[$];
  sideband_t stimulus_sb[$];
  bit stimulus_cut[$];
  settings_t settings_now;

  function automatic sideband_t random_sideband();
    logic [$bits(sideband_t)+31:0] bits;
    for (int index = 0; index < $bits(sideband_t); index += 32) bits[index+:32] = random_word();
    return bits[$bits(sideband_t)-1:0];
  endfunction

  function automatic void build_beats();
    pad_to_lane(0, KIND_NOISE);
    while (symbol_dphi[0].size() > 0) begin
      polar_beat_t polar;
      phase_beat_t dphi;
      sideband_t   sb;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int pol = 0; pol < NUM_POL; pol++) begin
          logic [31:0] junk;
          junk = random_word();
          polar[pol][lane] = junk[$bits(polar_t)-1:0];
          polar[pol][lane].zero = symbol_zero[pol].pop_front();
          polar[pol][lane].sat = symbol_sat[pol].pop_front();
          dphi[pol][lane] = PHASE_W'(symbol_dphi[pol].pop_front());
        end
      end
      // ingress fields and the envelope are noise to this unit
      sb = random_sideband();
      sb.burst.seed = 1'b0;
      sb.burst.w_seed = '0;
      sb.burst.r_seed = '0;
      sb.burst.sync = 1'b0;
      sb.burst.sync_lane = '0;
      sb.burst.nosync = 1'b0;
      sb.burst.w = '0;
      sb.burst.out_of_range = 1'b0;
      sb.burst.gate_close = 1'b0;
      sb.first = 1'b0;
      if (burst_marks.size() > 0 && burst_marks[0] == beats_built) begin
        void'(burst_marks.pop_front());
        settings_now = burst_settings.pop_front();
        sb.first = 1'b1;
        sb.burst.open_lane = 6'(burst_open_lanes.pop_front());
      end
      // the gate never opens and closes in one beat
      if (close_marks.size() > 0 && close_marks[0] / LANES == beats_built) begin
        if (sb.first) $fatal(1, "a gate close in the burst-start beat %0d", beats_built);
        sb.burst.gate_close = 1'b1;
        sb.burst.gate_close_lane = 6'(close_marks.pop_front() % LANES);
      end
      sb.settings = settings_now;
      stimulus_polar.push_back(polar);
      stimulus_dphi.push_back(dphi);
      stimulus_sb.push_back(sb);
      stimulus_cut.push_back(cut_marks.size() > 0 && cut_marks[0] == beats_built);
      if (stimulus_cut[$]) void'(cut_marks.pop_front());
      beats_built++;
    end
  endfunction

  // driver
  int bubble_percent;
  int long_gap_percent;

  task automatic drive_idle(bit cut = 1'b0);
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
    cut_i <= cut;
    polar_i <= polar;
    dphi_i <= dphi;
    sb_i <= random_sideband();
    @(posedge clk_i);
  endtask

  // The cut takes the slot after the last beat of a run. The unit delays it by the converters'
  // latency, so the next run waits at least that long, as the drain does.
  task automatic drive_cut();
    drive_idle(1'b1);
    repeat (LAT_CORDIC + random_range(0, PREAM_LAT)) drive_idle();
  endtask

  // valid_i stays high after the last beat, since Verilator commits two nonblocking
  // assignments of one time step in statement order, not in the order they ran
  task automatic drive_stimulus();
    build_beats();
    while (stimulus_polar.size() > 0) begin
      if (random_percent(long_gap_percent)) begin
        repeat (random_range(PREAM_LAT, 3 * PREAM_LAT)) drive_idle();
      end
      while (random_percent(bubble_percent)) drive_idle();
      valid_i <= 1'b1;
      polar_i <= stimulus_polar.pop_front();
      dphi_i <= stimulus_dphi.pop_front();
      sb_i <= stimulus_sb.pop_front();
      @(posedge clk_i);
      if (stimulus_cut.pop_front()) drive_cut();
    end
  endtask

  // scoreboard
  chandle model;
  bit armed;
  int cycle;
  int beat_count;
  expected_t expected[$];
  string test_name;
  int test_errors;
  int test_compares;
  int failed_tests;
  int passed_tests;
  bit recording;
  burst_sb_t recorded[$];
  int seeds_seen;
  int syncs_seen;
  int nosyncs_seen;
  int sync_lanes[$];
  int sync_beats[$];

  function automatic void report_error(string message);
    test_errors++;
    if (test_errors <= MAX_REPORTS) $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic void reset_scoreboard();
    expected.delete();
    armed = 1'b0;
  endfunction

  function automatic void model_beat();
    int dphi[SYMBOLS] = '{default: 0};
    int zero[SYMBOLS] = '{default: 0};
    int sat[SYMBOLS] = '{default: 0};
    int seed;
    int w_seed;
    int r_seed;
    int sync;
    int sync_lane;
    int nosync;
    expected_t entry;

    if (sb_i.first) begin
      armed = 1'b1;
      beat_count = 0;
      pcr_pream_model_clear(model, int'(sb_i.settings.preamble_th), int'(sb_i.settings.sync_th),
                            int'(sb_i.settings.sync_timeout), int'(sb_i.settings.rate_seed));
    end
    entry.due = cycle + PREAM_LAT;
    entry.index = beat_count;
    entry.event_value = '0;
    if (armed) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          dphi[pol*LANES+lane] = int'(dphi_i[pol][lane]);
          zero[pol*LANES+lane] = int'(polar_i[pol][lane].zero);
          sat[pol*LANES+lane] = int'(polar_i[pol][lane].sat);
        end
      end
      pcr_pream_model_beat_close(model, dphi, zero, sat,
                                 sb_i.first ? int'(sb_i.burst.open_lane) : 0,
                                 sb_i.burst.gate_close ? int'(sb_i.burst.gate_close_lane) : -1,
                                 seed, w_seed, r_seed, sync, sync_lane, nosync);
      entry.event_value.seed = seed[0];
      entry.event_value.w_seed = W_W'(w_seed);
      entry.event_value.r_seed = FREQ_W'(r_seed);
      entry.event_value.sync = sync[0];
      entry.event_value.sync_lane = 6'(sync_lane);
      entry.event_value.nosync = nosync[0];
      if (seed != 0) seeds_seen++;
      if (nosync != 0) nosyncs_seen++;
      if (sync != 0) begin
        syncs_seen++;
        sync_lanes.push_back(sync_lane);
        sync_beats.push_back(beat_count);
      end
    end
    expected.push_back(entry);
    beat_count++;
  endfunction

  function automatic string show(burst_sb_t value);
    return $sformatf(
        "seed %0b w_seed %0d r_seed %0d sync %0b lane %0d nosync %0b other %0h",
        value.seed,
        value.w_seed,
        value.r_seed,
        value.sync,
        value.sync_lane,
        value.nosync,
        {
          value.gate_close, value.gate_close_lane, value.sat_count, value.w, value.out_of_range
        }
    );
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
      if ($isunknown({valid_i, cut_i})) report_error("valid_i or cut_i unknown");
      if (valid_i === 1'b1) model_beat();
      if (cut_i === 1'b1 && armed) pcr_pream_model_cut(model);
      if ($isunknown(event_o)) begin
        report_error("event_o has unknown bits");
      end else if (expected.size() > 0 && expected[0].due == cycle) begin
        test_compares++;
        if (event_o !== expected[0].event_value) begin
          report_error($sformatf(
                       "beat %0d: event %s, model %s",
                       expected[0].index,
                       show(
                           event_o
                       ),
                       show(
                           expected[0].event_value
                       )
                       ));
        end
        if (recording) recorded.push_back(event_o);
        void'(expected.pop_front());
      end else if (event_o !== '0) begin
        report_error($sformatf("event without a beat: %s", show(event_o)));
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
    if (selected_test != "all" && selected_test != {name, SUFFIX}) return 1'b0;
    matched_tests++;
    return 1'b1;
  endfunction

  task automatic begin_test(string name, int seed);
    test_name = {name, SUFFIX};
    test_errors = 0;
    test_compares = 0;
    random_state = 32'h9E37_79B9 ^ unsigned'(seed) ^ unsigned'(run_seed << 16);
    bubble_percent = 0;
    long_gap_percent = 0;
    recording = 1'b0;
    seeds_seen = 0;
    syncs_seen = 0;
    nosyncs_seen = 0;
    sync_lanes.delete();
    sync_beats.delete();
    beats_built = 0;
    burst_marks.delete();
    burst_open_lanes.delete();
    burst_settings.delete();
    close_marks.delete();
    cut_marks.delete();
    settings_now = burst_setup(0, 0, 0, 0);
    for (int pol = 0; pol < NUM_POL; pol++) begin
      symbol_dphi[pol].delete();
      symbol_zero[pol].delete();
      symbol_sat[pol].delete();
    end
    start_carrier(0.0, 0.0);
    apply_reset();
  endtask

  task automatic drain();
    int waited;
    drive_idle();
    waited = 0;
    while (expected.size() > 0 && waited < 1000) begin
      drive_idle();
      waited++;
    end
    repeat (2) drive_idle();
    if (expected.size() > 0) report_error($sformatf("%0d beats never left", expected.size()));
  endtask

  function automatic void require(bit condition, string message);
    if (!condition) report_error(message);
  endfunction

  task automatic end_test();
    drain();
    if (test_compares == 0) report_error("no beat was compared");
    if (test_errors == 0) begin
      passed_tests++;
      $display("TEST %s PASSED (%0d beats, %0d seeds, %0d syncs, %0d no-syncs)", test_name,
               test_compares, seeds_seen, syncs_seen, nosyncs_seen);
    end else begin
      failed_tests++;
      $display("TEST %s FAILED (%0d errors, %0d beats compared)", test_name, test_errors,
               test_compares);
    end
  endtask

  // one whole burst: guard to the opening lane, preamble, payload, guard after
  task automatic add_burst(int start_lane, int lead, bit with_sync, int payload,
                           settings_t settings);
    pad_to_lane((start_lane - lead + 4 * LANES) % LANES, KIND_NOISE);
    mark_burst(settings);
    push_run(KIND_NOISE, lead);
    push_preamble(with_sync);
    push_run(KIND_DATA, payload);
    push_run(KIND_NOISE, 192);
  endtask

  // clean bursts at several offsets, detection and seed without the rate term
  task automatic run_detect();
    real offsets[4] = '{0.0, 0.12, -0.2, 0.249};
    if (!wanted("pream_detect")) return;
    begin_test("pream_detect", 1);
    push_run(KIND_NOISE, 3 * LANES);
    foreach (offsets[index]) begin
      start_carrier(offsets[index], 0.0);
      add_burst(random_range(0, LANES - 1), 0, 1, 300, burst_setup(100, 110, 400, 0));
    end
    drive_stimulus();
    drain();
    require(seeds_seen == 4 && syncs_seen == 4, "every burst must seed and sync");
    end_test();
  endtask

  // the seed with and without the rate term, on a chirp and with noise
  task automatic run_seed_test();
    if (!wanted("pream_seed")) return;
    begin_test("pream_seed", 2);
    for (int burst = 0; burst < 6; burst++) begin
      start_carrier(-0.2 + 0.08 * burst, (burst % 2 == 0 ? 1.0 : -1.0) * 0.0004);
      phase_noise = 20 * (burst % 3);
      add_burst(random_range(0, LANES - 1), random_range(0, 20), 1, 200, burst_setup(
                90, 100, 500, burst[0]));
    end
    drive_stimulus();
    drain();
    require(seeds_seen == 6, "every burst must seed");
    end_test();
  endtask

  // the last sync symbol on lanes 0, 1, middle, LANES-2, LANES-1 and lane 0 of the next beat
  task automatic run_sync_lanes();
    int targets[$];
    if (!wanted("pream_sync_lanes")) return;
    begin_test("pream_sync_lanes", 3);
    targets = '{LANES - 1, 0, 1, LANES / 2, LANES - 2, LANES - 1};
    foreach (targets[index]) begin
      // preamble symbol 255 on the target lane
      int start_lane;
      start_lane = ((targets[index] - 255) % LANES + LANES) % LANES;
      start_carrier(0.05 * index - 0.1, 0.0);
      add_burst(start_lane, index == 0 ? 0 : random_range(0, 5), 1, 100, burst_setup(
                100, 128, 300, index[0]));
    end
    drive_stimulus();
    drain();
    require(syncs_seen == targets.size(), "a burst missed its sync");
    foreach (sync_lanes[index]) begin
      if (index < targets.size())
        require(sync_lanes[index] == targets[index], $sformatf(
                "burst %0d: sync on lane %0d, wanted %0d", index, sync_lanes[index], targets[index]
                ));
    end
    end_test();
  endtask

  // missing sync word, timeout of 0, 1 and many, and a burst cut short by the next one
  task automatic run_timeout();
    int timeouts[4] = '{0, 1, 77, 1000};
    if (!wanted("pream_timeout")) return;
    begin_test("pream_timeout", 4);
    foreach (timeouts[index]) begin
      start_carrier(0.03 * index, 0.0);
      add_burst(random_range(0, LANES - 1), 0, 0, 1100, burst_setup(100, 100, timeouts[index], 1));
    end
    // sync threshold out of reach, then a new burst start in mid-search
    add_burst(5, 0, 1, 40, burst_setup(100, 129, 2000, 0));
    add_burst(9, 0, 1, 40, burst_setup(100, 100, 300, 0));
    drive_stimulus();
    drain();
    require(nosyncs_seen >= 4, "timeouts missing");
    require(syncs_seen == 1, "only the last burst may find its sync");
    end_test();
  endtask

  // noise, runs of constant steps that look like part A, and data, with one real burst last
  task automatic run_lookalike();
    if (!wanted("pream_lookalike")) return;
    begin_test("pream_lookalike", 5);
    mark_burst(burst_setup(100, 100, 200, 1));
    for (int stretch = 0; stretch < 40; stretch++) begin
      steady_step = random_range(0, 1023);
      push_run(KIND_STEADY, random_range(5, 60));
      push_run(random_percent(50) ? KIND_NOISE : KIND_DATA, random_range(10, 100));
    end
    // a stretch of part A without part B, then its timeout
    push_run(KIND_PART_A, 150);
    push_run(KIND_DATA, 400);
    start_carrier(0.11, 0.0);
    add_burst(20, 7, 1, 300, burst_setup(100, 100, 400, 1));
    drive_stimulus();
    drain();
    require(syncs_seen == 1, "a look-alike was taken for a burst");
    end_test();
  endtask

  // zero-magnitude symbols in the preamble mask agreements and enter the sums
  task automatic run_zero();
    if (!wanted("pream_zero")) return;
    begin_test("pream_zero", 6);
    for (int burst = 0; burst < 4; burst++) begin
      start_carrier(0.07 - 0.05 * burst, 0.0);
      zero_percent = 2 + 4 * burst;
      add_burst(random_range(0, LANES - 1), 3, 1, 150, burst_setup(80 - 5 * burst, 90, 600, 1));
    end
    zero_percent = 0;
    pad_to_lane(0, KIND_NOISE);
    push_run(KIND_ZERO, 2 * LANES);
    drive_stimulus();
    end_test();
  endtask

  // identical events with and without bubbles and long gaps
  task automatic run_bubbles();
    burst_sb_t reference[$];
    int seed_state;
    if (!wanted("pream_bubbles")) return;
    begin_test("pream_bubbles", 7);
    seed_state = random_state;
    for (int pass = 0; pass < 2; pass++) begin
      random_state = seed_state;
      beats_built  = 0;
      start_carrier(-0.13, 0.0002);
      phase_noise = 15;
      add_burst(11, 2, 1, 400, burst_setup(96, 104, 300, 1));
      add_burst(40, 0, 0, 300, burst_setup(96, 104, 100, 0));
      recording = 1'b1;
      if (pass == 1) begin
        bubble_percent   = 40;
        long_gap_percent = 5;
      end
      drive_stimulus();
      drain();
      recording = 1'b0;
      if (pass == 0) reference = recorded;
      if (pass == 1) begin
        int differences;
        differences = 0;
        foreach (reference[index]) begin
          if (index >= recorded.size() || recorded[index] !== reference[index]) differences++;
        end
        require(reference.size() > 0, "nothing recorded");
        require(recorded.size() == reference.size() && differences == 0, $sformatf(
                "with bubbles %0d of %0d events differ", differences, reference.size()));
      end
      recorded.delete();
    end
    drain();
    require(seeds_seen == 4 && syncs_seen == 2, "events missing");
    end_test();
  endtask

  // a burst start in the detection, the seed window and the sync search of the burst before
  task automatic run_clear();
    int cut[3] = '{40, 100, 250};
    if (!wanted("pream_clear_mid")) return;
    begin_test("pream_clear_mid", 8);
    foreach (cut[index]) begin
      start_carrier(0.2 - 0.15 * index, 0.0);
      pad_to_lane(random_range(0, LANES - 1), KIND_NOISE);
      mark_burst(burst_setup(60 + 20 * index, 128, 1000, index[0]));
      push_run(KIND_PART_A, 192);
      push_run(KIND_PART_B, 64);
      // restart the symbol count from the cut without losing the stream
      for (int pol = 0; pol < NUM_POL; pol++) begin
        repeat (256 - cut[index]) begin
          void'(symbol_dphi[pol].pop_back());
          void'(symbol_zero[pol].pop_back());
          void'(symbol_sat[pol].pop_back());
        end
      end
      start_carrier(-0.1 + 0.1 * index, 0.0);
      pad_to_lane(random_range(0, LANES - 1), KIND_DATA);
      mark_burst(burst_setup(100, 110, 300, 1));
      push_preamble(1);
      push_run(KIND_DATA, 200);
    end
    bubble_percent = 10;
    drive_stimulus();
    drain();
    require(syncs_seen == 3, $sformatf("%0d syncs, every restarted burst must sync", syncs_seen));
    end_test();
  endtask

  // reset with beats in flight, then a burst whose first beat comes in the first clock after
  task automatic run_reset();
    if (!wanted("pream_reset_in_flight")) return;
    begin_test("pream_reset_in_flight", 9);
    start_carrier(0.1, 0.0);
    add_burst(0, 0, 1, 40, burst_setup(100, 100, 300, 1));
    for (int pol = 0; pol < NUM_POL; pol++) begin
      repeat (100) begin
        void'(symbol_dphi[pol].pop_back());
        void'(symbol_zero[pol].pop_back());
        void'(symbol_sat[pol].pop_back());
      end
    end
    drive_stimulus();
    valid_i <= 1'b0;
    rst_ni  <= 1'b0;
    @(posedge clk_i);
    rst_ni <= 1'b1;
    // beats without a burst start are ignored after reset
    start_carrier(-0.05, 0.0);
    push_preamble(1);
    push_run(KIND_DATA, 100);
    drive_stimulus();
    add_burst(0, 0, 1, 100, burst_setup(100, 100, 300, 0));
    drive_stimulus();
    valid_i <= 1'b0;
    rst_ni  <= 1'b0;
    @(posedge clk_i);
    rst_ni <= 1'b1;
    start_carrier(0.17, 0.0);
    add_burst(0, 0, 1, 100, burst_setup(110, 120, 300, 1));
    drive_stimulus();
    drain();
    require(syncs_seen == 3 && seeds_seen == 3, "the bursts after the resets must sync");
    end_test();
  endtask

  // clipped polarizations: part of pol 0, all of pol 0 with a wrong phase, and both pols
  task automatic run_clipped();
    if (!wanted("pream_clipped")) return;
    begin_test("pream_clipped", 11);
    push_run(KIND_NOISE, 2 * LANES);
    start_carrier(0.08, 0.0003);
    phase_noise = 10;
    sat_percent[0] = 40;
    clip_error = 60;
    add_burst(random_range(0, LANES - 1), random_range(0, 20), 1, 200, burst_setup(100, 110, 400, 1));
    start_carrier(0.14, 0.0);
    sat_percent[0] = 100;
    clip_error = 100;
    add_burst(random_range(0, LANES - 1), random_range(0, 20), 1, 200, burst_setup(100, 110, 400, 1));
    start_carrier(-0.03, 0.0);
    sat_percent = '{100, 100};
    add_burst(random_range(0, LANES - 1), random_range(0, 20), 1, 200, burst_setup(100, 110, 400, 0));
    start_carrier(-0.17, -0.0002);
    phase_noise = 20;
    sat_percent = '{30, 30};
    clip_error = 40;
    add_burst(random_range(0, LANES - 1), random_range(0, 20), 1, 200, burst_setup(90, 100, 400, 1));
    bubble_percent = 10;
    drive_stimulus();
    drain();
    require(seeds_seen == 4 && syncs_seen == 4, $sformatf(
            "%0d seeds and %0d syncs, every clipped burst must seed and sync", seeds_seen, syncs_seen));
    end_test();
  endtask

  // part A detected at g + 51 and no sync word: the no-sync event at g + 115 + SYNC_TIMEOUT
  // falls before, on and after the seed symbol g + 128
  task automatic run_seed_cancel();
    int timeouts[5] = '{0, 12, 13, 14, 40};
    if (!wanted("pream_seed_cancel")) return;
    begin_test("pream_seed_cancel", 12);
    push_run(KIND_NOISE, LANES);
    foreach (timeouts[index]) begin
      start_carrier(0.03 * index - 0.06, 0.0);
      add_burst(random_range(0, LANES - 1), 0, 0, 100, burst_setup(100, 128, timeouts[index], 1));
    end
    bubble_percent = 10;
    drive_stimulus();
    drain();
    require(seeds_seen == 3 && nosyncs_seen == 5 && syncs_seen == 0, $sformatf(
            "%0d seeds and %0d no-syncs, expected 3 and 5", seeds_seen, nosyncs_seen));
    end_test();
  endtask

  // one burst from its opening symbol on lane start_lane, with the gate closing at burst symbol
  // close_at and the run ending after the beat of burst symbol cut_after (-1 for neither)
  task automatic add_ended_burst(int start_lane, bit with_sync, int payload, int close_at,
                                 int cut_after, settings_t settings);
    pad_to_lane(start_lane, KIND_NOISE);
    mark_burst(settings);
    for (int index = 0; index < 256 + payload + 192; index++) begin
      if (index == close_at) mark_close();
      if (index == cut_after) mark_cut();
      if (index < 192) push_symbol(KIND_PART_A, index);
      else if (index < 256) push_symbol(with_sync ? KIND_PART_B : KIND_DATA, index - 192);
      else if (index < 256 + payload) push_symbol(KIND_DATA, 0);
      else push_symbol(KIND_NOISE, 0);
    end
  endtask

  // Without noise and with PREAMBLE_TH = 100, part A is detected on burst symbol 51, e is 128,
  // and with SYNC_TH = 128 the sync falls on 255. The gate closes before the detection, before,
  // on and after e, and before, on and after the sync, and the preamble continues after the
  // close. The gate closes LANES symbols after it opens at the earliest. With SYNC_TH = 0 the
  // sync falls on 116, and a close on 120 ends the search only when both lie in one beat.
  task automatic run_gate_close();
    int closes[10] = '{LANES + 2, 70, 101, 127, 128, 200, 254, 255, 300, 600};
    if (!wanted("pream_gate_close")) return;
    begin_test("pream_gate_close", 13);
    push_run(KIND_NOISE, LANES);
    foreach (closes[index]) begin
      start_carrier(0.25 - 0.05 * index, 0.0);
      add_ended_burst(random_range(0, LANES - 1), closes[index] != 600, 300, closes[index], -1,
                      burst_setup(100, 128, 400, random_percent(50)));
    end
    start_carrier(0.2, 0.0);
    add_ended_burst((2 * LANES - 117 % LANES) % LANES, 1, 100, 120, -1, burst_setup(100, 0, 400, 0));
    start_carrier(-0.2, 0.0);
    add_ended_burst((LANES - 116 % LANES) % LANES, 1, 100, 120, -1, burst_setup(100, 0, 400, 1));
    start_carrier(0.1, 0.0);
    add_ended_burst(random_range(0, LANES - 1), 1, 100, -1, -1, burst_setup(100, 128, 400, 1));
    bubble_percent = 10;
    drive_stimulus();
    drain();
    require(seeds_seen == 8 && syncs_seen == 5 && nosyncs_seen == 1, $sformatf(
            "%0d seeds, %0d syncs and %0d no-syncs, expected 8, 5 and 1", seeds_seen, syncs_seen,
            nosyncs_seen));
    end_test();
  endtask

  // A disable ends the run after the beat that holds burst symbol 30, 80, 140, 200 or 270, and
  // the rest of the burst arrives in the next run without a burst start. Only a seed or sync up to
  // the last beat of the run is given, and a normal burst follows.
  task automatic run_cut();
    int cuts[5] = '{30, 80, 140, 200, 270};
    if (!wanted("pream_cut")) return;
    begin_test("pream_cut", 14);
    push_run(KIND_NOISE, LANES);
    foreach (cuts[index]) begin
      start_carrier(-0.25 + 0.1 * index, 0.0);
      add_ended_burst(random_range(0, LANES - 1), 1, 300, -1, cuts[index], burst_setup(
                      100, 128, 400, random_percent(50)));
    end
    start_carrier(0.17, 0.0);
    add_ended_burst(random_range(0, LANES - 1), 1, 100, -1, -1, burst_setup(100, 128, 400, 0));
    bubble_percent = 10;
    drive_stimulus();
    drain();
    require(seeds_seen == 4 && syncs_seen == 2 && nosyncs_seen == 0, $sformatf(
            "%0d seeds, %0d syncs and %0d no-syncs, expected 4, 2 and 0", seeds_seen, syncs_seen,
            nosyncs_seen));
    end_test();
  endtask

  // random closes and cuts over random bursts, thresholds and timeouts
  task automatic run_end_random();
    if (!wanted("pream_end_random")) return;
    begin_test("pream_end_random", 15);
    for (int burst = 0; burst < 12; burst++) begin
      int close_at;
      int cut_after;
      close_at  = random_percent(60) ? random_range(LANES, 700) : -1;
      cut_after = random_percent(30) ? random_range(0, 700) : -1;
      start_carrier(real'(random_range(-250, 250)) / 1000.0, real'(random_range(-5, 5)) / 10000.0);
      phase_noise  = random_range(0, 40);
      zero_percent = random_range(0, 3);
      add_ended_burst(random_range(0, LANES - 1), random_percent(80), random_range(0, 400),
                      close_at, cut_after, burst_setup(
                      random_range(60, 128), random_range(0, 128), random_range(0, 500),
                      random_percent(50)));
    end
    bubble_percent   = 20;
    long_gap_percent = 3;
    drive_stimulus();
    end_test();
  endtask

  // random thresholds, timeouts, offsets, noise and bubbles
  task automatic run_random();
    if (!wanted("pream_random")) return;
    begin_test("pream_random", 10);
    for (int burst = 0; burst < 10; burst++) begin
      start_carrier(real'(random_range(-250, 250)) / 1000.0, real'(random_range(-5, 5)) / 10000.0);
      phase_noise  = random_range(0, 60);
      zero_percent = random_range(0, 5);
      add_burst(random_range(0, LANES - 1), random_range(0, 3 * LANES), random_percent(80),
                random_range(0, 600), burst_setup(
                random_range(0, 128), random_range(0, 128), random_range(0, 700), random_percent(50)
                ));
    end
    bubble_percent   = 20;
    long_gap_percent = 3;
    drive_stimulus();
    end_test();
  endtask

  initial begin
    rst_ni = 1'b0;
    valid_i = 1'b0;
    cut_i = 1'b0;
    done_o = 1'b0;
    matched_o = 0;
    passed_o = 0;
    failed_o = 0;
    cycle = 0;
    failed_tests = 0;
    passed_tests = 0;
    test_name = "startup";
    matched_tests = 0;
    if (!$value$plusargs("TEST=%s", selected_test)) selected_test = "all";
    if (!$value$plusargs("SEED=%d", run_seed)) run_seed = 1;
    wait (start_i);
    $display("tb_pcr_pream: LANES %0d TEST %s SEED %0d", LANES, selected_test, run_seed);
    model = pcr_pream_model_new(LANES);
    reset_scoreboard();
    run_detect();
    run_seed_test();
    run_sync_lanes();
    run_timeout();
    run_lookalike();
    run_zero();
    run_bubbles();
    run_clear();
    run_reset();
    run_clipped();
    run_seed_cancel();
    run_gate_close();
    run_cut();
    run_end_random();
    run_random();
    matched_o = matched_tests;
    passed_o  = passed_tests;
    failed_o  = failed_tests;
    done_o    = 1'b1;
  end

endmodule

module tb_pcr_pream;
  logic start_wide;
  logic start_narrow;
  logic done_wide;
  logic done_narrow;
  int matched_wide;
  int matched_narrow;
  int passed_wide;
  int passed_narrow;
  int failed_wide;
  int failed_narrow;
  int matched;
  int passed;
  int failed;
  string selected_test;

  tb_pcr_pream_bench #(
      .LANES (48),
      .SUFFIX("")
  ) u_wide (
      .start_i  (start_wide),
      .done_o   (done_wide),
      .matched_o(matched_wide),
      .passed_o (passed_wide),
      .failed_o (failed_wide)
  );

  // the 64-symbol window reaches more than two beats back only on a bus narrower than 32 lanes
  tb_pcr_pream_bench #(
      .LANES (12),
      .SUFFIX("_lanes12")
  ) u_narrow (
      .start_i  (start_narrow),
      .done_o   (done_narrow),
      .matched_o(matched_narrow),
      .passed_o (passed_narrow),
      .failed_o (failed_narrow)
  );

  initial begin
    start_wide   = 1'b0;
    start_narrow = 1'b0;
    if (!$value$plusargs("TEST=%s", selected_test)) selected_test = "all";

    start_wide = 1'b1;
    wait (done_wide);
    start_narrow = 1'b1;
    wait (done_narrow);

    matched = matched_wide + matched_narrow;
    passed  = passed_wide + passed_narrow;
    failed  = failed_wide + failed_narrow;
    if (matched == 0) begin
      failed++;
      $display("TEST %s FAILED (no such test)", selected_test);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "%0d pream tests failed", failed);
    $finish;
  end
endmodule
