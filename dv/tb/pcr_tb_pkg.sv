package pcr_tb_pkg;

  import pcr_pkg::*;

`ifdef PCR_TB_LANES
  localparam int TB_LANES = `PCR_TB_LANES;
`else
  localparam int TB_LANES = 48;
`endif
  localparam int IN_BITS = TB_LANES * 40;
  localparam int OUT_BITS = TB_LANES * 8;
  localparam int USER_BITS = TB_LANES * 6 + 1;
  localparam int NIBBLE_NONE = -1;
  localparam int PRINT_LIMIT = 20;

  // decode start of the specification: 16-QAM from L + 32 symbols after the first diagonal
  // symbol, and every bit from beat 64 for a static offset within 0.12 Rs of INIT_OFFSET
  localparam int DIAGONAL_SETTLE = 32;
  localparam int EXACT_FROM_BEAT = 64;

  localparam int FORCE_ZERO = 0;
  localparam int FORCE_CORNER = 1;
  localparam int FORCE_RAIL_I = 2;
  localparam int FORCE_OUTER = 3;

  typedef bit [IN_BITS-1:0] in_beat_t;
  typedef bit [OUT_BITS-1:0] out_data_t;
  typedef bit [TB_LANES-1:0] out_keep_t;
  typedef bit [USER_BITS-1:0] out_user_t;

  // reference model
  import "DPI-C" function chandle pcr_model_new(
    int lanes,
    int burst
  );
  import "DPI-C" function void pcr_model_reset(chandle h);
  import "DPI-C" function void pcr_model_beat_in(
    chandle h,
    longint edge_number,
    input in_beat_t tdata
  );
  import "DPI-C" function int pcr_model_apb_write(
    chandle h,
    longint edge_number,
    int addr,
    int data,
    int strb
  );
  import "DPI-C" function int pcr_model_apb_read(
    chandle h,
    longint edge_number,
    int addr,
    output int data
  );
  import "DPI-C" function int pcr_model_beat_out(
    chandle h,
    output out_data_t tdata,
    output out_keep_t tkeep,
    output out_user_t tuser,
    output int tlast,
    output longint edge_number
  );
  import "DPI-C" function int pcr_model_latency(chandle h);
  import "DPI-C" function int pcr_model_irq(
    chandle h,
    longint edge_number
  );

  // channel model
  import "DPI-C" function chandle pcr_channel_new(
    int lanes,
    int seed
  );
  import "DPI-C" function void pcr_channel_free(chandle h);
  import "DPI-C" function void pcr_channel_set_modulation(
    chandle h,
    int qpsk
  );
  import "DPI-C" function void pcr_channel_set_scale(
    chandle h,
    real lsb_per_unit
  );
  import "DPI-C" function void pcr_channel_set_ring_weights(
    chandle h,
    int inner,
    int middle_plus,
    int middle_minus,
    int outer
  );
  import "DPI-C" function void pcr_channel_set_ring_pattern(
    chandle h,
    int length,
    int pattern
  );
  import "DPI-C" function void pcr_channel_set_spoil(
    chandle h,
    int enable
  );
  import "DPI-C" function void pcr_channel_set_pol_gain(
    chandle h,
    real gain0,
    real gain1
  );
  import "DPI-C" function void pcr_channel_set_noise(
    chandle h,
    int enable,
    real esn0_db
  );
  import "DPI-C" function void pcr_channel_set_phase(
    chandle h,
    real phase0_deg,
    real phase1_deg,
    real linewidth_ts
  );
  import "DPI-C" function void pcr_channel_set_frequency(
    chandle h,
    real offset_rs,
    real chirp_hz_per_s
  );
  import "DPI-C" function void pcr_channel_set_skew(
    chandle h,
    int skew0,
    int skew1
  );
  import "DPI-C" function void pcr_channel_force(
    chandle h,
    int pol,
    int lane,
    int kind
  );
  import "DPI-C" function void pcr_channel_beat(
    chandle h,
    output in_beat_t tdata
  );
  import "DPI-C" function int pcr_channel_sent(
    chandle h,
    int pol,
    int lane
  );
  import "DPI-C" function int pcr_channel_cartesian(
    chandle h,
    int pol,
    int lane
  );
  import "DPI-C" function real pcr_channel_frequency_rs(chandle h);

  // offset in Rs as an INIT_OFFSET value
  function automatic int offset_code(real offset_rs);
    real scaled;
    longint code;
    scaled = offset_rs * 16777216.0;
    code   = longint'(scaled);
    return int'(code) & 32'h00FF_FFFF;
  endfunction

  function automatic int signed_iq(bit [9:0] value);
    return value[9] ? int'(value) - 1024 : int'(value);
  endfunction

  function automatic real wrap_rs(real value);
    real result;
    result = value;
    while (result >= 0.5) result -= 1.0;
    while (result < -0.5) result += 1.0;
    return result;
  endfunction

  // xorshift, so both simulators draw the same stimulus
  class pcr_random;
    bit [31:0] state;

    function new(int seed);
      state = 32'h9E37_79B9 ^ seed;
      if (state == 0) state = 32'h1234_5678;
      void'(next());
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int below(int n);
      if (n <= 1) return 0;
      return int'(next() % n);
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction

    function real uniform(real low, real high);
      return low + (high - low) * (real'(next()) / 4294967296.0);
    endfunction
  endclass

  // channel data of one driven beat
  class pcr_beat_info;
    int sent[2][TB_LANES];
    int cartesian[2][TB_LANES];
  endclass

  // input beat as sampled at the ports
  class pcr_input;
    pcr_beat_info info;
    bit zero[2][TB_LANES];
    bit [19:0] sample[2][TB_LANES];
    int zero_count;
    int sat_count;
  endclass

  class pcr_expected;
    longint edge_number;
    out_data_t tdata;
    out_keep_t tkeep;
    out_user_t tuser;
    int tlast;
    int run_beat;
    int decode_mode;
    int sent[2][TB_LANES];
    int cartesian[2][TB_LANES];
    bit rel_zero[2][TB_LANES];
    bit rel_sat[2][TB_LANES];
    int source[2][TB_LANES];
  endclass

  class pcr_scoreboard;
    virtual pcr_tb_if vif;
    chandle model;

    longint edge_count;
    bit in_reset;
    bit verbose;
    int errors;

    pcr_expected expected[$];
    pcr_beat_info driven[longint];
    pcr_input inputs[longint];

    // run bookkeeping from the start marker on
    int run_beat;
    int run_delay[2];
    int armed_delay[2];

    // 16-QAM decodes from the first diagonal symbol plus L + 32 on
    bit armed_qpsk;
    int armed_length = 8;
    bit run_qpsk;
    int run_length;
    int first_diagonal[2];
    int rx_sent[2][$];
    int rx_cartesian[2][$];
    bit rx_zero[2][$];
    bit rx_sat[2][$];
    bit [19:0] rx_sample[2][$];

    // decode checks: 0 off, 1 exact, 2 counted for error rates, optionally without the symbols
    // that are saturated themselves
    int decode_mode;
    bit skip_saturated;
    int decode_from_beat;
    int symbols_compared;
    int symbol_errors;
    int ring_errors;
    int cartesian_errors;
    int cartesian_ring_errors;

    // counts of checks
    int beats_checked;
    int nibbles_checked;
    int rel_zero_checked;
    int rel_sat_checked;
    int apb_checked;
    int expected_total;

    // edges of valid, accepted and first beats
    longint valid_edges[$];
    longint accepted_edges[$];
    longint start_edges[$];

    // counter timing: a beat accepted at t is counted from edge t + 3, a read at E holds the
    // state after E - 2, and a clear at W discards the increment of that clock
    typedef struct {
      longint edge_number;
      longint sat;
      longint zero;
    } count_entry_t;
    count_entry_t counter_log[$];
    longint clear_edge[3];
    int counter_checked;
    int idle_checked;

    // independent tallies of accepted beats
    longint accepted_beats;
    longint accepted_sat;
    longint accepted_zero;

    // stream capture for run-to-run comparison
    bit capture;
    out_data_t captured_data[$];
    out_user_t captured_user[$];

    // apb monitor, the lock lets a background reader share the bus with the test
    bit apb_busy;
    int access_clocks;
    int irq_expected;
    bit apb_write;
    bit [11:0] apb_addr;
    bit [31:0] apb_wdata;
    bit [3:0] apb_strb;
    bit apb_done;
    bit [31:0] apb_rdata;
    bit apb_err;
    bit [31:0] model_rdata;
    bit model_err;

    // latency and drain length of the specification, as the model has them
    int latency;
    int drain_clocks;

    function new(virtual pcr_tb_if vif);
      this.vif = vif;
      verbose = $test$plusargs("VERBOSE");
      model = pcr_model_new(TB_LANES, 0);
      if (model == null) $fatal(1, "reference model did not start");
      latency = pcr_model_latency(model);
      drain_clocks = latency + 2;
    endfunction

    function void error(string message);
      errors++;
      if (errors <= PRINT_LIMIT) $display("ERROR edge %0d: %s", edge_count, message);
      else if (errors == PRINT_LIMIT + 1) $display("ERROR further errors not printed");
    endfunction

    function void note(string message);
      $display("edge %0d: %s", edge_count, message);
    endfunction

    // called once per rising edge, before any register of the design updates
    function void tick();
      edge_count++;
      drain_model();
      if (driven.exists(edge_count) && vif.s_tvalid !== 1'b1) driven.delete(edge_count);

      if (vif.rst_n !== 1'b1) begin
        if (vif.m_tvalid !== 1'b0) error("m_tvalid not low in reset");
        else check_idle_bus();
        if (vif.pready !== 1'b0) error("pready not low in reset");
        if (vif.irq !== 1'b0) error("irq not low in reset");
        if (!in_reset) begin
          pcr_model_reset(model);
          expected.delete();
          inputs.delete();
          counter_log.delete();
          clear_edge = '{default: 0};
          in_reset   = 1;
        end
        access_clocks = 0;
        irq_expected  = 0;
        return;
      end
      in_reset = 0;

      if (vif.irq !== 1'(irq_expected))
        error($sformatf("irq %b, model %0d", vif.irq, irq_expected));
      check_output();

      if (vif.s_tvalid === 1'b1) begin
        pcr_model_beat_in(model, edge_count, vif.s_tdata);
        record_input();
      end else if (vif.s_tvalid !== 1'b0) begin
        error("s_tvalid unknown");
      end
      if (driven.exists(edge_count)) driven.delete(edge_count);

      monitor_apb();
      irq_expected = pcr_model_irq(model, edge_count);
      drain_model();
    endfunction

    function void record_input();
      pcr_input in_beat = new();
      in_beat.info = driven.exists(edge_count) ? driven[edge_count] : null;
      for (int pol = 0; pol < 2; pol++) begin
        for (int lane = 0; lane < TB_LANES; lane++) begin
          bit [9:0] i_value = vif.s_tdata[(pol*TB_LANES+lane)*20+:10];
          bit [9:0] q_value = vif.s_tdata[(pol*TB_LANES+lane)*20+10+:10];
          in_beat.zero[pol][lane]   = (i_value == 0) && (q_value == 0);
          in_beat.sample[pol][lane] = {q_value, i_value};
          if (in_beat.zero[pol][lane]) in_beat.zero_count++;
          if (i_value == 10'h200 || i_value == 10'h1FF || q_value == 10'h200 || q_value == 10'h1FF)
            in_beat.sat_count++;
        end
      end
      inputs[edge_count] = in_beat;
      valid_edges.push_back(edge_count);
    endfunction

    function void drain_model();
      out_data_t data;
      out_keep_t keep;
      out_user_t user;
      int last;
      longint out_edge;
      while (pcr_model_beat_out(
          model, data, keep, user, last, out_edge
      ) != 0) begin
        pcr_expected beat = new();
        beat.edge_number = out_edge;
        beat.tdata = data;
        beat.tkeep = keep;
        beat.tuser = user;
        beat.tlast = last;
        annotate(beat);
        expected.push_back(beat);
        expected_total++;
      end
    endfunction

    // attach the channel's sent symbols and the zero-reliability rule to an expected beat
    function void annotate(pcr_expected beat);
      longint in_edge = beat.edge_number - longint'(latency);
      pcr_input in_beat;
      longint stale[$];

      if (!inputs.exists(in_edge)) begin
        error($sformatf(
              "model output for edge %0d has no input beat at edge %0d", beat.edge_number, in_edge
              ));
        in_beat = new();
      end else begin
        in_beat = inputs[in_edge];
      end
      foreach (inputs[key]) if (key <= in_edge) stale.push_back(key);
      foreach (stale[index]) inputs.delete(stale[index]);

      accepted_beats++;
      counter_log.push_back('{in_edge, longint'(in_beat.sat_count), longint'(in_beat.zero_count)});
      accepted_edges.push_back(in_edge);
      if (beat.tuser[USER_BITS-1]) start_edges.push_back(in_edge);
      accepted_sat += longint'(in_beat.sat_count);
      accepted_zero += longint'(in_beat.zero_count);

      if (beat.tuser[USER_BITS-1]) begin
        run_beat = 0;
        run_delay = armed_delay;
        run_qpsk = armed_qpsk;
        run_length = armed_length;
        first_diagonal = '{-1, -1};
        for (int pol = 0; pol < 2; pol++) begin
          rx_sent[pol].delete();
          rx_cartesian[pol].delete();
          rx_zero[pol].delete();
          rx_sat[pol].delete();
          rx_sample[pol].delete();
        end
      end else begin
        run_beat++;
      end
      beat.run_beat = run_beat;
      beat.decode_mode = decode_mode;

      for (int pol = 0; pol < 2; pol++) begin
        for (int lane = 0; lane < TB_LANES; lane++) begin
          rx_sent[pol].push_back(in_beat.info != null ? in_beat.info.sent[pol][lane] : NIBBLE_NONE);
          if (first_diagonal[pol] < 0 && in_beat.info != null && !in_beat.zero[pol][lane] &&
              !saturated(in_beat.sample[pol][lane]) &&
              in_beat.info.sent[pol][lane][3] == in_beat.info.sent[pol][lane][2]) begin
            first_diagonal[pol] = rx_sent[pol].size() - 1;
          end
          rx_cartesian[pol].push_back(
              in_beat.info != null ? in_beat.info.cartesian[pol][lane] : NIBBLE_NONE);
          rx_zero[pol].push_back(in_beat.zero[pol][lane]);
          rx_sat[pol].push_back(saturated(in_beat.sample[pol][lane]));
          rx_sample[pol].push_back(in_beat.sample[pol][lane]);
        end
      end

      for (int pol = 0; pol < 2; pol++) begin
        for (int lane = 0; lane < TB_LANES; lane++) begin
          int symbol = run_beat * TB_LANES + lane;
          int source = symbol - run_delay[pol];
          bit zero_here = (source < 0) ? 1'b1 : rx_zero[pol][source];
          bit zero_before = (symbol == 0 || source < 1) ? 1'b1 : rx_zero[pol][source-1];
          beat.rel_zero[pol][lane] = zero_here || zero_before;
          beat.rel_sat[pol][lane]  = (source >= 0) ? rx_sat[pol][source] : 1'b0;
          beat.source[pol][lane]   = source;
          if (source >= 1 && run_beat >= decode_from_beat &&
              !(skip_saturated && rx_sat[pol][source]) &&
              (run_qpsk || (first_diagonal[pol] >= 0 &&
                            source >= first_diagonal[pol] + run_length + DIAGONAL_SETTLE))) begin
            beat.sent[pol][lane] = rx_sent[pol][source];
            beat.cartesian[pol][lane] = rx_cartesian[pol][source];
          end else begin
            beat.sent[pol][lane] = NIBBLE_NONE;
            beat.cartesian[pol][lane] = NIBBLE_NONE;
          end
        end
      end
    endfunction

    function bit saturated(bit [19:0] sample);
      return sample[9:0] == 10'h200 || sample[9:0] == 10'h1FF || sample[19:10] == 10'h200 ||
          sample[19:10] == 10'h1FF;
    endfunction

    function void check_output();
      pcr_expected beat;
      while (expected.size() > 0 && expected[0].edge_number < edge_count) begin
        beat = expected.pop_front();
        error($sformatf("expected output beat for edge %0d did not appear", beat.edge_number));
      end
      if (expected.size() > 0 && expected[0].edge_number == edge_count) begin
        beat = expected.pop_front();
        if (vif.m_tvalid !== 1'b1) error("m_tvalid low where an output beat is expected");
        else compare(beat);
      end else if (vif.m_tvalid !== 1'b0) begin
        error($sformatf("unexpected m_tvalid %b", vif.m_tvalid));
      end else begin
        check_idle_bus();
      end
    endfunction

    // the output bus is zero between beats
    function void check_idle_bus();
      idle_checked++;
      if (vif.m_tdata !== '0 || vif.m_tkeep !== '0 || vif.m_tuser !== '0 || vif.m_tlast !== 1'b0)
        error("output bus not zero while m_tvalid is low");
    endfunction

    function void compare(pcr_expected beat);
      out_data_t data = vif.m_tdata;
      out_user_t user = vif.m_tuser;
      beats_checked++;

      if ($isunknown(
              vif.m_tdata
          ) || $isunknown(
              vif.m_tuser
          ) || $isunknown(
              vif.m_tkeep
          ) || $isunknown(
              vif.m_tlast
          ))
        error("unknown bits on a valid output beat");

      if (data != beat.tdata) begin
        for (int lane = 0; lane < TB_LANES; lane++) begin
          if (data[8*lane+:8] != beat.tdata[8*lane+:8]) begin
            error($sformatf(
                  "run beat %0d lane %0d tdata %02h, model %02h",
                  beat.run_beat,
                  lane,
                  data[8*lane+:8],
                  beat.tdata[8*lane+:8]
                  ));
            break;
          end
        end
      end
      if (user != beat.tuser) begin
        if (user[USER_BITS-1] != beat.tuser[USER_BITS-1])
          error($sformatf(
                "run beat %0d start marker %b, model %b",
                beat.run_beat,
                user[USER_BITS-1],
                beat.tuser[USER_BITS-1]
                ));
        for (int index = 0; index < 2 * TB_LANES; index++) begin
          if (user[3*index+:3] != beat.tuser[3*index+:3]) begin
            error($sformatf(
                  "run beat %0d lane %0d pol %0d reliability %0d, model %0d",
                  beat.run_beat,
                  index / 2,
                  index % 2,
                  user[3*index+:3],
                  beat.tuser[3*index+:3]
                  ));
            break;
          end
        end
      end
      if (vif.m_tkeep != beat.tkeep) error("m_tkeep differs from the model");
      if (int'(vif.m_tlast) != beat.tlast) error("m_tlast differs from the model");

      // rules of the continuous build
      if (vif.m_tkeep != '1) error("m_tkeep not all ones");
      if (vif.m_tlast !== 1'b0) error("m_tlast set");
      for (int pol = 0; pol < 2; pol++) begin
        for (int lane = 0; lane < TB_LANES; lane++) begin
          if (beat.rel_zero[pol][lane]) begin
            rel_zero_checked++;
            if (user[3*(2*lane+pol)+:3] != 0)
              error($sformatf(
                    "run beat %0d lane %0d pol %0d reliability %0d after zero magnitude",
                    beat.run_beat,
                    lane,
                    pol,
                    user[3*(2*lane+pol)+:3]
                    ));
          end
          if (beat.rel_sat[pol][lane]) begin
            rel_sat_checked++;
            if (user[3*(2*lane+pol)+:3] != 0)
              error($sformatf(
                    "run beat %0d lane %0d pol %0d reliability %0d on a saturated symbol",
                    beat.run_beat,
                    lane,
                    pol,
                    user[3*(2*lane+pol)+:3]
                    ));
          end
        end
      end

      if (beat.decode_mode != 0) check_decode(beat, data);

      if (capture) begin
        captured_data.push_back(data);
        captured_user.push_back(user);
      end
    endfunction

    function void check_decode(pcr_expected beat, out_data_t data);
      for (int pol = 0; pol < 2; pol++) begin
        for (int lane = 0; lane < TB_LANES; lane++) begin
          int sent = beat.sent[pol][lane];
          int seen = int'(data[8*lane+4*pol+:4]);
          if (sent == NIBBLE_NONE) continue;
          nibbles_checked++;
          if (beat.decode_mode == 1) begin
            if (seen != sent) begin
              error($sformatf(
                    "run beat %0d lane %0d pol %0d decoded %x, sent %x",
                    beat.run_beat,
                    lane,
                    pol,
                    seen,
                    sent
                    ));
              if (errors <= 3) show_history(pol, beat.source[pol][lane]);
            end
          end else begin
            symbols_compared++;
            if (seen != sent) symbol_errors++;
            if (seen[3:2] != sent[3:2]) ring_errors++;
            if (beat.cartesian[pol][lane] != sent) cartesian_errors++;
            if (beat.cartesian[pol][lane] >> 2 != sent >> 2) cartesian_ring_errors++;
          end
        end
      end
    endfunction

    // input samples and sent nibbles ahead of a decode error
    function void show_history(int pol, int source);
      string line = "";
      int history_length = 10;
      void'($value$plusargs("HISTORY=%d", history_length));
      for (int index = source - history_length + 1; index <= source; index++) begin
        if (index < 0) continue;
        line = {
          line,
          $sformatf(
              " [%0d] I %0d Q %0d sent %0d",
              index,
              signed_iq(
                  rx_sample[pol][index][9:0]
              ),
              signed_iq(
                  rx_sample[pol][index][19:10]
              ),
              rx_sent[pol][index]
          )
        };
      end
      $display("  pol %0d history:%s", pol, line);
    endfunction

    function void monitor_apb();
      if (vif.pready !== 1'b1) begin
        if (vif.prdata !== '0) error("prdata not zero while pready is low");
        if (vif.pslverr !== 1'b0) error("pslverr not zero while pready is low");
      end
      if (vif.psel === 1'b1 && vif.penable === 1'b0) begin
        if (access_clocks != 0) error("setup phase inside an access");
        access_clocks = 0;
        apb_write = vif.pwrite;
        apb_addr = vif.paddr;
        apb_wdata = vif.pwdata;
        apb_strb = vif.pstrb;
      end else if (vif.psel === 1'b1 && vif.penable === 1'b1) begin
        access_clocks++;
        if (vif.pwrite !== apb_write || vif.paddr !== apb_addr)
          error("apb control changed during the access");
        if (access_clocks == 1 && vif.pready !== 1'b0)
          error("pready high in the first clock of the access phase");
        if (access_clocks == 2 && vif.pready !== 1'b1)
          error("pready low in the second clock of the access phase");
        if (vif.pready === 1'b1) begin
          int data = 0;
          int err;
          if (apb_write) begin
            err = pcr_model_apb_write(model, edge_count, int'(apb_addr), int'(apb_wdata),
                                      int'(apb_strb));
          end else begin
            err = pcr_model_apb_read(model, edge_count, int'(apb_addr), data);
          end
          model_rdata = data;
          model_err = err[0];
          apb_rdata = vif.prdata;
          apb_err = vif.pslverr;
          apb_checked++;
          if (vif.pslverr !== model_err)
            error($sformatf(
                  "%s 0x%03h pslverr %b, model %b",
                  apb_write ? "write" : "read",
                  apb_addr,
                  vif.pslverr,
                  model_err
                  ));
          if (!apb_write && vif.prdata !== model_rdata)
            error($sformatf(
                  "read 0x%03h returned 0x%08h, model 0x%08h", apb_addr, vif.prdata, model_rdata));
          check_counter(apb_write, apb_addr, apb_strb, vif.prdata);
          if (verbose)
            note($sformatf(
                 "%s 0x%03h data 0x%08h pslverr %b",
                 apb_write ? "write" : "read",
                 apb_addr,
                 apb_write ? apb_wdata : vif.prdata,
                 vif.pslverr
                 ));
          access_clocks = 0;
          apb_done = 1;
        end
      end else begin
        if (access_clocks != 0) error("apb access abandoned before completion");
        access_clocks = 0;
      end
    endfunction

    function void check_counter(bit write, bit [11:0] addr, bit [3:0] strb, bit [31:0] seen);
      int index;
      longint total = 0;
      case (addr)
        ADDR_BEAT_COUNT: index = 0;
        ADDR_SAT_COUNT: index = 1;
        ADDR_ZERO_COUNT: index = 2;
        default: return;
      endcase
      if (write) begin
        clear_edge[index] = edge_count;
        return;
      end
      foreach (counter_log[entry]) begin
        longint accepted = counter_log[entry].edge_number;
        if (accepted + 3 <= edge_count - 2 && accepted + 3 > clear_edge[index])
          total += (index == 0) ? 1 : (index == 1) ? counter_log[entry].sat : counter_log[entry].zero;
      end
      counter_checked++;
      if (seen != 32'(total))
        error($sformatf("read 0x%03h returned %0d, %0d counted by the testbench", addr, seen, total
              ));
    endfunction

    function void reset_decode_counts();
      symbols_compared = 0;
      symbol_errors = 0;
      ring_errors = 0;
      cartesian_errors = 0;
      cartesian_ring_errors = 0;
    endfunction
  endclass

  class pcr_apb_driver;
    virtual pcr_tb_if vif;
    pcr_scoreboard scoreboard;
    pcr_random random;
    int max_gap;

    function new(virtual pcr_tb_if vif, pcr_scoreboard scoreboard, pcr_random random);
      this.vif = vif;
      this.scoreboard = scoreboard;
      this.random = random;
      max_gap = 3;
    endfunction

    function void idle();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 0;
      vif.pwdata = 0;
      vif.pstrb = 0;
      vif.pprot = 0;
    endfunction

    // called at a falling edge, returns at a falling edge
    task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                 output bit [31:0] rdata, output bit err, input bit no_gap = 0);
      int waited;
      while (scoreboard.apb_busy) @(negedge vif.clk);
      scoreboard.apb_busy = 1;
      if (!no_gap) repeat (random.range(0, max_gap)) @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : random.next();
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = 3'(random.next());
      @(negedge vif.clk);
      scoreboard.apb_done = 0;
      vif.penable = 1;
      waited = 0;
      do begin
        @(negedge vif.clk);
        waited++;
      end while (!scoreboard.apb_done && waited < 16);
      if (!scoreboard.apb_done)
        scoreboard.error($sformatf("apb access to 0x%03h never completed", addr));
      rdata = scoreboard.apb_rdata;
      err   = scoreboard.apb_err;
      idle();
      scoreboard.apb_busy = 0;
    endtask
  endclass

  class pcr_stream_driver;
    virtual pcr_tb_if vif;
    pcr_scoreboard scoreboard;
    pcr_random random;

    function new(virtual pcr_tb_if vif, pcr_scoreboard scoreboard, pcr_random random);
      this.vif = vif;
      this.scoreboard = scoreboard;
      this.random = random;
    endfunction

    function void idle();
      vif.s_tvalid = 0;
      vif.s_tdata  = '0;
    endfunction

    function in_beat_t junk();
      in_beat_t value;
      for (int word = 0; word < IN_BITS / 32; word++) value[32*word+:32] = random.next();
      return value;
    endfunction

    // drive one valid beat at the next rising edge, called at a falling edge
    function void drive(chandle channel);
      in_beat_t data;
      pcr_beat_info info = new();
      pcr_channel_beat(channel, data);
      for (int pol = 0; pol < 2; pol++) begin
        for (int lane = 0; lane < TB_LANES; lane++) begin
          info.sent[pol][lane] = pcr_channel_sent(channel, pol, lane);
          info.cartesian[pol][lane] = pcr_channel_cartesian(channel, pol, lane);
        end
      end
      scoreboard.driven[scoreboard.edge_count+1] = info;
      vif.s_tvalid = 1;
      vif.s_tdata = data;
    endfunction

    function void bubble();
      vif.s_tvalid = 0;
      vif.s_tdata  = junk();
    endfunction

    task send(chandle channel, int beats, int bubble_percent = 0, int max_run = 4);
      for (int beat = 0; beat < beats; beat++) begin
        if (bubble_percent > 0 && random.chance(bubble_percent)) begin
          repeat (random.range(
              1, max_run
          )) begin
            bubble();
            @(negedge vif.clk);
          end
        end
        drive(channel);
        @(negedge vif.clk);
      end
      idle();
    endtask
  endclass

  class pcr_env;
    virtual pcr_tb_if vif;
    pcr_random random;
    pcr_scoreboard scoreboard;
    pcr_apb_driver apb;
    pcr_stream_driver stream;
    chandle channel;
    string test_name;
    longint timeout_clocks;

    bit [31:0] ctrl;
    bit [31:0] align;
    bit [31:0] gain;
    bit [31:0] init_offset;

    // reads at random points of the traffic, with a generator of their own so that the test's
    // stimulus does not depend on them
    pcr_random snoop_random;
    pcr_apb_driver snoop_apb;
    bit snooping;
    bit snoop_running;
    bit [11:0] snoop_addresses[$];
    int snoop_order[$];
    int snoop_reads[int];
    int snoop_total;

    function new(virtual pcr_tb_if vif, string test_name, int seed);
      this.vif = vif;
      this.test_name = test_name;
      random = new(seed);
      snoop_random = new(seed ^ 32'h5A0F_3C96);
      scoreboard = new(vif);
      apb = new(vif, scoreboard, random);
      stream = new(vif, scoreboard, random);
      snoop_addresses = '{
          ADDR_ID,
          ADDR_BUILD,
          ADDR_CTRL,
          ADDR_ALIGN,
          ADDR_GAIN,
          ADDR_INIT_OFFSET,
          ADDR_STATUS,
          ADDR_W_EST,
          ADDR_BEAT_COUNT,
          ADDR_SAT_COUNT,
          ADDR_ZERO_COUNT
      };
      ctrl = CTRL_RESET;
      align = 0;
      gain = GAIN_RESET;
      init_offset = 0;
      timeout_clocks = 400000;
    endfunction

    // channel
    function void new_channel(int seed, bit qpsk);
      if (channel != null) pcr_channel_free(channel);
      channel = pcr_channel_new(TB_LANES, seed);
      pcr_channel_set_modulation(channel, int'(qpsk));
      pcr_channel_set_scale(channel, qpsk ? 250.0 : 100.0);
    endfunction

    // registers
    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, output bit err);
      bit [31:0] unused;
      apb.access(1, addr, data, strb, unused, err);
    endtask

    task write_ok(bit [11:0] addr, bit [31:0] data);
      bit err;
      write(addr, data, 4'hF, err);
      if (err) scoreboard.error($sformatf("write 0x%03h answered with pslverr", addr));
      case (addr)
        ADDR_CTRL: ctrl = data;
        ADDR_ALIGN: align = data;
        ADDR_GAIN: gain = data;
        ADDR_INIT_OFFSET: init_offset = data;
        default: ;
      endcase
    endtask

    task read(bit [11:0] addr, output bit [31:0] data, output bit err);
      apb.access(0, addr, 0, 0, data, err);
    endtask

    task read_ok(bit [11:0] addr, output bit [31:0] data);
      bit err;
      read(addr, data, err);
      if (err) scoreboard.error($sformatf("read 0x%03h answered with pslverr", addr));
    endtask

    task configure(bit qpsk, int lsel, bit bypass, int delay0, int delay1, bit [31:0] gains,
                   real offset_rs);
      write_ok(ADDR_ALIGN, {18'd0, 6'(delay1), 2'd0, 6'(delay0)});
      write_ok(ADDR_GAIN, gains);
      write_ok(ADDR_INIT_OFFSET, offset_code(offset_rs));
      write_ok(ADDR_CTRL, {27'd0, bypass, 2'(lsel), qpsk, 1'b0});
    endtask

    function int effective_delay(int value);
      return value > int'(MAX_ALIGN) ? int'(MAX_ALIGN) : value;
    endfunction

    // the delays of the register at activation apply to the run
    function void arm();
      scoreboard.armed_delay[0] = effective_delay(int'(align[5:0]));
      scoreboard.armed_delay[1] = effective_delay(int'(align[13:8]));
      scoreboard.armed_qpsk = ctrl[1];
      scoreboard.armed_length = 1 << ctrl[3:2];
    endfunction

    task start_run();
      arm();
      write_ok(ADDR_CTRL, ctrl | 32'h1);
    endtask

    task stop_run();
      write_ok(ADDR_CTRL, ctrl & ~32'h1);
      repeat (scoreboard.drain_clocks + 2) @(negedge vif.clk);
    endtask

    task clocks(int count);
      repeat (count) @(negedge vif.clk);
    endtask

    // every address in turn, in a new random order each round, until snooping drops
    task snoop();
      bit [31:0] data;
      bit err;
      if (snoop_apb == null) snoop_apb = new(vif, scoreboard, snoop_random);
      while (snooping) begin
        int gap = snoop_random.chance(60) ? 0 : snoop_random.range(1, 5);
        while (snooping && gap > 0) begin
          @(negedge vif.clk);
          gap--;
        end
        if (!snooping) break;
        if (vif.rst_n !== 1'b1) begin
          @(negedge vif.clk);
          continue;
        end
        if (snoop_order.size() == 0) begin
          foreach (snoop_addresses[index]) snoop_order.push_back(index);
          for (int index = snoop_order.size() - 1; index > 0; index--) begin
            int other = snoop_random.below(index + 1);
            int kept = snoop_order[index];
            snoop_order[index] = snoop_order[other];
            snoop_order[other] = kept;
          end
        end
        begin
          int pick = snoop_order.pop_front();
          snoop_apb.access(0, snoop_addresses[pick], 0, 0, data, err, 1);
          if (snoop_reads.exists(pick)) snoop_reads[pick]++;
          else snoop_reads[pick] = 1;
          snoop_total++;
        end
      end
    endtask

    task start_snoop();
      if (snoop_running) return;
      snooping = 1;
      snoop_running = 1;
      fork
        begin
          snoop();
          snoop_running = 0;
        end
      join_none
    endtask

    task stop_snoop();
      snooping = 0;
      while (snoop_running) @(negedge vif.clk);
    endtask

    // a stream of beats with register reads at random points until its output has left
    task send_snooped(chandle channel, int beats, int bubble_percent = 0, int max_run = 4);
      start_snoop();
      stream.send(channel, beats, bubble_percent, max_run);
      wait_quiet();
      stop_snoop();
    endtask

    // enough reads during traffic, and every address among them once there were enough for a
    // whole round
    function void require_snooped(int min_reads);
      if (snoop_total < min_reads)
        scoreboard.error($sformatf(
                         "%0d register reads during traffic, %0d needed", snoop_total, min_reads));
      if (snoop_total < snoop_addresses.size()) return;
      foreach (snoop_addresses[index])
      if (!snoop_reads.exists(index))
        scoreboard.error($sformatf(
                         "register 0x%03h never read during traffic", snoop_addresses[index]));
    endfunction

    // cycle watchdog for beats still owed by the design
    task wait_quiet();
      int waited = 0;
      while ((scoreboard.expected.size() > 0) && waited < scoreboard.latency + 64) begin
        @(negedge vif.clk);
        waited++;
      end
      if (scoreboard.expected.size() > 0)
        scoreboard.error($sformatf("%0d expected beats never appeared", scoreboard.expected.size()
                         ));
      repeat (4) @(negedge vif.clk);
    endtask

    task reset(int clocks_low = 4);
      @(negedge vif.clk);
      vif.rst_n = 0;
      repeat (clocks_low) @(negedge vif.clk);
      vif.rst_n = 1;
    endtask

    function void require(bit condition, string message);
      if (!condition) scoreboard.error(message);
    endfunction
  endclass

  class pcr_test;
    pcr_env env;
    int seed;
    int min_beats;
    int min_nibbles;
    bit snoop_required;

    function new(pcr_env env, int seed);
      this.env = env;
      this.seed = seed;
      min_beats = 1;
      min_nibbles = 0;
    endfunction

    virtual task body();
    endtask

    // exact decode of a noise-free run from a settle beat on
    task exact_run(bit qpsk, int lsel, real init_rs, real offset_rs, int beats, int settle,
                   int channel_seed, real phase0 = 20.0, real phase1 = -35.0,
                   int bubble_percent = 0);
      env.new_channel(channel_seed, qpsk);
      pcr_channel_set_phase(env.channel, phase0, phase1, 0.0);
      pcr_channel_set_frequency(env.channel, offset_rs, 0.0);
      env.configure(qpsk, lsel, 0, 0, 0, GAIN_RESET, init_rs);
      env.scoreboard.decode_mode = 1;
      env.scoreboard.decode_from_beat = settle;
      env.start_run();
      env.send_snooped(env.channel, beats, bubble_percent);
      env.wait_quiet();
      env.stop_run();
    endtask

    // noise-free run whose rings are equally likely for a lead-in and then follow the weights
    task mix_run(bit qpsk, int lsel, real init_rs, real offset_rs, int lead, int beats, int settle,
                 int inner, int middle_plus, int middle_minus, int outer, int channel_seed,
                 real phase0, real phase1);
      env.new_channel(channel_seed, qpsk);
      pcr_channel_set_phase(env.channel, phase0, phase1, 0.0);
      pcr_channel_set_frequency(env.channel, offset_rs, 0.0);
      env.configure(qpsk, lsel, 0, 0, 0, GAIN_RESET, init_rs);
      env.scoreboard.decode_mode = 1;
      env.scoreboard.decode_from_beat = settle;
      env.start_run();
      env.start_snoop();
      env.stream.send(env.channel, lead);
      pcr_channel_set_ring_weights(env.channel, inner, middle_plus, middle_minus, outer);
      env.stream.send(env.channel, beats - lead);
      env.wait_quiet();
      env.stop_snoop();
      env.stop_run();
    endtask

    // the last beat of a run is at the disable edge, the next run starts after the drain
    function void check_handover(longint disable_edge, longint next_start);
      pcr_scoreboard sb = env.scoreboard;
      longint earliest = disable_edge + longint'(sb.latency) + 3;
      longint last_valid = -1;
      longint first_valid = -1;
      longint last_accepted = -1;
      foreach (sb.valid_edges[index]) begin
        longint valid_edge = sb.valid_edges[index];
        if (valid_edge <= disable_edge) last_valid = valid_edge;
        if (valid_edge >= earliest && first_valid < 0) first_valid = valid_edge;
      end
      foreach (sb.accepted_edges[index])
      if (sb.accepted_edges[index] < next_start) last_accepted = sb.accepted_edges[index];
      env.require(last_accepted == last_valid, $sformatf(
                  "last beat of a run at edge %0d, disable at %0d, last valid beat %0d",
                  last_accepted,
                  disable_edge,
                  last_valid
                  ));
      env.require(next_start == first_valid, $sformatf(
                  "next run starts at edge %0d, first valid beat after the drain at %0d",
                  next_start,
                  first_valid
                  ));
    endfunction

    function void summary();
      pcr_scoreboard sb = env.scoreboard;
      $display(
          "checks: %0d beats, %0d nibbles, %0d zero reliabilities, %0d saturated reliabilities, %0d apb accesses, %0d counter reads",
          sb.beats_checked, sb.nibbles_checked, sb.rel_zero_checked, sb.rel_sat_checked,
          sb.apb_checked, sb.counter_checked);
      if (sb.beats_checked < min_beats)
        sb.error($sformatf("only %0d output beats compared, %0d needed", sb.beats_checked, min_beats
                 ));
      // the figures are written for 48 lanes and shrink with a smaller netlist
      if (sb.nibbles_checked < min_nibbles * TB_LANES / 48)
        sb.error($sformatf("only %0d decoded nibbles compared, %0d needed", sb.nibbles_checked,
                           min_nibbles * TB_LANES / 48));
      if (sb.expected.size() != 0)
        sb.error($sformatf("%0d expected beats left over", sb.expected.size()));
      if (snoop_required || env.snoop_total > 0) begin
        $display("register reads during traffic: %0d", env.snoop_total);
        env.require_snooped(snoop_required ? env.snoop_addresses.size() : 0);
      end
    endfunction
  endclass

  // register reset values, masks, strobes and errors
  class test_reg_reset extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats = 20;
    endfunction

    task expect_read(bit [11:0] addr, bit [31:0] value, string what);
      bit [31:0] data;
      bit err;
      env.read(addr, data, err);
      env.require(!err, $sformatf("%s: read 0x%03h gave pslverr", what, addr));
      env.require(data == value, $sformatf(
                  "%s: read 0x%03h gave 0x%08h, expected 0x%08h", what, addr, data, value));
    endtask

    task expect_error(bit [11:0] addr);
      bit [31:0] data;
      bit err;
      env.read(addr, data, err);
      env.require(err && data == 0, $sformatf("read 0x%03h: pslverr %b data 0x%08h", addr, err, data
                  ));
      env.write(addr, 32'hFFFF_FFFF, 4'hF, err);
      env.require(err, $sformatf("write 0x%03h: no pslverr", addr));
    endtask

    virtual task body();
      bit [31:0] data;
      bit err;
      bit [11:0] unmapped[$];
      bit [31:0] build_value = {16'd0, 8'(TB_LANES), 8'd0};

      // reset values
      expect_read(ADDR_ID, ID_VALUE, "reset");
      expect_read(ADDR_BUILD, build_value, "reset");
      expect_read(ADDR_CTRL, CTRL_RESET, "reset");
      expect_read(ADDR_ALIGN, 0, "reset");
      expect_read(ADDR_GAIN, GAIN_RESET, "reset");
      expect_read(ADDR_INIT_OFFSET, 0, "reset");
      expect_read(ADDR_STATUS, 0, "reset");
      expect_read(ADDR_W_EST, 0, "reset");
      expect_read(ADDR_BEAT_COUNT, 0, "reset");
      expect_read(ADDR_SAT_COUNT, 0, "reset");
      expect_read(ADDR_ZERO_COUNT, 0, "reset");
      expect_read(ADDR_APPLY_GAIN, APPLY_GAIN_RESET_CONT, "reset");

      // writable masks, without the enable bit
      env.write(ADDR_ALIGN, 32'hFFFF_FFFF, 4'hF, err);
      expect_read(ADDR_ALIGN, 32'h0000_3F3F, "mask");
      env.write(ADDR_GAIN, 32'hFFFF_FEFE, 4'hF, err);
      expect_read(ADDR_GAIN, 32'hFFFF_FEFE, "mask");
      env.write(ADDR_APPLY_GAIN, 32'hFFFF_FEFE, 4'hF, err);
      expect_read(ADDR_APPLY_GAIN, 32'hFFF1_FEFE, "mask");
      env.write(ADDR_INIT_OFFSET, 32'hFFFF_FFFF, 4'hF, err);
      expect_read(ADDR_INIT_OFFSET, 32'h00FF_FFFF, "mask");
      env.write(ADDR_CTRL, 32'hFFFF_FFDE, 4'hF, err);
      env.read(ADDR_CTRL, data, err);
      env.require(data[4:1] == 4'hF && data[0] == 0 && data[31:6] == 0, $sformatf(
                  "mask: CTRL read 0x%08h", data));

      // byte strobes
      env.write(ADDR_GAIN, 32'h0000_1010, 4'hF, err);
      env.write(ADDR_GAIN, 32'hA1B2_C3D4, 4'b0101, err);
      expect_read(ADDR_GAIN, 32'h00B2_10D4, "strobe");
      env.write(ADDR_GAIN, 32'h5566_7788, 4'b1000, err);
      expect_read(ADDR_GAIN, 32'h55B2_10D4, "strobe");
      env.write(ADDR_ALIGN, 32'h0000_2A15, 4'b0010, err);
      expect_read(ADDR_ALIGN, 32'h0000_2A3F, "strobe");
      env.write(ADDR_INIT_OFFSET, 32'h0012_3456, 4'b0000, err);
      expect_read(ADDR_INIT_OFFSET, 32'h00FF_FFFF, "empty strobe");

      // errors: unaligned, unmapped, burst build only
      unmapped = '{
          12'h002,
          12'h009,
          12'h013,
          12'h030,
          12'h03C,
          12'h05C,
          12'h06C,
          12'h078,
          12'h094,
          12'h100,
          12'h7FC,
          12'hFFC
      };
      foreach (unmapped[index]) expect_error(unmapped[index]);
      for (int addr = 'h40; addr <= 'h90; addr += 4) begin
        if (addr == 'h5C || addr == 'h6C || addr == 'h78 || addr == 'h7C) continue;
        expect_error(12'(addr));
      end
      expect_read(ADDR_GAIN, 32'h55B2_10D4, "after errors");

      // read-only registers ignore writes
      env.write(ADDR_ID, 32'h0, 4'hF, err);
      env.require(!err, "write to ID gave pslverr");
      env.write(ADDR_BUILD, 32'hFFFF_FFFF, 4'hF, err);
      env.write(ADDR_STATUS, 32'hFFFF_FFFF, 4'hF, err);
      env.write(ADDR_W_EST, 32'h1234_5678, 4'hF, err);
      expect_read(ADDR_ID, ID_VALUE, "read only");
      expect_read(ADDR_BUILD, build_value, "read only");
      expect_read(ADDR_STATUS, 0, "read only");
      expect_read(ADDR_W_EST, 0, "read only");

      // counters count accepted beats and clear on write
      env.new_channel(seed, 0);
      env.configure(0, 0, 0, 0, 0, GAIN_RESET, 0.0);
      env.start_run();
      expect_read(ADDR_STATUS, 32'h1, "active");
      pcr_channel_force(env.channel, 0, 3, FORCE_ZERO);
      pcr_channel_force(env.channel, 1, 7, FORCE_CORNER);
      env.stream.send(env.channel, 24);
      env.wait_quiet();
      env.stop_run();
      expect_read(ADDR_BEAT_COUNT, 32'(env.scoreboard.accepted_beats), "count");
      expect_read(ADDR_SAT_COUNT, 32'(env.scoreboard.accepted_sat), "count");
      expect_read(ADDR_ZERO_COUNT, 32'(env.scoreboard.accepted_zero), "count");
      env.require(env.scoreboard.accepted_beats == 24, "not every beat of the run was accepted");
      env.write(ADDR_BEAT_COUNT, 32'h0, 4'h1, err);
      env.write(ADDR_SAT_COUNT, 32'h0, 4'h1, err);
      env.write(ADDR_ZERO_COUNT, 32'h0, 4'h1, err);
      expect_read(ADDR_BEAT_COUNT, 0, "cleared");
      expect_read(ADDR_SAT_COUNT, 0, "cleared");
      expect_read(ADDR_ZERO_COUNT, 0, "cleared");
      expect_read(ADDR_STATUS, 0, "idle");
    endtask
  endclass

  // noise-free static offsets inside the pull-in range, every L and both modulations
  class test_static_offset extends pcr_test;
    int settle;

    function new(pcr_env env, int seed);
      super.new(env, seed);
      settle = EXACT_FROM_BEAT;
      min_beats = 8 * 160;
      min_nibbles = 8 * 60 * 96;
    endfunction

    virtual task body();
      real init_rs [4] = '{0.0, 0.12, -0.3, 0.45};
      real delta_rs[4] = '{0.0, 0.05, -0.08, 0.1};
      for (bit [1:0] mode = 0; mode < 2; mode++) begin
        bit qpsk = mode[0];
        for (int lsel = 0; lsel < 4; lsel++) begin
          real init_value = init_rs[(lsel+int'(qpsk))%4];
          real offset = wrap_rs(init_value + delta_rs[lsel]);
          env.scoreboard.note($sformatf(
                              "%s L=%0d INIT_OFFSET %f Rs, offset %f Rs",
                              qpsk ? "QPSK" : "16-QAM",
                              1 << lsel,
                              init_value,
                              offset
                              ));
          exact_run(qpsk, lsel, init_value, offset, 160, (delta_rs[lsel] == 0.0) ? 1 : settle,
                    seed + 16 * int'(qpsk) + lsel, 10.0 * lsel, 77.0 - 20.0 * lsel);
        end
      end
    endtask
  endclass

  // offset sweep through the wrap of w near +-Rs/2
  class test_wrap extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 1200;
      min_nibbles = 900 * 96;
    endfunction

    virtual task body();
      int beats = 1200;
      real start_rs = 0.45;
      real end_rs = 0.55;
      real chirp = (end_rs - start_rs) / (beats * TB_LANES) * 28.8e9 * 28.8e9;
      bit [31:0] data;
      int reads = 0;

      env.new_channel(seed, 0);
      pcr_channel_set_phase(env.channel, 5.0, 50.0, 0.0);
      pcr_channel_set_frequency(env.channel, start_rs, chirp);
      env.configure(0, 1, 0, 0, 0, GAIN_RESET, start_rs);
      env.scoreboard.decode_mode = 1;
      env.scoreboard.decode_from_beat = 64;
      env.start_run();
      fork
        env.stream.send(env.channel, beats);
        begin
          env.clocks(200);
          repeat (8) begin
            real seen;
            real channel_rs;
            env.read_ok(ADDR_W_EST, data);
            channel_rs = pcr_channel_frequency_rs(env.channel);
            seen = real'(signed'(data[23:0])) / 16777216.0;
            reads++;
            env.require(wrap_rs(seen - channel_rs) < 0.01 && wrap_rs(seen - channel_rs) > -0.01,
                        $sformatf("W_EST %f Rs, channel %f Rs", seen, wrap_rs(channel_rs)));
            env.clocks(120);
          end
        end
      join
      env.wait_quiet();
      env.stop_run();
      env.require(reads == 8, "W_EST reads missing");
    endtask
  endclass

  // zero-magnitude and saturated symbols
  class test_zero_sat extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 600;
      min_nibbles = 350 * 90;
    endfunction

    // rails in I distort the phase of their symbol, so that run is compared with the model only
    task one_run(bit qpsk, int lsel, bit rails, int beats);
      env.new_channel(seed + 2 * int'(rails) + int'(qpsk), qpsk);
      pcr_channel_set_phase(env.channel, 0.0, 0.0, 0.0);
      env.configure(qpsk, lsel, 0, 0, 0, GAIN_RESET, 0.0);
      env.scoreboard.decode_mode = rails ? 0 : 1;
      env.scoreboard.decode_from_beat = 1;
      env.start_run();
      for (int beat = 0; beat < beats; beat++) begin
        int forced = env.random.range(0, 4);
        for (int index = 0; index < forced; index++) begin
          int kind = env.random.range(0, rails ? 2 : 1);
          int lane = env.random.range(1, TB_LANES - 1);
          pcr_channel_force(env.channel, env.random.below(2), lane, kind);
        end
        if (beat == 49) begin
          pcr_channel_force(env.channel, 0, TB_LANES - 1, FORCE_OUTER);
          pcr_channel_force(env.channel, 1, TB_LANES - 1, FORCE_OUTER);
        end
        if (beat == 50) begin
          // a whole beat of zero magnitude
          for (int lane = 0; lane < TB_LANES; lane++) begin
            pcr_channel_force(env.channel, 0, lane, FORCE_ZERO);
            pcr_channel_force(env.channel, 1, lane, FORCE_ZERO);
          end
        end
        env.stream.drive(env.channel);
        @(negedge env.vif.clk);
      end
      env.stream.idle();
      env.wait_quiet();
      env.stop_run();
    endtask

    virtual task body();
      bit [31:0] data;
      one_run(0, 1, 0, 200);
      one_run(1, 3, 0, 200);
      one_run(0, 1, 1, 200);
      env.read_ok(ADDR_BEAT_COUNT, data);
      env.require(data == 32'(env.scoreboard.accepted_beats),
                  "BEAT_COUNT differs from the beats sent");
      env.read_ok(ADDR_SAT_COUNT, data);
      env.require(data == 32'(env.scoreboard.accepted_sat), $sformatf(
                  "SAT_COUNT %0d, counted %0d", data, env.scoreboard.accepted_sat));
      env.read_ok(ADDR_ZERO_COUNT, data);
      env.require(data == 32'(env.scoreboard.accepted_zero), $sformatf(
                  "ZERO_COUNT %0d, counted %0d", data, env.scoreboard.accepted_zero));
      env.require(env.scoreboard.rel_zero_checked > 400, "too few zero-magnitude symbols checked");
    endtask
  endclass

  // the same stimulus with and without bubbles gives the same output
  class test_bubbles extends pcr_test;
    bit  qpsk;
    int  lsel;
    real esn0;
    real offset_rs;
    real chirp;
    int  beats;
    int  bubble_percent;
    int  max_run;

    function new(pcr_env env, int seed);
      super.new(env, seed);
      qpsk = 0;
      lsel = 2;
      esn0 = 20.0;
      offset_rs = 0.02;
      chirp = 0.0;
      beats = 300;
      bubble_percent = 30;
      max_run = 4;
      min_beats = 2 * beats;
    endfunction

    task one_pass(int percent);
      env.new_channel(seed, qpsk);
      pcr_channel_set_noise(env.channel, 1, esn0);
      pcr_channel_set_phase(env.channel, 12.0, -60.0, 2.0e-5);
      pcr_channel_set_frequency(env.channel, offset_rs, chirp);
      env.configure(qpsk, lsel, 0, 5, 0, GAIN_RESET, 0.0);
      env.scoreboard.decode_mode = 0;
      env.scoreboard.capture = 1;
      env.start_run();
      env.stream.send(env.channel, beats, percent, max_run);
      env.wait_quiet();
      env.stop_run();
      env.scoreboard.capture = 0;
    endtask

    virtual task body();
      out_data_t first_data[$];
      out_user_t first_user[$];
      one_pass(0);
      first_data = env.scoreboard.captured_data;
      first_user = env.scoreboard.captured_user;
      env.scoreboard.captured_data.delete();
      env.scoreboard.captured_user.delete();
      one_pass(bubble_percent);
      env.require(first_data.size() == beats && env.scoreboard.captured_data.size() == beats,
                  $sformatf(
                  "captured %0d and %0d beats, sent %0d",
                  first_data.size(),
                  env.scoreboard.captured_data.size(),
                  beats
                  ));
      for (
          int index = 0;
          index < first_data.size() && index < env.scoreboard.captured_data.size();
          index++
      ) begin
        if (first_data[index] != env.scoreboard.captured_data[index] ||
            first_user[index] != env.scoreboard.captured_user[index]) begin
          env.scoreboard.error(
              $sformatf("beat %0d differs between the runs with and without bubbles", index));
          break;
        end
      end
    endtask
  endclass

  // reset in mid-traffic, an access in the first clock after it, then a new run
  class test_reset_mid extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 200;
      min_nibbles = 100 * 96;
    endfunction

    virtual task body();
      bit [31:0] data;
      bit err;
      int gap;

      env.new_channel(seed, 0);
      pcr_channel_set_phase(env.channel, 33.0, 3.0, 0.0);
      env.configure(0, 1, 0, 3, 9, GAIN_RESET, 0.0);
      env.start_run();
      env.scoreboard.decode_mode = 0;
      fork
        env.stream.send(env.channel, 150);
        begin
          env.clocks(100);
          // asynchronous reset, asserted between clock edges
          #3;
          env.vif.rst_n = 0;
          env.clocks(5);
          // setup phase in the first clock after the release
          env.vif.rst_n = 1;
          env.ctrl = CTRL_RESET;
          env.align = 0;
          env.apb.access(0, ADDR_ID, 0, 0, data, err, 1);
          env.require(!err && data == ID_VALUE, $sformatf(
                      "first access after reset: 0x%08h pslverr %b", data, err));
          env.read_ok(ADDR_CTRL, data);
          env.require(data == CTRL_RESET, "CTRL not at its reset value after reset");
          env.read_ok(ADDR_BEAT_COUNT, data);
          env.require(data == 0, "BEAT_COUNT not cleared by reset");
        end
      join
      env.wait_quiet();

      // new run after the reset
      env.new_channel(seed + 1, 0);
      pcr_channel_set_phase(env.channel, -70.0, 15.0, 0.0);
      pcr_channel_set_skew(env.channel, 0, 7);
      env.configure(0, 2, 0, 7, 0, GAIN_RESET, 0.0);
      env.scoreboard.decode_mode = 1;
      env.scoreboard.decode_from_beat = 8;
      env.start_run();
      // the reset drops every beat in flight, so the second run makes up the beats it took
      env.stream.send(env.channel, 150 + LATENCY_CONT, 10);
      env.wait_quiet();
      env.stop_run();
    endtask
  endclass

  // settings written during a run, disable and enable again in the drain
  class test_apb_midstream extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 400;
      min_nibbles = 300 * 96;
    endfunction

    virtual task body();
      bit [31:0] data;
      bit err;
      longint disable_edge;

      env.new_channel(seed, 0);
      pcr_channel_set_phase(env.channel, 40.0, -10.0, 0.0);
      pcr_channel_set_frequency(env.channel, 0.1, 0.0);
      env.configure(0, 1, 0, 0, 0, GAIN_RESET, 0.1);
      env.scoreboard.decode_mode = 1;
      env.scoreboard.decode_from_beat = 1;
      env.start_run();
      fork
        env.stream.send(env.channel, 250, 5);
        begin
          env.clocks(40);
          // none of these reach the running beats
          env.write_ok(ADDR_GAIN, 32'h0030_B662);
          env.write_ok(ADDR_INIT_OFFSET, offset_code(-0.2));
          env.write_ok(ADDR_ALIGN, 32'h0000_0A05);
          env.write_ok(ADDR_CTRL, 32'h0000_0017);
          env.read_ok(ADDR_CTRL, data);
          env.require(data == 32'h0000_0017, "CTRL does not read back the written value");
          env.read_ok(ADDR_STATUS, data);
          env.require(data[1:0] == 2'b01, $sformatf("STATUS 0x%08h during the run", data));
          env.read_ok(ADDR_INIT_OFFSET, data);
          env.require(data == 32'(offset_code(-0.2)), "INIT_OFFSET does not read back");
        end
      join
      env.wait_quiet();

      // disable while beats keep arriving, enable again in the drain
      env.scoreboard.decode_mode = 0;
      env.new_channel(seed + 1, 1);
      pcr_channel_set_phase(env.channel, -20.0, 80.0, 0.0);
      pcr_channel_set_frequency(env.channel, -0.2, 0.0);
      fork
        env.stream.send(env.channel, 400, 5);
        begin
          env.clocks(20);
          env.write_ok(ADDR_CTRL, 32'h0000_0006);
          disable_edge = env.scoreboard.edge_count;
          env.read_ok(ADDR_STATUS, data);
          env.require(data[1:0] == 2'b10, $sformatf("STATUS 0x%08h in the drain", data));
          env.arm();
          env.scoreboard.decode_mode = 1;
          env.write_ok(ADDR_CTRL, 32'h0000_0007);
          env.read_ok(ADDR_STATUS, data);
          env.require(data[1:0] == 2'b10, $sformatf("STATUS 0x%08h after enable in the drain", data
                      ));
          env.clocks(env.scoreboard.drain_clocks + 4);
          env.read_ok(ADDR_STATUS, data);
          env.require(data[1:0] == 2'b01, $sformatf("STATUS 0x%08h after the drain", data));
        end
      join
      env.wait_quiet();
      env.stop_run();
      check_edges(disable_edge);
    endtask

    function void check_edges(longint disable_edge);
      pcr_scoreboard sb = env.scoreboard;
      env.require(sb.start_edges.size() == 2, $sformatf(
                  "%0d runs seen, 2 expected", sb.start_edges.size()));
      if (sb.start_edges.size() >= 2) check_handover(disable_edge, sb.start_edges[1]);
    endfunction
  endclass

  // runs back to back at the shortest guard, with opposite offsets
  class test_run_isolation extends pcr_test;
    bit running;

    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 4 * 40;
      min_nibbles = 4 * 30 * 90;
    endfunction

    // channel and settings of one run, enable left to the caller
    task prepare(int run, real offset_rs);
      bit qpsk = run[0];
      env.new_channel(seed + run, qpsk);
      pcr_channel_set_phase(env.channel, 30.0 * run - 50.0, 75.0 - 40.0 * run, 0.0);
      pcr_channel_set_frequency(env.channel, offset_rs, 0.0);
      env.write_ok(ADDR_ALIGN, 32'h0);
      env.write_ok(ADDR_INIT_OFFSET, offset_code(offset_rs));
      env.ctrl = {27'd0, 1'b0, 2'(run), qpsk, 1'b0};
    endtask

    virtual task body();
      real offsets[4] = '{0.3, -0.3, 0.2, -0.45};
      longint disable_edges[$];
      pcr_scoreboard sb = env.scoreboard;

      env.write_ok(ADDR_GAIN, GAIN_RESET);
      prepare(0, offsets[0]);
      sb.decode_mode = 1;
      sb.decode_from_beat = 1;
      env.start_run();
      running = 1;
      fork
        begin
          while (running) begin
            if (env.random.chance(10)) env.stream.bubble();
            else env.stream.drive(env.channel);
            @(negedge env.vif.clk);
          end
          env.stream.idle();
        end
        begin
          // each run lasts as long past the latency as it did at 45 clocks
          for (int run = 1; run < 4; run++) begin
            env.clocks(LATENCY_CONT + 25);
            env.write_ok(ADDR_CTRL, env.ctrl & ~32'h1);
            disable_edges.push_back(sb.edge_count);
            prepare(run, offsets[run]);
            env.start_run();
          end
          env.clocks(LATENCY_CONT + 25);
          running = 0;
        end
      join
      env.wait_quiet();
      env.stop_run();

      env.require(sb.start_edges.size() == 4, $sformatf(
                  "%0d runs seen, 4 expected", sb.start_edges.size()));
      for (int run = 0; run + 1 < sb.start_edges.size() && run < disable_edges.size(); run++)
        check_handover(disable_edges[run], sb.start_edges[run+1]);
    endtask
  endclass

  // random settings, channel, bubbles and register reads
  class test_random extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats = 300;
    endfunction

    virtual task body();
      bit [11:0] readable[$] = '{
          ADDR_ID,
          ADDR_CTRL,
          ADDR_ALIGN,
          ADDR_GAIN,
          ADDR_INIT_OFFSET,
          ADDR_STATUS,
          ADDR_W_EST,
          ADDR_BEAT_COUNT,
          ADDR_SAT_COUNT,
          ADDR_ZERO_COUNT
      };
      bit [11:0] writable[$] = '{
          ADDR_CTRL,
          ADDR_ALIGN,
          ADDR_GAIN,
          ADDR_INIT_OFFSET,
          ADDR_BEAT_COUNT,
          ADDR_SAT_COUNT,
          ADDR_ZERO_COUNT
      };
      for (int run = 0; run < 3; run++) begin
        bit qpsk = env.random.chance(50);
        bit bypass = env.random.chance(15);
        int lsel = env.random.below(4);
        int skew = env.random.range(0, 20);
        bit skewed_pol = env.random.chance(50);
        real init_rs = bypass ? 0.0 : env.random.uniform(-0.5, 0.5);
        real offset_rs = wrap_rs(init_rs + env.random.uniform(-0.06, 0.06));
        real esn0 = env.random.uniform(qpsk ? 9.0 : 15.0, 26.0);
        real linewidth = env.random.uniform(0.0, 5.0e-5);
        int beats = env.random.range(120, 220);
        int bubbles = env.random.range(0, 40);
        bit [31:0] gains = env.random.chance(
            50
        ) ? GAIN_RESET : {16'(env.random.range(
            0, 128
        )), 4'(env.random.range(
            9, 12
        )), 4'(env.random.range(
            4, 6
        )), 4'(env.random.range(
            4, 6
        )), 4'(env.random.range(
            1, 2
        ))};
        env.scoreboard.note($sformatf(
                            "run %0d: %s L=%0d bypass %0d skew %0d on pol %0d, INIT %f Rs, offset %f Rs, %f dB, GAIN %08h",
                            run,
                            qpsk ? "QPSK" : "16-QAM",
                            1 << lsel,
                            bypass,
                            skew,
                            skewed_pol,
                            init_rs,
                            offset_rs,
                            esn0,
                            gains
                            ));
        env.new_channel(seed * 8 + run, qpsk);
        pcr_channel_set_noise(env.channel, 1, esn0);
        pcr_channel_set_phase(env.channel, env.random.uniform(-180.0, 180.0), env.random.uniform(
                              -180.0, 180.0), linewidth);
        pcr_channel_set_frequency(env.channel, offset_rs, 0.0);
        pcr_channel_set_skew(env.channel, skewed_pol ? 0 : skew, skewed_pol ? skew : 0);
        env.configure(qpsk, lsel, bypass, skewed_pol ? skew : 0, skewed_pol ? 0 : skew, gains,
                      init_rs);
        env.scoreboard.decode_mode = 0;
        env.start_run();
        fork
          env.stream.send(env.channel, beats, bubbles);
          repeat (10) begin
            bit [31:0] data;
            bit err;
            env.clocks(env.random.range(5, 40));
            if (env.random.chance(70)) begin
              env.read(readable[env.random.below(readable.size())], data, err);
            end else begin
              // counter clears and settings for the next run, the enable stays set
              bit [11:0] target = writable[env.random.below(writable.size())];
              data = env.random.next();
              if (target == ADDR_CTRL) data[0] = 1'b1;
              // only legal gain pairs, since the others answer with pslverr
              if (target == ADDR_GAIN) begin
                data[3:0]   = 4'(env.random.range(0, 7));
                data[7:4]   = 4'(env.random.range(8, 15));
                data[11:8]  = 4'(env.random.range(0, 7));
                data[15:12] = 4'(env.random.range(8, 15));
              end
              env.write_ok(target, data);
            end
          end
        join
        env.wait_quiet();
        env.stop_run();
      end
    endtask
  endclass

  // latency measured at the ports
  class test_latency extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats = 15;
    endfunction

    task measure(int beats);
      longint sent_edge;
      longint seen_edge;
      int waited = 0;
      env.stream.drive(env.channel);
      sent_edge = env.scoreboard.edge_count + 1;
      @(negedge env.vif.clk);
      env.stream.idle();
      for (int beat = 1; beat < beats; beat++) begin
        env.stream.drive(env.channel);
        @(negedge env.vif.clk);
      end
      env.stream.idle();
      while (env.vif.m_tvalid !== 1'b1 && waited < 4 * env.scoreboard.latency) begin
        @(negedge env.vif.clk);
        waited++;
      end
      seen_edge = env.scoreboard.edge_count + 1;
      env.require(seen_edge - sent_edge == longint'(env.scoreboard.latency), $sformatf(
                  "beat sent at edge %0d appeared at edge %0d, latency %0d",
                  sent_edge,
                  seen_edge,
                  seen_edge - sent_edge
                  ));
      env.wait_quiet();
      env.clocks(env.scoreboard.latency);
    endtask

    virtual task body();
      env.require(env.scoreboard.latency == int'(LATENCY_CONT), $sformatf(
                  "latency %0d of the specification, package LATENCY_CONT %0d",
                  env.scoreboard.latency,
                  LATENCY_CONT
                  ));
      env.new_channel(seed, 1);
      env.configure(1, 0, 0, 0, 0, GAIN_RESET, 0.0);
      env.start_run();
      measure(1);
      measure(1);
      measure(8);
      env.clocks(env.random.range(1, 20));
      measure(1);
      env.stop_run();
      // first beat of a run, at the first edge it can be accepted
      env.start_run();
      measure(4);
      env.stop_run();
    endtask
  endclass

  // short run used from a random start state
  class test_smoke extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 120;
      min_nibbles = 100 * 96;
    endfunction

    virtual task body();
      exact_run(0, 1, 0.0, 0.0, 120, 1, seed, 30.0, -15.0, 20);
    endtask
  endclass

  // inner, middle+, middle-, inner at L = 1
  class test_dr02 extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 300;
      min_nibbles = 300 * 90;
    endfunction

    virtual task body();
      env.new_channel(seed, 0);
      pcr_channel_set_ring_pattern(env.channel, 4, 'b00_10_01_00);
      pcr_channel_set_phase(env.channel, 17.0, -41.0, 0.0);
      env.configure(0, 0, 0, 0, 0, GAIN_RESET, 0.0);
      env.scoreboard.decode_mode = 1;
      env.scoreboard.decode_from_beat = 1;
      env.start_run();
      env.stream.send(env.channel, 150);
      env.wait_quiet();
      env.stop_run();
      // the same pattern under a small offset the tracker removes
      env.new_channel(seed + 1, 0);
      pcr_channel_set_ring_pattern(env.channel, 4, 'b00_10_01_00);
      pcr_channel_set_phase(env.channel, -100.0, 60.0, 0.0);
      pcr_channel_set_frequency(env.channel, 0.01, 0.0);
      env.configure(0, 0, 0, 0, 0, GAIN_RESET, 0.01);
      env.start_run();
      env.stream.send(env.channel, 150);
      env.wait_quiet();
      env.stop_run();
    endtask
  endclass

  // middle-ring-heavy stream decodes exactly
  class test_dr03 extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 400;
      min_nibbles = 400 * 90;
    endfunction

    virtual task body();
      for (int lsel = 0; lsel < 4; lsel++) begin
        env.new_channel(seed + lsel, 0);
        pcr_channel_set_ring_weights(env.channel, 1, 6, 6, 1);
        pcr_channel_set_phase(env.channel, 8.0 + 20.0 * lsel, -12.0 * lsel, 0.0);
        env.configure(0, lsel, 0, 0, 0, GAIN_RESET, 0.0);
        env.scoreboard.decode_mode = 1;
        env.scoreboard.decode_from_beat = 1;
        env.start_run();
        env.stream.send(env.channel, 100);
        env.wait_quiet();
        env.stop_run();
      end
    endtask
  endclass

  // carrier phase at 45 degrees
  class test_dr04 extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 300;
      min_nibbles = 300 * 90;
    endfunction

    virtual task body();
      for (int lsel = 0; lsel < 3; lsel++) begin
        env.new_channel(seed + lsel, 0);
        pcr_channel_set_ring_weights(env.channel, 1, 3, 3, 1);
        pcr_channel_set_phase(env.channel, 45.0, -45.0 + 90.0 * lsel, 0.0);
        env.configure(0, lsel, 0, 0, 0, GAIN_RESET, 0.0);
        env.scoreboard.decode_mode = 1;
        env.scoreboard.decode_from_beat = 1;
        env.start_run();
        env.stream.send(env.channel, 100);
        env.wait_quiet();
        env.stop_run();
      end
    endtask
  endclass

  // bubbles in long runs on a moving QPSK carrier
  class test_dr09 extends test_bubbles;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      qpsk = 1;
      lsel = 3;
      esn0 = 12.0;
      offset_rs = -0.03;
      chirp = 8.0e15;
      beats = 400;
      bubble_percent = 20;
      max_run = 12;
      min_beats = 2 * beats;
    endfunction
  endclass

  // noisy 16-QAM against a receiver with Cartesian decisions and a known carrier
  class test_dr10 extends pcr_test;
    real ser_factor;
    real ser_floor;
    real ring_factor;

    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 1500;
      min_nibbles = 1400 * 90;
      ser_factor  = 2.0;
      ser_floor   = 2.0e-4;
      ring_factor = 1.5;
    endfunction

    virtual task body();
      pcr_scoreboard sb = env.scoreboard;
      real ser;
      real cartesian_ser;
      real ring_rate;
      real cartesian_ring_rate;

      env.new_channel(seed, 0);
      pcr_channel_set_noise(env.channel, 1, 18.0);
      pcr_channel_set_phase(env.channel, 25.0, -50.0, 0.0);
      env.configure(0, 3, 0, 0, 0, GAIN_RESET, 0.0);
      sb.decode_mode = 2;
      sb.decode_from_beat = 64;
      sb.reset_decode_counts();
      env.start_run();
      env.stream.send(env.channel, 1500);
      env.wait_quiet();
      env.stop_run();

      ser = real'(sb.symbol_errors) / sb.symbols_compared;
      cartesian_ser = real'(sb.cartesian_errors) / sb.symbols_compared;
      ring_rate = real'(sb.ring_errors) / sb.symbols_compared;
      cartesian_ring_rate = real'(sb.cartesian_ring_errors) / sb.symbols_compared;
      $display("symbols %0d: SER %e (Cartesian %e), ring error rate %e (Cartesian %e)",
               sb.symbols_compared, ser, cartesian_ser, ring_rate, cartesian_ring_rate);
      env.require(sb.cartesian_errors > 20, "too few Cartesian errors for a comparison");
      env.require(ser <= ser_factor * cartesian_ser + ser_floor, $sformatf(
                  "SER %e above %0.1f times the Cartesian SER", ser, ser_factor));
      env.require(ring_rate <= ring_factor * cartesian_ring_rate + ser_floor, $sformatf(
                  "ring error rate %e above %0.1f times the Cartesian rate", ring_rate, ring_factor
                  ));
    endtask
  endclass

  // QPSK static offset through the tracker, every pair measured
  class test_dr13 extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 4 * 200;
      min_nibbles = 4 * 100 * 96;
    endfunction

    virtual task body();
      real offsets[4] = '{0.06, -0.09, 0.11, -0.03};
      for (int run = 0; run < 4; run++) begin
        env.scoreboard.note($sformatf("QPSK offset %f Rs, L=%0d", offsets[run], 1 << run));
        exact_run(1, run, 0.0, offsets[run], 200, EXACT_FROM_BEAT, seed + run, 15.0 * run, 60.0);
      end
    endtask
  endclass

  // zero-magnitude symbol and its successor
  class test_dr14 extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 300;
      min_nibbles = 250 * 90;
    endfunction

    virtual task body();
      for (int lsel = 0; lsel < 3; lsel += 2) begin
        env.new_channel(seed + lsel, 0);
        pcr_channel_set_phase(env.channel, 10.0, 100.0, 0.0);
        env.configure(0, lsel, 0, 0, 0, GAIN_RESET, 0.0);
        env.scoreboard.decode_mode = 1;
        env.scoreboard.decode_from_beat = 1;
        env.start_run();
        for (int beat = 0; beat < 150; beat++) begin
          for (int lane = 2; lane < TB_LANES; lane += env.random.range(3, 12)) begin
            pcr_channel_force(env.channel, env.random.below(2), lane, FORCE_ZERO);
          end
          env.stream.drive(env.channel);
          @(negedge env.vif.clk);
        end
        env.stream.idle();
        env.wait_quiet();
        env.stop_run();
      end
      env.require(env.scoreboard.rel_zero_checked > 1000, "too few zero-magnitude symbols checked");
    endtask
  endclass

  // full-scale corners including -512
  class test_dr15 extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 300;
      min_nibbles = 300 * 90;
    endfunction

    virtual task body();
      for (bit [1:0] mode = 0; mode < 2; mode++) begin
        bit qpsk = mode[0];
        env.new_channel(seed + int'(qpsk), qpsk);
        pcr_channel_set_phase(env.channel, 0.0, 0.0, 0.0);
        env.configure(qpsk, 1, 0, 0, 0, GAIN_RESET, 0.0);
        env.scoreboard.decode_mode = 1;
        env.scoreboard.decode_from_beat = 1;
        env.start_run();
        for (int beat = 0; beat < 150; beat++) begin
          for (
              int lane = env.random.range(0, 5); lane < TB_LANES; lane += env.random.range(2, 9)
          ) begin
            pcr_channel_force(env.channel, env.random.below(2), lane, FORCE_CORNER);
          end
          if (beat % 10 == 5) pcr_channel_force(env.channel, 0, 20, FORCE_RAIL_I);
          env.stream.drive(env.channel);
          @(negedge env.vif.clk);
        end
        env.stream.idle();
        env.wait_quiet();
        env.stop_run();
      end
    endtask
  endclass

  // status reads from the clock after a disable write until the drain ends
  class test_drain_status extends pcr_test;
    int draining_reads;

    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats = 100;
    endfunction

    task read_drain(int reads);
      bit [31:0] data;
      bit err;
      repeat (reads) begin
        env.apb.access(0, ADDR_STATUS, 0, 0, data, err, 1);
        env.require(!err, "STATUS read answered with pslverr");
        if (env.scoreboard.model_rdata[1]) draining_reads++;
      end
    endtask

    virtual task body();
      env.new_channel(seed, 0);
      pcr_channel_set_phase(env.channel, 10.0, -60.0, 0.0);
      pcr_channel_set_frequency(env.channel, 0.05, 0.0);
      env.configure(0, 1, 0, 0, 0, GAIN_RESET, 0.05);
      env.scoreboard.decode_mode = 0;

      // disable while beats arrive
      env.start_run();
      fork
        env.stream.send(env.channel, 150, 10);
        begin
          env.clocks(60);
          env.write_ok(ADDR_CTRL, env.ctrl & ~32'h1);
          read_drain(env.scoreboard.drain_clocks / 2 + 4);
        end
      join
      env.wait_quiet();

      // disable after the stream stops, enable again in the drain
      env.new_channel(seed + 1, 1);
      env.configure(1, 0, 0, 0, 0, GAIN_RESET, 0.0);
      env.start_run();
      env.stream.send(env.channel, 60, 0);
      env.write_ok(ADDR_CTRL, env.ctrl & ~32'h1);
      read_drain(4);
      env.arm();
      env.write_ok(ADDR_CTRL, env.ctrl | 32'h1);
      read_drain(env.scoreboard.drain_clocks / 2);
      env.stop_run();
      read_drain(2);
      $display("status reads in a drain: %0d", draining_reads);
      env.require(draining_reads >= env.scoreboard.drain_clocks / 2, $sformatf(
                  "only %0d status reads fell into a drain", draining_reads));
    endtask
  endclass

  // noise-free ring subsets after a lead-in of equally likely rings, which the blind envelope
  // needs, at offsets across the pull-in range of INIT_OFFSET
  class test_ring_subsets extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats = 8 * 200;
      min_nibbles = 8 * 150 * 96;
      snoop_required = 1;
    endfunction

    virtual task body();
      // weights inner, middle+, middle-, outer
      int weights[6][4] = '{
          '{1, 1, 1, 0},
          '{0, 0, 0, 1},
          '{1, 0, 0, 0},
          '{1, 1, 1, 0},
          '{0, 0, 0, 1},
          '{1, 0, 0, 0}
      };
      int lsel[8] = '{1, 3, 2, 0, 3, 2, 2, 0};
      real init_rs[8] = '{0.3, -0.4, 0.45, 0.1, -0.2, 0.0, 0.2, -0.35};
      real delta_rs[8] = '{0.0, 0.0, 0.0, 0.08, -0.09, -0.1, 0.1, 0.0};
      for (int run = 0; run < 8; run++) begin
        bit qpsk = run >= 6;
        bit settled = delta_rs[run] != 0.0;
        int ring = run % 6;
        env.scoreboard.note($sformatf(
                            "%s L=%0d INIT_OFFSET %f Rs, offset %f Rs, ring weights %0d %0d %0d %0d",
                            qpsk ? "QPSK" : "16-QAM",
                            1 << lsel[run],
                            init_rs[run],
                            init_rs[run] + delta_rs[run],
                            weights[ring][0],
                            weights[ring][1],
                            weights[ring][2],
                            weights[ring][3]
                            ));
        mix_run(qpsk, lsel[run], init_rs[run], wrap_rs(init_rs[run] + delta_rs[run]),
                settled ? 96 : 8, settled ? 300 : 250, settled ? EXACT_FROM_BEAT : 1, weights[ring][0],
                weights[ring][1], weights[ring][2], weights[ring][3], seed + run, 15.0 * run - 40.0,
                70.0 - 25.0 * run);
      end
    endtask
  endclass

  // middle-ring symbols only after a lead-in, where the tracker has no pairs and pass 1 no
  // diagonal anchor
  class test_middle_only extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats = 3 * 250;
      min_nibbles = 3 * 150 * 96;
      snoop_required = 1;
    endfunction

    virtual task body();
      mix_run(0, 3, 0.0, 0.0, 8, 250, 1, 0, 1, 1, 0, seed, 25.0, -60.0);
      mix_run(0, 1, 0.3, 0.3, 8, 250, 1, 0, 1, 1, 0, seed + 1, -5.0, 40.0);
      mix_run(0, 2, -0.1, -0.02, 96, 300, EXACT_FROM_BEAT, 0, 1, 1, 0, seed + 2, 80.0, 10.0);
    endtask
  endclass

  // clipped corners, clipped I rails and zero-magnitude symbols on both polarizations or on one:
  // every symbol that keeps its phase decodes exactly and every saturated symbol has
  // reliability 0
  class test_saturation_exact extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats = 3 * 150;
      min_nibbles = 3 * 120 * 90;
      snoop_required = 1;
    endfunction

    task one_run(bit qpsk, int lsel, bit one_pol, int channel_seed);
      env.new_channel(channel_seed, qpsk);
      pcr_channel_set_spoil(env.channel, 0);
      pcr_channel_set_phase(env.channel, 0.0, 0.0, 0.0);
      env.configure(qpsk, lsel, 0, 0, 0, GAIN_RESET, 0.0);
      env.scoreboard.decode_mode = 1;
      env.scoreboard.decode_from_beat = 1;
      env.start_run();
      env.start_snoop();
      for (int beat = 0; beat < 150; beat++) begin
        for (int lane = env.random.range(0, 5); lane < TB_LANES; lane += env.random.range(2, 9))
        pcr_channel_force(env.channel, one_pol ? 0 : env.random.below(2), lane, FORCE_CORNER);
        for (int lane = 3; lane < TB_LANES; lane += env.random.range(8, 20))
        pcr_channel_force(env.channel, env.random.below(2), lane, FORCE_ZERO);
        if (beat % 10 == 5) pcr_channel_force(env.channel, 0, 20, FORCE_RAIL_I);
        env.stream.drive(env.channel);
        @(negedge env.vif.clk);
      end
      env.stream.idle();
      env.wait_quiet();
      env.stop_snoop();
      env.stop_run();
    endtask

    virtual task body();
      bit [31:0] data;
      one_run(0, 1, 0, seed);
      one_run(1, 3, 0, seed + 1);
      one_run(0, 2, 1, seed + 2);
      env.read_ok(ADDR_SAT_COUNT, data);
      env.require(data == 32'(env.scoreboard.accepted_sat), $sformatf(
                  "SAT_COUNT %0d, counted %0d", data, env.scoreboard.accepted_sat));
      env.read_ok(ADDR_ZERO_COUNT, data);
      env.require(data == 32'(env.scoreboard.accepted_zero), $sformatf(
                  "ZERO_COUNT %0d, counted %0d", data, env.scoreboard.accepted_zero));
      env.require(env.scoreboard.rel_sat_checked > 3000, "too few saturated symbols checked");
      env.require(env.scoreboard.rel_zero_checked > 1000, "too few zero-magnitude symbols checked");
    endtask
  endclass

  // polarization 0 overdriven so that its outer points clip within 15 degrees of an axis, all
  // of them at a carrier phase of 47 degrees and zero offset: every symbol that is not saturated
  // decodes exactly and every saturated symbol has reliability 0
  class test_overdriven_pol extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats = 3 * 150;
      min_nibbles = 3 * 120 * 90;
      snoop_required = 1;
    endfunction

    task overdriven_run(int lsel, real offset_rs, real phase0, int channel_seed);
      env.new_channel(channel_seed, 0);
      pcr_channel_set_pol_gain(env.channel, 1.25, 1.0);
      pcr_channel_set_phase(env.channel, phase0, -35.0, 0.0);
      pcr_channel_set_frequency(env.channel, offset_rs, 0.0);
      env.configure(0, lsel, 0, 0, 0, GAIN_RESET, offset_rs);
      env.scoreboard.decode_mode = 1;
      env.scoreboard.decode_from_beat = 1;
      env.start_run();
      env.send_snooped(env.channel, 150);
      env.stop_run();
    endtask

    virtual task body();
      env.scoreboard.skip_saturated = 1;
      overdriven_run(2, 0.0, 47.0, seed);
      overdriven_run(1, 0.0, 133.0, seed + 1);
      overdriven_run(3, 0.1, 20.0, seed + 2);
      env.require(env.scoreboard.rel_sat_checked > 1000, "too few saturated symbols checked");
    endtask
  endclass

  // every ring subset after a lead-in of equally likely rings, at every L and at offsets across
  // the blind capture range about INIT_OFFSET, and QPSK at the edges of that range
  class test_ring_mix_lead extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats = 4 * 6 * 250;
      min_nibbles = 4 * 6 * 150 * 90;
      snoop_required = 1;
    endfunction

    task one_run(bit qpsk, int lsel, real init_rs, real delta_rs, int weights[4], int run);
      bit  moved = delta_rs != 0.0;
      real offset_rs = wrap_rs(init_rs + delta_rs);
      int  errors_before = env.scoreboard.errors;
      env.scoreboard.note($sformatf(
                          "run %0d: %s L=%0d INIT_OFFSET %f Rs, offset %f Rs, ring weights %0d %0d %0d %0d",
                          run,
                          qpsk ? "QPSK" : "16-QAM",
                          1 << lsel,
                          init_rs,
                          offset_rs,
                          weights[0],
                          weights[1],
                          weights[2],
                          weights[3]
                          ));
      mix_run(qpsk, lsel, init_rs, offset_rs, moved ? 96 : 8, moved ? 300 : 250,
              moved ? EXACT_FROM_BEAT : 1,
              weights[0], weights[1], weights[2], weights[3], seed + run, 53.0 * run - 170.0,
              110.0 - 37.0 * run);
      if (env.scoreboard.errors != errors_before)
        env.scoreboard.note($sformatf(
                            "run %0d: %0d errors", run, env.scoreboard.errors - errors_before));
    endtask

    virtual task body();
      // weights inner, middle+, middle-, outer
      int weights[5][4] = '{
          '{1, 1, 1, 0},
          '{0, 1, 1, 0},
          '{0, 0, 0, 1},
          '{1, 0, 0, 0},
          '{1, 0, 0, 1}
      };
      int uniform[4] = '{1, 1, 1, 1};
      real init_rs[4] = '{0.0, 0.3, -0.45, 0.44};
      real delta_rs[5] = '{-0.12, -0.06, 0.0, 0.07, 0.12};
      real qpsk_init_rs[4] = '{0.45, -0.3, 0.0, 0.2};
      real qpsk_delta_rs[4] = '{0.12, -0.12, 0.0, 0.09};
      int run = 0;
      for (int lsel = 0; lsel < 4; lsel++) begin
        for (int subset = 0; subset < 5; subset++) begin
          one_run(0, lsel, init_rs[lsel], delta_rs[(subset+lsel)%5], weights[subset], run);
          run++;
        end
        one_run(1, lsel, qpsk_init_rs[lsel], qpsk_delta_rs[lsel], uniform, run);
        run++;
      end
    endtask
  endclass

  // two-ring mixes from the start of a run, whose two magnitudes fix the amplitude, at every L
  // at INIT_OFFSET, and at offsets from it with the decode check after acquisition
  class test_ring_mix_start extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats = 18 * 200;
      min_nibbles = 18 * 150 * 90;
      snoop_required = 1;
    endfunction

    task one_run(int lsel, real init_rs, real delta_rs, int weights[4], int run);
      bit  moved = delta_rs != 0.0;
      real offset_rs = wrap_rs(init_rs + delta_rs);
      int  errors_before = env.scoreboard.errors;
      env.scoreboard.note($sformatf(
                          "run %0d: 16-QAM from the start, L=%0d INIT_OFFSET %f Rs, offset %f Rs, ring weights %0d %0d %0d %0d",
                          run,
                          1 << lsel,
                          init_rs,
                          offset_rs,
                          weights[0],
                          weights[1],
                          weights[2],
                          weights[3]
                          ));
      env.new_channel(seed + run, 0);
      pcr_channel_set_ring_weights(env.channel, weights[0], weights[1], weights[2], weights[3]);
      pcr_channel_set_phase(env.channel, 41.0 * run - 150.0, 95.0 - 29.0 * run, 0.0);
      pcr_channel_set_frequency(env.channel, offset_rs, 0.0);
      env.configure(0, lsel, 0, 0, 0, GAIN_RESET, init_rs);
      env.scoreboard.decode_mode = 1;
      env.scoreboard.decode_from_beat = moved ? 96 : 1;
      env.start_run();
      env.send_snooped(env.channel, moved ? 250 : 200);
      env.stop_run();
      if (env.scoreboard.errors != errors_before)
        env.scoreboard.note($sformatf(
                            "run %0d: %0d errors", run, env.scoreboard.errors - errors_before));
    endtask

    virtual task body();
      // weights inner, middle+, middle-, outer: rings equally likely for L = 1 and 2, points
      // equally likely for L = 4 and 8
      int weights[2][3][4] = '{
          '{'{2, 1, 1, 0}, '{1, 0, 0, 1}, '{0, 1, 1, 2}},
          '{'{1, 1, 1, 0}, '{1, 0, 0, 2}, '{0, 1, 1, 1}}
      };
      real init_rs[4] = '{0.0, 0.3, -0.45, 0.2};
      int run = 0;
      for (int lsel = 0; lsel < 4; lsel++) begin
        for (int mix = 0; mix < 3; mix++) begin
          one_run(lsel, init_rs[lsel], 0.0, weights[lsel/2][mix], run);
          run++;
        end
      end
      for (int mix = 0; mix < 3; mix++) begin
        one_run(1, -0.2, 0.1, weights[0][mix], run);
        run++;
        one_run(3, 0.45, -0.11, weights[1][mix], run);
        run++;
      end
    endtask
  endclass

  // tracker bypass, and the lane alignment at its limit on each polarization
  class test_align_limits extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats   = 2 * 120;
      min_nibbles = 2 * 80 * 96;
    endfunction

    virtual task body();
      for (int run = 0; run < 2; run++) begin
        int delay0 = run == 0 ? int'(MAX_ALIGN) : 0;
        int delay1 = run == 0 ? 0 : int'(MAX_ALIGN);
        env.new_channel(seed * 2 + run, run[0]);
        pcr_channel_set_phase(env.channel, 25.0, -40.0, 0.0);
        pcr_channel_set_frequency(env.channel, 0.0, 0.0);
        pcr_channel_set_skew(env.channel, delay1, delay0);
        env.configure(run[0], 1 + run, run == 0, delay0, delay1, GAIN_RESET, 0.0);
        env.scoreboard.decode_mode = 1;
        env.scoreboard.decode_from_beat = 30;
        env.start_run();
        env.send_snooped(env.channel, 120);
        env.wait_quiet();
        env.stop_run();
      end
    endtask
  endclass

  // GAIN writes whose rate shift is not above the frequency shift are refused with pslverr and
  // leave the register alone, whole or merged through the strobes, idle, in the first clock
  // after a reset and during a run
  class test_gain_legal extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats = 120;
      min_nibbles = 50 * 96;
    endfunction

    task refused(bit [31:0] data, bit [3:0] strb, bit [31:0] kept, bit no_gap = 0);
      bit [31:0] value;
      bit err;
      env.apb.access(1, ADDR_GAIN, data, strb, value, err, no_gap);
      env.require(err, $sformatf("GAIN write 0x%08h with strobes %b accepted", data, strb));
      env.read_ok(ADDR_GAIN, value);
      env.require(value == kept, $sformatf(
                  "GAIN 0x%08h after a refused write, expected 0x%08h", value, kept));
    endtask

    task accepted(bit [31:0] data, bit [3:0] strb, bit [31:0] expected);
      bit [31:0] value;
      bit err;
      env.write(ADDR_GAIN, data, strb, err);
      env.require(!err, $sformatf("GAIN write 0x%08h with strobes %b refused", data, strb));
      env.read_ok(ADDR_GAIN, value);
      env.require(value == expected, $sformatf("GAIN 0x%08h, expected 0x%08h", value, expected));
    endtask

    virtual task body();
      env.reset(3);
      refused(32'h0040_F766, 4'hF, GAIN_RESET, 1);
      refused(32'h0040_F723, 4'hF, GAIN_RESET);
      refused(32'h0040_7962, 4'hF, GAIN_RESET);
      refused(32'h0040_8862, 4'hF, GAIN_RESET);
      refused(32'h0000_FF00, 4'h2, GAIN_RESET);
      refused(32'h0000_0011, 4'h1, GAIN_RESET);
      accepted(32'h0011_0000, 4'h4, 32'h0011_F762);
      accepted(32'h0020_8732, 4'hF, 32'h0020_8732);

      // a run on other legal gains, with refused writes while it runs
      env.new_channel(seed, 0);
      pcr_channel_set_phase(env.channel, 25.0, -40.0, 0.0);
      pcr_channel_set_frequency(env.channel, 0.04, 0.0);
      env.configure(0, 1, 0, 0, 0, 32'h0010_E752, 0.0);
      env.scoreboard.decode_mode = 1;
      env.scoreboard.decode_from_beat = EXACT_FROM_BEAT;
      env.start_run();
      fork
        env.stream.send(env.channel, 120);
        begin
          env.clocks(30);
          refused(32'h0010_7752, 4'hF, 32'h0010_E752);
          refused(32'h0000_0022, 4'h1, 32'h0010_E752);
        end
      join
      env.wait_quiet();
      env.stop_run();
    endtask
  endclass

  // clipped corners with a turned phase on lanes 0, 1, 23, 46 and 47 and in runs of three, so
  // that they fall at both ends of tracker pairs inside the beat and across its edge, among the
  // taps of every pass and in the envelope sample: every other symbol decodes exactly
  class test_saturated_roles extends pcr_test;
    function new(pcr_env env, int seed);
      super.new(env, seed);
      min_beats = 4 * 120;
      min_nibbles = 4 * 100 * 90;
    endfunction

    task one_run(bit qpsk, int lsel, real phase_deg, int channel_seed);
      int lanes[5] = '{0, 1, 23, 46, 47};
      env.scoreboard.note($sformatf(
                          "%s L=%0d carrier phase %f", qpsk ? "QPSK" : "16-QAM", 1 << lsel, phase_deg
                          ));
      env.new_channel(channel_seed, qpsk);
      pcr_channel_set_spoil(env.channel, 0);
      pcr_channel_set_phase(env.channel, phase_deg, -phase_deg, 0.0);
      env.configure(qpsk, lsel, 0, 0, 0, GAIN_RESET, 0.0);
      env.scoreboard.decode_mode = 1;
      env.scoreboard.decode_from_beat = 1;
      env.scoreboard.skip_saturated = 1;
      env.start_run();
      env.start_snoop();
      for (int beat = 0; beat < 120; beat++) begin
        if (beat >= 2) begin
          foreach (lanes[index])
          pcr_channel_force(env.channel, (beat + index) % 2, lanes[index], FORCE_CORNER);
          if (beat % 3 == 0)
            for (int lane = 10; lane < 13; lane++)
            pcr_channel_force(env.channel, beat % 2, lane, FORCE_CORNER);
        end
        env.stream.drive(env.channel);
        @(negedge env.vif.clk);
      end
      env.stream.idle();
      env.wait_quiet();
      env.stop_snoop();
      env.stop_run();
    endtask

    virtual task body();
      one_run(1, 0, 30.0, seed);
      one_run(1, 3, -25.0, seed + 1);
      one_run(0, 0, 20.0, seed + 2);
      one_run(0, 3, -15.0, seed + 3);
      env.require(env.scoreboard.rel_sat_checked > 2000, "too few saturated symbols checked");
    endtask
  endclass

  function automatic pcr_test make_test(string name, pcr_env env, int seed);
    test_align_limits align_limits;
    test_gain_legal gain_legal;
    test_saturated_roles saturated_roles;
    test_reg_reset reg_reset;
    test_static_offset static_offset;
    test_wrap wrap;
    test_zero_sat zero_sat;
    test_bubbles bubbles;
    test_reset_mid reset_mid;
    test_apb_midstream apb_midstream;
    test_random random_test;
    test_run_isolation run_isolation;
    test_latency latency;
    test_smoke smoke;
    test_dr02 dr02;
    test_dr03 dr03;
    test_dr04 dr04;
    test_dr09 dr09;
    test_dr10 dr10;
    test_dr13 dr13;
    test_dr14 dr14;
    test_dr15 dr15;
    test_drain_status drain_status;
    test_ring_subsets ring_subsets;
    test_middle_only middle_only;
    test_saturation_exact saturation_exact;
    test_overdriven_pol overdriven_pol;
    test_ring_mix_lead ring_mix_lead;
    test_ring_mix_start ring_mix_start;
    case (name)
      "reg_reset": begin
        reg_reset = new(env, seed);
        return reg_reset;
      end
      "static_offset": begin
        static_offset = new(env, seed);
        return static_offset;
      end
      "wrap": begin
        wrap = new(env, seed);
        return wrap;
      end
      "zero_sat": begin
        zero_sat = new(env, seed);
        return zero_sat;
      end
      "bubbles": begin
        bubbles = new(env, seed);
        return bubbles;
      end
      "reset_mid": begin
        reset_mid = new(env, seed);
        return reset_mid;
      end
      "apb_midstream": begin
        apb_midstream = new(env, seed);
        return apb_midstream;
      end
      "random": begin
        random_test = new(env, seed);
        return random_test;
      end
      "run_isolation": begin
        run_isolation = new(env, seed);
        return run_isolation;
      end
      "latency": begin
        latency = new(env, seed);
        return latency;
      end
      "smoke": begin
        smoke = new(env, seed);
        return smoke;
      end
      "dr02": begin
        dr02 = new(env, seed);
        return dr02;
      end
      "dr03": begin
        dr03 = new(env, seed);
        return dr03;
      end
      "dr04": begin
        dr04 = new(env, seed);
        return dr04;
      end
      "dr09": begin
        dr09 = new(env, seed);
        return dr09;
      end
      "dr10": begin
        dr10 = new(env, seed);
        return dr10;
      end
      "dr13": begin
        dr13 = new(env, seed);
        return dr13;
      end
      "dr14": begin
        dr14 = new(env, seed);
        return dr14;
      end
      "dr15": begin
        dr15 = new(env, seed);
        return dr15;
      end
      "drain_status": begin
        drain_status = new(env, seed);
        return drain_status;
      end
      "ring_subsets": begin
        ring_subsets = new(env, seed);
        return ring_subsets;
      end
      "middle_only": begin
        middle_only = new(env, seed);
        return middle_only;
      end
      "saturation_exact": begin
        saturation_exact = new(env, seed);
        return saturation_exact;
      end
      "overdriven_pol": begin
        overdriven_pol = new(env, seed);
        return overdriven_pol;
      end
      "ring_mix_lead": begin
        ring_mix_lead = new(env, seed);
        return ring_mix_lead;
      end
      "ring_mix_start": begin
        ring_mix_start = new(env, seed);
        return ring_mix_start;
      end
      "align_limits": begin
        align_limits = new(env, seed);
        return align_limits;
      end
      "gain_legal": begin
        gain_legal = new(env, seed);
        return gain_legal;
      end
      "saturated_roles": begin
        saturated_roles = new(env, seed);
        return saturated_roles;
      end
      default: return null;
    endcase
  endfunction

endpackage
