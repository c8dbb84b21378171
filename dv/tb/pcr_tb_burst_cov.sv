package pcr_tb_burst_cov_pkg;

  import pcr_pkg::*;
  import pcr_tb_pkg::*;
  import pcr_tb_burst_pkg::*;

  // strobes that leave a field alone, counter clears, a payload inside the sync beat, an
  // empty payload, the interrupt switched by IRQ_EN and a pop that meets a push into an
  // empty FIFO
  class test_burst_reports extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = (10 + 2 * 96 + 96) * 2;
    endfunction

    virtual task body();
      bit [31:0] data;
      bit err;
      int count;
      int burst;
      longint push_edge;

      env.new_burst_channel(seed, 1);
      env.setup(1, 1, 0, 10);

      // the fields of these registers sit in the byte whose strobe is off
      env.write(ADDR_CTRL, 32'h0000_0000, 4'hE, err);
      env.require(!err, "CTRL write without strobe 0 answered with pslverr");
      env.write(ADDR_ALIGN, 32'h0000_2A00, 4'h1, err);
      env.require(!err, "ALIGN write without strobe 1 answered with pslverr");
      env.write(ADDR_IRQ_EN, 32'h0000_0000, 4'hE, err);
      env.require(!err, "IRQ_EN write without strobe 0 answered with pslverr");
      env.read_ok(ADDR_CTRL, data);
      env.require(data[0], "CTRL.ENABLE cleared by a write without strobe 0");

      // payload symbol 0 on lane 2, so ten symbols end in the sync beat
      env.guard_to_lane(34);
      burst = env.add_burst(0.05, 1.0, 10);
      env.guard_to_lane(0);
      env.send_queued();
      env.wait_burst_quiet();
      env.require_delivered(burst, 10);
      env.expect_report(burst, 0);

      // an empty payload ends the burst with the last sync symbol
      env.write_ok(ADDR_PAYLOAD_LEN, 0);
      env.guard_to_lane(7);
      burst = env.add_burst(-0.1, 1.0, 0);
      env.guard_to_lane(0);
      env.send_queued();
      env.wait_burst_quiet();
      env.require_delivered(burst, 0);
      env.expect_report(burst, 0);

      // three reports waiting while IRQ_EN goes off and on again
      env.write_ok(ADDR_PAYLOAD_LEN, 96);
      env.guard_to_lane(20);
      void'(env.add_burst(0.1, 1.0, 96, BURST_NO_SYNC));
      env.guard_to_lane(40);
      void'(env.add_burst(0.15, 1.0, 96));
      env.guard_to_lane(3);
      burst = env.add_burst(-0.2, 1.0, 96);
      env.guard_to_lane(0);
      env.send_queued();
      env.wait_burst_quiet();
      env.require(env.vif.irq === 1'b1, "irq low with three reports waiting");
      env.write_ok(ADDR_IRQ_EN, 0);
      repeat (2) @(negedge env.vif.clk);
      env.require(env.vif.irq === 1'b0, "irq high after IRQ_EN was cleared");
      env.write_ok(ADDR_IRQ_EN, 1);
      repeat (2) @(negedge env.vif.clk);
      env.require(env.vif.irq === 1'b1, "irq low after IRQ_EN was set again");

      // clears of the burst counters
      env.read_value(ADDR_NOSYNC_COUNT, count);
      env.require(count == 1, $sformatf("NOSYNC_COUNT %0d, expected 1", count));
      env.write_ok(ADDR_BURST_COUNT, 32'hFFFF_FFFF);
      env.write_ok(ADDR_NOSYNC_COUNT, 0);
      env.write_ok(ADDR_LOST_COUNT, 0);
      env.read_value(ADDR_BURST_COUNT, count);
      env.require(count == 0, $sformatf("BURST_COUNT %0d after the clear", count));
      env.read_value(ADDR_NOSYNC_COUNT, count);
      env.require(count == 0, $sformatf("NOSYNC_COUNT %0d after the clear", count));
      env.read_value(ADDR_LOST_COUNT, count);
      env.require(count == 0, $sformatf("LOST_COUNT %0d after the clear", count));

      env.expect_nosync_report("no sync word");
      env.expect_report(burst - 1);
      env.expect_report(burst);
      env.expect_empty();
      repeat (2) @(negedge env.vif.clk);
      env.require(env.vif.irq === 1'b0, "irq high with the FIFO empty");

      // the report of this burst is stored at the output edge of its last beat plus one
      env.guard_to_lane(11);
      burst = env.add_burst(0.02, 1.0, 96);
      env.guard_to_lane(0);
      env.send_queued();
      env.stop_snoop();
      push_edge = env.last_edge[burst] + longint'(env.scoreboard.latency) + 1;
      while (env.burst_scoreboard.edge_count < push_edge - 3) @(negedge env.vif.clk);
      env.require(env.burst_scoreboard.edge_count == push_edge - 3, "pop write started late");
      env.apb.access(1, ADDR_REPORT_POP, 0, 4'hF, data, err, 1);
      env.wait_burst_quiet();
      env.expect_report(burst);
      env.expect_empty();
    endtask
  endclass

  // a reset while idle, in each phase of a burst as it reaches the output stage, and in
  // the drain
  class test_burst_reset_states extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 600 * 2;
      min_reads   = 12;
    endfunction

    // preamble symbol 0 on lane 0 of beat 4, the seed on beat 6 and the sync on beat 9, and
    // beat n is at the output stage LATENCY_BURST - 1 clocks after it enters, so the reset
    // after beat LATENCY_BURST + k meets beat k + 1 there
    task reset_after(int beats);
      bit [31:0] data;
      bit err;
      env.new_burst_channel(seed + beats, 0);
      env.forget_bursts();
      env.guard_to_lane(0);
      void'(env.add_burst(0.08, 1.0, 600));
      repeat (beats) env.send_beat();
      env.reset(3);
      env.stream.idle();
      env.apb.access(0, ADDR_ID, 0, 0, data, err, 1);
      env.require(!err && data == ID_VALUE, $sformatf(
                  "first read after reset: 0x%08h pslverr %b", data, err));
      env.expect_empty();
      env.setup(0, 2, 1, 600);
    endtask

    virtual task body();
      bit [31:0] data;
      bit err;
      int count;
      int burst;

      env.reset(3);
      env.setup(0, 2, 1, 600);

      // guard, preamble, sync search and payload at the output stage
      reset_after(LATENCY_BURST - 1);
      reset_after(LATENCY_BURST + 3);
      reset_after(LATENCY_BURST + 6);
      reset_after(LATENCY_BURST + 11);

      // a burst in full, then a reset inside the drain of the disable
      env.new_burst_channel(seed, 0);
      env.forget_bursts();
      env.guard_to_lane(17);
      burst = env.add_burst(-0.07, 1.0, 600);
      env.guard_to_lane(0);
      env.send_queued();
      env.wait_burst_quiet();
      env.require_delivered(burst, 600);
      env.expect_report(burst);
      env.read_value(ADDR_BURST_COUNT, count);
      env.require(count == 1, $sformatf("BURST_COUNT %0d, expected 1", count));
      env.write_ok(ADDR_CTRL, 32'h0);
      repeat (10) @(negedge env.vif.clk);
      env.read_ok(ADDR_STATUS, data);
      env.require(data[1], "STATUS.DRAINING low in the drain");
      env.reset(3);
      env.apb.access(0, ADDR_ID, 0, 0, data, err, 1);
      env.require(!err && data == ID_VALUE, $sformatf(
                  "first read after reset: 0x%08h pslverr %b", data, err));
      env.read_ok(ADDR_STATUS, data);
      env.require(data == 0, $sformatf("STATUS 0x%08h after reset", data));
    endtask
  endclass

  // one burst starting on every lane, in an order drawn from the seed
  class test_burst_open_lanes extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = TB_LANES * 96 * 2;
    endfunction

    virtual task body();
      int lanes[TB_LANES];
      for (int lane = 0; lane < TB_LANES; lane++) lanes[lane] = lane;
      for (int lane = TB_LANES - 1; lane > 0; lane--) begin
        int other = env.random.below(lane + 1);
        int kept = lanes[lane];
        lanes[lane]  = lanes[other];
        lanes[other] = kept;
      end
      env.setup(0, 1, 1, 96);

      // eight bursts at a time, so the reports fit in the FIFO
      for (int group = 0; group < TB_LANES / 8; group++) begin
        env.new_burst_channel(seed * 8 + group, 0);
        env.forget_bursts();
        for (int index = 0; index < 8; index++) begin
          env.guard_to_lane(lanes[group*8+index]);
          void'(env.add_burst(env.random.uniform(-0.2, 0.2), 1.0, 96));
        end
        env.guard_to_lane(0);
        env.send_queued();
        env.wait_burst_quiet();
        for (int burst = 0; burst < 8; burst++) begin
          env.require_delivered(burst, 96);
          env.expect_report(burst);
        end
        env.expect_empty();
      end
    endtask
  endclass

  // eight noise-free bursts of 24 payload symbols, then payloads of 1, 2, 47, 48 and 49 symbols
  // whose last symbol falls on lanes 0, 1, 23, 46 and 47, then payloads followed by loud data, all
  // decoded from payload symbol 0
  class test_burst_short_payload extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = (8 * 24 + 5 * (1 + 2 + 47 + 48 + 49) + 2 * 5 * 47) * 2;
    endfunction

    virtual task body();
      int lengths[5] = '{1, 2, 47, 48, 49};
      int last_lanes[5] = '{0, 1, 23, 46, 47};
      env.new_burst_channel(seed, 0);
      env.setup(0, 1, 0, 24);
      for (int burst = 0; burst < 8; burst++) begin
        env.guard_to_lane(3 + 5 * burst);
        void'(env.add_burst(-0.2 + 0.05 * burst, 1.0, 24));
      end
      env.guard_to_lane(0);
      env.send_queued();
      env.wait_burst_quiet();
      for (int burst = 0; burst < 8; burst++) begin
        env.require_delivered(burst, 24);
        env.expect_report(burst);
      end
      env.expect_empty();

      // preamble symbol 0 on lane p puts the last payload symbol on lane p + 255 + length
      foreach (lengths[group]) begin
        int length = lengths[group];
        env.new_burst_channel(seed + 1 + group, 0);
        env.forget_bursts();
        env.setup(0, group % 4, 0, length);
        foreach (last_lanes[index]) begin
          int lane = (last_lanes[index] - 255 - length) % TB_LANES;
          if (lane < 0) lane += TB_LANES;
          env.guard_to_lane(lane);
          void'(env.add_burst(env.random.uniform(-0.2, 0.2), 1.0, length));
        end
        env.guard_to_lane(0);
        env.send_queued();
        env.wait_burst_quiet();
        foreach (last_lanes[burst]) begin
          env.require_delivered(burst, length);
          env.expect_report(burst);
        end
        env.expect_empty();
      end

      // Outer-ring data at the burst's frequency but 42 degrees off its carrier follows a payload
      // of inner and middle symbols and keeps the gate open. A new segment restarts the channel's
      // carrier at phase 0, so the burst's own phase is chosen to end 42 degrees from it. A
      // detector tap after the payload would pull the last estimates far enough to flip a
      // middle-ring sub-point.
      for (int group = 0; group < 2; group++) begin
        int loud_last_lanes[5] = '{0, 1, 23, 39, 46};
        env.new_burst_channel(seed + 6 + group, 0);
        env.forget_bursts();
        env.setup(0, 2 * group, 0, 47);
        foreach (loud_last_lanes[index]) begin
          real offset = env.random.uniform(-0.2, 0.2);
          real phase = 42.0 - 360.0 * offset * (256 + 47);
          int lane = (loud_last_lanes[index] - 255 - 47) % TB_LANES;
          if (lane < 0) lane += TB_LANES;
          phase = phase - 360.0 * $floor(phase / 360.0);
          env.guard_to_lane(lane);
          pcr_burst_channel_set_ring_weights(env.burst_channel, 1, 1, 1, 0);
          void'(env.add_burst(offset, 1.0, 47, BURST_FULL, phase));
          pcr_burst_channel_set_ring_weights(env.burst_channel, 0, 0, 0, 1);
          pcr_burst_channel_add_segment(env.burst_channel, SEGMENT_DATA, TB_LANES, offset, 1.0);
        end
        env.guard_to_lane(0);
        env.send_queued();
        env.wait_burst_quiet();
        foreach (loud_last_lanes[burst]) begin
          env.require_delivered(burst, 47);
          env.expect_report(burst);
        end
        env.expect_empty();
      end
    endtask
  endclass

  // gate openings on lanes 0, 1, 23, 46 and 47, where the lanes ahead of the opening carry guard
  // into the burst-start beat, in both modulations and at every L, decoded from payload symbol 0
  class test_burst_start_lanes extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 2 * 5 * 96 * 2;
    endfunction

    virtual task body();
      int start_lanes[5] = '{0, 1, 23, 46, 47};
      for (int mode = 0; mode < 2; mode++) begin
        env.new_burst_channel(seed + mode, mode[0]);
        env.forget_bursts();
        env.setup(mode[0], 3 - 2 * mode, mode[0], 96);
        foreach (start_lanes[index]) begin
          env.guard_to_lane(start_lanes[index]);
          void'(env.add_burst(env.random.uniform(-0.24, 0.24), 1.0, 96));
        end
        env.guard_to_lane(0);
        env.send_queued();
        env.wait_burst_quiet();
        foreach (start_lanes[burst]) begin
          env.require_delivered(burst, 96);
          env.expect_report(burst);
        end
        env.expect_empty();
      end
    endtask
  endclass

  // one overdriven polarization, so that clipped symbols with a turned phase fall in every role
  // of a later symbol's estimate, at L = 1 and 8: every other symbol decodes exactly and every
  // saturated one has reliability 0
  class test_burst_saturated_roles extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_nibbles = 4 * 2 * 600;
    endfunction

    virtual task body();
      env.burst_scoreboard.skip_saturated = 1;
      for (int run = 0; run < 4; run++) begin
        bit qpsk = run[0];
        env.new_burst_channel(seed + run, qpsk);
        env.forget_bursts();
        pcr_burst_channel_set_pol_gain(env.burst_channel, qpsk ? 4.5 : 1.5, 1.0);
        env.setup(qpsk, run < 2 ? 0 : 3, 0, 600);
        for (int burst = 0; burst < 2; burst++) begin
          env.guard_to_lane(env.random.range(0, TB_LANES - 1));
          void'(env.add_burst(env.random.uniform(-0.2, 0.2), 1.0, 600));
        end
        env.guard_to_lane(0);
        env.send_queued();
        env.wait_burst_quiet();
        for (int burst = 0; burst < 2; burst++) begin
          env.require_delivered(burst, 600);
          env.expect_report(burst);
        end
        env.expect_empty();
      end
      env.require(env.burst_scoreboard.rel_sat_checked > 1000, $sformatf(
                  "only %0d saturated payload symbols", env.burst_scoreboard.rel_sat_checked));
    endtask
  endclass

  // A chirp of 30 GHz/us moves the carrier by about 0.18 Rs between the seed and the end of a
  // 4800-symbol payload, beyond the Rs/8 at which the report flags the tracker out of range.
  class test_burst_out_of_range extends pcr_burst_test;
    function new(pcr_burst_env env, int seed);
      super.new(env, seed);
      min_beats = 100;
    endfunction

    virtual task body();
      report_read_t report;
      int burst;
      env.new_burst_channel(seed, 0);
      env.setup(0, 1, 1, 4800);
      env.burst_scoreboard.decode_exact = 0;
      pcr_burst_channel_set_chirp(env.burst_channel, 3.0e16);
      env.guard_to_lane(9);
      burst = env.add_burst(0.05, 1.0, 4800);
      pcr_burst_channel_set_chirp(env.burst_channel, 0.0);
      env.guard_to_lane(30);
      void'(env.add_burst(0.05, 1.0, 4800));
      env.guard_to_lane(0);
      env.send_queued();
      env.wait_burst_quiet();
      env.require_delivered(burst, 4800);
      env.require_delivered(burst + 1, 4800);
      env.pop_report(report);
      env.require(report.flags == 'h9 && report.lock == env.burst_lock[burst], $sformatf(
                  "chirped burst: flags %0h lock %0d, expected 9 and %0d",
                  report.flags,
                  report.lock,
                  env.burst_lock[burst]
                  ));
      env.expect_report(burst + 1);
      env.expect_empty();
    endtask
  endclass

  function automatic pcr_burst_test make_cov_test(string name, pcr_burst_env env, int seed);
    test_burst_reports reports;
    test_burst_reset_states reset_states;
    test_burst_open_lanes open_lanes;
    test_burst_out_of_range out_of_range;
    test_burst_short_payload short_payload;
    test_burst_start_lanes start_lanes;
    test_burst_saturated_roles saturated_roles;
    case (name)
      "burst_reports": begin
        reports = new(env, seed);
        return reports;
      end
      "burst_reset_states": begin
        reset_states = new(env, seed);
        return reset_states;
      end
      "burst_open_lanes": begin
        open_lanes = new(env, seed);
        return open_lanes;
      end
      "burst_short_payload": begin
        short_payload = new(env, seed);
        return short_payload;
      end
      "burst_start_lanes": begin
        start_lanes = new(env, seed);
        return start_lanes;
      end
      "burst_saturated_roles": begin
        saturated_roles = new(env, seed);
        return saturated_roles;
      end
      "burst_out_of_range": begin
        out_of_range = new(env, seed);
        return out_of_range;
      end
      default: return null;
    endcase
  endfunction

endpackage
