`include "pcr_assert.svh"

module pcr_ingress_gate
  import pcr_pkg::*;
#(
    parameter int unsigned LANES  = 48,
    parameter int unsigned PAIR_W = 11
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  logic                          clear_i,
    input  logic                          restart_i,
    input  logic  [LANES-1:0][PAIR_W-1:0] pair_i,
    input  gate_t                         gate_i,
    output logic                          open_o,
    output logic                          close_o,
    output logic  [      5:0]             close_lane_o,
    output logic                          gate_open_o
);

  localparam int unsigned SPAN = 32;
  localparam int unsigned HISTORY = SPAN - 1;
  localparam int unsigned ROWS = SPAN;
  localparam int unsigned ENERGY_W = 18;
  localparam int unsigned COUNT_W = 17;
  localparam int unsigned LANE_W = 6;
  localparam int unsigned RUN_W = $clog2(LANES + 1);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [LANES-1:0] ALL_LANES = '1;

  if (LANES > 2 ** LANE_W) begin : g_bad_lanes
    $error("pcr_ingress_gate reports lanes on six bits");
  end

  typedef enum logic [1:0] {
    GATE_WAIT  = 2'd0,
    GATE_ARMED = 2'd1,
    GATE_OPEN  = 2'd2
  } gate_e;

  // lanes below the given one
  function automatic logic [LANES-1:0] lanes_below(input int unsigned lane);
    return ~(ALL_LANES << lane);
  endfunction

  // consecutive ones ending at the last lane
  function automatic logic [RUN_W-1:0] trailing_ones(input logic [LANES-1:0] bits);
    logic [RUN_W-1:0] count;
    logic [LANES-1:0] suffix;
    count = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      suffix[lane] = &(bits | lanes_below(lane));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (suffix[lane] && (lane == 0 || !suffix[lane-1])) count |= RUN_W'(LANES - lane);
    end
    return count;
  endfunction

  function automatic logic [LANE_W-1:0] lane_index(input logic [LANES-1:0] one_hot);
    logic [LANE_W-1:0] index;
    index = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (one_hot[lane]) index |= LANE_W'(lane);
    end
    return index;
  endfunction

  // top bit of left + right + carry, with a prefix carry into it, since synthesis built
  // the threshold compares as ripple chains
  function automatic logic top_bit(input logic [ENERGY_W-1:0] left,
                                   input logic [ENERGY_W-1:0] right, input logic carry);
    logic [ENERGY_W-2:0] carry_generate;
    logic [ENERGY_W-2:0] carry_propagate;
    carry_generate = left[ENERGY_W-2:0] & right[ENERGY_W-2:0];
    carry_propagate = left[ENERGY_W-2:0] | right[ENERGY_W-2:0];
    carry_generate[0] = carry_generate[0] || (carry_propagate[0] && carry);
    for (int span = 1; span < ENERGY_W - 1; span *= 2) begin
      for (int position = ENERGY_W - 2; position >= span; position--) begin
        carry_generate[position] = carry_generate[position] ||
            (carry_propagate[position] && carry_generate[position-span]);
        carry_propagate[position] = carry_propagate[position] && carry_propagate[position-span];
      end
    end
    return left[ENERGY_W-1] ^ right[ENERGY_W-1] ^ carry_generate[ENERGY_W-2];
  endfunction

  // stage 4: energy of every aligned symbol against both thresholds
  logic [HISTORY-1:0][PAIR_W-1:0] history_q;
  logic [HISTORY+LANES-1:0][PAIR_W-1:0] window;
  logic [LANES-1:0] loud_d;
  logic [LANES-1:0] quiet_d;
  logic [LANES-1:0] loud_q;
  logic [LANES-1:0] quiet_q;
  logic [COUNT_W-1:0] need_d;
  logic [COUNT_W-1:0] need_q;
  logic [LANES:0] short_d;
  logic [LANES:0] short_q;
  logic valid_q;
  logic restart_q;

  // the history is cleared at activation rather than masked on the first beat, which
  // would put a mux in front of the energy trees
  always_comb begin
    for (int position = 0; position < HISTORY; position++) window[position] = history_q[position];
    for (int lane = 0; lane < LANES; lane++) window[HISTORY+lane] = pair_i[lane];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (clear_i) begin
      history_q <= '0;
    end else if (valid_i) begin
      for (int position = 0; position < HISTORY; position++) begin
        history_q[position] <= window[LANES+position];
      end
    end
  end

  // energy >= threshold is bit 17 of energy + ~threshold + 1, with the threshold on 17 bits
  for (genvar lane = 0; lane < LANES; lane++) begin : g_energy
    logic [ROWS-1:0][ENERGY_W-1:0] terms;
    logic [1:0][ENERGY_W-1:0] energy;
    logic [1:0][ENERGY_W-1:0] open_rows;
    logic [1:0][ENERGY_W-1:0] close_rows;

    always_comb begin
      for (int position = 0; position < SPAN; position++) begin
        terms[position] = ENERGY_W'(window[lane+position]);
      end
    end

    pcr_ingress_compress #(
        .OPERANDS(ROWS),
        .WIDTH   (ENERGY_W)
    ) u_energy (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_i),
        .operand_i(terms),
        .row_o    (energy)
    );

    pcr_ingress_compress #(
        .OPERANDS(3),
        .WIDTH   (ENERGY_W)
    ) u_open (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_i),
        .operand_i({energy, ENERGY_W'({1'b1, ~gate_i.open_th})}),
        .row_o    (open_rows)
    );

    pcr_ingress_compress #(
        .OPERANDS(3),
        .WIDTH   (ENERGY_W)
    ) u_close (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_i),
        .operand_i({energy, ENERGY_W'({1'b1, ~gate_i.close_th})}),
        .row_o    (close_rows)
    );

    assign loud_d[lane]  = top_bit(open_rows[0], open_rows[1], 1'b1);
    assign quiet_d[lane] = !top_bit(close_rows[0], close_rows[1], 1'b1);
  end

  // symbols needed below GATE_CLOSE, and a mask of the lanes short of that
  assign need_d = COUNT_W'(gate_i.hold) + 1'b1;

  always_comb begin
    for (int lane = 0; lane <= LANES; lane++) short_d[lane] = COUNT_W'(lane) < need_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      valid_q   <= valid_i;
      restart_q <= valid_i && restart_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      loud_q  <= loud_d;
      quiet_q <= quiet_d;
      need_q  <= need_d;
      short_q <= short_d;
    end
  end

  // stage 5: gate state across the lanes of the beat
  gate_e mode_q;
  gate_e mode_d;
  gate_e mode;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic [COUNT_W-1:0] count;
  logic signed [COUNT_W+1:0] reach_lane;
  logic [LANES-1:0] all_quiet;
  logic [LANES-1:0] window_quiet;
  logic [LANES-1:0] reached;
  logic [LANES-1:0] before_reached;
  logic [LANES-1:0] opening;
  logic [LANES-1:0] before_opening;
  logic [LANES-1:0] first_reached;
  logic [LANES-1:0] after_event;
  logic [RUN_W-1:0] quiet_after_event;
  logic [RUN_W-1:0] quiet_at_end;
  logic [COUNT_W-1:0] count_carried;
  logic [COUNT_W-1:0] count_held;
  logic open_now;
  logic close_now;

  // a run restarts the wait with an empty count
  assign mode = restart_q ? GATE_WAIT : mode_q;
  assign count = restart_q ? '0 : count_q;

  // the count carried into the beat reaches the need at lane need - 1 - count
  assign reach_lane = $signed({2'b00, need_q}) - $signed({2'b00, count}) - 1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      all_quiet[lane] = &(quiet_q | ~lanes_below(lane + 1));
      window_quiet[lane] = !short_q[lane+1];
      for (int position = 0; position <= lane; position++) begin
        if (short_q[lane-position] && !quiet_q[position]) window_quiet[lane] = 1'b0;
      end
      reached[lane] = (all_quiet[lane] && reach_lane <= $signed((COUNT_W + 2)'(lane))) ||
          window_quiet[lane];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      before_reached[lane] = |(reached & lanes_below(lane));
      opening[lane] = loud_q[lane] &&
          (mode == GATE_ARMED || (mode == GATE_WAIT && before_reached[lane]));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      before_opening[lane] = |(opening & lanes_below(lane));
      first_reached[lane]  = reached[lane] && !before_reached[lane];
    end
  end

  assign open_now = valid_q && mode != GATE_OPEN && |opening;
  assign close_now = valid_q && mode == GATE_OPEN && |reached;

  // quiet symbols after the event, or at the end of a beat without one
  assign after_event = mode == GATE_OPEN ? before_reached : before_opening;
  assign quiet_after_event = trailing_ones(quiet_q & after_event);
  assign quiet_at_end = trailing_ones(quiet_q);
  assign count_carried = count > COUNT_MAX - COUNT_W'(LANES) ? COUNT_MAX : count + COUNT_W'(LANES);
  assign count_held = all_quiet[LANES-1] ? count_carried : COUNT_W'(quiet_at_end);

  // a second transition in the same beat waits for the next beat, which only a
  // GATE_HOLD below LANES - 1 can need
  always_comb begin
    mode_d  = mode;
    count_d = count_held;
    unique case (mode)
      GATE_OPEN: begin
        if (|reached) begin
          mode_d  = GATE_WAIT;
          count_d = COUNT_W'(quiet_after_event);
        end
      end
      GATE_ARMED: begin
        count_d = '0;
        if (|opening) begin
          mode_d  = GATE_OPEN;
          count_d = COUNT_W'(quiet_after_event);
        end
      end
      default: begin
        if (|opening) begin
          mode_d  = GATE_OPEN;
          count_d = COUNT_W'(quiet_after_event);
        end else if (|reached) begin
          mode_d  = GATE_ARMED;
          count_d = '0;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q       <= GATE_WAIT;
      count_q      <= '0;
      close_o      <= 1'b0;
      close_lane_o <= '0;
    end else begin
      close_o      <= close_now;
      close_lane_o <= close_now ? lane_index(first_reached) : '0;
      if (valid_q) begin
        mode_q  <= mode_d;
        count_q <= count_d;
      end
    end
  end

  assign open_o = open_now;
  assign gate_open_o = mode_q == GATE_OPEN;

  // assertions
`ifndef SYNTHESIS
  // plain energy sums and a lane-by-lane walk of the gate rules
  logic [LANES-1:0] loud_plain;
  logic [LANES-1:0] quiet_plain;
  gate_e serial_mode;
  logic [COUNT_W-1:0] serial_count;
  logic serial_open;
  logic serial_close;
  logic [LANE_W-1:0] serial_lane;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned energy;
      energy = 0;
      for (int position = 0; position < SPAN; position++) energy += int'(window[lane+position]);
      loud_plain[lane]  = energy >= int'(gate_i.open_th);
      quiet_plain[lane] = energy < int'(gate_i.close_th);
    end
  end

  always_comb begin
    serial_mode  = mode;
    serial_count = count;
    serial_open  = 1'b0;
    serial_close = 1'b0;
    serial_lane  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      unique case (serial_mode)
        GATE_WAIT: begin
          serial_count = !quiet_q[lane] ? '0 : serial_count == COUNT_MAX ? COUNT_MAX :
              serial_count + 1'b1;
          if (serial_count >= need_q) serial_mode = GATE_ARMED;
        end
        GATE_ARMED: begin
          if (loud_q[lane]) begin
            serial_mode  = GATE_OPEN;
            serial_count = '0;
            serial_open  = 1'b1;
          end
        end
        default: begin
          serial_count = !quiet_q[lane] ? '0 : serial_count == COUNT_MAX ? COUNT_MAX :
              serial_count + 1'b1;
          if (serial_count >= need_q) begin
            serial_mode  = GATE_WAIT;
            serial_count = '0;
            serial_close = 1'b1;
            serial_lane  = LANE_W'(lane);
          end
        end
      endcase
    end
    if (serial_mode == GATE_ARMED) serial_count = '0;
  end
`endif

  `PCR_ASSERT_KNOWN(GateKnown, {mode_q, count_q, close_o, gate_open_o})
  `PCR_ASSERT(GateModeLegal, mode_q inside {GATE_WAIT, GATE_ARMED, GATE_OPEN})
  `PCR_ASSERT(EnergyLoud, valid_i |-> loud_d == loud_plain)
  `PCR_ASSERT(EnergyQuiet, valid_i |-> quiet_d == quiet_plain)
  `PCR_ASSERT(OneEventPerBeat, !(open_now && close_now))
  `PCR_ASSERT(CloseLaneInRange, close_o |-> close_lane_o < LANE_W'(LANES))
  `PCR_ASSERT(GateOnValid, !valid_q |=> $stable(mode_q) && $stable(count_q))
  `PCR_ASSERT(HistoryOnValid, !valid_i && !clear_i |=> $stable(history_q))
  `PCR_ASSERT(RunStartsEmpty, valid_i && restart_i |-> history_q == '0)
  `PCR_ASSERT(ClearWithoutBeat, clear_i |-> !valid_i)
  `PCR_ASSERT(OpensOnlyClosed, open_now |-> mode != GATE_OPEN)
  `PCR_ASSERT(ClosesOnlyOpen, close_now |-> mode == GATE_OPEN)
  `PCR_ASSERT(
      SerialWalk,
      valid_q && need_q >= COUNT_W'(LANES) |-> open_now == serial_open && close_now == serial_close && mode_d == serial_mode && count_d == serial_count)
  `PCR_ASSERT(SerialLane, valid_q && need_q >= COUNT_W'(LANES) && close_now |-> lane_index(
                          first_reached) == serial_lane)

endmodule
