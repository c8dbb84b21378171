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
  logic [COUNT_W-1:0] need_q;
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
      need_q  <= need_d;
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

  // left < right for unsigned operands, from the carry of left + ~right + 1 as a parallel
  // prefix, since this compare of the count closes the gate loop
  function automatic logic below(input logic [COUNT_W-1:0] left, input logic [COUNT_W-1:0] right);
    logic [COUNT_W-1:0] carry_generate;
    logic [COUNT_W-1:0] carry_propagate;
    carry_generate  = left & ~right;
    carry_propagate = left | ~right;
    for (int span = 1; span < COUNT_W; span *= 2) begin
      for (int position = COUNT_W - 1; position >= span; position--) begin
        carry_generate[position] = carry_generate[position] ||
            (carry_propagate[position] && carry_generate[position-span]);
        carry_propagate[position] = carry_propagate[position] && carry_propagate[position-span];
      end
    end
    return !(carry_generate[COUNT_W-1] || carry_propagate[COUNT_W-1]);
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
      reach_base_q <= need_q - 1'b1;
    end
  end

  // stage 8: per lane, the count value that reaches the hold there, whether the lane may be
  // reached by the count, whether a loud lane lies above it, and the count after an event
  logic [LANES-1:0][LANE_W-1:0] hit_low_d;
  logic [LANES-1:0] hit_borrow_d;
  logic [LANES-1:0] count_lanes_d;
  logic [LANES-1:0] window_lane_d;
  logic [LANES-1:0] opens_after_d;
  logic [LANES-1:0][POSITION_W-1:0] wait_count_d;
  logic [LANES-1:0][POSITION_W-1:0] close_count_d;
  logic [POSITION_W-1:0] armed_count_d;
  logic [LANES-1:0][LANE_W-1:0] hit_low_q;
  logic [LANES-1:0] hit_borrow_q;
  logic [COUNT_W-1:LANE_W] reach_high_less_q;
  logic [LANES-1:0] count_lanes_q;
  logic [LANES-1:0] window_lane_q;
  logic [LANES-1:0] opens_after_q;
  logic [LANES-1:0][POSITION_W-1:0] wait_count_q;
  logic [LANES-1:0][POSITION_W-1:0] close_count_q;
  logic [POSITION_W-1:0] armed_count_q;
  logic window_opens_q;
  logic [POSITION_W-1:0] window_wait_count_q;
  logic [POSITION_W-1:0] window_close_count_q;
  logic [POSITION_W-1:0] leading_8_q;
  logic [POSITION_W-1:0] window_8_q;
  logic [POSITION_W-1:0] trailing_8_q;
  logic armed_opens_q;
  logic [COUNT_W-1:0] reach_base_8_q;
  logic [LANES-1:0][POSITION_W-1:0] next_loud_8_q;
  logic [POSITION_W-1:0] window_next_8_q;
  logic [POSITION_W-1:0] first_loud_8_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      {hit_borrow_d[lane], hit_low_d[lane]} = {1'b0, reach_base_q[LANE_W-1:0]} - (LANE_W + 1)'(lane);
      count_lanes_d[lane] = POSITION_W'(lane) < leading_q && POSITION_W'(lane) < window_q;
      window_lane_d[lane] = POSITION_W'(lane) == window_q;
      opens_after_d[lane] = next_loud_q[lane] != NONE;
      wait_count_d[lane] = opens_after_d[lane] ? quiet_after(next_loud_q[lane], trailing_q) : '0;
      close_count_d[lane] = quiet_after(POSITION_W'(lane), trailing_q);
    end
  end

  assign armed_count_d = first_loud_q == NONE ? '0 : quiet_after(first_loud_q, trailing_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      hit_low_q <= hit_low_d;
      hit_borrow_q <= hit_borrow_d;
      reach_high_less_q <= reach_base_q[COUNT_W-1:LANE_W] - 1'b1;
      count_lanes_q <= count_lanes_d;
      window_lane_q <= window_lane_d;
      opens_after_q <= opens_after_d;
      wait_count_q <= wait_count_d;
      close_count_q <= close_count_d;
      armed_count_q <= armed_count_d;
      armed_opens_q <= first_loud_q != NONE;
      window_opens_q <= |(window_lane_d & opens_after_d);
      window_wait_count_q <= '0;
      window_close_count_q <= '0;
      window_next_8_q <= NONE;
      for (int lane = 0; lane < LANES; lane++) begin
        if (window_lane_d[lane]) begin
          window_next_8_q      <= next_loud_q[lane];
          window_wait_count_q  <= wait_count_d[lane];
          window_close_count_q <= close_count_d[lane];
        end
      end
      leading_8_q <= leading_q;
      next_loud_8_q <= next_loud_q;
      first_loud_8_q <= first_loud_q;
      window_8_q <= window_q;
      trailing_8_q <= trailing_q;
      reach_base_8_q <= reach_base_q;
    end
  end

  // stage 9: gate state across the lanes of the beat, with the reached lane as a one-hot mask
  gate_e mode_q;
  gate_e mode_d;
  gate_e mode;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic [COUNT_W-1:0] count;
  logic [LANES-1:0] count_hit;
  logic [LANES-1:0] reached_mask;
  logic [POSITION_W-1:0] reached;
  logic reached_any;
  logic opening;
  logic count_any;
  logic [POSITION_W-1:0] count_lane;
  logic [POSITION_W-1:0] count_wait;
  logic [POSITION_W-1:0] count_close;
  logic [POSITION_W-1:0] wait_count;
  logic [POSITION_W-1:0] close_count;
  logic [COUNT_W-1:0] count_carried;
  logic [COUNT_W-1:0] count_held;
  logic open_now;
  logic close_now;

  assign mode  = mode_q;
  assign count = count_q;

  // The compare with reach_base - lane is split at the lane bits. The upper bits take one of
  // two values, which are compared once for the beat, so the count feeds few gates per lane.
  logic same_high;
  logic same_high_less;

  assign same_high = count[COUNT_W-1:LANE_W] == reach_base_8_q[COUNT_W-1:LANE_W];
  assign same_high_less = count[COUNT_W-1:LANE_W] == reach_high_less_q;

  // the count carried into the beat reaches the need at lane need - 1 - count, or at lane 0
  // once it has passed, and that lane counts when every lane up to it is quiet and it comes
  // before the first lane that ends a quiet window of the beat
  always_comb begin
    count_hit[0] = count_lanes_q[0] && !below(count, reach_base_8_q);
    for (int lane = 1; lane < LANES; lane++) begin
      count_hit[lane] = count_lanes_q[lane] && count[LANE_W-1:0] == hit_low_q[lane]
          && (hit_borrow_q[lane] ? same_high_less : same_high);
    end
  end

  assign count_any = |count_hit;
  assign reached_mask = count_any ? count_hit : window_lane_q;
  assign reached_any = count_any || |window_lane_q;

  // the tables of stage 8 at the lane the count reaches, selected beside the test whether
  // the count reaches one, and the entries at the window lane, which stage 8 selected already
  always_comb begin
    count_wait  = '0;
    count_close = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count_wait |= count_hit[lane] ? wait_count_q[lane] : '0;
      count_close |= count_hit[lane] ? close_count_q[lane] : '0;
    end
  end

  assign wait_count = count_any ? count_wait : window_wait_count_q;
  assign close_count = count_any ? count_close : window_close_count_q;
  assign opening = mode == GATE_ARMED ? armed_opens_q : mode == GATE_WAIT &&
      (count_any ? |(count_hit & opens_after_q) : window_opens_q);

  // the lane number of a one-hot mask is an OR of lane numbers, with no priority
  always_comb begin
    count_lane = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (count_hit[lane]) count_lane |= POSITION_W'(lane);
    end
  end

  assign reached = count_any ? count_lane : window_8_q;

  // the opening lane, the first loud lane when armed and the first loud lane after the
  // reached one when waiting
  logic [POSITION_W-1:0] count_next;
  logic [POSITION_W-1:0] opening_lane;

  always_comb begin
    count_next = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count_next |= count_hit[lane] ? next_loud_8_q[lane] : '0;
    end
  end

  assign opening_lane = mode == GATE_ARMED ? first_loud_8_q
      : count_any ? count_next : window_next_8_q;
  assign open_now = valid_q[8] && opening;
  assign close_now = valid_q[8] && mode == GATE_OPEN && reached_any;

  assign count_carried = count > COUNT_MAX - COUNT_W'(LANES) ? COUNT_MAX : count + COUNT_W'(LANES);
  assign count_held = leading_8_q == NONE ? count_carried : COUNT_W'(trailing_8_q);

  // a second transition in the same beat waits for the next beat, which only a
  // GATE_HOLD below LANES - 1 can need
  always_comb begin
    mode_d  = mode;
    count_d = count_held;
    unique case (mode)
      GATE_OPEN: begin
        if (reached_any) begin
          mode_d  = GATE_WAIT;
          count_d = COUNT_W'(close_count);
        end
      end
      GATE_ARMED: begin
        count_d = '0;
        if (opening) begin
          mode_d  = GATE_OPEN;
          count_d = COUNT_W'(armed_count_q);
        end
      end
      default: begin
        if (opening) begin
          mode_d  = GATE_OPEN;
          count_d = COUNT_W'(wait_count);
        end else if (reached_any) begin
          mode_d  = GATE_ARMED;
          count_d = '0;
        end
      end
    endcase
  end

  // events are registered with the beat, for the stage after
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q       <= GATE_WAIT;
      count_q      <= '0;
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
        mode_q  <= GATE_WAIT;
        count_q <= '0;
      end else if (valid_q[8]) begin
        mode_q  <= mode_d;
        count_q <= count_d;
      end
    end
  end

  assign gate_open_o = mode_q == GATE_OPEN;

  // assertions
`ifndef SYNTHESIS
  // plain energy sums, the lane masks of the rules, and a lane-by-lane walk of the rules
  logic signed [REACH_W-1:0] reach_lane;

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
      need_7_q  <= need_q;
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
          if (loud_6_q[lane]) begin
            serial_mode  = GATE_OPEN;
            serial_count = '0;
            serial_open  = 1'b1;
          end
        end
        default: begin
          serial_count = !quiet_6_q[lane] ? '0 : serial_count == COUNT_MAX ? COUNT_MAX :
              serial_count + 1'b1;
          if (serial_count >= need_6_q) begin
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

  `PCR_ASSERT_KNOWN(GateKnown, {mode_q, count_q, open_o, close_o, gate_open_o})
  `PCR_ASSERT(GateModeLegal, mode_q inside {GATE_WAIT, GATE_ARMED, GATE_OPEN})
  `PCR_ASSERT(EnergyLoud, valid_q[5] |-> loud_d == $past(loud_plain))
  `PCR_ASSERT(EnergyQuiet, valid_q[5] |-> quiet_d == $past(quiet_plain))
  `PCR_ASSERT(OneEventPerBeat, !(open_now && close_now))
  `PCR_ASSERT(OneCountLane, valid_q[8] |-> $onehot0(count_hit) && $onehot0(reached_mask))
  `PCR_ASSERT(CloseLaneInRange, close_o |-> close_lane_o < LANE_W'(LANES))
  `PCR_ASSERT(GateOnValid, !valid_q[8] && !restart_q[7] |=> $stable(mode_q) && $stable(count_q))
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
