`include "pcr_assert.svh"

module pcr_ingress_envelope
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter bit          BURST = 1'b0,
    parameter int unsigned EST_W = 10
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        valid_i,
    input  logic [NUM_POL-1:0][   LANES-1:0][EST_W-1:0] estimate_i,
    input  logic [NUM_POL-1:0][   LANES-1:0]            usable_i,
    input  logic [NUM_POL-1:0][   LANES-1:0]            sat_i,
    input  logic                                        update_i,
    input  logic                                        clear_i,
    input  logic                                        burst_i,
    input  logic                                        qpsk_i,
    input  logic                                        dd_valid_i,
    input  logic [NUM_POL-1:0][SAMPLE_W-1:0]            dd_sample_i,
    input  logic [NUM_POL-1:0]                          dd_present_i,
    output logic [NUM_POL-1:0][   ENV_W-1:0]            env_o
);

  localparam int unsigned LAST = LAT_INGRESS + LAT_SIDEBAND;
  localparam int unsigned STATE_W = ENV_W + 7;
  localparam int unsigned SUM_W = 22;
  localparam int unsigned SLOW_W = STATE_W + 5;
  localparam int unsigned FAST_W = STATE_W + 2;
  localparam int unsigned FAST_BEATS = 5;
  localparam int unsigned INDEX_W = $clog2(ENV_LAG + 1);
  localparam int unsigned ENTRY_W = SAMPLE_W + 1;
  localparam int unsigned QUEUE_W = NUM_POL * ENTRY_W;
  localparam int unsigned POINTER_W = $clog2(ENV_LAG);
  localparam int unsigned RETURN = LAT_CORDIC + (BURST ? LAT_DELAY : 0) + LAT_CFO + LAT_MSDD
      + LAT_SLICE + LAT_AMP + 1 - LAT_SIDEBAND;
  localparam int unsigned DISCARD_W = $clog2(RETURN);
  localparam int unsigned SCALE = 48 / LANES;
  localparam int unsigned PART_W = EST_W + $clog2(LANES + 1);
  localparam int unsigned WEIGHTED_W = 24;
  localparam int unsigned THRESHOLD_W = EST_W + 1;
  localparam int unsigned REFINED = 13;
  // at 48 lanes the masked lane sums stop at five rows after six counter levels and leave three
  // to the weighting stage, because the compares and nine levels missed the clock in synthesis
  localparam int unsigned PART_ROWS = LANES == 48 ? 5 : 2;
  localparam logic [SAMPLE_W-1:0] SAMPLE_MAX = '1;

  // the pop reads one entry ahead, so a sample must land two clocks before its beat updates
  localparam int unsigned LOOP = RETURN + 2;

  if (ENV_LAG < LOOP) begin : g_bad_lag
    $error("ENV_LAG %0d is shorter than the decision loop of %0d clocks", ENV_LAG, LOOP);
  end

  if (LAST - 1 <= REFINED) begin : g_bad_refine
    $error("LAT_SIDEBAND leaves no room for the refined sample before the update");
  end

  // stage 4: unusable symbols take a usable symbol of the same beat
  logic [NUM_POL-1:0][LANES-1:0][EST_W-1:0] substituted_d;
  logic [NUM_POL-1:0][LANES-1:0][EST_W-1:0] substituted_q;
  logic [NUM_POL-1:0][LANES-1:0][EST_W-1:0] own_q;
  logic [NUM_POL-1:0][LANES-1:0] sat_4_q;
  logic [NUM_POL-1:0] any_d;
  logic [NUM_POL-1:0] any_4_q;
  logic [NUM_POL-1:0] any_5_q;
  logic [LAST-1:4] valid_q;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_substitute
    pcr_substitute #(
        .LANES(LANES),
        .WIDTH(EST_W)
    ) u_substitute (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (valid_i),
        .value_i (estimate_i[pol]),
        .usable_i(usable_i[pol]),
        .value_o (substituted_d[pol]),
        .any_o   (any_d[pol])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[LAST-2:4], valid_i};
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      substituted_q <= substituted_d;
      own_q <= estimate_i;
      sat_4_q <= sat_i;
      any_4_q <= any_d;
    end
  end

  // stage 5: lane sum as a carry-save pair, and the threshold sum, where saturated lanes keep
  // their own magnitude so that clipped outer points still raise the first thresholds
  logic [NUM_POL-1:0][1:0][SUM_W-1:0] lane_rows_d;
  logic [NUM_POL-1:0][1:0][SUM_W-1:0] lane_rows_q;
  logic [NUM_POL-1:0][1:0][SUM_W-1:0] threshold_rows_d;
  logic [NUM_POL-1:0][1:0][SUM_W-1:0] threshold_rows_q;
  logic [NUM_POL-1:0][LANES-1:0][EST_W-1:0] values_q[5:10];
  logic [NUM_POL-1:0] clipped_q[5:LAST-1];

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_lanes
    logic [LANES-1:0][SUM_W-1:0] lane_terms;
    logic [LANES-1:0][SUM_W-1:0] threshold_terms;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_terms[lane] = SUM_W'(substituted_q[pol][lane]);
        threshold_terms[lane] = SUM_W'(sat_4_q[pol][lane] ? own_q[pol][lane] : substituted_q[pol][lane]);
      end
    end

    pcr_ingress_compress #(
        .OPERANDS(LANES),
        .WIDTH   (SUM_W)
    ) u_threshold_sum (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[4]),
        .operand_i(threshold_terms),
        .row_o    (threshold_rows_d[pol])
    );

    pcr_ingress_compress #(
        .OPERANDS(LANES),
        .WIDTH   (SUM_W)
    ) u_lanes (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[4]),
        .operand_i(lane_terms),
        .row_o    (lane_rows_d[pol])
    );
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      lane_rows_q <= lane_rows_d;
      threshold_rows_q <= threshold_rows_d;
      values_q[5] <= substituted_q;
      for (int pol = 0; pol < NUM_POL; pol++) clipped_q[5][pol] <= |sat_4_q[pol];
      any_5_q <= any_4_q;
    end
    for (int stage = 6; stage <= 10; stage++) begin
      if (valid_q[stage-1]) values_q[stage] <= values_q[stage-1];
    end
    for (int stage = 6; stage < LAST; stage++) begin
      if (valid_q[stage-1]) clipped_q[stage] <= clipped_q[stage-1];
    end
  end

  // stage 6: blind sample u = (57*S*48/LANES) >> 6, then held until the gate state of the
  // same beat is known
  logic [NUM_POL-1:0][SAMPLE_W-1:0] blind_d;
  logic [NUM_POL-1:0][SAMPLE_W-1:0] blind_q[6:LAST-1];
  logic [NUM_POL-1:0] any_q[6:LAST-1];

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_blind
    logic [1:0][SUM_W-1:0] scaled;
    logic [SUM_W-1:0] total;

    pcr_ingress_scale #(
        .FACTOR(57 * 48 / LANES),
        .ROWS  (2),
        .WIDTH (SUM_W)
    ) u_scale (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[5]),
        .row_i  (lane_rows_q[pol]),
        .row_o  (scaled)
    );

    assign total = scaled[0] + scaled[1];
    assign blind_d[pol] = SAMPLE_W'(total >> 6);
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      blind_q[6] <= blind_d;
      any_q[6]   <= any_5_q;
    end
    for (int stage = 7; stage < LAST; stage++) begin
      if (valid_q[stage-1]) begin
        blind_q[stage] <= blind_q[stage-1];
        any_q[stage]   <= any_q[stage-1];
      end
    end
  end

  // stage 6: lane total and the first thresholds, (65*R*48/LANES) >> 12 and (119*R*48/LANES) >> 12
  logic [NUM_POL-1:0][PART_W-1:0] lane_total_d;
  logic [NUM_POL-1:0][PART_W-1:0] lane_total_q[6:11];
  logic [NUM_POL-1:0][THRESHOLD_W-1:0] first_inner_d;
  logic [NUM_POL-1:0][THRESHOLD_W-1:0] first_outer_d;
  logic [NUM_POL-1:0][THRESHOLD_W-1:0] first_inner_q;
  logic [NUM_POL-1:0][THRESHOLD_W-1:0] first_outer_q;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_first
    logic [1:0][WEIGHTED_W-1:0] sum_rows;
    logic [1:0][WEIGHTED_W-1:0] inner_rows;
    logic [1:0][WEIGHTED_W-1:0] outer_rows;
    logic [WEIGHTED_W-1:0] inner_total;
    logic [WEIGHTED_W-1:0] outer_total;
    logic [SUM_W-1:0] lane_total;
    logic unused_bits;

    assign sum_rows = {
      WEIGHTED_W'(threshold_rows_q[pol][1]), WEIGHTED_W'(threshold_rows_q[pol][0])
    };

    pcr_ingress_scale #(
        .FACTOR(65 * SCALE),
        .ROWS  (2),
        .WIDTH (WEIGHTED_W)
    ) u_inner (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[5]),
        .row_i  (sum_rows),
        .row_o  (inner_rows)
    );

    pcr_ingress_scale #(
        .FACTOR(119 * SCALE),
        .ROWS  (2),
        .WIDTH (WEIGHTED_W)
    ) u_outer (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[5]),
        .row_i  (sum_rows),
        .row_o  (outer_rows)
    );

    assign inner_total = inner_rows[0] + inner_rows[1];
    assign outer_total = outer_rows[0] + outer_rows[1];
    assign first_inner_d[pol] = inner_total[12+:THRESHOLD_W];
    assign first_outer_d[pol] = outer_total[12+:THRESHOLD_W];
    assign lane_total = lane_rows_q[pol][0] + lane_rows_q[pol][1];
    assign lane_total_d[pol] = lane_total[PART_W-1:0];
    assign unused_bits = ^{inner_total[11:0], outer_total[11:0], inner_total[WEIGHTED_W-1:12+THRESHOLD_W],
                           outer_total[WEIGHTED_W-1:12+THRESHOLD_W], lane_total[SUM_W-1:PART_W]};
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      lane_total_q[6] <= lane_total_d;
      first_inner_q   <= first_inner_d;
      first_outer_q   <= first_outer_d;
    end
    for (int stage = 7; stage <= 11; stage++) begin
      if (valid_q[stage-1]) lane_total_q[stage] <= lane_total_q[stage-1];
    end
  end

  // 16-QAM refinement in two steps; a step reads thresholds and values registered in stage
  // BASE, classifies and sums the rings in BASE + 1, weights them in BASE + 2 and adds in
  // BASE + 3: (107*S + 136*A_in - 26*A_out)*48/LANES >> 7, limited to the sample width
  logic [NUM_POL-1:0][THRESHOLD_W-1:0] second_inner_q;
  logic [NUM_POL-1:0][THRESHOLD_W-1:0] second_outer_q;

  for (genvar step = 0; step < 2; step++) begin : g_step
    localparam int unsigned BASE = step == 0 ? 6 : 10;
    logic [NUM_POL-1:0][THRESHOLD_W-1:0] inner_threshold;
    logic [NUM_POL-1:0][THRESHOLD_W-1:0] outer_threshold;
    logic [NUM_POL-1:0][1:0][PART_ROWS-1:0][PART_W-1:0] part_rows_d;
    logic [NUM_POL-1:0][1:0][PART_ROWS-1:0][PART_W-1:0] part_rows_q;
    logic [NUM_POL-1:0][1:0][WEIGHTED_W-1:0] weighted_rows_d;
    logic [NUM_POL-1:0][1:0][WEIGHTED_W-1:0] weighted_rows_q;
    logic [NUM_POL-1:0][SAMPLE_W-1:0] sample_d;
    logic [NUM_POL-1:0][SAMPLE_W-1:0] sample_q;

    if (step == 0) begin : g_first_thresholds
      assign inner_threshold = first_inner_q;
      assign outer_threshold = first_outer_q;
    end else begin : g_second_thresholds
      assign inner_threshold = second_inner_q;
      assign outer_threshold = second_outer_q;
    end

    for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_classify
      logic [LANES-1:0][PART_W-1:0] inner_terms;
      logic [LANES-1:0][PART_W-1:0] outer_terms;

      always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
          logic [THRESHOLD_W-1:0] value;
          value = THRESHOLD_W'(values_q[BASE][pol][lane]);
          inner_terms[lane] = value < inner_threshold[pol] ? PART_W'(value) : '0;
          outer_terms[lane] = value >= outer_threshold[pol] ? PART_W'(value) : '0;
        end
      end

      pcr_ingress_compress #(
          .OPERANDS(LANES),
          .WIDTH   (PART_W),
          .ROWS    (PART_ROWS)
      ) u_inner (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .valid_i  (valid_q[BASE]),
          .operand_i(inner_terms),
          .row_o    (part_rows_d[pol][0])
      );

      pcr_ingress_compress #(
          .OPERANDS(LANES),
          .WIDTH   (PART_W),
          .ROWS    (PART_ROWS)
      ) u_outer (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .valid_i  (valid_q[BASE]),
          .operand_i(outer_terms),
          .row_o    (part_rows_d[pol][1])
      );
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[BASE]) part_rows_q <= part_rows_d;
    end

    for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_weight
      logic [0:0][WEIGHTED_W-1:0] total_row;
      logic [PART_ROWS-1:0][WEIGHTED_W-1:0] inner_rows;
      logic [PART_ROWS-1:0][WEIGHTED_W-1:0] outer_rows;
      logic [1:0][WEIGHTED_W-1:0] middle_scaled;
      logic [1:0][WEIGHTED_W-1:0] inner_scaled;
      logic [1:0][WEIGHTED_W-1:0] outer_scaled;

      assign total_row[0] = WEIGHTED_W'(lane_total_q[BASE+1][pol]);
      always_comb begin
        for (int row = 0; row < PART_ROWS; row++) begin
          inner_rows[row] = WEIGHTED_W'(part_rows_q[pol][0][row]);
          outer_rows[row] = WEIGHTED_W'(part_rows_q[pol][1][row]);
        end
      end

      pcr_ingress_scale #(
          .FACTOR(107 * SCALE),
          .ROWS  (1),
          .WIDTH (WEIGHTED_W)
      ) u_total (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(valid_q[BASE+1]),
          .row_i  (total_row),
          .row_o  (middle_scaled)
      );

      pcr_ingress_scale #(
          .FACTOR(136 * SCALE),
          .ROWS  (PART_ROWS),
          .WIDTH (WEIGHTED_W)
      ) u_inner (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(valid_q[BASE+1]),
          .row_i  (inner_rows),
          .row_o  (inner_scaled)
      );

      pcr_ingress_scale #(
          .FACTOR(26 * SCALE),
          .ROWS  (PART_ROWS),
          .WIDTH (WEIGHTED_W)
      ) u_outer (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(valid_q[BASE+1]),
          .row_i  (outer_rows),
          .row_o  (outer_scaled)
      );

      // the outer rows are subtracted, so they enter inverted with 2 added
      pcr_ingress_compress #(
          .OPERANDS(7),
          .WIDTH   (WEIGHTED_W)
      ) u_weighted (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .valid_i(valid_q[BASE+1]),
          .operand_i({
            middle_scaled, inner_scaled, ~outer_scaled[1], ~outer_scaled[0], WEIGHTED_W'(2)
          }),
          .row_o(weighted_rows_d[pol])
      );
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[BASE+1]) weighted_rows_q <= weighted_rows_d;
    end

    for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_add
      logic [WEIGHTED_W-1:0] total;
      logic unused_fraction;

      assign total = weighted_rows_q[pol][0] + weighted_rows_q[pol][1];
      assign unused_fraction = ^total[6:0];
      assign sample_d[pol] = |total[WEIGHTED_W-1:SAMPLE_W+7] ? SAMPLE_MAX : total[SAMPLE_W+6:7];
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[BASE+2]) sample_q <= sample_d;
    end
  end

  // stage 10: second thresholds from the first sample, (294*v1) >> 14 and (473*v1) >> 14
  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_second
    logic [0:0][WEIGHTED_W-1:0] sample_row;
    logic [1:0][WEIGHTED_W-1:0] inner_rows;
    logic [1:0][WEIGHTED_W-1:0] outer_rows;
    logic [WEIGHTED_W-1:0] inner_total;
    logic [WEIGHTED_W-1:0] outer_total;
    logic unused_bits;

    assign sample_row[0] = WEIGHTED_W'(g_step[0].sample_q[pol]);

    pcr_ingress_scale #(
        .FACTOR(294),
        .ROWS  (1),
        .WIDTH (WEIGHTED_W)
    ) u_inner (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[9]),
        .row_i  (sample_row),
        .row_o  (inner_rows)
    );

    pcr_ingress_scale #(
        .FACTOR(473),
        .ROWS  (1),
        .WIDTH (WEIGHTED_W)
    ) u_outer (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[9]),
        .row_i  (sample_row),
        .row_o  (outer_rows)
    );

    assign inner_total = inner_rows[0] + inner_rows[1];
    assign outer_total = outer_rows[0] + outer_rows[1];
    assign unused_bits = ^{inner_total[13:0], outer_total[13:0]};

    always_ff @(posedge clk_i) begin
      if (valid_q[9]) begin
        second_inner_q[pol] <= THRESHOLD_W'(inner_total[WEIGHTED_W-1:14]);
        second_outer_q[pol] <= THRESHOLD_W'(outer_total[WEIGHTED_W-1:14]);
      end
    end
  end

  // the refined sample waits with the blind one for the update
  logic [NUM_POL-1:0][SAMPLE_W-1:0] refined_q[REFINED+1:LAST-1];

  always_ff @(posedge clk_i) begin
    if (valid_q[REFINED]) refined_q[REFINED+1] <= g_step[1].sample_q;
    for (int stage = REFINED + 2; stage < LAST; stage++) begin
      if (valid_q[stage-1]) refined_q[stage] <= refined_q[stage-1];
    end
  end

  // beat index from the clear, and the mode of the beat in the last stage; the mode of the next beat
  // is registered with each update, since only a clear can change it and the sample select
  // sits in front of the update adders
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] index_d;
  logic burst_q;
  logic burst_d;
  logic next_load_q;
  logic next_fast_q;
  logic next_decided_q;
  logic next_lag_q;
  logic next_fast;
  logic lag_reached;
  logic load;
  logic fast;
  logic decided;
  logic pop;

  assign lag_reached = !clear_i && next_lag_q;
  assign load = clear_i || next_load_q;
  assign fast = !clear_i && next_fast_q;
  assign decided = !clear_i && next_decided_q;
  assign pop = update_i && lag_reached;

  assign index_d = clear_i ? INDEX_W'(1) : lag_reached ? index_q : index_q + 1'b1;
  assign burst_d = clear_i ? burst_i : burst_q;
  assign next_fast = index_d <= INDEX_W'(FAST_BEATS + (burst_d ? 1 : 0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      burst_q <= 1'b0;
      next_load_q <= 1'b1;
      next_fast_q <= 1'b0;
      next_decided_q <= 1'b0;
      next_lag_q <= 1'b0;
    end else if (update_i) begin
      index_q <= index_d;
      burst_q <= burst_d;
      next_load_q <= burst_d && index_d == INDEX_W'(1);
      next_fast_q <= !(burst_d && index_d == INDEX_W'(1)) && next_fast;
      next_decided_q <= !next_fast && !qpsk_i;
      next_lag_q <= index_d == INDEX_W'(ENV_LAG);
    end
  end

  // returned samples wait here until the beat ENV_LAG valid beats after their own; samples
  // that return within RETURN clocks of a clear belong to beats before it and are dropped
  logic [DISCARD_W-1:0] discard_q;
  logic [POINTER_W-1:0] write_q;
  logic [POINTER_W-1:0] read_q;
  logic [POINTER_W-1:0] write_d;
  logic [POINTER_W-1:0] read_d;
  logic [POINTER_W:0] count_q;
  logic clear_now;
  logic push;
  logic [QUEUE_W-1:0] entry;
  logic [QUEUE_W-1:0] head;

  function automatic logic [POINTER_W-1:0] next_pointer(input logic [POINTER_W-1:0] pointer);
    return pointer == POINTER_W'(ENV_LAG - 1) ? '0 : pointer + 1'b1;
  endfunction

  assign clear_now = update_i && clear_i;
  assign push = dd_valid_i && discard_q == '0 && !clear_now;
  assign write_d = clear_now ? '0 : push ? next_pointer(write_q) : write_q;
  assign read_d = clear_now ? '0 : pop ? next_pointer(read_q) : read_q;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      entry[ENTRY_W*pol+:ENTRY_W] = {dd_present_i[pol], dd_sample_i[pol]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
      write_q <= '0;
      read_q <= '0;
      count_q <= '0;
    end else begin
      if (clear_now) discard_q <= DISCARD_W'(RETURN - 1);
      else if (discard_q != '0) discard_q <= discard_q - 1'b1;
      write_q <= write_d;
      read_q  <= read_d;
      if (clear_now) count_q <= '0;
      else count_q <= count_q + (POINTER_W + 1)'(push) - (POINTER_W + 1)'(pop);
    end
  end

  // the read address runs one pop ahead, so the head is registered before its beat arrives
  pcr_mem #(
      .WIDTH(QUEUE_W),
      .DEPTH(ENV_LAG)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (push),
      .write_addr_i(write_q),
      .write_data_i(entry),
      .read_i      (1'b1),
      .read_addr_i (read_d),
      .read_data_o (head)
  );

  // the adders that close the envelope loop, written as a parallel prefix with carry-in 1,
  // because synthesis built ripple chains there
  function automatic logic [SLOW_W-1:0] prefix_sum(input logic [SLOW_W-1:0] left,
                                                   input logic [SLOW_W-1:0] right);
    logic [SLOW_W-1:0] carry_generate;
    logic [SLOW_W-1:0] carry_propagate;
    carry_generate = left & right;
    carry_propagate = left ^ right;
    carry_generate[0] = carry_generate[0] || carry_propagate[0];
    for (int span = 1; span < SLOW_W; span *= 2) begin
      for (int position = SLOW_W - 1; position >= span; position--) begin
        carry_generate[position] = carry_generate[position] ||
            (carry_propagate[position] && carry_generate[position-span]);
        carry_propagate[position] = carry_propagate[position] && carry_propagate[position-span];
      end
    end
    return (left ^ right) ^ {carry_generate[SLOW_W-2:0], 1'b1};
  endfunction

  // last stage: E(n) = E + ((U - E) >>> g) written as (U + (2^g - 1)*E) >> g
  logic [NUM_POL-1:0][STATE_W-1:0] state_q;
  logic [NUM_POL-1:0][STATE_W-1:0] state_d;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_update
    logic [SAMPLE_W-1:0] beat_sample;
    logic [SAMPLE_W-1:0] sample;
    logic present;
    logic [STATE_W-1:0] target;
    logic [STATE_W-1:0] blind_target;
    logic [STATE_W-1:0] state;
    logic [1:0][SLOW_W-1:0] slow_rows;
    logic [1:0][FAST_W-1:0] fast_rows;
    logic [SLOW_W-1:0] slow_sum;
    logic [FAST_W-1:0] fast_sum;

    // the sums take the sample of a beat without a clear, so the clear from the gate only
    // selects the load at the end; the head is unwritten memory until ENV_LAG beats have passed
    // a burst keeps the plain mean unless a symbol of the beat clipped, since part A's ring mix
    // is known
    assign beat_sample = qpsk_i || (burst_d && !clipped_q[LAST-1][pol]) ? blind_q[LAST-1][pol] :
        refined_q[LAST-1][pol];
    assign sample = !next_decided_q ? beat_sample : next_lag_q ? head[ENTRY_W*pol+:SAMPLE_W] : '0;
    assign present = decided ? lag_reached && head[ENTRY_W*pol+SAMPLE_W] : any_q[LAST-1][pol];
    assign target = {sample, 4'b0000};
    assign blind_target = {beat_sample, 4'b0000};
    assign state = state_q[pol];

    pcr_ingress_compress #(
        .OPERANDS(3),
        .WIDTH   (SLOW_W)
    ) u_slow (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (update_i),
        .operand_i({SLOW_W'(target), SLOW_W'(state) << 5, ~SLOW_W'(state)}),
        .row_o    (slow_rows)
    );

    pcr_ingress_compress #(
        .OPERANDS(3),
        .WIDTH   (FAST_W)
    ) u_fast (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (update_i),
        .operand_i({FAST_W'(target), FAST_W'(state) << 2, ~FAST_W'(state)}),
        .row_o    (fast_rows)
    );

    assign slow_sum = prefix_sum(slow_rows[0], slow_rows[1]);
    assign fast_sum = FAST_W'(prefix_sum(SLOW_W'(fast_rows[0]), SLOW_W'(fast_rows[1])));

    `PCR_ASSERT(SumsExact,
                update_i |-> slow_sum == SLOW_W'(slow_rows[0] + slow_rows[1] + 1'b1) && fast_sum == FAST_W'(fast_rows[0] + fast_rows[1] + 1'b1))

    always_comb begin
      if (!present) state_d[pol] = load ? '0 : state;
      else if (load) state_d[pol] = blind_target;
      else if (fast) state_d[pol] = STATE_W'(fast_sum >> 2);
      else state_d[pol] = STATE_W'(slow_sum >> 5);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= '0;
    else if (update_i) state_q <= state_d;
  end

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) env_o[pol] = state_q[pol][STATE_W-1-:ENV_W];
  end

  // assertions
`ifndef SYNTHESIS
  logic [NUM_POL-1:0][STATE_W-1:0] state_plain;
  logic [RETURN-1:0] update_shadow_q;
  logic [QUEUE_W-1:0] head_expected;
  logic [QUEUE_W-1:0] queue_shadow[$];

  // the update as the algorithm chapter writes it
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      logic signed [STATE_W+1:0] target;
      logic signed [STATE_W+1:0] state;
      logic present;
      logic [SAMPLE_W-1:0] chosen;
      chosen = refined_q[LAST-1][pol];
      if (qpsk_i || (burst_d && !clipped_q[LAST-1][pol])) chosen = blind_q[LAST-1][pol];
      if (decided) chosen = lag_reached ? head[ENTRY_W*pol+:SAMPLE_W] : '0;
      target  = (STATE_W + 2)'(chosen) <<< 4;
      state   = (STATE_W + 2)'(state_q[pol]);
      present = decided ? lag_reached && head[ENTRY_W*pol+SAMPLE_W] : any_q[LAST-1][pol];
      if (!present) state_plain[pol] = load ? '0 : STATE_W'(state);
      else if (load) state_plain[pol] = STATE_W'(target);
      else if (fast) state_plain[pol] = STATE_W'(state + ((target - state) >>> 2));
      else state_plain[pol] = STATE_W'(state + ((target - state) >>> 5));
    end
  end

  // a sample must return exactly RETURN clocks after the update of its beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) update_shadow_q <= '0;
    else update_shadow_q <= {update_shadow_q[RETURN-2:0], update_i};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_shadow.delete();
    end else begin
      if (clear_now) queue_shadow.delete();
      else if (pop && queue_shadow.size() != 0) void'(queue_shadow.pop_front());
      if (push) queue_shadow.push_back(entry);
    end
  end

  always_comb begin
    head_expected = '0;
    if (queue_shadow.size() != 0) head_expected = queue_shadow[0];
  end

  // the refined sample as the algorithm chapter writes it, carried beside the pipeline
  logic [NUM_POL-1:0][SAMPLE_W-1:0] refined_plain_q[5:REFINED];

  function automatic logic [SAMPLE_W-1:0] refine_plain(
      input logic [LANES-1:0][EST_W-1:0] values, input longint lane_total,
      input longint inner_threshold, input longint outer_threshold);
    longint inner;
    longint outer;
    longint sum;
    inner = 0;
    outer = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (longint'(values[lane]) < inner_threshold) inner += longint'(values[lane]);
      else if (longint'(values[lane]) >= outer_threshold) outer += longint'(values[lane]);
    end
    sum = ((107 * lane_total + 136 * inner - 26 * outer) * SCALE) >>> 7;
    return sum > longint'(SAMPLE_MAX) ? SAMPLE_MAX : SAMPLE_W'(sum);
  endfunction

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        longint lane_total;
        longint threshold_total;
        longint first;
        lane_total = 0;
        threshold_total = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          lane_total += longint'(substituted_q[pol][lane]);
          threshold_total += sat_4_q[pol][lane] ? longint'(own_q[pol][lane]) :
              longint'(substituted_q[pol][lane]);
        end
        threshold_total = threshold_total * SCALE;
        first = longint'(refine_plain(
          substituted_q[pol],
          lane_total,
          (65 * threshold_total) >>> 12,
          (119 * threshold_total) >>> 12
        ));
        refined_plain_q[5][pol] <= refine_plain(
            substituted_q[pol], lane_total, (294 * first) >>> 14, (473 * first) >>> 14
        );
      end
    end
    for (int stage = 6; stage <= REFINED; stage++) begin
      if (valid_q[stage-1]) refined_plain_q[stage] <= refined_plain_q[stage-1];
    end
  end
`endif

  `PCR_ASSERT(UpdateExact, update_i |-> state_d == state_plain)
  `PCR_ASSERT(RefinedExact, valid_q[REFINED] |-> g_step[1].sample_q == refined_plain_q[REFINED])
  `PCR_ASSERT(
      ModeOfIndex,
      update_i && !clear_i |-> load == (burst_q && index_q == INDEX_W'(1)) && fast == (!load && index_q <= INDEX_W'(FAST_BEATS + (burst_q ? 1 : 0))) && lag_reached == (index_q == INDEX_W'(ENV_LAG)) && decided == (!load && !fast && !qpsk_i))
  `PCR_ASSERT(StageOrder, update_i == valid_q[LAST-1])
  `PCR_ASSERT(SampleReturn, dd_valid_i == update_shadow_q[RETURN-1])
  `PCR_ASSERT(PopHasSample, pop |-> count_q != '0 && head == head_expected)
  `PCR_ASSERT(QueueBounded, count_q <= (POINTER_W + 1)'(ENV_LAG))
  `PCR_ASSERT(StateOnUpdate, !update_i |=> $stable(state_q) && $stable(index_q))
  `PCR_ASSERT(DiscardAfterClear, clear_now |=> discard_q == DISCARD_W'(RETURN - 1))
  `PCR_ASSERT_KNOWN(ControlKnown, {index_q, burst_q, discard_q, write_q, read_q, count_q})

endmodule
