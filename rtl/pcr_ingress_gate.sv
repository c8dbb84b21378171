`include "pcr_assert.svh"

module pcr_ingress_gate
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter int unsigned EST_W = 10
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      valid_i,
    input  logic                                      clear_i,
    input  logic                                      restart_i,
    input  logic  [NUM_POL-1:0][LANES-1:0][EST_W-1:0] estimate_i,
    input  gate_t                                     gate_i,
    output logic                                      open_o,
    output logic                                      close_o,
    output logic  [        5:0]                       close_lane_o,
    output logic  [        5:0]                       open_lane_o,
    output logic                                      gate_open_o
);

  localparam int unsigned PAIR_W = EST_W + 1;
  localparam int unsigned SPAN = 32;
  localparam int unsigned HISTORY = SPAN - 1;
  localparam int unsigned ENERGY_W = 18;
  localparam int unsigned ENERGY_ROWS = 3;
  localparam int unsigned COUNT_W = 17;
  localparam int unsigned LANE_W = 6;
  localparam int unsigned POSITION_W = LANE_W + 1;
  localparam int unsigned REACH_W = COUNT_W + 2;
  localparam int unsigned GAP_W = COUNT_W + 2;
  localparam int unsigned HIGH_W = GAP_W - LANE_W;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [LANES-1:0] ALL_LANES = '1;
  localparam logic [POSITION_W-1:0] NONE = POSITION_W'(LANES);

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

  // lowest set lane, or LANES when none is set
  function automatic logic [POSITION_W-1:0] lowest(input logic [LANES-1:0] bits);
    logic [POSITION_W-1:0] position;
    position = NONE;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (bits[lane]) position = POSITION_W'(lane);
    end
    return position;
  endfunction

  // consecutive ones ending at the last lane
  function automatic logic [POSITION_W-1:0] trailing_ones(input logic [LANES-1:0] bits);
    logic [LANES-1:0] clear_above;
    for (int lane = 0; lane < LANES; lane++) clear_above[lane] = !(&(bits | lanes_below(lane)));
    return POSITION_W'(LANES) - lowest(~clear_above);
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

  logic [8:4] valid_q;
  logic [7:4] restart_q;
  gate_t gate_4_q;
  gate_t gate_5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      restart_q <= '0;
    end else begin
      valid_q   <= {valid_q[7:4], valid_i};
      restart_q <= {restart_q[6:4], valid_i && restart_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) gate_4_q <= gate_i;
    if (valid_q[4]) gate_5_q <= gate_4_q;
  end

  // stage 4: sums of both polarizations, in registers of the gate's own so that the energy
  // trees do not load the estimate registers
  logic [LANES-1:0][PAIR_W-1:0] pair_d;
  logic [LANES-1:0][PAIR_W-1:0] pair_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pair_d[lane] = PAIR_W'(estimate_i[0][lane]) + PAIR_W'(estimate_i[1][lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) pair_q <= pair_d;
  end

  // stage 5: energy of every aligned symbol in three rows, which leaves the last level of
  // counters to the threshold compares of stage 6
  logic [HISTORY-1:0][PAIR_W-1:0] history_q;
  logic [HISTORY+LANES-1:0][PAIR_W-1:0] window;
  logic [LANES-1:0][ENERGY_ROWS-1:0][ENERGY_W-1:0] energy_d;
  logic [LANES-1:0][ENERGY_ROWS-1:0][ENERGY_W-1:0] energy_q;

  always_comb begin
    for (int position = 0; position < HISTORY; position++) window[position] = history_q[position];
    for (int lane = 0; lane < LANES; lane++) window[HISTORY+lane] = pair_q[lane];
  end

  // the history is cleared at activation rather than masked on the first beat, which
  // would put a mux in front of the energy trees
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (clear_i) begin
      history_q <= '0;
    end else if (valid_q[4]) begin
      for (int position = 0; position < HISTORY; position++) begin
        history_q[position] <= window[LANES+position];
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_energy
    logic [SPAN-1:0][ENERGY_W-1:0] terms;

    always_comb begin
      for (int position = 0; position < SPAN; position++) begin
        terms[position] = ENERGY_W'(window[lane+position]);
      end
    end

    pcr_ingress_compress #(
        .OPERANDS(SPAN),
        .WIDTH   (ENERGY_W),
        .ROWS    (ENERGY_ROWS)
    ) u_energy (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[4]),
        .operand_i(terms),
        .row_o    (energy_d[lane])
    );
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) energy_q <= energy_d;
  end

  // stage 6: energy >= threshold is bit 17 of energy + ~threshold + 1, with the threshold on
  // 17 bits
  logic [LANES-1:0] loud_d;
  logic [LANES-1:0] quiet_d;
  logic [LANES-1:0] loud_q;
  logic [LANES-1:0] quiet_q;
  logic [COUNT_W-1:0] need_d;
  logic [COUNT_W-1:0] hold_q;
  logic [LANES:0] short_d;
  logic [LANES:0] short_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_compare
    logic [1:0][ENERGY_W-1:0] open_rows;
    logic [1:0][ENERGY_W-1:0] close_rows;

    pcr_ingress_compress #(
        .OPERANDS(ENERGY_ROWS + 1),
        .WIDTH   (ENERGY_W)
    ) u_open (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[5]),
        .operand_i({energy_q[lane], ENERGY_W'({1'b1, ~gate_5_q.open_th})}),
        .row_o    (open_rows)
    );

    pcr_ingress_compress #(
        .OPERANDS(ENERGY_ROWS + 1),
        .WIDTH   (ENERGY_W)
    ) u_close (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[5]),
        .operand_i({energy_q[lane], ENERGY_W'({1'b1, ~gate_5_q.close_th})}),
        .row_o    (close_rows)
    );

    assign loud_d[lane]  = top_bit(open_rows[0], open_rows[1], 1'b1);
    assign quiet_d[lane] = !top_bit(close_rows[0], close_rows[1], 1'b1);
  end

  // symbols needed below GATE_CLOSE, and a mask of the lanes short of that
  assign need_d = COUNT_W'(gate_5_q.hold) + 1'b1;

  always_comb begin
    for (int lane = 0; lane <= LANES; lane++) short_d[lane] = COUNT_W'(lane) < need_d;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      loud_q  <= loud_d;
      quiet_q <= quiet_d;
      hold_q  <= COUNT_W'(gate_5_q.hold);
      short_q <= short_d;
    end
  end

  // stage 7: lane positions of everything about the beat that does not depend on the gate
  // state
  logic [LANES-1:0] window_quiet;
  logic [LANES-1:0][POSITION_W-1:0] next_loud_d;
  logic [POSITION_W-1:0] leading_d;
  logic [POSITION_W-1:0] trailing_d;
  logic [POSITION_W-1:0] window_d;
  logic [POSITION_W-1:0] first_loud_d;
  logic [LANES-1:0][POSITION_W-1:0] next_loud_q;
  logic [POSITION_W-1:0] leading_q;
  logic [POSITION_W-1:0] trailing_q;
  logic [POSITION_W-1:0] window_q;
  logic [POSITION_W-1:0] first_loud_q;
  logic [COUNT_W-1:0] reach_base_q;
  logic [HIGH_W-1:0] high_less_q;

  // left + right + carry with a parallel-prefix carry, since synthesis builds ripple chains
  // from a plain sum and the gap of the count is formed with these sums in one clock
  function automatic logic [GAP_W-1:0] add_fast(input logic [GAP_W-1:0] left,
                                                input logic [GAP_W-1:0] right, input logic carry);
    logic [GAP_W-1:0] carry_generate;
    logic [GAP_W-1:0] carry_propagate;
    carry_generate  = left & right;
    carry_propagate = left ^ right;
    carry_generate[0] = carry_generate[0] || (carry_propagate[0] && carry);
    for (int span = 1; span < GAP_W; span *= 2) begin
      for (int position = GAP_W - 1; position >= span; position--) begin
        carry_generate[position] = carry_generate[position] ||
            (carry_propagate[position] && carry_generate[position-span]);
        carry_propagate[position] = carry_propagate[position] && carry_propagate[position-span];
      end
    end
    return left ^ right ^ {carry_generate[GAP_W-2:0], carry};
  endfunction

  // quiet lanes above an event lane, which the count restarts from
  function automatic logic [POSITION_W-1:0] quiet_after(input logic [POSITION_W-1:0] lane,
                                                        input logic [POSITION_W-1:0] trailing);
    logic [POSITION_W-1:0] above;
    above = POSITION_W'(LANES - 1) - lane;
    return trailing < above ? trailing : above;
  endfunction

  // a lane reaches the hold by itself when it ends GATE_HOLD + 1 quiet lanes of the beat
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      window_quiet[lane] = !short_q[lane+1];
      for (int position = 0; position <= lane; position++) begin
        if (short_q[lane-position] && !quiet_q[position]) window_quiet[lane] = 1'b0;
      end
    end
  end

  assign leading_d = lowest(~quiet_q);
  assign trailing_d = trailing_ones(quiet_q);
  assign window_d = lowest(window_quiet);
  assign first_loud_d = lowest(loud_q);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++)
    next_loud_d[lane] = lowest(loud_q & ~lanes_below(lane + 1));
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      next_loud_q <= next_loud_d;
      leading_q <= leading_d;
      trailing_q <= trailing_d;
      window_q <= window_d;
      first_loud_q <= first_loud_d;
      reach_base_q <= hold_q;
      high_less_q <= HIGH_W'(hold_q[COUNT_W-1:LANE_W]) - 1'b1;
    end
  end

  // stage 8: per lane, whether a loud lane lies above it and the count after an opening there,
  // the first lane that the count cannot reach, and the upper bits of the hold less one
  logic [LANES-1:0] window_lane_d;
  logic [LANES-1:0] opens_after_d;
  logic [LANES-1:0][POSITION_W-1:0] wait_count_d;
  logic [POSITION_W-1:0] armed_count_d;
  logic [LANES-1:0] window_lane_q;
  logic [LANES-1:0] opens_after_q;
  logic [LANES-1:0][POSITION_W-1:0] wait_count_q;
  logic [POSITION_W-1:0] armed_count_q;
  logic [POSITION_W-1:0] limit_q;
  logic [POSITION_W-1:0] leading_8_q;
  logic [POSITION_W-1:0] window_8_q;
  logic [POSITION_W-1:0] trailing_8_q;
  logic armed_opens_q;
  logic [COUNT_W-1:0] reach_base_8_q;
  logic [HIGH_W-1:0] high_less_8_q;
  logic [LANES-1:0][POSITION_W-1:0] next_loud_8_q;
  logic [POSITION_W-1:0] window_next_8_q;
  logic [POSITION_W-1:0] first_loud_8_q;
  logic [POSITION_W-1:0] window_next_d;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      window_lane_d[lane] = POSITION_W'(lane) == window_q;
      opens_after_d[lane] = next_loud_q[lane] != NONE;
      wait_count_d[lane]  = opens_after_d[lane] ? quiet_after(next_loud_q[lane], trailing_q) : '0;
    end
  end

  assign armed_count_d = first_loud_q == NONE ? '0 : quiet_after(first_loud_q, trailing_q);

  always_comb begin
    window_next_d = NONE;
    for (int lane = 0; lane < LANES; lane++) begin
      if (window_lane_d[lane]) window_next_d = next_loud_q[lane];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      window_lane_q <= window_lane_d;
      opens_after_q <= opens_after_d;
      wait_count_q <= wait_count_d;
      armed_count_q <= armed_count_d;
      armed_opens_q <= first_loud_q != NONE;
      limit_q <= leading_q < window_q ? leading_q : window_q;
      leading_8_q <= leading_q;
      next_loud_8_q <= next_loud_q;
      first_loud_8_q <= first_loud_q;
      window_8_q <= window_q;
      trailing_8_q <= trailing_q;
      reach_base_8_q <= reach_base_q;
      high_less_8_q <= high_less_q;
      next_loud_8_q <= next_loud_q;
      window_next_8_q <= window_next_d;
      first_loud_8_q <= first_loud_q;
    end
  end

  // The count is held as the gap GATE_HOLD - count to the hold of the beat in stage 8, so the
  // lane where the count reaches the hold is the gap itself, or lane 0 once the gap is not
  // positive. Every sum that the next gap needs is formed beside the loop from registers,
  // and the loop only decodes the gap and selects a sum.
  logic [GAP_W-1:0] reach_next;
  logic [GAP_W-1:0] base_next;
  logic [GAP_W-1:0] less_sum;
  logic [GAP_W-1:0] less_carry;
  logic [GAP_W-1:0] step_next;
  logic [GAP_W-1:0] step_less_next;
  logic [COUNT_W-1:0] reach_after_q;
  logic [HIGH_W-1:0] high_less_after_q;
  logic [GAP_W-1:0] gap_step_q;
  logic rebase_q;

  // the reach of stage 7 less that of stage 8, and that less one beat, for the registers as
  // they will be after the clock
  assign reach_next = GAP_W'(valid_q[6] ? hold_q : reach_base_q);
  assign base_next  = ~GAP_W'(valid_q[7] ? reach_base_q : reach_base_8_q);
  assign less_sum   = reach_next ^ base_next ^ GAP_W'(-LANES);
  assign less_carry = ((reach_next & base_next) | ((reach_next | base_next) & GAP_W'(-LANES))) << 1;

  assign step_next = add_fast(reach_next, base_next, 1'b1);
  assign step_less_next = add_fast(less_sum, less_carry, 1'b1);

  // The loop takes the register of stage 8 as it will be after the clock, the step to add
  // to the gap and whether the gap only follows a new beat of stage 8 from registers of their
  // own, formed a clock ahead, so that the valid bits, which load every register of the
  // stage, stay out of the loop.
  always_ff @(posedge clk_i) begin
    reach_after_q <= valid_q[6] ? hold_q : valid_q[7] ? reach_base_q : reach_base_8_q;
    high_less_after_q <= valid_q[6] ? HIGH_W'(hold_q[COUNT_W-1:LANE_W]) - 1'b1 :
        valid_q[7] ? high_less_q : high_less_8_q;
    gap_step_q <= valid_q[7] ? (valid_q[6] ? step_less_next : GAP_W'(-LANES)) : step_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebase_q <= 1'b0;
    end else begin
      rebase_q <= valid_q[6] && !valid_q[7] && !restart_q[6];
    end
  end

  // stage 9: gate state across the lanes of the beat
  gate_e mode_q;
  gate_e mode_d;
  gate_e mode;
  logic [GAP_W-1:0] gap_q;
  logic [GAP_W-1:0] gap_d;
  logic [GAP_W-1:0] gap_sum;
  logic [HIGH_W-1:0] high_after;
  logic [POSITION_W-1:0] window_wait_count;
  logic window_opens;
  logic at_start;
  logic in_beat;
  logic [LANE_W-1:0] gap_lane;
  logic [LANES-1:0] gap_onehot;
  logic count_any;
  logic [LANES-1:0][LANE_W:0] lane_gap;
  logic [LANES-1:0] lane_opens;
  logic [LANE_W:0] hit_gap;
  logic hit_opens;
  logic [POSITION_W-1:0] quiet_count;
  logic carried;
  logic [LANE_W:0] quiet_gap;
  logic [LANE_W:0] armed_gap;
  logic [LANE_W:0] armed_open_gap;
  logic [LANE_W:0] event_gap;
  logic [POSITION_W-1:0] reached;
  logic reached_any;
  logic opening;
  logic open_now;
  logic close_now;

  assign mode = mode_q;

  // the low bits of reach - count, with the borrow into the upper bits, for a count below 64
  function automatic logic [LANE_W:0] low_gap(input logic [LANE_W-1:0] reach,
                                              input logic [POSITION_W-1:0] count);
    return {1'b0, reach} - count;
  endfunction

  // lane of the count, decoded, and whether it lies before the first lane that is loud or ends
  // a quiet window of the beat
  assign at_start = gap_q[GAP_W-1] || gap_q == '0;
  assign in_beat = gap_q[GAP_W-1:LANE_W] == '0;
  assign gap_lane = gap_q[LANE_W-1:0];
  assign count_any = at_start ? limit_q != '0 : in_beat && POSITION_W'(gap_lane) < limit_q;

  always_comb begin
    gap_onehot[0] = at_start;
    for (int lane = 1; lane < LANES; lane++) begin
      gap_onehot[lane] = !at_start && in_beat && gap_lane == LANE_W'(lane);
    end
  end

  assign high_after = HIGH_W'(reach_after_q[COUNT_W-1:LANE_W]);

  // the gap after a restart at each lane, and whether the gate opens there; a count that
  // restarts is at most LANES, so the borrow picks one of two upper parts. A close leaves the
  // count empty, because the armed gate does not use it.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_opens[lane] = mode == GATE_WAIT && opens_after_q[lane];
      lane_gap[lane] =
          low_gap(reach_after_q[LANE_W-1:0], lane_opens[lane] ? wait_count_q[lane] : '0);
    end
  end

  always_comb begin
    hit_gap   = '0;
    hit_opens = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      hit_gap |= gap_onehot[lane] ? lane_gap[lane] : '0;
      hit_opens |= gap_onehot[lane] && lane_opens[lane];
    end
  end

  // the same where the count reaches no lane of the beat, from the lane that ends a quiet
  // window of the beat
  always_comb begin
    window_wait_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      window_wait_count |= window_lane_q[lane] ? wait_count_q[lane] : '0;
    end
  end

  assign window_opens = mode == GATE_WAIT && |(window_lane_q & opens_after_q);
  assign carried = leading_8_q == NONE;
  assign quiet_count = window_lane_q == '0 ? trailing_8_q : window_opens ? window_wait_count : '0;
  assign quiet_gap = low_gap(reach_after_q[LANE_W-1:0], quiet_count);
  assign armed_gap = low_gap(reach_after_q[LANE_W-1:0], '0);
  assign armed_open_gap = low_gap(reach_after_q[LANE_W-1:0], armed_count_q);

  assign reached_any = count_any || window_lane_q != '0;
  assign opening = mode == GATE_ARMED ? armed_opens_q : count_any ? hit_opens : window_opens;
  assign reached = count_any ? POSITION_W'(gap_lane & {LANE_W{!at_start}}) : window_8_q;

  // the opening lane, the first loud lane when armed and the first loud lane after the
  // reached one when waiting
  logic [POSITION_W-1:0] count_next;
  logic [POSITION_W-1:0] opening_lane;

  always_comb begin
    count_next = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count_next |= gap_onehot[lane] ? next_loud_8_q[lane] : '0;
    end
  end

  assign opening_lane = mode == GATE_ARMED ? first_loud_8_q
      : count_any ? count_next : window_next_8_q;
  assign open_now = valid_q[8] && opening;
  assign close_now = valid_q[8] && mode == GATE_OPEN && reached_any;

  // the gap after a beat that carries the count, or after the beat of stage 8 moves on while
  // stage 9 is empty
  assign gap_sum = add_fast(gap_q, gap_step_q, 1'b0);

  // an opening that follows a close in the same beat waits for the next beat, and so does a
  // close that follows an opening, which only a GATE_HOLD below LANES - 1 can give
  always_comb begin
    mode_d = mode;
    unique case (mode)
      GATE_OPEN:  if (reached_any) mode_d = GATE_ARMED;
      GATE_ARMED: if (opening) mode_d = GATE_OPEN;
      default: begin
        if (opening) mode_d = GATE_OPEN;
        else if (reached_any) mode_d = GATE_ARMED;
      end
    endcase
  end

  assign event_gap = mode == GATE_ARMED ? (armed_opens_q ? armed_open_gap : armed_gap) :
      count_any ? hit_gap : quiet_gap;
  assign gap_d = mode != GATE_ARMED && !reached_any && carried ? gap_sum :
      {event_gap[LANE_W] ? high_less_after_q : high_after, event_gap[LANE_W-1:0]};

  // events are registered with the beat, for the stage after
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q       <= GATE_WAIT;
      gap_q        <= '0;
      open_o       <= 1'b0;
      close_o      <= 1'b0;
      close_lane_o <= '0;
      open_lane_o  <= '0;
    end else begin
      open_o       <= open_now;
      close_o      <= close_now;
      close_lane_o <= close_now ? LANE_W'(reached) : '0;
      open_lane_o  <= open_now ? LANE_W'(opening_lane) : '0;
      // a run restarts the wait with an empty count, set while its first beat is in stage 8,
      // which keeps the restart out of the loop; the drain before a run leaves no beat in stage 9
      if (restart_q[7]) begin
        mode_q <= GATE_WAIT;
        gap_q  <= GAP_W'(reach_base_q);
      end else if (valid_q[8]) begin
        mode_q <= mode_d;
        gap_q  <= gap_d;
      end else if (rebase_q) begin
        gap_q <= gap_sum;
      end
    end
  end

  assign gate_open_o = mode_q == GATE_OPEN;

  // assertions
`ifndef SYNTHESIS
  // the count that the gap stands for, plain energy sums, the lane masks of the rules, and a
  // lane-by-lane walk of the rules
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] count_d;
  logic signed [REACH_W-1:0] reach_lane;

  assign count = COUNT_W'(GAP_W'(reach_base_8_q) - gap_q);
  assign count_d = COUNT_W'(GAP_W'(reach_after_q) - gap_d);
  assign reach_lane = $signed({2'b00, reach_base_8_q}) - $signed({2'b00, count});

  logic [LANES-1:0] loud_plain;
  logic [LANES-1:0] quiet_plain;
  logic [LANES-1:0] mask_reached;
  logic [LANES-1:0] mask_before_reached;
  logic [LANES-1:0] mask_opening;
  logic mask_open;
  logic mask_close;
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
      loud_plain[lane]  = energy >= int'(gate_4_q.open_th);
      quiet_plain[lane] = energy < int'(gate_4_q.close_th);
    end
  end

  logic [LANES-1:0] loud_7_q;
  logic [LANES-1:0] quiet_7_q;
  logic [LANES:0] short_7_q;
  logic [COUNT_W-1:0] need_7_q;
  logic [LANES-1:0] loud_6_q;
  logic [LANES-1:0] quiet_6_q;
  logic [LANES:0] short_6_q;
  logic [COUNT_W-1:0] need_6_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      loud_7_q  <= loud_q;
      quiet_7_q <= quiet_q;
      short_7_q <= short_q;
      need_7_q  <= hold_q + 1'b1;
    end
    if (valid_q[7]) begin
      loud_6_q  <= loud_7_q;
      quiet_6_q <= quiet_7_q;
      short_6_q <= short_7_q;
      need_6_q  <= need_7_q;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic all_quiet;
      logic quiet_window;
      all_quiet = &(quiet_6_q | ~lanes_below(lane + 1));
      quiet_window = !short_6_q[lane+1];
      for (int position = 0; position <= lane; position++) begin
        if (short_6_q[lane-position] && !quiet_6_q[position]) quiet_window = 1'b0;
      end
      mask_reached[lane] = (all_quiet && int'(reach_lane) <= lane) || quiet_window;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      mask_before_reached[lane] = |(mask_reached & lanes_below(lane));
      mask_opening[lane] = loud_6_q[lane] &&
          (mode == GATE_ARMED || (mode == GATE_WAIT && mask_before_reached[lane]));
    end
    mask_open  = valid_q[8] && mode != GATE_OPEN && |mask_opening;
    mask_close = valid_q[8] && mode == GATE_OPEN && |mask_reached;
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
          serial_count = !quiet_6_q[lane] ? '0 : serial_count == COUNT_MAX ? COUNT_MAX :
              serial_count + 1'b1;
          if (serial_count >= need_6_q) serial_mode = GATE_ARMED;
        end
        GATE_ARMED: begin
          if (loud_6_q[lane] && !serial_close) begin
            serial_mode  = GATE_OPEN;
            serial_count = '0;
            serial_open  = 1'b1;
          end
        end
        default: begin
          serial_count = !quiet_6_q[lane] ? '0 : serial_count == COUNT_MAX ? COUNT_MAX :
              serial_count + 1'b1;
          if (serial_count >= need_6_q) begin
            serial_mode  = GATE_ARMED;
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

  `PCR_ASSERT_KNOWN(GateKnown, {mode_q, gap_q, open_o, close_o, gate_open_o})
  `PCR_ASSERT(GateModeLegal, mode_q inside {GATE_WAIT, GATE_ARMED, GATE_OPEN})
  `PCR_ASSERT(EnergyLoud, valid_q[5] |-> loud_d == $past(loud_plain))
  `PCR_ASSERT(EnergyQuiet, valid_q[5] |-> quiet_d == $past(quiet_plain))
  `PCR_ASSERT(OneEventPerBeat, !(open_now && close_now))
  `PCR_ASSERT(OneCountLane, valid_q[8] |-> $onehot0(gap_onehot))
  `PCR_ASSERT(AfterTracksStage,
              valid_q[8] |-> reach_after_q == (valid_q[7] ? reach_base_q : reach_base_8_q))
  `PCR_ASSERT(RebaseOnlyLoad, rebase_q == (valid_q[7] && !valid_q[8] && !restart_q[7]))
  `PCR_ASSERT(
      StepTracksReach,
      valid_q[8] || rebase_q |-> gap_step_q == GAP_W'(reach_after_q) - GAP_W'(reach_base_8_q) - (valid_q[8] ? GAP_W'(LANES) : '0))
  `PCR_ASSERT(CountNotNegative, valid_q[8] |-> $signed(gap_q) <= $signed(GAP_W'(reach_base_8_q)))
  `PCR_ASSERT(CountBelowLimit, valid_q[8] |-> count <= COUNT_MAX - COUNT_W'(LANES))
  `PCR_ASSERT(CloseLaneInRange, close_o |-> close_lane_o < LANE_W'(LANES))
  `PCR_ASSERT(GateOnValid, !valid_q[8] && !restart_q[7] |=> $stable(mode_q))
  `PCR_ASSERT(RestartAlone, restart_q[7] |-> !valid_q[8])
  `PCR_ASSERT(HistoryOnValid, !valid_q[4] && !clear_i |=> $stable(history_q))
  `PCR_ASSERT(RunStartsEmpty, valid_q[4] && restart_q[4] |-> history_q == '0)
  `PCR_ASSERT(ClearWithoutBeat, clear_i |-> !valid_i && !valid_q[4])
  `PCR_ASSERT(StageOrder, valid_q[8] |-> $past(valid_q[7]))
  `PCR_ASSERT(MaskOpen, valid_q[8] |-> open_now == mask_open)
  `PCR_ASSERT(MaskOpenLane, open_now |-> opening_lane == lowest(mask_opening))
  `PCR_ASSERT(MaskClose, valid_q[8] |-> close_now == mask_close)
  `PCR_ASSERT(MaskCloseLane, close_now |-> mask_before_reached == ~lanes_below(int'(reached) + 1))
  `PCR_ASSERT(
      SerialWalk,
      valid_q[8] && need_6_q >= COUNT_W'(LANES) |-> open_now == serial_open && close_now == serial_close && mode_d == serial_mode && count_d == serial_count)
  `PCR_ASSERT(
      SerialLane,
      valid_q[8] && need_6_q >= COUNT_W'(LANES) && close_now |-> LANE_W'(reached) == serial_lane)

endmodule
