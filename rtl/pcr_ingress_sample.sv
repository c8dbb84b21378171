`include "pcr_assert.svh"

module pcr_ingress_sample
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter int unsigned EST_W = 10,
    parameter int unsigned LAST  = LAT_INGRESS + LAT_SIDEBAND
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        valid_i,
    input  logic [NUM_POL-1:0][   LANES-1:0][EST_W-1:0] estimate_i,
    input  logic [NUM_POL-1:0][   LANES-1:0]            usable_i,
    input  logic [NUM_POL-1:0][   LANES-1:0]            sat_i,
    output logic                                        valid_o,
    output logic [NUM_POL-1:0][SAMPLE_W-1:0]            blind_o,
    output logic [NUM_POL-1:0][SAMPLE_W-1:0]            refined_o,
    output logic [NUM_POL-1:0]                          clipped_o,
    output logic [NUM_POL-1:0]                          any_o
);

  localparam int unsigned SUM_W = 22;
  localparam int unsigned SCALE = 48 / LANES;
  localparam int unsigned PART_W = EST_W + $clog2(LANES + 1);
  localparam int unsigned WEIGHTED_W = 24;
  localparam int unsigned THRESHOLD_W = EST_W + 1;
  localparam int unsigned REFINED = 13;

  // at 48 lanes the masked lane sums stop at five rows after six counter levels and leave three
  // to the weighting stage, because the compares and nine levels missed the clock in synthesis
  localparam int unsigned PART_ROWS = LANES == 48 ? 5 : 2;
  localparam logic [SAMPLE_W-1:0] SAMPLE_MAX = '1;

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
  // BASE + 3: (107*S + 136*A_in - 26*A_out)*48/LANES >> 7, limited to the sample width. The
  // second step runs twice side by side, with the midway outer threshold and with the lower one.
  logic [NUM_POL-1:0][THRESHOLD_W-1:0] second_inner_q;
  logic [NUM_POL-1:0][THRESHOLD_W-1:0] second_outer_q;
  logic [NUM_POL-1:0][THRESHOLD_W-1:0] second_lower_q;
  logic [NUM_POL-1:0] outer_seen_d;
  logic [NUM_POL-1:0] outer_seen_q[11:13];

  for (genvar step = 0; step < 3; step++) begin : g_step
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
    end else if (step == 1) begin : g_second_thresholds
      assign inner_threshold = second_inner_q;
      assign outer_threshold = second_outer_q;
    end else begin : g_lower_thresholds
      assign inner_threshold = second_inner_q;
      assign outer_threshold = second_lower_q;
    end

    for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_classify
      logic [LANES-1:0][PART_W-1:0] inner_terms;
      logic [LANES-1:0][PART_W-1:0] outer_terms;
      logic [LANES-1:0] outer;

      always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
          logic [THRESHOLD_W-1:0] value;
          value = THRESHOLD_W'(values_q[BASE][pol][lane]);
          outer[lane] = value >= outer_threshold[pol];
          inner_terms[lane] = value < inner_threshold[pol] ? PART_W'(value) : '0;
          outer_terms[lane] = outer[lane] ? PART_W'(value) : '0;
        end
      end

      // a lane at or above the midway threshold selects the midway step
      if (step == 1) begin : g_seen
        assign outer_seen_d[pol] = |outer;
      end else begin : g_unseen
        logic unused_outer;
        assign unused_outer = ^outer;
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

  always_ff @(posedge clk_i) begin
    if (valid_q[10]) outer_seen_q[11] <= outer_seen_d;
    if (valid_q[11]) outer_seen_q[12] <= outer_seen_q[11];
    if (valid_q[12]) outer_seen_q[13] <= outer_seen_q[12];
  end

  // stage 10: second thresholds from the first sample, (294*v1) >> 14, (473*v1) >> 14 and
  // (426*v1) >> 14
  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_second
    logic [0:0][WEIGHTED_W-1:0] sample_row;
    logic [1:0][WEIGHTED_W-1:0] inner_rows;
    logic [1:0][WEIGHTED_W-1:0] outer_rows;
    logic [1:0][WEIGHTED_W-1:0] lower_rows;
    logic [WEIGHTED_W-1:0] inner_total;
    logic [WEIGHTED_W-1:0] outer_total;
    logic [WEIGHTED_W-1:0] lower_total;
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

    pcr_ingress_scale #(
        .FACTOR(426),
        .ROWS  (1),
        .WIDTH (WEIGHTED_W)
    ) u_lower (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[9]),
        .row_i  (sample_row),
        .row_o  (lower_rows)
    );

    assign inner_total = inner_rows[0] + inner_rows[1];
    assign outer_total = outer_rows[0] + outer_rows[1];
    assign lower_total = lower_rows[0] + lower_rows[1];
    assign unused_bits = ^{inner_total[13:0], outer_total[13:0], lower_total[13:0]};

    always_ff @(posedge clk_i) begin
      if (valid_q[9]) begin
        second_inner_q[pol] <= THRESHOLD_W'(inner_total[WEIGHTED_W-1:14]);
        second_outer_q[pol] <= THRESHOLD_W'(outer_total[WEIGHTED_W-1:14]);
        second_lower_q[pol] <= THRESHOLD_W'(lower_total[WEIGHTED_W-1:14]);
      end
    end
  end

  // the refined sample waits with the blind one for the update
  logic [NUM_POL-1:0][SAMPLE_W-1:0] refined_q[REFINED+1:LAST-1];

  always_ff @(posedge clk_i) begin
    if (valid_q[REFINED]) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        refined_q[REFINED+1][pol] <= outer_seen_q[REFINED][pol] ? g_step[1].sample_q[pol] :
            g_step[2].sample_q[pol];
      end
    end
    for (int stage = REFINED + 2; stage < LAST; stage++) begin
      if (valid_q[stage-1]) refined_q[stage] <= refined_q[stage-1];
    end
  end

  // the samples of the beat in stage LAST - 1
  assign valid_o = valid_q[LAST-1];
  assign blind_o = blind_q[LAST-1];
  assign refined_o = refined_q[LAST-1];
  assign clipped_o = clipped_q[LAST-1];
  assign any_o = any_q[LAST-1];

  // assertions
`ifndef SYNTHESIS
  // the refined sample as the algorithm chapter writes it, carried beside the pipeline
  logic [NUM_POL-1:0][SAMPLE_W-1:0] refined_plain_q[5:REFINED+1];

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
        logic [SAMPLE_W-1:0] plain;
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
        plain = refine_plain(substituted_q[pol], lane_total, (294 * first) >>> 14,
                             (426 * first) >>> 14);
        for (int lane = 0; lane < LANES; lane++) begin
          if (longint'(substituted_q[pol][lane]) >= (473 * first) >>> 14) begin
            plain = refine_plain(substituted_q[pol], lane_total, (294 * first) >>> 14,
                                 (473 * first) >>> 14);
          end
        end
        refined_plain_q[5][pol] <= plain;
      end
    end
    for (int stage = 6; stage <= REFINED + 1; stage++) begin
      if (valid_q[stage-1]) refined_plain_q[stage] <= refined_plain_q[stage-1];
    end
  end
`endif

  `PCR_ASSERT(RefinedExact,
              valid_q[REFINED+1] |-> refined_q[REFINED+1] == refined_plain_q[REFINED+1])

endmodule
