`include "pcr_assert.svh"

module pcr_egress
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter bit          BURST = 1'b0
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             valid_i,
    input  logic      [NUM_POL-1:0][LANES-1:0][NIBBLE_W-1:0] nibble_i,
    input  logic      [NUM_POL-1:0][LANES-1:0][   REL_W-1:0] rel_i,
    input  logic      [NUM_POL-1:0][LANES-1:0]               sat_i,
    input  sideband_t                                        sb_i,
    input  logic                                             cut_i,
    output logic                                             m_tvalid_o,
    output logic      [LANES*8-1:0]                          m_tdata_o,
    output logic      [  LANES-1:0]                          m_tkeep_o,
    output logic      [  LANES*6:0]                          m_tuser_o,
    output logic                                             m_tlast_o,
    output logic                                             report_valid_o,
    output report_t                                          report_o
);

  localparam int unsigned BYTE_W = NUM_POL * NIBBLE_W;
  localparam int unsigned LANE_USER_W = NUM_POL * REL_W;
  localparam int unsigned START_BIT = LANES * LANE_USER_W;

  logic [   LANES*BYTE_W-1:0] tdata_d;
  logic [LANES*LANE_USER_W:0] tuser_d;
  logic                       deliver;
  logic [          LANES-1:0] keep;
  logic                       marker;
  logic                       last;

  // byte j holds both polarizations of lane j, pol 0 in the low nibble, lanes outside the
  // payload are zero, and a saturated symbol has reliability 0
  always_comb begin
    tdata_d = '0;
    tuser_d = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        tdata_d[BYTE_W*lane+NIBBLE_W*pol+:NIBBLE_W] = keep[lane] ? nibble_i[pol][lane] : '0;
        tuser_d[REL_W*(NUM_POL*lane+pol)+:REL_W] =
            keep[lane] && !sat_i[pol][lane] ? rel_i[pol][lane] : '0;
      end
    end
    tuser_d[START_BIT] = marker;
  end

  // outputs are zero between beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_tvalid_o <= 1'b0;
      m_tdata_o  <= '0;
      m_tkeep_o  <= '0;
      m_tuser_o  <= '0;
      m_tlast_o  <= 1'b0;
    end else begin
      m_tvalid_o <= deliver;
      m_tdata_o  <= deliver ? tdata_d : '0;
      m_tkeep_o  <= deliver ? keep : '0;
      m_tuser_o  <= deliver ? tuser_d : '0;
      m_tlast_o  <= deliver && last;
    end
  end

  logic unused_sideband;
  assign unused_sideband = ^sb_i;

  if (BURST) begin : g_burst
    localparam int unsigned LANE_W = $bits(sb_i.burst.sync_lane);
    localparam int unsigned SPAN_W = LANE_W + 1;
    localparam int unsigned LEN_W = $bits(sb_i.settings.payload_len);
    localparam int unsigned LOCK_W = $bits(report_o.lock);
    localparam int unsigned INDEX_W = LOCK_W + 1;
    localparam logic [INDEX_W-1:0] INDEX_LIMIT = INDEX_W'(1) << LOCK_W;

    typedef enum logic [1:0] {
      EGRESS_IDLE,
      EGRESS_SEARCH,
      EGRESS_PAYLOAD
    } egress_e;

    // lane j is set when j < count
    function automatic logic [LANES-1:0] lanes_below(input logic [SPAN_W-1:0] count);
      logic [LANES-1:0] mask;
      for (int lane = 0; lane < LANES; lane++) mask[lane] = SPAN_W'(lane) < count;
      return mask;
    endfunction

    localparam int unsigned CUT_DELAY = LATENCY_BURST - LAT_INGRESS - LAT_EGRESS;

    egress_e               mode_q;
    egress_e               mode_d;
    egress_e               mode;
    logic    [CUT_DELAY:1] cut_q;
    logic                  cut;
    logic    [    W_W-1:0] last_w_q;
    logic    [       15:0] last_sat_q;
    logic                  last_out_of_range_q;
    logic    [INDEX_W-1:0] base_q;
    logic    [INDEX_W-1:0] base_d;
    logic    [INDEX_W-1:0] base;
    logic    [  LEN_W-1:0] remaining_q;
    logic    [  LEN_W-1:0] remaining_d;
    logic                  marker_q;
    logic                  marker_d;
    logic    [ LOCK_W-1:0] lock_q;
    logic    [ LOCK_W-1:0] lock_d;
    logic    [  LEN_W-1:0] payload_len;
    logic    [ SPAN_W-1:0] start;
    logic    [ SPAN_W-1:0] room;
    logic                  fits;
    logic    [INDEX_W-1:0] lock_sum;
    logic    [ LOCK_W-1:0] lock_now;
    logic    [  INDEX_W:0] base_sum;
    logic                  payload_ends;
    logic    [ SPAN_W-1:0] payload_limit;
    logic                  truncate;
    logic                  report_valid_d;
    report_t               report_d;

    // the end of a run reaches the egress on the slot after its last beat
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) cut_q <= '0;
      else cut_q <= {cut_q[CUT_DELAY-1:1], cut_i};
    end

    assign cut = cut_q[CUT_DELAY];

    // per-burst results of the last beat, for the report of a burst cut by a disable
    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        last_w_q <= sb_i.burst.w;
        last_sat_q <= sb_i.burst.sat_count;
        last_out_of_range_q <= sb_i.burst.out_of_range;
      end
    end

    // a burst start clears the egress for its own beat
    assign mode = sb_i.first ? EGRESS_SEARCH : mode_q;
    assign base = sb_i.first ? '0 : base_q;
    assign payload_len = sb_i.settings.payload_len;

    // burst symbol index b of lane 0 of the next beat, held at 2^16 once it gets there
    assign base_sum = (INDEX_W + 1)'(base) + (INDEX_W + 1)'(LANES);
    assign base_d = base_sum >= (INDEX_W + 1)'(INDEX_LIMIT) ? INDEX_LIMIT : INDEX_W'(base_sum);

    // payload symbol 0 is the lane after the last sync symbol, possibly in the next beat
    assign start = SPAN_W'(sb_i.burst.sync_lane) + 1'b1;
    assign room = SPAN_W'(LANES) - start;
    assign fits = payload_len <= LEN_W'(room);
    assign lock_sum = base + INDEX_W'(start);
    assign lock_now = lock_sum >= INDEX_LIMIT ? '1 : LOCK_W'(lock_sum);

    // a full beat of payload unless the last symbol falls into it
    assign payload_ends = remaining_q <= LEN_W'(LANES);
    assign payload_limit = payload_ends ? SPAN_W'(remaining_q) : SPAN_W'(LANES);

    // a close before the last payload symbol truncates at lane 0 of the closing beat
    assign truncate = sb_i.burst.gate_close
        && (!payload_ends || SPAN_W'(sb_i.burst.gate_close_lane) + 1'b1 < payload_limit);

    always_comb begin
      mode_d = mode;
      remaining_d = remaining_q;
      marker_d = marker_q;
      lock_d = lock_q;
      deliver = 1'b0;
      keep = '0;
      marker = 1'b0;
      last = 1'b0;
      report_valid_d = 1'b0;
      report_d = '0;
      report_d.offset = sb_i.burst.w;
      report_d.sat = sb_i.burst.sat_count;
      report_d.out_of_range = sb_i.burst.out_of_range;

      unique case (mode)
        // the gate closing ends the search ahead of a sync in the same beat
        EGRESS_SEARCH: begin
          if (sb_i.burst.gate_close || sb_i.burst.nosync) begin
            mode_d = EGRESS_IDLE;
            report_valid_d = 1'b1;
            report_d.nosync = 1'b1;
          end else if (sb_i.burst.sync) begin
            lock_d = lock_now;
            report_d.lock = lock_now;
            remaining_d = payload_len - LEN_W'(room);
            if (payload_len == '0) begin
              mode_d = EGRESS_IDLE;
              report_valid_d = 1'b1;
            end else begin
              mode_d = fits ? EGRESS_IDLE : EGRESS_PAYLOAD;
              report_valid_d = fits;
              deliver = room != '0;
              keep = ~lanes_below(start) & (fits ? lanes_below(start + SPAN_W'(payload_len)) : '1);
              marker = 1'b1;
              last = fits;
              marker_d = room == '0;
            end
          end
        end

        EGRESS_PAYLOAD: begin
          report_d.lock = lock_q;
          deliver = 1'b1;
          last = 1'b1;
          if (truncate) begin
            mode_d = EGRESS_IDLE;
            report_valid_d = 1'b1;
            report_d.truncated = 1'b1;
          end else begin
            keep = lanes_below(payload_limit);
            marker = marker_q;
            last = payload_ends;
            remaining_d = remaining_q - LEN_W'(LANES);
            marker_d = 1'b0;
            if (payload_ends) begin
              mode_d = EGRESS_IDLE;
              report_valid_d = 1'b1;
            end
          end
        end

        default: ;
      endcase

      if (!valid_i) begin
        mode_d = mode_q;
        deliver = 1'b0;
        keep = '0;
        marker = 1'b0;
        last = 1'b0;
        report_valid_d = 1'b0;
        report_d = '0;
        report_d.offset = last_w_q;
        report_d.sat = last_sat_q;
        report_d.out_of_range = last_out_of_range_q;

        // a cut burst ends with a no-sync report before its payload and with an empty last
        // beat inside it
        if (cut && mode_q == EGRESS_SEARCH) begin
          mode_d = EGRESS_IDLE;
          report_valid_d = 1'b1;
          report_d.nosync = 1'b1;
        end else if (cut && mode_q == EGRESS_PAYLOAD) begin
          mode_d = EGRESS_IDLE;
          deliver = 1'b1;
          last = 1'b1;
          report_valid_d = 1'b1;
          report_d.lock = lock_q;
          report_d.truncated = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mode_q      <= EGRESS_IDLE;
        base_q      <= '0;
        remaining_q <= '0;
        marker_q    <= 1'b0;
        lock_q      <= '0;
      end else begin
        if (valid_i || cut) mode_q <= mode_d;
        if (valid_i) begin
          base_q      <= base_d;
          remaining_q <= remaining_d;
          marker_q    <= marker_d;
          lock_q      <= lock_d;
        end
      end
    end

    // the report leaves with the end-of-burst beat, delivered or not
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        report_valid_o <= 1'b0;
        report_o <= '0;
      end else begin
        report_valid_o <= report_valid_d;
        if (report_valid_d) report_o <= report_d;
      end
    end

    `PCR_ASSERT(CutBetweenBeats, cut |-> !valid_i)
    `PCR_ASSERT(CutLast, cut |=> $stable(base_q) && mode_q == EGRESS_IDLE)
    `PCR_ASSERT(SyncLaneInRange,
                valid_i && sb_i.burst.sync |-> sb_i.burst.sync_lane < LANE_W'(LANES))
    `PCR_ASSERT(CloseLaneInRange,
                valid_i && sb_i.burst.gate_close |-> sb_i.burst.gate_close_lane < LANE_W'(LANES))
    `PCR_ASSERT(ModeLegal, mode_q inside {EGRESS_IDLE, EGRESS_SEARCH, EGRESS_PAYLOAD})
    `PCR_ASSERT(PayloadLeft, mode_q == EGRESS_PAYLOAD |-> remaining_q != '0)
    `PCR_ASSERT(IndexHeld, base_q <= INDEX_LIMIT)
    `PCR_ASSERT(EmptyBeatIsLast, m_tvalid_o && m_tkeep_o == '0 |-> m_tlast_o)
    `PCR_ASSERT(LastEndsBurst, m_tlast_o |-> report_valid_o && !report_o.nosync)
    `PCR_ASSERT(EmptyBeatTruncates, m_tvalid_o && m_tkeep_o == '0 |-> report_o.truncated)
    `PCR_ASSERT(NoSyncNoLock, report_valid_o && report_o.nosync |-> report_o.lock == '0)
    `PCR_ASSERT(OneEnding, report_valid_o |-> !(report_o.nosync && report_o.truncated))
    `PCR_ASSERT_KNOWN(ReportValidKnown, report_valid_o)
    `PCR_ASSERT_KNOWN(StateKnown, {mode_q, base_q, remaining_q, marker_q, lock_q})
    `PCR_COVER(Truncated, report_valid_o && report_o.truncated)
    `PCR_COVER(NoSync, report_valid_o && report_o.nosync)
    `PCR_COVER(SyncOnLastLane, valid_i && mode == EGRESS_SEARCH && sb_i.burst.sync && room == '0)
  end else begin : g_continuous
    assign deliver = valid_i;
    assign keep = '1;
    assign marker = sb_i.first;
    assign last = 1'b0;
    assign report_valid_o = 1'b0;
    assign report_o = '0;

    logic unused_cut;
    assign unused_cut = cut_i;

    `PCR_ASSERT(KeepAllLanes, m_tvalid_o |-> &m_tkeep_o)
    `PCR_ASSERT(NoLast, !m_tlast_o)
  end

`ifndef SYNTHESIS
  logic [LANES-1:0] lane_clean;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_clean[lane] = m_tkeep_o[lane] || (m_tdata_o[BYTE_W*lane+:BYTE_W] == '0
          && m_tuser_o[LANE_USER_W*lane+:LANE_USER_W] == '0);
    end
  end
`endif

  `PCR_ASSERT_KNOWN(ValidKnown, m_tvalid_o)
  `PCR_ASSERT_KNOWN(BeatKnown, {m_tdata_o, m_tkeep_o, m_tuser_o, m_tlast_o})
  `PCR_ASSERT(IdleIsZero,
              !m_tvalid_o |-> m_tdata_o == '0 && m_tkeep_o == '0 && m_tuser_o == '0 && !m_tlast_o)
  `PCR_ASSERT(ZeroOutsideKeep, &lane_clean)

endmodule
