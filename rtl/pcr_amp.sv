`include "pcr_assert.svh"

module pcr_amp
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             valid_i,
    input  polar_t [NUM_POL-1:0][   LANES-1:0]               polar_i,
    input  logic                                             slice_valid_i,
    input  logic   [NUM_POL-1:0][   LANES-1:0][NIBBLE_W-1:0] nibble_i,
    input  logic                                             guard_i,
    output logic   [NUM_POL-1:0][   LANES-1:0]               sat_o,
    output logic                                             valid_o,
    output logic   [NUM_POL-1:0][SAMPLE_W-1:0]               sample_o,
    output logic   [NUM_POL-1:0]                             present_o
);

  localparam int unsigned CODE_W = 2;
  localparam int unsigned PICK_W = MAG_W + CODE_W;
  localparam int unsigned TREE_W = 16;
  localparam int unsigned SCALED_W = 24;
  localparam int unsigned RINGS = 3;
  localparam logic [SAMPLE_W-1:0] SAMPLE_MAX = '1;

  // 64 * 4/3 * 2.9954 / radius for the inner, middle and outer ring, with 48/LANES folded in
  localparam int unsigned FACTOR_INNER = 181 * 48 / LANES;
  localparam int unsigned FACTOR_MIDDLE = 81 * 48 / LANES;
  localparam int unsigned FACTOR_OUTER = 60 * 48 / LANES;

  localparam logic [CODE_W-1:0] CODE_INNER = 2'd0;
  localparam logic [CODE_W-1:0] CODE_MIDDLE = 2'd1;
  localparam logic [CODE_W-1:0] CODE_OUTER = 2'd2;

  // magnitude and flags of each symbol, beside the slicer
  logic [LAT_SLICE:1] valid_q;
  logic [NUM_POL-1:0][LANES-1:0][MAG_W-1:0] mag_q[1:LAT_SLICE];
  logic [NUM_POL-1:0][LANES-1:0] usable_q[1:LAT_SLICE];
  logic [NUM_POL-1:0][LANES-1:0] sat_q[1:LAT_SLICE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[LAT_SLICE-1:1], valid_i};
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          mag_q[1][pol][lane] <= polar_i[pol][lane].mag;
          usable_q[1][pol][lane] <= !polar_i[pol][lane].zero && !polar_i[pol][lane].sat;
          sat_q[1][pol][lane] <= polar_i[pol][lane].sat;
        end
      end
    end
    for (int stage = 2; stage <= LAT_SLICE; stage++) begin
      if (valid_q[stage-1]) begin
        mag_q[stage] <= mag_q[stage-1];
        usable_q[stage] <= usable_q[stage-1];
        sat_q[stage] <= sat_q[stage-1];
      end
    end
  end

  assign sat_o = sat_q[LAT_SLICE];

  // stage 1: ring of the final decision, then unusable symbols take a usable one of the beat
  logic [NUM_POL-1:0][LANES-1:0][PICK_W-1:0] pick_d;
  logic [NUM_POL-1:0][LANES-1:0][PICK_W-1:0] pick_q;
  logic [NUM_POL-1:0] any_d;
  logic [NUM_POL-1:0] any_1_q;
  logic [NUM_POL-1:0] any_2_q;
  logic [NUM_POL-1:0] any_3_q;
  logic [3:1] stage_valid_q;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pick
    logic [LANES-1:0][PICK_W-1:0] decided;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [CODE_W-1:0] code;
        unique case (nibble_i[pol][lane][NIBBLE_W-1-:2])
          2'b00:   code = CODE_INNER;
          2'b11:   code = CODE_OUTER;
          default: code = CODE_MIDDLE;
        endcase
        decided[lane] = {code, mag_q[LAT_SLICE][pol][lane]};
      end
    end

    pcr_substitute #(
        .LANES(LANES),
        .WIDTH(PICK_W)
    ) u_substitute (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (slice_valid_i),
        .value_i (decided),
        .usable_i(usable_q[LAT_SLICE][pol]),
        .value_o (pick_d[pol]),
        .any_o   (any_d[pol])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_valid_q <= '0;
    else stage_valid_q <= {stage_valid_q[2:1], slice_valid_i};
  end

  always_ff @(posedge clk_i) begin
    if (slice_valid_i) begin
      pick_q  <= pick_d;
      any_1_q <= guard_i ? '0 : any_d;
    end
  end

  // stage 2: magnitude sums per decided ring as carry-save pairs
  logic [NUM_POL-1:0][RINGS-1:0][1:0][TREE_W-1:0] ring_rows_d;
  logic [NUM_POL-1:0][RINGS-1:0][1:0][TREE_W-1:0] ring_rows_q;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_rings
    for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
      logic [LANES-1:0][TREE_W-1:0] terms;

      always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
          terms[lane] = pick_q[pol][lane][PICK_W-1-:CODE_W] == CODE_W'(ring) ?
              TREE_W'(pick_q[pol][lane][MAG_W-1:0]) : '0;
        end
      end

      pcr_ingress_compress #(
          .OPERANDS(LANES),
          .WIDTH   (TREE_W)
      ) u_tree (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .valid_i  (stage_valid_q[1]),
          .operand_i(terms),
          .row_o    (ring_rows_d[pol][ring])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[1]) begin
      ring_rows_q <= ring_rows_d;
      any_2_q <= any_1_q;
    end
  end

  // stage 3: 181*P_in + 81*P_mid + 60*P_out as a carry-save pair
  logic [NUM_POL-1:0][1:0][SCALED_W-1:0] total_rows_d;
  logic [NUM_POL-1:0][1:0][SCALED_W-1:0] total_rows_q;
  logic [NUM_POL-1:0][SAMPLE_W-1:0] sample_d;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_combine
    logic [RINGS-1:0][1:0][SCALED_W-1:0] wide_rows;
    logic [RINGS-1:0][1:0][SCALED_W-1:0] scaled;

    always_comb begin
      for (int ring = 0; ring < RINGS; ring++) begin
        for (int row = 0; row < 2; row++) begin
          wide_rows[ring][row] = SCALED_W'(ring_rows_q[pol][ring][row]);
        end
      end
    end

    pcr_ingress_scale #(
        .FACTOR(FACTOR_INNER),
        .ROWS  (2),
        .WIDTH (SCALED_W)
    ) u_inner (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(stage_valid_q[2]),
        .row_i  (wide_rows[CODE_INNER]),
        .row_o  (scaled[CODE_INNER])
    );

    pcr_ingress_scale #(
        .FACTOR(FACTOR_MIDDLE),
        .ROWS  (2),
        .WIDTH (SCALED_W)
    ) u_middle (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(stage_valid_q[2]),
        .row_i  (wide_rows[CODE_MIDDLE]),
        .row_o  (scaled[CODE_MIDDLE])
    );

    pcr_ingress_scale #(
        .FACTOR(FACTOR_OUTER),
        .ROWS  (2),
        .WIDTH (SCALED_W)
    ) u_outer (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(stage_valid_q[2]),
        .row_i  (wide_rows[CODE_OUTER]),
        .row_o  (scaled[CODE_OUTER])
    );

    pcr_ingress_compress #(
        .OPERANDS(2 * RINGS),
        .WIDTH   (SCALED_W)
    ) u_total (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (stage_valid_q[2]),
        .operand_i(scaled),
        .row_o    (total_rows_d[pol])
    );
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[2]) begin
      total_rows_q <= total_rows_d;
      any_3_q <= any_2_q;
    end
  end

  // stage 4: shift by 6 and limit to the sample width
  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_limit
    logic [SCALED_W-1:0] total;
    logic unused_fraction;

    assign total = total_rows_q[pol][0] + total_rows_q[pol][1];
    assign unused_fraction = ^total[5:0];
    assign sample_d[pol] = |total[SCALED_W-1:SAMPLE_W+6] ? SAMPLE_MAX : total[SAMPLE_W+5:6];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_o <= 1'b0;
    else valid_o <= stage_valid_q[3];
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[3]) begin
      sample_o  <= sample_d;
      present_o <= any_3_q;
    end
  end

  // assertions
`ifndef SYNTHESIS
  logic [NUM_POL-1:0][SAMPLE_W-1:0] sample_plain;
  logic [NUM_POL-1:0][SAMPLE_W-1:0] sample_plain_q;

  // the sample as the algorithm chapter writes it, from the picks of stage 1
  always_ff @(posedge clk_i) begin
    if (stage_valid_q[1]) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        longint sum;
        sum = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          longint mag;
          mag = longint'(pick_q[pol][lane][MAG_W-1:0]);
          unique case (pick_q[pol][lane][PICK_W-1-:CODE_W])
            CODE_INNER:  sum += mag * FACTOR_INNER;
            CODE_MIDDLE: sum += mag * FACTOR_MIDDLE;
            default:     sum += mag * FACTOR_OUTER;
          endcase
        end
        sum = sum >> 6;
        sample_plain[pol] <= sum > longint'(SAMPLE_MAX) ? SAMPLE_MAX : SAMPLE_W'(sum);
      end
    end
    if (stage_valid_q[2]) sample_plain_q <= sample_plain;
  end

  logic codes_legal;

  always_comb begin
    codes_legal = 1'b1;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (pick_q[pol][lane][PICK_W-1-:CODE_W] == 2'd3) codes_legal = 1'b0;
      end
    end
  end
`endif

  `PCR_ASSERT(BesideSlicer, valid_q[LAT_SLICE] == slice_valid_i)
  `PCR_ASSERT(GuardDropsSample, slice_valid_i && guard_i |=> any_1_q == '0)
  `PCR_ASSERT(CodesLegal, stage_valid_q[1] |-> codes_legal)
  `PCR_ASSERT(SampleExact, stage_valid_q[3] |-> sample_d == sample_plain_q)
  `PCR_ASSERT_KNOWN(ValidKnown, valid_o)

endmodule
