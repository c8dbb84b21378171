package pcr_tb_burst_pkg;

  import pcr_pkg::*;
  import pcr_tb_pkg::*;

  localparam int MAX_BURSTS = 64;
  localparam int OFFSET_TOLERANCE = 1 << 14;
  // a W_EST read completing at edge E shows the beat accepted at edge E - 41
  localparam int W_EST_LAG = 41;

  // register values of the burst tests
  localparam int GATE_OPEN_VALUE = 600;
  localparam int GATE_CLOSE_VALUE = 400;
  localparam int GATE_HOLD_VALUE = 47;

  import "DPI-C" function void pcr_model_free(chandle h);
  import "DPI-C" function int pcr_model_irq(
    chandle h,
    longint edge_number
  );

  // burst channel
  localparam int BURST_FULL = 0;
  localparam int BURST_NO_SYNC = 1;
  localparam int BURST_PART_A_ONLY = 2;
  localparam int SEGMENT_GUARD = 0;
  localparam int SEGMENT_STEADY = 1;
  localparam int SEGMENT_DATA = 2;

  import "DPI-C" function chandle pcr_burst_channel_new(
    int lanes,
    int seed
  );
  import "DPI-C" function void pcr_burst_channel_free(chandle h);
  import "DPI-C" function void pcr_burst_channel_set_modulation(
    chandle h,
    int qpsk
  );
  import "DPI-C" function void pcr_burst_channel_set_noise(
    chandle h,
    int enable,
    real esn0_db
  );
  import "DPI-C" function void pcr_burst_channel_set_linewidth(
    chandle h,
    real linewidth_ts
  );
  import "DPI-C" function void pcr_burst_channel_set_chirp(
    chandle h,
    real chirp_hz_per_s
  );
  import "DPI-C" function void pcr_burst_channel_set_ring_weights(
    chandle h,
    int inner,
    int middle_plus,
    int middle_minus,
    int outer
  );
  import "DPI-C" function void pcr_burst_channel_set_pol_gain(
    chandle h,
    real gain0,
    real gain1
  );
  import "DPI-C" function longint pcr_burst_channel_start(
    chandle h,
    int burst
  );
  import "DPI-C" function longint pcr_burst_channel_payload_start(
    chandle h,
    int burst
  );
  import "DPI-C" function void pcr_burst_channel_set_guard(
    chandle h,
    real rms_lsb
  );
  import "DPI-C" function int pcr_burst_channel_add_burst(
    chandle h,
    real offset_rs,
    real phase_deg,
    real power,
    int payload_len,
    int format
  );
  import "DPI-C" function void pcr_burst_channel_cut(
    chandle h,
    int burst,
    int symbols
  );
  import "DPI-C" function void pcr_burst_channel_add_segment(
    chandle h,
    int kind,
    int symbols,
    real offset_rs,
    real power
  );
  import "DPI-C" function longint pcr_burst_channel_queued(chandle h);
  import "DPI-C" function longint pcr_burst_channel_position(chandle h);
  import "DPI-C" function void pcr_burst_channel_beat(
    chandle h,
    output in_beat_t tdata
  );
  import "DPI-C" function int pcr_burst_channel_burst(
    chandle h,
    int lane
  );
  import "DPI-C" function int pcr_burst_channel_payload_index(
    chandle h,
    int lane
  );
  import "DPI-C" function int pcr_burst_channel_sent(
    chandle h,
    int pol,
    int lane
  );
  import "DPI-C" function int pcr_burst_channel_lock(
    chandle h,
    int burst
  );
  import "DPI-C" function real pcr_burst_channel_offset(
    chandle h,
    int burst
  );

  // channel data of one driven beat
  class pcr_burst_info;
    int burst[TB_LANES];
    int payload[TB_LANES];
    int sent[2][TB_LANES];
    bit sat[2][TB_LANES];
  endclass

  typedef struct {
    int flags;
    int offset;
    int lock;
    int sat;
  } report_read_t;

  // expected beats from the burst build of the model, and the checks against the channel
  class pcr_burst_scoreboard extends pcr_scoreboard;
    pcr_burst_info burst_driven[longint];
    pcr_burst_info burst_inputs[longint];
    int irq_expected;

    // per burst, from the channel
    int payload_len[MAX_BURSTS];
    int next_payload[MAX_BURSTS];
    int delivered[MAX_BURSTS];
    int accepted_payload[MAX_BURSTS];
    // saturated symbols have reliability 0, checked where no lane alignment is set, and may be
    // left out of the decode check
    bit check_sat;
    bit skip_saturated;
    bit decode_exact;
    int kept_lanes;
    int truncated_beats;
    int tlast_beats;
    int start_beats;
    out_keep_t captured_keep[$];
    bit captured_last[$];

    // acceptance follows the enable, so the counter check of the base class can run
    longint active_from;
    longint active_until;

    function new(virtual pcr_tb_if vif);
      super.new(vif);
      pcr_model_free(model);
      model = pcr_model_new(TB_LANES, 1);
      if (model == null) $fatal(1, "reference model did not start");
      latency = pcr_model_latency(model);
      drain_clocks = latency + 2;
      if (latency != int'(LATENCY_BURST))
        error($sformatf(
              "latency %0d of the specification, package LATENCY_BURST %0d", latency, LATENCY_BURST
              ));
      decode_exact = 1;
      check_sat = 1;
      active_from = -1;
      active_until = -1;
      foreach (payload_len[burst]) payload_len[burst] = -1;
    endfunction

    // called once per rising edge, before any register of the design updates
    function void burst_tick();
      edge_count++;
      drain_burst_model();

      if (vif.rst_n !== 1'b1) begin
        if (vif.m_tvalid !== 1'b0) error("m_tvalid not low in reset");
        else check_idle_bus();
        if (vif.pready !== 1'b0) error("pready not low in reset");
        if (vif.irq !== 1'b0) error("irq not low in reset");
        if (!in_reset) begin
          pcr_model_reset(model);
          expected.delete();
          burst_inputs.delete();
          counter_log.delete();
          clear_edge = '{default: 0};
          in_reset = 1;
          active_from = -1;
          active_until = -1;
        end
        irq_expected  = 0;
        access_clocks = 0;
        burst_driven.delete();
        return;
      end
      in_reset = 0;

      if (vif.irq !== 1'(irq_expected))
        error($sformatf("irq %b, model %0d", vif.irq, irq_expected));
      check_burst_output();

      if (vif.s_tvalid === 1'b1) begin
        pcr_model_beat_in(model, edge_count, vif.s_tdata);
        record_burst_input();
      end else if (vif.s_tvalid !== 1'b0) begin
        error("s_tvalid unknown");
      end
      if (burst_driven.exists(edge_count)) burst_driven.delete(edge_count);

      monitor_apb();
      if (apb_done && access_clocks == 0 && vif.pready === 1'b1 && apb_write &&
          apb_addr == ADDR_CTRL && apb_strb[0])
        follow_enable(apb_wdata[0]);
      irq_expected = pcr_model_irq(model, edge_count);
      drain_burst_model();
    endfunction

    // activation and deactivation edges of the interface chapter
    function void follow_enable(bit enable);
      bit active = active_from >= 0 && active_from <= edge_count + 1 &&
          (active_until < 0 || active_until >= edge_count + 1);
      bit draining = active_until >= 0 && edge_count <= active_until + longint'(drain_clocks);
      if (enable && !active) begin
        active_from  = draining ? active_until + longint'(drain_clocks) + 1 : edge_count + 1;
        active_until = -1;
      end else if (!enable && active) begin
        active_until = edge_count;
      end
    endfunction

    function void record_burst_input();
      pcr_burst_info info;
      int sat = 0;
      int zero = 0;
      info = burst_driven.exists(edge_count) ? burst_driven[edge_count] : null;
      if (info == null) begin
        info = new();
        foreach (info.burst[lane]) begin
          info.burst[lane]   = -1;
          info.payload[lane] = -1;
          info.sent[0][lane] = -1;
          info.sent[1][lane] = -1;
        end
      end
      burst_inputs[edge_count] = info;
      for (int index = 0; index < 2 * TB_LANES; index++) begin
        bit [9:0] i_value = vif.s_tdata[index*20+:10];
        bit [9:0] q_value = vif.s_tdata[index*20+10+:10];
        if (i_value == 0 && q_value == 0) zero++;
        if (i_value == 10'h200 || i_value == 10'h1FF || q_value == 10'h200 || q_value == 10'h1FF)
        begin
          sat++;
          info.sat[index/TB_LANES][index%TB_LANES] = 1;
        end
      end
      if (active_from >= 0 && edge_count >= active_from &&
          (active_until < 0 || edge_count <= active_until)) begin
        counter_log.push_back('{edge_count, longint'(sat), longint'(zero)});
        accepted_beats++;
        foreach (info.payload[lane])
        if (info.payload[lane] >= 0 && info.burst[lane] >= 0 && info.burst[lane] < MAX_BURSTS)
          accepted_payload[info.burst[lane]]++;
      end
    endfunction

    function void drain_burst_model();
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
        expected.push_back(beat);
        expected_total++;
      end
    endfunction

    function void check_burst_output();
      pcr_expected beat;
      while (expected.size() > 0 && expected[0].edge_number < edge_count) begin
        beat = expected.pop_front();
        error($sformatf("expected output beat for edge %0d did not appear", beat.edge_number));
      end
      if (expected.size() > 0 && expected[0].edge_number == edge_count) begin
        beat = expected.pop_front();
        if (vif.m_tvalid !== 1'b1) error("m_tvalid low where an output beat is expected");
        else compare_burst(beat);
      end else if (vif.m_tvalid !== 1'b0) begin
        error($sformatf("unexpected m_tvalid %b", vif.m_tvalid));
      end else begin
        check_idle_bus();
      end
    endfunction

    function void compare_burst(pcr_expected beat);
      out_data_t data = vif.m_tdata;
      out_keep_t keep = vif.m_tkeep;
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
                  "edge %0d lane %0d tdata %02h, model %02h",
                  beat.edge_number,
                  lane,
                  data[8*lane+:8],
                  beat.tdata[8*lane+:8]
                  ));
            break;
          end
        end
      end
      if (user != beat.tuser)
        error($sformatf("edge %0d m_tuser differs from the model", edge_count));
      if (keep != beat.tkeep) error($sformatf("m_tkeep %h, model %h", keep, beat.tkeep));
      if (int'(vif.m_tlast) != beat.tlast)
        error($sformatf("m_tlast %b, model %0d", vif.m_tlast, beat.tlast));
      if (capture) begin
        captured_data.push_back(data);
        captured_user.push_back(user);
        captured_keep.push_back(keep);
        captured_last.push_back(vif.m_tlast);
      end
      check_payload(beat.edge_number - longint'(latency), data, keep, user);
    endfunction

    // kept lanes against the payload the channel sent
    function void check_payload(longint in_edge, out_data_t data, out_keep_t keep, out_user_t user);
      pcr_burst_info info;
      bit holds_first = 0;
      bit holds_last = 0;
      longint stale[$];
      if (!burst_inputs.exists(in_edge)) begin
        error($sformatf("output beat has no input beat at edge %0d", in_edge));
        return;
      end
      info = burst_inputs[in_edge];
      if (verbose)
        note($sformatf(
             "output of input edge %0d: keep %h last %b, lane 0 of burst %0d payload %0d",
             in_edge,
             keep,
             vif.m_tlast,
             info.burst[0],
             info.payload[0]
             ));
      foreach (burst_inputs[key]) if (key < in_edge) stale.push_back(key);
      foreach (stale[index]) burst_inputs.delete(stale[index]);

      if (keep == '0) begin
        truncated_beats++;
        if (vif.m_tlast !== 1'b1) error("beat without payload lanes and without m_tlast");
      end
      if (vif.m_tlast === 1'b1) tlast_beats++;
      for (int lane = 0; lane < TB_LANES; lane++) begin
        int burst = info.burst[lane];
        int index = info.payload[lane];
        if (!keep[lane]) continue;
        kept_lanes++;
        if (burst < 0 || index < 0) begin
          error($sformatf("edge %0d lane %0d kept outside the payload", in_edge, lane));
          continue;
        end
        if (burst < MAX_BURSTS) begin
          if (index != next_payload[burst])
            error($sformatf(
                  "burst %0d delivered payload symbol %0d, expected %0d",
                  burst,
                  index,
                  next_payload[burst]
                  ));
          next_payload[burst] = index + 1;
          delivered[burst]++;
          if (index == 0) holds_first = 1;
          if (index == payload_len[burst] - 1) holds_last = 1;
        end
        for (int pol = 0; pol < 2; pol++) begin
          int sent = info.sent[pol][lane];
          int seen = int'(data[8*lane+4*pol+:4]);
          if (check_sat && info.sat[pol][lane]) begin
            rel_sat_checked++;
            if (user[3*(2*lane+pol)+:3] != 0)
              error($sformatf(
                    "burst %0d payload symbol %0d pol %0d reliability %0d on a saturated symbol",
                    burst,
                    index,
                    pol,
                    user[3*(2*lane+pol)+:3]
                    ));
          end
          if (sent < 0 || !decode_exact || (skip_saturated && info.sat[pol][lane])) continue;
          nibbles_checked++;
          if (seen != sent)
            error($sformatf(
                  "burst %0d payload symbol %0d pol %0d decoded %x, sent %x",
                  burst,
                  index,
                  pol,
                  seen,
                  sent
                  ));
        end
      end
      if (keep != '0) begin
        if (user[USER_BITS-1] != holds_first)
          error($sformatf(
                "start marker %b on a beat %s payload symbol 0",
                user[USER_BITS-1],
                holds_first ? "with" : "without"
                ));
        if (holds_last && vif.m_tlast !== 1'b1) error("m_tlast low on the last payload symbol");
        if (holds_first) start_beats++;
      end
    endfunction
  endclass

  class pcr_burst_env extends pcr_env;
    pcr_burst_scoreboard burst_scoreboard;
    chandle burst_channel;
    int bursts;
    real burst_offset[MAX_BURSTS];
    int burst_lock[MAX_BURSTS];
    longint last_edge[MAX_BURSTS];

    function new(virtual pcr_tb_if vif, string test_name, int seed);
      super.new(vif, test_name, seed);
      burst_scoreboard = new(vif);
      scoreboard = burst_scoreboard;
      apb = new(vif, burst_scoreboard, random);
      stream = new(vif, burst_scoreboard, random);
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
          ADDR_ZERO_COUNT,
          ADDR_GATE_OPEN,
          ADDR_GATE_CLOSE,
          ADDR_GATE_HOLD,
          ADDR_PAYLOAD_LEN,
          ADDR_PREAMBLE_TH,
          ADDR_SYNC_TH,
          ADDR_SYNC_TIMEOUT,
          ADDR_BURST_COUNT,
          ADDR_LOST_COUNT,
          ADDR_NOSYNC_COUNT,
          ADDR_IRQ_EN,
          ADDR_IRQ_STATUS,
          ADDR_REPORT_OFFSET,
          ADDR_REPORT_LOCK,
          ADDR_REPORT_SAT,
          ADDR_REPORT_FLAGS
      };
    endfunction

    function void new_burst_channel(int seed, bit qpsk);
      if (burst_channel != null) pcr_burst_channel_free(burst_channel);
      burst_channel = pcr_burst_channel_new(TB_LANES, seed);
      pcr_burst_channel_set_modulation(burst_channel, int'(qpsk));
      bursts = 0;
    endfunction

    // guard so that preamble symbol 0 of the next burst falls on the lane
    function void guard_to_lane(int lane, int minimum = 192);
      longint position = pcr_burst_channel_queued(
          burst_channel
      ) + pcr_burst_channel_position(
          burst_channel
      );
      int pad = int'((longint'(lane) - position - longint'(minimum)) % longint'(TB_LANES));
      if (pad < 0) pad += TB_LANES;
      pcr_burst_channel_add_segment(burst_channel, SEGMENT_GUARD, minimum + pad, 0.0, 1.0);
    endfunction

    function int add_burst(real offset_rs, real power, int payload, int format = BURST_FULL,
                           real phase_deg = -1.0);
      int number;
      if (phase_deg < 0.0) phase_deg = random.uniform(0.0, 360.0);
      number =
          pcr_burst_channel_add_burst(burst_channel, offset_rs, phase_deg, power, payload, format);
      if (number < 0 || number >= MAX_BURSTS) $fatal(1, "burst channel is full");
      burst_offset[number] = offset_rs;
      burst_lock[number] = pcr_burst_channel_lock(burst_channel, number);
      burst_scoreboard.payload_len[number] = (format == BURST_FULL) ? payload : -1;
      bursts = number + 1;
      return number;
    endfunction

    // drive one valid beat from the burst channel, called at a falling edge
    function void drive_burst();
      in_beat_t data;
      pcr_burst_info info = new();
      pcr_burst_channel_beat(burst_channel, data);
      for (int lane = 0; lane < TB_LANES; lane++) begin
        info.burst[lane]   = pcr_burst_channel_burst(burst_channel, lane);
        info.payload[lane] = pcr_burst_channel_payload_index(burst_channel, lane);
        info.sent[0][lane] = pcr_burst_channel_sent(burst_channel, 0, lane);
        info.sent[1][lane] = pcr_burst_channel_sent(burst_channel, 1, lane);
        if (info.burst[lane] >= 0 && info.burst[lane] < MAX_BURSTS)
          last_edge[info.burst[lane]] = burst_scoreboard.edge_count + 1;
      end
      burst_scoreboard.burst_driven[burst_scoreboard.edge_count+1] = info;
      vif.s_tvalid = 1;
      vif.s_tdata = data;
    endfunction

    // every queued symbol, then guard beats, with register reads at random points until the
    // output has left
    task send_queued(int bubble_percent = 0, int max_run = 4, int guard_beats = 4);
      start_snoop();
      while (pcr_burst_channel_queued(burst_channel) > 0) send_beat(bubble_percent, max_run);
      repeat (guard_beats) send_beat(0, 0);
      stream.idle();
    endtask

    task send_beat(int bubble_percent = 0, int max_run = 4);
      if (bubble_percent > 0 && random.chance(bubble_percent)) begin
        repeat (random.range(
            1, max_run
        )) begin
          stream.bubble();
          @(negedge vif.clk);
        end
      end
      drive_burst();
      @(negedge vif.clk);
    endtask

    task setup(bit qpsk, int lsel, bit rate_seed, int payload, int sync_th = 110,
               int sync_timeout = 300, real init_rs = 0.0, int preamble_th = 100);
      write_ok(ADDR_GATE_OPEN, GATE_OPEN_VALUE);
      write_ok(ADDR_GATE_CLOSE, GATE_CLOSE_VALUE);
      write_ok(ADDR_GATE_HOLD, GATE_HOLD_VALUE);
      write_ok(ADDR_PAYLOAD_LEN, payload);
      write_ok(ADDR_PREAMBLE_TH, preamble_th);
      write_ok(ADDR_SYNC_TH, sync_th);
      write_ok(ADDR_SYNC_TIMEOUT, sync_timeout);
      write_ok(ADDR_IRQ_EN, 1);
      write_ok(ADDR_INIT_OFFSET, offset_code(init_rs));
      write_ok(ADDR_CTRL, {26'd0, rate_seed, 1'b0, 2'(lsel), qpsk, 1'b1});
    endtask

    task wait_burst_quiet();
      int waited = 0;
      while (scoreboard.expected.size() > 0 && waited < scoreboard.latency + 64) begin
        @(negedge vif.clk);
        waited++;
      end
      if (scoreboard.expected.size() > 0)
        scoreboard.error($sformatf("%0d expected beats never appeared", scoreboard.expected.size()
                         ));
      stop_snoop();
      repeat (scoreboard.latency + 4) @(negedge vif.clk);
    endtask

    task read_value(bit [11:0] addr, output int value);
      bit [31:0] data;
      read_ok(addr, data);
      value = int'(data);
    endtask

    // oldest report, then pop it
    task pop_report(output report_read_t report);
      read_value(ADDR_REPORT_FLAGS, report.flags);
      read_value(ADDR_REPORT_OFFSET, report.offset);
      read_value(ADDR_REPORT_LOCK, report.lock);
      read_value(ADDR_REPORT_SAT, report.sat);
      write_ok(ADDR_REPORT_POP, 0);
    endtask

    // a report of a burst that synced, against the channel
    task expect_report(int burst, bit check_offset = 1);
      report_read_t report;
      int error;
      pop_report(report);
      require(report.flags == 1, $sformatf(
              "burst %0d: report flags %0h, expected 1", burst, report.flags));
      require(report.lock == burst_lock[burst], $sformatf(
              "burst %0d: lock %0d, channel %0d", burst, report.lock, burst_lock[burst]));
      error = report.offset - offset_code(burst_offset[burst]);
      error = (error << 8) >>> 8;
      if (check_offset)
        require(error <= OFFSET_TOLERANCE && error >= -OFFSET_TOLERANCE, $sformatf(
                "burst %0d: offset %0d, channel %0d",
                burst,
                report.offset,
                offset_code(
                    burst_offset[burst]
                )
                ));
    endtask

    task expect_nosync_report(string what);
      report_read_t report;
      pop_report(report);
      require(report.flags == 3 && report.lock == 0, $sformatf(
              "%s: report flags %0h lock %0d, expected a no-sync report",
              what,
              report.flags,
              report.lock
              ));
    endtask

    task expect_empty();
      int flags;
      read_value(ADDR_REPORT_FLAGS, flags);
      require(flags == 0, $sformatf("report FIFO not empty, flags %0h", flags));
    endtask

    // beats from the channel until the next one starts at the symbol
    task send_until(longint symbol);
      while (pcr_burst_channel_position(burst_channel) < symbol) send_beat();
    endtask

    task write_burst_settings(int gate_open, int gate_close, int gate_hold, int payload,
                              int preamble_th, int sync_th, int sync_timeout);
      write_ok(ADDR_GATE_OPEN, gate_open);
      write_ok(ADDR_GATE_CLOSE, gate_close);
      write_ok(ADDR_GATE_HOLD, gate_hold);
      write_ok(ADDR_PAYLOAD_LEN, payload);
      write_ok(ADDR_PREAMBLE_TH, preamble_th);
      write_ok(ADDR_SYNC_TH, sync_th);
      write_ok(ADDR_SYNC_TIMEOUT, sync_timeout);
    endtask

    // W_EST within one phase LSB per symbol of the offset
    task expect_w_est(real offset_rs, string what);
      int value;
      int error;
      read_value(ADDR_W_EST, value);
      error = ((value - offset_code(offset_rs)) << 8) >>> 8;
      require(error <= OFFSET_TOLERANCE && error >= -OFFSET_TOLERANCE, $sformatf(
              "%s: W_EST 0x%06h, expected 0x%06h", what, value, offset_code(offset_rs)));
    endtask

    // a no-sync report with its offset and out-of-range flag
    task expect_nosync_flags(int flags, real offset_rs, string what);
      report_read_t report;
      int error;
      pop_report(report);
      error = ((report.offset - offset_code(offset_rs)) << 8) >>> 8;
      require(report.flags == flags && report.lock == 0, $sformatf(
              "%s: report flags 0x%02h lock %0d, expected 0x%02h and 0", what, report.flags,
              report.lock, flags));
      require(error <= OFFSET_TOLERANCE && error >= -OFFSET_TOLERANCE, $sformatf(
              "%s: REPORT_OFFSET 0x%06h, expected 0x%06h", what, report.offset,
              offset_code(offset_rs)));
    endtask

    task expect_count(bit [11:0] addr, int expected, string name);
      int count;
      read_value(addr, count);
      require(count == expected, $sformatf("%s %0d, expected %0d", name, count, expected));
    endtask

    // per-burst tallies start again with a new channel
    function void forget_bursts();
      burst_scoreboard.next_payload = '{default: 0};
      burst_scoreboard.delivered = '{default: 0};
      burst_scoreboard.accepted_payload = '{default: 0};
    endfunction

    // every payload symbol of the burst delivered once and in order
    function void require_delivered(int burst, int count);
      require(burst_scoreboard.delivered[burst] == count, $sformatf(
              "burst %0d: %0d payload symbols delivered, expected %0d",
              burst,
              burst_scoreboard.delivered[burst],
              count
              ));
    endfunction
  endclass

  class pcr_burst_test;
    pcr_burst_env env;
    int seed;
    int min_beats;
    int min_nibbles;
    int min_reads;

    function new(pcr_burst_env env, int seed);
      this.env = env;
      this.seed = seed;
      min_beats = 1;
      min_nibbles = 0;
      min_reads = env.snoop_addresses.size();
    endfunction

    virtual task body();
    endtask

    function void summary();
      pcr_burst_scoreboard sb = env.burst_scoreboard;
      $display("register reads during traffic: %0d", env.snoop_total);
      env.require_snooped(min_reads);
      $display("checks: %0d beats, %0d kept lanes, %0d nibbles, %0d apb accesses",
               sb.beats_checked, sb.kept_lanes, sb.nibbles_checked, sb.apb_checked);
      if (sb.beats_checked < min_beats)
        sb.error($sformatf("only %0d output beats compared, %0d needed", sb.beats_checked, min_beats
                 ));
      if (sb.nibbles_checked < min_nibbles)
        sb.error($sformatf(
                 "only %0d decoded nibbles compared, %0d needed", sb.nibbles_checked, min_nibbles));
      if (sb.expected.size() != 0)
        sb.error($sformatf("%0d expected beats left over", sb.expected.size()));
    endfunction
  endclass

  // three noise-free bursts, decoded from payload symbol 0
  class test_burst_basic extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 3 * 960 * 2;
    endfunction

    virtual task body();
      real offsets [3] = '{0.05, -0.1, 0.15};
      int  count;
      int  checked;
      env.new_burst_channel(seed, 0);
      env.setup(0, 1, 0, 960);
      foreach (offsets[burst]) begin
        env.guard_to_lane(7 + 13 * burst);
        void'(env.add_burst(offsets[burst], 1.0, 960));
      end
      env.guard_to_lane(0);
      env.send_queued();
      env.wait_burst_quiet();
      foreach (offsets[burst]) begin
        env.require_delivered(burst, 960);
        env.expect_report(burst);
      end
      env.expect_empty();
      env.read_value(ADDR_BURST_COUNT, count);
      env.require(count == 3, $sformatf("BURST_COUNT %0d, expected 3", count));
      env.read_value(ADDR_NOSYNC_COUNT, count);
      env.require(count == 0, $sformatf("NOSYNC_COUNT %0d, expected 0", count));
      // input counters against the testbench's own tally
      checked = env.burst_scoreboard.counter_checked;
      env.read_value(ADDR_BEAT_COUNT, count);
      env.read_value(ADDR_SAT_COUNT, count);
      env.read_value(ADDR_ZERO_COUNT, count);
      env.require(env.burst_scoreboard.counter_checked == checked + 3, "counter reads not checked");
      env.require(env.burst_scoreboard.tlast_beats == 3, "m_tlast count");
      env.require(env.burst_scoreboard.start_beats == 3, "start marker count");
    endtask
  endclass

  // preamble symbol 0 on lane 47, both modulations
  class test_burst_lane47 extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 2 * 2 * 720 * 2;
    endfunction

    virtual task body();
      for (int mode = 0; mode < 2; mode++) begin
        env.new_burst_channel(seed + mode, mode[0]);
        env.setup(mode[0], 2 + mode, mode[0], 720);
        env.guard_to_lane(TB_LANES - 1);
        void'(env.add_burst(0.08, 0.9, 720));
        env.guard_to_lane(TB_LANES - 1);
        void'(env.add_burst(-0.17, 1.1, 720));
        env.guard_to_lane(0);
        env.send_queued();
        env.wait_burst_quiet();
        for (int burst = 0; burst < 2; burst++) begin
          env.require_delivered(burst, 720);
          env.expect_report(burst);
        end
        env.burst_scoreboard.next_payload = '{default: 0};
        env.burst_scoreboard.delivered = '{default: 0};
      end
    endtask
  endclass

  // minimum guard, offsets of opposite sign, reports read only at the end
  class test_burst_back_to_back extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 8 * 480 * 2;
    endfunction

    virtual task body();
      int  count;
      real offsets[8] = '{0.1, -0.1, 0.1, -0.1, 0.15, -0.05, 0.15, -0.05};
      env.new_burst_channel(seed, 0);
      env.setup(0, 1, 1, 480);
      for (int burst = 0; burst < 8; burst++) begin
        pcr_burst_channel_add_segment(env.burst_channel, SEGMENT_GUARD, 192, 0.0, 1.0);
        void'(env.add_burst(offsets[burst], env.random.uniform(0.8, 1.2), 480));
      end
      env.guard_to_lane(0);
      env.send_queued();
      env.wait_burst_quiet();
      for (int burst = 0; burst < 8; burst++) begin
        env.require_delivered(burst, 480);
        env.expect_report(burst);
      end
      env.expect_empty();
      env.read_value(ADDR_BURST_COUNT, count);
      env.require(count == 8, $sformatf("BURST_COUNT %0d, expected 8", count));
    endtask
  endclass

  // loud stretches without a burst format: every gate opening ends without sync
  class test_burst_lookalike extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_beats = 0;
    endfunction

    virtual task body();
      int openings;
      int nosyncs;
      int reports;
      report_read_t report;
      env.new_burst_channel(seed, 0);
      env.setup(0, 1, 1, 200, 110, 150);
      for (int stretch = 0; stretch < 12; stretch++) begin
        pcr_burst_channel_add_segment(env.burst_channel, SEGMENT_GUARD, env.random.range(192, 400),
                                      0.0, 1.0);
        case (stretch % 3)
          0:
          pcr_burst_channel_add_segment(env.burst_channel, SEGMENT_STEADY, env.random.range(80, 400
                                        ), env.random.uniform(-0.25, 0.25), 1.0);
          1:
          pcr_burst_channel_add_segment(env.burst_channel, SEGMENT_DATA, env.random.range(100, 500),
                                        env.random.uniform(-0.25, 0.25), 1.0);
          default:
          void'(env.add_burst(
              env.random.uniform(-0.25, 0.25), 1.0, env.random.range(0, 400), BURST_PART_A_ONLY
          ));
        endcase
      end
      pcr_burst_channel_add_segment(env.burst_channel, SEGMENT_GUARD, 400, 0.0, 1.0);
      env.send_queued();
      env.wait_burst_quiet();
      env.read_value(ADDR_BURST_COUNT, openings);
      env.read_value(ADDR_NOSYNC_COUNT, nosyncs);
      env.require(env.burst_scoreboard.beats_checked == 0, "a look-alike delivered payload");
      env.require(openings >= 12, $sformatf("only %0d gate openings for 12 stretches", openings));
      env.require(nosyncs == openings, $sformatf(
                  "%0d no-sync reports for %0d gate openings", nosyncs, openings));
      reports = 0;
      for (int index = 0; index < 16; index++) begin
        int flags;
        env.read_value(ADDR_REPORT_FLAGS, flags);
        if (flags == 0) break;
        env.expect_nosync_report("look-alike");
        reports++;
      end
      env.require(reports == openings, $sformatf(
                  "%0d reports for %0d gate openings", reports, openings));
    endtask
  endclass

  // reset in mid-burst, an access in the first clock after it, then a normal burst
  class test_burst_reset_mid extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 600 * 2;
      // a short stretch of traffic, so a part of the register map
      min_reads   = 12;
    endfunction

    virtual task body();
      bit [31:0] data;
      bit err;
      int count;
      env.new_burst_channel(seed, 0);
      env.setup(0, 1, 1, 600);
      env.guard_to_lane(10);
      void'(env.add_burst(0.12, 1.0, 600));
      // into the payload of the first burst, then reset
      repeat (12) env.send_beat();
      env.reset(3);
      env.apb.access(0, ADDR_ID, 0, 0, data, err, 1);
      env.require(!err && data == ID_VALUE, $sformatf(
                  "first read after reset: 0x%08h pslverr %b", data, err));
      // the rest of the interrupted burst arrives while the block is set up again
      fork
        env.send_queued();
        env.setup(0, 1, 1, 600);
      join
      env.expect_empty();
      env.guard_to_lane(25);
      void'(env.add_burst(-0.09, 1.0, 600));
      env.guard_to_lane(0);
      env.send_queued();
      env.wait_burst_quiet();
      env.require_delivered(0, 0);
      env.require_delivered(1, 600);
      env.expect_report(1);
      env.expect_empty();
      env.read_value(ADDR_BURST_COUNT, count);
      env.require(count == 1, $sformatf("BURST_COUNT %0d after reset, expected 1", count));
    endtask
  endclass

  // gate closing before detection and during the sync search
  class test_burst_gate_close_preamble extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 400 * 2;
    endfunction

    virtual task body();
      int cuts  [3] = '{20, 100, 200};
      int count;
      env.new_burst_channel(seed, 0);
      env.setup(0, 1, 1, 400, 110, 2000);
      foreach (cuts[index]) begin
        int burst;
        env.guard_to_lane(5 + 11 * index);
        burst = env.add_burst(0.05 - 0.1 * index, 1.0, 400);
        pcr_burst_channel_cut(env.burst_channel, burst, cuts[index]);
      end
      env.guard_to_lane(30);
      void'(env.add_burst(0.1, 1.0, 400));
      env.guard_to_lane(0);
      env.send_queued();
      env.wait_burst_quiet();
      foreach (cuts[index]) begin
        env.require_delivered(index, 0);
        env.expect_nosync_report($sformatf("cut at %0d", cuts[index]));
      end
      env.require_delivered(3, 400);
      env.expect_report(3);
      env.read_value(ADDR_NOSYNC_COUNT, count);
      env.require(count == 3, $sformatf("NOSYNC_COUNT %0d, expected 3", count));
    endtask
  endclass

  // gate closing in the payload truncates the burst at the closing beat
  class test_burst_gate_close_payload extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 2 * 500 * 2;
    endfunction

    virtual task body();
      report_read_t report;
      int burst;
      env.new_burst_channel(seed, 0);
      env.setup(0, 2, 1, 3000);
      env.guard_to_lane(17);
      burst = env.add_burst(-0.07, 1.0, 3000);
      pcr_burst_channel_cut(env.burst_channel, burst, 256 + 700);
      env.guard_to_lane(40);
      burst = env.add_burst(0.19, 1.0, 3000);
      pcr_burst_channel_cut(env.burst_channel, burst, 256 + 1234);
      env.guard_to_lane(0);
      env.send_queued();
      env.wait_burst_quiet();
      env.require(env.burst_scoreboard.truncated_beats == 2, $sformatf(
                  "%0d empty closing beats, expected 2", env.burst_scoreboard.truncated_beats));
      for (int index = 0; index < 2; index++) begin
        env.require(env.burst_scoreboard.delivered[index] >= (index == 0 ? 700 : 1234), $sformatf(
                    "burst %0d: only %0d payload symbols before the close",
                    index,
                    env.burst_scoreboard.delivered[index]
                    ));
        env.pop_report(report);
        env.require(report.flags == 5 && report.lock == env.burst_lock[index], $sformatf(
                    "burst %0d: flags %0h lock %0d, expected a truncated report with lock %0d",
                    index,
                    report.flags,
                    report.lock,
                    env.burst_lock[index]
                    ));
      end
      env.expect_empty();
    endtask
  endclass

  // no sync word within the timeout, then a normal burst
  class test_burst_sync_timeout extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 500 * 2;
    endfunction

    virtual task body();
      int count;
      env.new_burst_channel(seed, 1);
      env.setup(1, 3, 0, 500, 100, 250);
      env.guard_to_lane(3);
      void'(env.add_burst(0.02, 1.0, 800, BURST_NO_SYNC));
      env.guard_to_lane(44);
      void'(env.add_burst(-0.2, 1.0, 800, BURST_PART_A_ONLY));
      env.guard_to_lane(12);
      void'(env.add_burst(0.21, 1.0, 500));
      env.guard_to_lane(0);
      env.send_queued();
      env.wait_burst_quiet();
      env.expect_nosync_report("no sync word");
      env.expect_nosync_report("part A only");
      env.require_delivered(2, 500);
      env.expect_report(2);
      env.read_value(ADDR_NOSYNC_COUNT, count);
      env.require(count == 2, $sformatf("NOSYNC_COUNT %0d, expected 2", count));
    endtask
  endclass

  // sixteen stored, two lost, then a push that meets a pop
  class test_burst_fifo_full extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 19 * 96 * 2;
    endfunction

    virtual task body();
      int count;
      int flags;
      longint push_edge;
      report_read_t report;
      env.new_burst_channel(seed, 1);
      env.setup(1, 1, 1, 96);
      for (int burst = 0; burst < 19; burst++) begin
        env.guard_to_lane(env.random.range(0, TB_LANES - 1));
        void'(env.add_burst(env.random.uniform(-0.2, 0.2), 1.0, 96));
      end
      env.guard_to_lane(0);
      env.send_queued();
      env.stop_snoop();
      // the report of burst 18 is stored at the output edge of its last beat plus one
      push_edge = env.last_edge[18] + longint'(env.scoreboard.latency) + 1;
      while (env.burst_scoreboard.edge_count < push_edge - 3) @(negedge env.vif.clk);
      env.require(env.burst_scoreboard.edge_count == push_edge - 3, "pop write started late");
      begin
        bit [31:0] unused;
        bit err;
        env.apb.access(1, ADDR_REPORT_POP, 0, 4'hF, unused, err, 1);
      end
      env.wait_burst_quiet();
      env.read_value(ADDR_LOST_COUNT, count);
      env.require(count == 2, $sformatf("LOST_COUNT %0d, expected 2", count));
      for (int burst = 1; burst < 16; burst++) env.expect_report(burst);
      env.pop_report(report);
      env.require(report.flags == 'h11 && report.lock == env.burst_lock[18], $sformatf(
                  "report after the lost ones: flags %0h lock %0d, expected 11 and %0d",
                  report.flags,
                  report.lock,
                  env.burst_lock[18]
                  ));
      env.expect_empty();
    endtask
  endclass

  // settings written in mid-burst apply from the next burst
  class test_burst_regs_midburst extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = (2500 + 2000 + 300) * 2;
    endfunction

    virtual task body();
      env.new_burst_channel(seed, 0);
      env.setup(0, 1, 0, 2500);
      env.guard_to_lane(9);
      void'(env.add_burst(0.06, 1.0, 2500));
      // Long guards, so that the next burst starts after the length is written. The payload
      // reaches the output LATENCY_BURST clocks after the input, up to 29 beats after its last
      // input beat.
      env.guard_to_lane(31, 2880);
      void'(env.add_burst(-0.11, 1.0, 2000));
      env.guard_to_lane(2, 2880);
      void'(env.add_burst(0.16, 1.0, 300));
      env.guard_to_lane(0);
      fork
        env.send_queued();
        begin
          // in the preamble of burst 0
          env.clocks(8);
          env.write_ok(ADDR_CTRL, {26'd0, 1'b1, 1'b0, 2'd3, 1'b0, 1'b1});
          env.write_ok(ADDR_GAIN, 32'h0020_B562);
          env.write_ok(ADDR_SYNC_TH, 120);
          env.write_ok(ADDR_PREAMBLE_TH, 90);
          env.write_ok(ADDR_GATE_CLOSE, 380);
          env.write_ok(ADDR_INIT_OFFSET, offset_code(-0.1));
          // while burst 0 delivers its payload
          while (env.burst_scoreboard.delivered[0] == 0) @(negedge env.vif.clk);
          env.write_ok(ADDR_PAYLOAD_LEN, 2000);
          env.require(pcr_burst_channel_position(env.burst_channel) <
                      pcr_burst_channel_start(env.burst_channel, 1) - longint'(TB_LANES),
                      "PAYLOAD_LEN 2000 written after burst 1 started");
          while (env.burst_scoreboard.delivered[1] == 0) @(negedge env.vif.clk);
          env.write_ok(ADDR_PAYLOAD_LEN, 300);
          env.require(pcr_burst_channel_position(env.burst_channel) <
                      pcr_burst_channel_start(env.burst_channel, 2) - longint'(TB_LANES),
                      "PAYLOAD_LEN 300 written after burst 2 started");
          env.write_ok(ADDR_SYNC_TIMEOUT, 200);
          env.write_ok(ADDR_GATE_HOLD, 50);
        end
      join
      env.wait_burst_quiet();
      env.require_delivered(0, 2500);
      env.require_delivered(1, 2000);
      env.require_delivered(2, 300);
      for (int burst = 0; burst < 3; burst++) env.expect_report(burst);
    endtask
  endclass

  // the same bursts without and with bubbles in preamble and payload
  class test_burst_bubbles extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_beats = 2 * 3 * 12;
    endfunction

    virtual task body();
      out_data_t first_data[$];
      out_user_t first_user[$];
      out_keep_t first_keep[$];
      bit first_last[$];
      report_read_t first_reports[3];
      report_read_t report;
      env.setup(0, 2, 1, 600);
      for (int pass = 0; pass < 2; pass++) begin
        env.new_burst_channel(seed, 0);
        pcr_burst_channel_set_noise(env.burst_channel, 1, 22.0);
        pcr_burst_channel_set_linewidth(env.burst_channel, 1.0e-5);
        pcr_burst_channel_set_chirp(env.burst_channel, 8.0e15);
        env.guard_to_lane(4);
        void'(env.add_burst(0.09, 1.0, 600, BURST_FULL, 30.0));
        env.guard_to_lane(45);
        void'(env.add_burst(-0.14, 0.8, 600, BURST_FULL, 200.0));
        env.guard_to_lane(23);
        void'(env.add_burst(0.2, 1.2, 600, BURST_FULL, 300.0));
        env.guard_to_lane(0);
        env.burst_scoreboard.decode_exact = 0;
        env.burst_scoreboard.next_payload = '{default: 0};
        env.burst_scoreboard.delivered = '{default: 0};
        env.scoreboard.captured_data.delete();
        env.scoreboard.captured_user.delete();
        env.burst_scoreboard.captured_keep.delete();
        env.burst_scoreboard.captured_last.delete();
        env.scoreboard.capture = 1;
        env.send_queued(pass == 0 ? 0 : 35, 6);
        env.wait_burst_quiet();
        env.scoreboard.capture = 0;
        for (int burst = 0; burst < 3; burst++) begin
          env.require_delivered(burst, 600);
          env.pop_report(report);
          if (pass == 0) first_reports[burst] = report;
          else
            env.require(report == first_reports[burst], $sformatf(
                        "burst %0d: report differs with bubbles", burst));
        end
        if (pass == 0) begin
          first_data = env.scoreboard.captured_data;
          first_user = env.scoreboard.captured_user;
          first_keep = env.burst_scoreboard.captured_keep;
          first_last = env.burst_scoreboard.captured_last;
          env.require(first_data.size() > 0, "nothing captured");
        end else begin
          env.require(first_data.size() == env.scoreboard.captured_data.size(), $sformatf(
                      "%0d beats with bubbles, %0d without",
                      env.scoreboard.captured_data.size(),
                      first_data.size()
                      ));
          foreach (first_data[index]) begin
            if (index >= env.scoreboard.captured_data.size()) break;
            if (first_data[index] != env.scoreboard.captured_data[index] ||
                first_user[index] != env.scoreboard.captured_user[index] ||
                first_keep[index] != env.burst_scoreboard.captured_keep[index] ||
                first_last[index] != env.burst_scoreboard.captured_last[index]) begin
              env.require(0, $sformatf("output beat %0d differs with bubbles", index));
              break;
            end
          end
        end
      end
    endtask
  endclass

  // +0.2 Rs from INIT_OFFSET 0, seeded on part A
  class test_burst_seed extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 4 * 1200 * 2;
    endfunction

    virtual task body();
      for (int mode = 0; mode < 2; mode++) begin
        env.new_burst_channel(seed + mode, mode[0]);
        env.setup(mode[0], 1 + 2 * mode, !mode[0], 1200);
        env.guard_to_lane(mode == 0 ? 0 : 29);
        void'(env.add_burst(0.2, 1.0, 1200));
        env.guard_to_lane(mode == 0 ? 36 : 1);
        void'(env.add_burst(0.2, 1.0, 1200));
        env.guard_to_lane(0);
        fork
          env.send_queued();
          begin
            int value;
            int error;
            longint payload;
            // in the payload of the first burst, five beats after its start, which leaves the
            // read 20 clocks to complete
            payload = pcr_burst_channel_payload_start(env.burst_channel, 0);
            while (pcr_burst_channel_position(env.burst_channel) <
                   payload + (longint'(W_EST_LAG) + 5) * longint'(TB_LANES))
            @(negedge env.vif.clk);
            env.read_value(ADDR_W_EST, value);
            env.require(pcr_burst_channel_position(env.burst_channel) <=
                        payload + (longint'(W_EST_LAG) + 25) * longint'(TB_LANES),
                        "W_EST read after the first payload");
            error = ((value - offset_code(0.2)) << 8) >>> 8;
            env.require(error <= OFFSET_TOLERANCE && error >= -OFFSET_TOLERANCE, $sformatf(
                        "W_EST %0d in the payload, 0.2 Rs is %0d", value, offset_code(0.2)));
          end
        join
        env.wait_burst_quiet();
        for (int burst = 0; burst < 2; burst++) begin
          env.require_delivered(burst, 1200);
          env.expect_report(burst);
        end
        env.burst_scoreboard.next_payload = '{default: 0};
        env.burst_scoreboard.delivered = '{default: 0};
      end
    endtask
  endclass

  // noise-free payloads of ring subsets and QPSK at offsets up to 0.25 Rs, where the preamble
  // fixes the envelope before the ring mix changes
  class test_burst_ring_subsets extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = (5 + 3) * 3000 * 2;
    endfunction

    virtual task body();
      // weights inner, middle+, middle-, outer of each 16-QAM burst
      int weights[5][4] = '{
          '{1, 1, 1, 0},
          '{0, 1, 1, 0},
          '{0, 0, 0, 1},
          '{1, 0, 0, 0},
          '{1, 1, 1, 0}
      };
      real offsets[5] = '{0.25, -0.25, 0.17, -0.22, -0.08};
      for (int mode = 0; mode < 2; mode++) begin
        int bursts = mode == 0 ? 5 : 3;
        env.new_burst_channel(seed + mode, mode[0]);
        env.forget_bursts();
        env.setup(mode[0], mode == 0 ? 2 : 3, 0, 3000);
        for (int burst = 0; burst < bursts; burst++) begin
          env.guard_to_lane(env.random.range(0, TB_LANES - 1));
          pcr_burst_channel_set_ring_weights(env.burst_channel, weights[burst][0],
                                             weights[burst][1], weights[burst][2],
                                             weights[burst][3]);
          void'(env.add_burst(offsets[burst], 1.0, 3000));
        end
        env.guard_to_lane(0);
        env.send_queued();
        env.wait_burst_quiet();
        for (int burst = 0; burst < bursts; burst++) begin
          env.require_delivered(burst, 3000);
          env.expect_report(burst);
        end
        env.expect_empty();
      end
    endtask
  endclass

  // a disable in the payload, in part A and in the sync search, each followed by a burst that
  // starts after the block is enabled again
  class test_burst_disable_cut extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 3 * 1200 * 2;
    endfunction

    virtual task body();
      string where[3] = '{"payload", "part A", "sync search"};
      // the last accepted beat starts 48 to 95 symbols after this burst symbol, which puts it
      // in the payload, in part A, and between the seed window and the sync word
      int cut_symbol[3] = '{256 + 600, -40, 90};
      for (int scenario = 0; scenario < 3; scenario++) begin
        report_read_t report;
        int count;
        int accepted;
        longint start;
        longint last_beat;
        bit [31:0] ctrl = {26'd0, 1'b1, 1'b0, 2'd1, 1'b0, 1'b1};
        env.new_burst_channel(seed + scenario, 0);
        env.forget_bursts();
        env.setup(0, 1, 1, 1200);
        env.write_ok(ADDR_BURST_COUNT, 0);
        env.write_ok(ADDR_NOSYNC_COUNT, 0);
        // The cut burst sends more than PAYLOAD_LEN, so that it is still loud when the block runs
        // again. The drain and the writes take about 85 clocks, 4,100 symbols after the cut.
        env.guard_to_lane(11 + 9 * scenario);
        void'(env.add_burst(0.13 - 0.1 * scenario, 1.0, 6000));
        env.guard_to_lane(30, 600);
        void'(env.add_burst(-0.06 + 0.07 * scenario, 1.0, 1200));
        env.guard_to_lane(0);
        start = pcr_burst_channel_start(env.burst_channel, 0);
        fork
          env.send_queued();
          begin
            bit [31:0] unused;
            bit err;
            // the write completes three edges after it starts, so the beat driven now is the
            // second last one accepted
            @(negedge env.vif.clk);
            while (pcr_burst_channel_position(
                env.burst_channel
            ) < start + longint'(cut_symbol[scenario]) - 144)
            @(negedge env.vif.clk);
            env.stop_snoop();
            do begin
              @(negedge env.vif.clk);
              #1;
            end while (pcr_burst_channel_position(
                env.burst_channel
            ) < start + longint'(cut_symbol[scenario]));
            last_beat = pcr_burst_channel_position(env.burst_channel) + longint'(TB_LANES) - start;
            env.apb.access(1, ADDR_CTRL, ctrl & ~32'h1, 4'hF, unused, err, 1);
            env.require(!err, "disable answered with pslverr");
            accepted = env.burst_scoreboard.accepted_payload[0];
            env.start_snoop();
            env.clocks(env.burst_scoreboard.drain_clocks + env.random.range(1, 8));
            env.write_ok(ADDR_CTRL, ctrl);
            env.require(pcr_burst_channel_position(env.burst_channel) <
                        pcr_burst_channel_payload_start(env.burst_channel, 0) + 6000 - longint'(TB_LANES),
                        "enabled again after the cut burst had ended");
          end
        join
        env.wait_burst_quiet();
        env.scoreboard.note($sformatf(
                            "disable in the %s, last beat from burst symbol %0d: %0d of burst 0 delivered, %0d accepted",
                            where[scenario],
                            last_beat,
                            env.burst_scoreboard.delivered[0],
                            accepted
                            ));
        env.pop_report(report);
        if (scenario == 0) begin
          env.require(accepted > 0 && env.burst_scoreboard.delivered[0] == accepted, $sformatf(
                      "%0d payload symbols delivered, %0d accepted before the disable",
                      env.burst_scoreboard.delivered[0],
                      accepted
                      ));
          env.require(env.burst_scoreboard.truncated_beats == 1, $sformatf(
                      "%0d closing beats, expected 1", env.burst_scoreboard.truncated_beats));
          env.require(report.flags == 5 && report.lock == env.burst_lock[0], $sformatf(
                      "cut in the payload: flags %0h lock %0d, expected 5 and %0d",
                      report.flags,
                      report.lock,
                      env.burst_lock[0]
                      ));
        end else begin
          env.require_delivered(0, 0);
          env.require(report.flags == 3 && report.lock == 0, $sformatf(
                      "cut in the %s: flags %0h lock %0d, expected a no-sync report",
                      where[scenario],
                      report.flags,
                      report.lock
                      ));
        end
        env.require_delivered(1, 1200);
        env.expect_report(1);
        env.expect_empty();
        env.read_value(ADDR_BURST_COUNT, count);
        env.require(count == 2, $sformatf("BURST_COUNT %0d, expected 2", count));
        env.read_value(ADDR_NOSYNC_COUNT, count);
        env.require(count == (scenario == 0 ? 0 : 1), $sformatf("NOSYNC_COUNT %0d", count));
        env.burst_scoreboard.truncated_beats = 0;
      end
    endtask
  endclass

  // polarization 0 overdriven so that its outer points clip, in a burst at zero offset where
  // every outer point of part A clips and in bursts at other offsets and phases: every payload
  // symbol that is not saturated decodes exactly
  class test_burst_clipped_pol extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 5 * 1200 * 2;
    endfunction

    virtual task body();
      real offsets[3] = '{0.0, 0.2, -0.15};
      real phases [3] = '{47.0, 10.0, 200.0};
      env.burst_scoreboard.skip_saturated = 1;
      for (int mode = 0; mode < 2; mode++) begin
        int bursts = mode == 0 ? 3 : 2;
        env.new_burst_channel(seed + mode, mode[0]);
        env.forget_bursts();
        pcr_burst_channel_set_pol_gain(env.burst_channel, mode == 0 ? 1.25 : 1.5, 1.0);
        env.setup(mode[0], 1, 0, 1500);
        for (int burst = 0; burst < bursts; burst++) begin
          env.guard_to_lane(env.random.range(0, TB_LANES - 1));
          void'(env.add_burst(offsets[burst], 1.0, 1500, BURST_FULL, phases[burst]));
        end
        env.guard_to_lane(0);
        env.send_queued();
        env.wait_burst_quiet();
        for (int burst = 0; burst < bursts; burst++) begin
          env.require_delivered(burst, 1500);
          env.expect_report(burst);
        end
        env.expect_empty();
      end
      env.require(env.burst_scoreboard.rel_sat_checked > 500, $sformatf(
                  "only %0d saturated payload symbols", env.burst_scoreboard.rel_sat_checked));
    endtask
  endclass

  // every ring subset as the payload of bursts with a normal preamble, at each L and at offsets
  // across the seeded capture range
  class test_burst_ring_mix extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 4 * 6 * 2000 * 2;
    endfunction

    virtual task body();
      // weights inner, middle+, middle-, outer
      int weights[6][4] = '{
          '{1, 1, 1, 0},
          '{0, 1, 1, 0},
          '{0, 0, 0, 1},
          '{1, 0, 0, 0},
          '{1, 0, 0, 1},
          '{0, 1, 1, 1}
      };
      real offsets[6] = '{-0.25, -0.15, -0.05, 0.05, 0.15, 0.25};
      int shift[4] = '{0, 3, 1, 4};
      for (int lsel = 0; lsel < 4; lsel++) begin
        int errors_before = env.scoreboard.errors;
        env.new_burst_channel(seed + lsel, 0);
        env.forget_bursts();
        env.setup(0, lsel, lsel[0], 2000);
        for (int burst = 0; burst < 6; burst++) begin
          real offset = offsets[(burst+shift[lsel])%6];
          env.guard_to_lane(env.random.range(0, TB_LANES - 1));
          pcr_burst_channel_set_ring_weights(env.burst_channel, weights[burst][0],
                                             weights[burst][1], weights[burst][2],
                                             weights[burst][3]);
          env.scoreboard.note($sformatf(
                              "L=%0d burst %0d: offset %f Rs, ring weights %0d %0d %0d %0d",
                              1 << lsel,
                              burst,
                              offset,
                              weights[burst][0],
                              weights[burst][1],
                              weights[burst][2],
                              weights[burst][3]
                              ));
          void'(env.add_burst(offset, 1.0, 2000));
        end
        env.guard_to_lane(0);
        env.send_queued();
        env.wait_burst_quiet();
        for (int burst = 0; burst < 6; burst++) begin
          env.require_delivered(burst, 2000);
          env.expect_report(burst);
        end
        env.expect_empty();
        if (env.scoreboard.errors != errors_before)
          env.scoreboard.note(
              $sformatf("L=%0d: %0d errors", 1 << lsel, env.scoreboard.errors - errors_before));
      end
    endtask
  endclass

  // QPSK payloads at each L and at offsets across the seeded capture range
  class test_burst_qpsk_offsets extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 4 * 6 * 2000 * 2;
    endfunction

    virtual task body();
      real offsets[6] = '{0.25, -0.2, 0.1, -0.25, 0.0, 0.2};
      for (int lsel = 0; lsel < 4; lsel++) begin
        int errors_before = env.scoreboard.errors;
        env.new_burst_channel(seed + lsel, 1);
        env.forget_bursts();
        env.setup(1, lsel, !lsel[0], 2000);
        for (int burst = 0; burst < 6; burst++) begin
          real offset = offsets[(burst+lsel)%6];
          env.guard_to_lane(env.random.range(0, TB_LANES - 1));
          env.scoreboard.note($sformatf("L=%0d burst %0d: offset %f Rs", 1 << lsel, burst, offset));
          void'(env.add_burst(offset, 1.0, 2000));
        end
        env.guard_to_lane(0);
        env.send_queued();
        env.wait_burst_quiet();
        for (int burst = 0; burst < 6; burst++) begin
          env.require_delivered(burst, 2000);
          env.expect_report(burst);
        end
        env.expect_empty();
        if (env.scoreboard.errors != errors_before)
          env.scoreboard.note(
              $sformatf("L=%0d: %0d errors", 1 << lsel, env.scoreboard.errors - errors_before));
      end
    endtask
  endclass

  // a pop of the empty FIFO, then the last push meets a pop with one report stored
  class test_burst_fifo_corners extends pcr_burst_test;
    int lead_guard;

    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 2 * 96 * 2;
      lead_guard  = 192;
    endfunction

    virtual task body();
      longint push_edge;
      int count;
      env.new_burst_channel(seed, 1);
      env.setup(1, 1, 1, 96);
      env.write_ok(ADDR_REPORT_POP, 0);
      env.expect_empty();
      env.read_value(ADDR_LOST_COUNT, count);
      env.require(count == 0, $sformatf("LOST_COUNT %0d after a pop of the empty FIFO", count));
      // a long guard gives the register reader time for every register during traffic
      for (int burst = 0; burst < 2; burst++) begin
        env.guard_to_lane(env.random.range(0, TB_LANES - 1), burst == 0 ? lead_guard : 4800);
        void'(env.add_burst(env.random.uniform(-0.2, 0.2), 1.0, 96));
      end
      env.guard_to_lane(0);
      env.send_queued();
      env.stop_snoop();
      // the report of burst 1 is stored at the output edge of its last beat plus one, while
      // the report of burst 0 waits in the FIFO
      push_edge = env.last_edge[1] + longint'(env.scoreboard.latency) + 1;
      while (env.burst_scoreboard.edge_count < push_edge - 3) @(negedge env.vif.clk);
      env.require(env.burst_scoreboard.edge_count == push_edge - 3, "pop write started late");
      begin
        bit [31:0] unused;
        bit err;
        env.apb.access(1, ADDR_REPORT_POP, 0, 4'hF, unused, err, 1);
      end
      env.wait_burst_quiet();
      env.read_value(ADDR_LOST_COUNT, count);
      env.require(count == 0, $sformatf("LOST_COUNT %0d, expected 0", count));
      env.expect_report(1);
      env.expect_empty();
    endtask
  endclass

  // the same with 100 guard beats ahead of the first burst after reset
  class test_burst_long_lead extends test_burst_fifo_corners;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      lead_guard = 4800;
    endfunction
  endclass

  // GATE_HOLD 100 puts the close of the first burst about 130 symbols into the minimum guard,
  // so the gate must be armed at the close to open on the second burst
  class test_burst_hold_back_to_back extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 2 * 300 * 2;
      min_reads   = 8;
    endfunction

    virtual task body();
      env.new_burst_channel(seed, 0);
      env.write_burst_settings(600, 400, 100, 300, 100, 110, 400);
      env.write_ok(ADDR_CTRL, 32'h0000_000D);
      pcr_burst_channel_add_segment(env.burst_channel, SEGMENT_GUARD, 400, 0.0, 1.0);
      void'(env.add_burst(0.2, 1.0, 300));
      pcr_burst_channel_add_segment(env.burst_channel, SEGMENT_GUARD, 192, 0.0, 1.0);
      void'(env.add_burst(-0.2, 1.0, 300));
      pcr_burst_channel_add_segment(env.burst_channel, SEGMENT_GUARD, 600, 0.0, 1.0);
      env.send_queued(0, 4, 0);
      env.stop_snoop();
      env.write_ok(ADDR_CTRL, 32'h0000_000C);
      env.wait_burst_quiet();

      for (int burst = 0; burst < 2; burst++) begin
        env.require_delivered(burst, 300);
        env.expect_report(burst);
      end
      env.expect_empty();
      env.expect_count(ADDR_BURST_COUNT, 2, "BURST_COUNT");
      env.expect_count(ADDR_NOSYNC_COUNT, 0, "NOSYNC_COUNT");
    endtask
  endclass

  // GATE_CLOSE 65535 closes the gate GATE_HOLD + 1 symbols after it opens on preamble symbol 0.
  // At +0.25 Rs and phase 0 every preamble symbol lies on a diagonal, part A is detected on
  // symbol 51 and e = 128, and the tracker measures no error, so w stays where the clear or the
  // seed put it.
  class test_burst_close_seed_edge extends pcr_burst_test;
    int holds[$];
    int cut;

    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_beats = 0;
      min_reads = 6;
      holds = '{100, 126, 127};
      // The burst falls silent on symbol 112, and the guard after it is zero, so the gate stays
      // shut when it is armed again on symbol 144 and w does not move.
      cut = 112;
    endfunction

    virtual task body();
      foreach (holds[pass]) begin
        int burst;
        bit seeded = holds[pass] + 1 >= 128;
        string what = $sformatf("GATE_HOLD %0d", holds[pass]);
        env.new_burst_channel(seed + pass, 0);
        env.forget_bursts();
        env.write_burst_settings(600, 65535, holds[pass], 200, 100, 110, 400);
        env.write_ok(ADDR_INIT_OFFSET, 0);
        env.write_ok(ADDR_BURST_COUNT, 0);
        env.write_ok(ADDR_NOSYNC_COUNT, 0);
        env.write_ok(ADDR_CTRL, 32'h0000_000D);
        pcr_burst_channel_add_segment(env.burst_channel, SEGMENT_GUARD, 384, 0.0, 1.0);
        burst = env.add_burst(0.25, 1.0, 200, BURST_FULL, 0.0);
        pcr_burst_channel_cut(env.burst_channel, burst, cut);
        pcr_burst_channel_add_segment(env.burst_channel, SEGMENT_GUARD, 192, 0.0, 1.0);
        env.send_until(pcr_burst_channel_start(env.burst_channel, burst));
        pcr_burst_channel_set_guard(env.burst_channel, 0.0);
        env.send_queued();
        env.wait_burst_quiet();

        // the out-of-range flag compares w with the seed once it has come, with INIT_OFFSET before
        env.require_delivered(burst, 0);
        env.expect_nosync_flags(seeded ? 'h0B : 'h03, 0.0, what);
        env.expect_empty();
        env.expect_w_est(seeded ? 0.25 : 0.0, what);
        env.expect_count(ADDR_BURST_COUNT, 1, "BURST_COUNT");
        env.expect_count(ADDR_NOSYNC_COUNT, 1, "NOSYNC_COUNT");
        env.write_ok(ADDR_CTRL, 32'h0000_000C);
        env.clocks(env.burst_scoreboard.drain_clocks + 2);
      end
    endtask
  endclass

  // the close falls in beat 1, after the detection and a beat ahead of the seed
  class test_burst_close_tracker extends test_burst_close_seed_edge;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      holds = '{60, 90};
      // silent from symbol 64 on, because the gate is armed again on symbol 96
      cut   = 64;
    endfunction
  endclass

  // A disable after beat 1, which holds the detection, and before beat 2, which holds e. The
  // stream waits through the drain, and the rest of the burst goes to the next run.
  class test_burst_disable_search extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 200 * 2;
      min_reads   = 12;
    endfunction

    virtual task body();
      int pauses[3] = '{3, 5, 8};
      int burst;
      longint start;
      env.new_burst_channel(seed, 0);
      env.write_burst_settings(600, 400, 47, 200, 100, 110, 400);
      env.write_ok(ADDR_CTRL, 32'h0000_000D);
      pcr_burst_channel_add_segment(env.burst_channel, SEGMENT_GUARD, 384, 0.0, 1.0);
      burst = env.add_burst(0.25, 1.0, 200, BURST_FULL, 0.0);
      env.guard_to_lane(30, 600);
      void'(env.add_burst(-0.1, 1.0, 200));
      env.guard_to_lane(0);
      start = pcr_burst_channel_start(env.burst_channel, burst);

      env.send_until(start + longint'(2 * TB_LANES));
      env.stream.idle();
      env.write_ok(ADDR_CTRL, 32'h0000_000C);
      env.clocks(env.burst_scoreboard.drain_clocks + 2);
      env.write_ok(ADDR_CTRL, 32'h0000_000D);

      // Beats 2 to 8 hold burst symbols only, whose error the tracker measures as zero. The
      // stream pauses after beats 3, 5 and 8 so that W_EST shows exactly that beat.
      foreach (pauses[index]) begin
        env.send_until(start + longint'(TB_LANES) * (longint'(pauses[index]) + 1));
        env.stream.idle();
        env.clocks(W_EST_LAG + 2);
        env.expect_w_est(0.0, $sformatf("burst beat %0d in the next run", pauses[index]));
      end

      env.send_queued();
      env.wait_burst_quiet();
      env.require_delivered(burst, 0);
      env.expect_nosync_flags('h03, 0.0, "cut before the seed");
      env.require_delivered(burst + 1, 200);
      env.expect_report(burst + 1);
      env.expect_empty();
      env.expect_count(ADDR_BURST_COUNT, 2, "BURST_COUNT");
      env.expect_count(ADDR_NOSYNC_COUNT, 1, "NOSYNC_COUNT");
    endtask
  endclass

  function automatic pcr_burst_test make_burst_test(string name, pcr_burst_env env, int seed);
    test_burst_basic basic;
    test_burst_lane47 lane47;
    test_burst_back_to_back back_to_back;
    test_burst_lookalike lookalike;
    test_burst_reset_mid reset_mid;
    test_burst_gate_close_preamble gate_close_preamble;
    test_burst_gate_close_payload gate_close_payload;
    test_burst_sync_timeout sync_timeout;
    test_burst_fifo_full fifo_full;
    test_burst_fifo_corners fifo_corners;
    test_burst_long_lead long_lead;
    test_burst_regs_midburst regs_midburst;
    test_burst_bubbles bubbles;
    test_burst_seed seed_test;
    test_burst_ring_subsets ring_subsets;
    test_burst_disable_cut disable_cut;
    test_burst_clipped_pol clipped_pol;
    test_burst_ring_mix ring_mix;
    test_burst_qpsk_offsets qpsk_offsets;
    test_burst_hold_back_to_back hold_back_to_back;
    test_burst_close_seed_edge close_seed_edge;
    test_burst_close_tracker close_tracker;
    test_burst_disable_search disable_search;
    case (name)
      "burst_basic": begin
        basic = new(env, seed);
        return basic;
      end
      "burst_lane47": begin
        lane47 = new(env, seed);
        return lane47;
      end
      "burst_back_to_back": begin
        back_to_back = new(env, seed);
        return back_to_back;
      end
      "burst_lookalike": begin
        lookalike = new(env, seed);
        return lookalike;
      end
      "burst_reset_mid": begin
        reset_mid = new(env, seed);
        return reset_mid;
      end
      "burst_gate_close_preamble": begin
        gate_close_preamble = new(env, seed);
        return gate_close_preamble;
      end
      "burst_gate_close_payload": begin
        gate_close_payload = new(env, seed);
        return gate_close_payload;
      end
      "burst_sync_timeout": begin
        sync_timeout = new(env, seed);
        return sync_timeout;
      end
      "burst_fifo_full": begin
        fifo_full = new(env, seed);
        return fifo_full;
      end
      "burst_fifo_corners": begin
        fifo_corners = new(env, seed);
        return fifo_corners;
      end
      "burst_long_lead": begin
        long_lead = new(env, seed);
        return long_lead;
      end
      "burst_regs_midburst": begin
        regs_midburst = new(env, seed);
        return regs_midburst;
      end
      "burst_bubbles": begin
        bubbles = new(env, seed);
        return bubbles;
      end
      "burst_seed": begin
        seed_test = new(env, seed);
        return seed_test;
      end
      "burst_ring_subsets": begin
        ring_subsets = new(env, seed);
        return ring_subsets;
      end
      "burst_disable_cut": begin
        disable_cut = new(env, seed);
        return disable_cut;
      end
      "burst_clipped_pol": begin
        clipped_pol = new(env, seed);
        return clipped_pol;
      end
      "burst_ring_mix": begin
        ring_mix = new(env, seed);
        return ring_mix;
      end
      "burst_qpsk_offsets": begin
        qpsk_offsets = new(env, seed);
        return qpsk_offsets;
      end
      "burst_hold_back_to_back": begin
        hold_back_to_back = new(env, seed);
        return hold_back_to_back;
      end
      "burst_close_seed_edge": begin
        close_seed_edge = new(env, seed);
        return close_seed_edge;
      end
      "burst_close_tracker": begin
        close_tracker = new(env, seed);
        return close_tracker;
      end
      "burst_disable_search": begin
        disable_search = new(env, seed);
        return disable_search;
      end
      default: return null;
    endcase
  endfunction

endpackage
