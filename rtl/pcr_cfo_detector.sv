`include "pcr_assert.svh"

module pcr_cfo_detector
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter int unsigned LOOPS = 2
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              valid_i,
    input  logic                                              first_i,
    input  logic                                              restart_i,
    input  logic                                              live_i,
    input  logic                                              tracking_i,
    input  logic        [        5:0]                         open_lane_i,
    input  logic        [        6:0]                         end_lane_i,
    input  mod_e                                              modulation_i,
    input  gains_t                                            gains_i,
    input  apply_gains_t                                      apply_gains_i,
    input  polar_t      [NUM_POL-1:0][LANES-1:0]              polar_i,
    input  logic        [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    input  logic        [ FREQ_W-1:0]                         fold_ref_i,
    input  logic        [ FREQ_W-1:0]                         ref_i,
    input  logic        [ FREQ_W-1:0]                         ref_next_i,
    input  logic        [ FREQ_W-1:0]                         rate_i,
    input  logic        [ SLOT_W-1:0]                         slot_i,
    output logic                                              valid_o,
    output logic                                              restart_o,
    output logic                                              measure_o,
    output logic signed [ FREQ_W-1:0]                         eps_o,
    output logic signed [LOOPS-1:0][FREQ_W-1:0]               eps_coarse_o,
    output logic signed [LOOPS-1:0][FREQ_W-1:0]               eps_r_coarse_o,
    output split_t      [LOOPS-1:0]                           kw_split_o,
    output split_t      [LOOPS-1:0]                           kr_split_o,
    output logic        [ FREQ_W-1:0]                         ndref_o,
    output logic        [ FREQ_W-1:0]                         ref_next_o,
    output logic        [ FREQ_W-1:0]                         rate_o,
    output logic        [ SLOT_W-1:0]                         slot_o
);

  localparam int unsigned PAIRS = NUM_POL * LANES;
  localparam int unsigned WEIGHT_MAX = 4;
  localparam int unsigned COUNT_MAX = WEIGHT_MAX * PAIRS;
  localparam int unsigned SUM_W = FOLD_W + $clog2(COUNT_MAX);
  localparam int unsigned REFOLD_W = SUM_W + 1;
  localparam int unsigned COUNT_W = $clog2(COUNT_MAX + 1);
  localparam int unsigned CROSS_W = $clog2(2 * COUNT_MAX + 1);
  localparam int unsigned WEIGHT_W = 3;
  localparam int unsigned GEAR_W = $bits(gains_i.gear_len);
  localparam int unsigned DPHI_SHIFT = 6;
  localparam int unsigned REF_SHIFT = 12;
  localparam int unsigned SHIFT_MIN = 0;
  localparam int unsigned SHIFT_MAX = 8;
  localparam int unsigned POSITIONS = SHIFT_MAX + 5;
  localparam int unsigned MEAN_W = FREQ_W - REF_SHIFT;
  localparam int unsigned MEAN_COPIES = 4;
  localparam int unsigned MEAN_LANES = (PAIRS + MEAN_COPIES - 1) / MEAN_COPIES;
  localparam logic signed [MEAN_W:0] FOLD_HALF = 1 << (FOLD_W - 1);

  // recip(x) of the algorithm chapter for every possible count, a constant table
  function automatic recip_t [COUNT_MAX:0] recip_table();
    recip_t [COUNT_MAX:0] table_value;
    table_value = '0;
    for (int count = 1; count <= COUNT_MAX; count++) begin
      int shift;
      shift = 4;
      while ((1 << (shift - 3)) <= count) shift++;
      table_value[count].s = 4'(shift);
      table_value[count].m = 5'(((1 << (shift + 1)) + count) / (2 * count));
    end
    return table_value;
  endfunction

  localparam recip_t [COUNT_MAX:0] RECIP = recip_table();

  // Wide sums take a Kogge-Stone carry network. Synthesis builds ripple chains from a plain sum
  // wherever its layout estimate allows, and those miss the clock in the netlist report.
  function automatic logic [FREQ_W-1:0] add_fast(input logic [FREQ_W-1:0] a,
                                                 input logic [FREQ_W-1:0] b, input logic carry);
    logic [FREQ_W-1:0] carry_generate;
    logic [FREQ_W-1:0] carry_propagate;
    carry_generate = a & b;
    carry_propagate = a ^ b;
    carry_generate[0] = carry_generate[0] | (carry_propagate[0] & carry);
    for (int span = 1; span < FREQ_W; span *= 2) begin
      for (int position = FREQ_W - 1; position >= span; position--) begin
        carry_generate[position] = carry_generate[position]
            | (carry_propagate[position] & carry_generate[position-span]);
        carry_propagate[position] = carry_propagate[position] & carry_propagate[position-span];
      end
    end
    return a ^ b ^ {carry_generate[FREQ_W-2:0], carry};
  endfunction

  // e*m << (12 - s) as up to three shifted copies of e, at most one of them negated. The
  // selects depend on the count alone, so both means of a beat share them.
  typedef struct packed {
    logic [POSITIONS-1:0] high;
    logic [POSITIONS-1:0] mid;
    logic [POSITIONS-1:0] low;
    logic                 mid_negated;
    logic                 low_negated;
  } scale_t;

  function automatic scale_t scale_select(input recip_t reciprocal);
    scale_t select;
    logic high_4;
    logic mid_1;
    logic mid_2;
    logic low;
    high_4 = 1'b0;
    mid_1 = 1'b0;
    mid_2 = 1'b0;
    low = 1'b0;
    select = '0;
    unique case (reciprocal.m)
      5'd8:    ;
      5'd9:    low = 1'b1;
      5'd10:   mid_1 = 1'b1;
      5'd11: begin
        mid_1 = 1'b1;
        low   = 1'b1;
      end
      5'd12:   mid_2 = 1'b1;
      5'd13: begin
        mid_2 = 1'b1;
        low   = 1'b1;
      end
      5'd14: begin
        high_4             = 1'b1;
        mid_1              = 1'b1;
        select.mid_negated = 1'b1;
      end
      5'd15: begin
        high_4             = 1'b1;
        low                = 1'b1;
        select.low_negated = 1'b1;
      end
      default: high_4 = 1'b1;
    endcase
    for (int shift = SHIFT_MIN; shift <= SHIFT_MAX; shift++) begin
      if (4'd12 - reciprocal.s == 4'(shift)) begin
        select.high[shift+4] = high_4;
        select.high[shift+3] = !high_4;
        select.mid[shift+2]  = mid_2;
        select.mid[shift+1]  = mid_1;
        select.low[shift]    = low;
      end
    end
    return select;
  endfunction

  // terms are sign-extended to the eps width, so their sum wraps as eps does
  function automatic logic [2:0][FREQ_W-1:0] scale_terms(input logic [FREQ_W-1:0] total,
                                                         input scale_t select);
    logic [2:0][FREQ_W-1:0] terms;
    terms = '0;
    for (int position = 0; position < POSITIONS; position++) begin
      if (select.high[position]) terms[0] |= total << position;
      if (select.mid[position]) terms[1] |= total << position;
      if (select.low[position]) terms[2] |= total << position;
    end
    terms[1] ^= {FREQ_W{select.mid_negated}};
    terms[2] ^= {FREQ_W{select.low_negated}};
    return terms;
  endfunction

  // symbol classes and pairs, on measurable symbols only
  logic [NUM_POL-1:0][LANES-1:0] measurable;
  logic [NUM_POL-1:0][LANES-1:0] diagonal;
  logic [NUM_POL-1:0][LANES-1:0] middle;
  logic [NUM_POL-1:0][LANES-1:0] outer;
  logic [NUM_POL-1:0][LANES-1:0] diagonal_pair;
  logic [NUM_POL-1:0][LANES-1:0] middle_pair;
  logic [NUM_POL-1:0][LANES-1:0][1:0] outer_count;
  logic [NUM_POL-1:0]            last_diagonal_q;
  logic [NUM_POL-1:0]            last_middle_q;
  logic [NUM_POL-1:0]            last_outer_q;
  logic                          any_diagonal;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        measurable[pol][lane] = !polar_i[pol][lane].zero && !polar_i[pol][lane].sat
            && 6'(lane) >= open_lane_i && 7'(lane) < end_lane_i;
        diagonal[pol][lane] = measurable[pol][lane]
            && (modulation_i == MOD_QPSK
                || polar_i[pol][lane].ring == RING_INNER
                || polar_i[pol][lane].ring == RING_OUTER);
        middle[pol][lane] = measurable[pol][lane] && modulation_i == MOD_QAM16
            && polar_i[pol][lane].ring == RING_MIDDLE;
        outer[pol][lane] = modulation_i == MOD_QAM16 && polar_i[pol][lane].ring == RING_OUTER;
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      diagonal_pair[pol][0] = diagonal[pol][0] && last_diagonal_q[pol] && !first_i;
      middle_pair[pol][0]   = middle[pol][0] && last_middle_q[pol] && !first_i;
      outer_count[pol][0]   = 2'(outer[pol][0]) + 2'(last_outer_q[pol]);
      for (int lane = 1; lane < LANES; lane++) begin
        diagonal_pair[pol][lane] = diagonal[pol][lane] && diagonal[pol][lane-1];
        middle_pair[pol][lane]   = middle[pol][lane] && middle[pol][lane-1];
        outer_count[pol][lane]   = 2'(outer[pol][lane]) + 2'(outer[pol][lane-1]);
      end
    end
  end

  assign any_diagonal = |diagonal_pair;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_diagonal_q <= '0;
      last_middle_q   <= '0;
      last_outer_q    <= '0;
    end else if (valid_i) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        last_diagonal_q[pol] <= diagonal[pol][LANES-1];
        last_middle_q[pol]   <= middle[pol][LANES-1];
        last_outer_q[pol]    <= outer[pol][LANES-1];
      end
    end
  end

  // gears from the beat index, the number of thresholds GEAR_LEN << i passed, per loop
  localparam int unsigned GEARS = 15;
  localparam int unsigned GEAR_COUNT_W = $clog2(GEARS + 1);

  typedef struct packed {
    logic [3:0]        acq_kw;
    logic [3:0]        acq_kr;
    logic [3:0]        trk_kw;
    logic [4:0]        trk_kr;
    logic [GEAR_W-1:0] gear_len;
  } loop_gains_t;

  loop_gains_t [LOOPS-1:0] loop_gains;

  always_comb begin
    loop_gains[0] = '{
        acq_kw: gains_i.acq_kw,
        acq_kr: gains_i.acq_kr,
        trk_kw: gains_i.trk_kw,
        trk_kr: 5'(gains_i.trk_kr),
        gear_len: gains_i.gear_len
    };
    for (int loop = 1; loop < LOOPS; loop++) begin
      loop_gains[loop] = '{
          acq_kw: apply_gains_i.acq_kw,
          acq_kr: apply_gains_i.acq_kr,
          trk_kw: apply_gains_i.trk_kw,
          trk_kr: apply_gains_i.trk_kr,
          gear_len: GEAR_W'(apply_gains_i.gear_len)
      };
    end
  end

  logic [GEAR_W-1:0] beat_q;
  logic [GEAR_W-1:0] beat_index;
  logic [LOOPS-1:0][GEARS-1:0] passed;
  logic [LOOPS-1:0][GEAR_COUNT_W-1:0] gear_kept;
  logic [LOOPS-1:0][GEAR_COUNT_W-1:0] gear;

  assign beat_index = restart_i ? '0 : beat_q;

  // the thresholds rise with i, so the passed bits form a thermometer code
  always_comb begin
    for (int loop = 0; loop < LOOPS; loop++) begin
      gear_kept[loop] = '0;
      for (int index = 0; index < GEARS; index++) begin
        passed[loop][index] = (beat_q >> index) >= loop_gains[loop].gear_len;
        if (passed[loop][index]) gear_kept[loop] = GEAR_COUNT_W'(index + 1);
      end
      if (loop != 0 && tracking_i) gear[loop] = GEAR_COUNT_W'(GEARS);
      else if (!restart_i) gear[loop] = gear_kept[loop];
      else gear[loop] = loop_gains[loop].gear_len == '0 ? GEAR_COUNT_W'(GEARS) : '0;
    end
  end

  logic [LOOPS-1:0][GEAR_COUNT_W-1:0] gear1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q  <= '0;
      gear1_q <= '0;
    end else if (valid_i) begin
      beat_q  <= (&beat_index) ? beat_index : beat_index + 1'b1;
      gear1_q <= gear;
    end
  end

  logic [7:1] live_q;

  // d1 fold against the reference, with the weight of each masked pair
  // A beat without a diagonal pair measures on its middle pairs instead. Only those within
  // MIDDLE_WINDOW of the reference are kept, which are pairs of the same sub-point, because
  // pairs of opposite sub-points fold to about 36.9 degrees either side.
  localparam logic signed [FOLD_W-1:0] MIDDLE_WINDOW = 3072;

  logic [NUM_POL-1:0][LANES-1:0][  FOLD_W-1:0] residual;
  logic [NUM_POL-1:0][LANES-1:0]               in_window;
  logic [NUM_POL-1:0][LANES-1:0]               pair_mask;
  logic [NUM_POL-1:0][LANES-1:0][WEIGHT_W-1:0] weight;
  logic [NUM_POL-1:0][LANES-1:0][   SUM_W-1:0] weighted;
  logic [  FOLD_W-1:0]                         ref_fold;

  assign ref_fold = fold_ref_i[FOLD_W+REF_SHIFT-1:REF_SHIFT];

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [SUM_W-1:0] extended;
        residual[pol][lane] = {dphi_i[pol][lane][FOLD_W-DPHI_SHIFT-1:0], DPHI_SHIFT'(0)} - ref_fold;
        in_window[pol][lane] = $signed(residual[pol][lane]) >= -MIDDLE_WINDOW &&
            $signed(residual[pol][lane]) < MIDDLE_WINDOW;
        pair_mask[pol][lane] = (any_diagonal && diagonal_pair[pol][lane])
            || (!any_diagonal && middle_pair[pol][lane] && in_window[pol][lane]);
        extended = {{(SUM_W - FOLD_W) {residual[pol][lane][FOLD_W-1]}}, residual[pol][lane]};
        weight[pol][lane] = '0;
        weighted[pol][lane] = '0;
        if (pair_mask[pol][lane]) begin
          unique case (outer_count[pol][lane])
            2'd2: begin
              weight[pol][lane]   = 3'd4;
              weighted[pol][lane] = extended << 2;
            end
            2'd1: begin
              weight[pol][lane]   = 3'd2;
              weighted[pol][lane] = extended << 1;
            end
            default: begin
              weight[pol][lane]   = 3'd1;
              weighted[pol][lane] = extended;
            end
          endcase
        end
      end
    end
  end

  // first levels of the sum and count trees, four pairs per group
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = (PAIRS + GROUP - 1) / GROUP;

  logic [GROUPS*GROUP-1:0][  SUM_W-1:0] sum_operand;
  logic [GROUPS*GROUP-1:0][COUNT_W-1:0] count_operand;
  logic [      GROUPS-1:0][1:0][SUM_W-1:0] group_sum;
  logic [      GROUPS-1:0][1:0][COUNT_W-1:0] group_count;

  always_comb begin
    sum_operand   = '0;
    count_operand = '0;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sum_operand[pol*LANES+lane]   = weighted[pol][lane];
        count_operand[pol*LANES+lane] = COUNT_W'(weight[pol][lane]);
      end
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    pcr_cfo_csa #(
        .OPERANDS(GROUP),
        .WIDTH   (SUM_W)
    ) u_sum_group (
        .operand_i(sum_operand[group*GROUP+:GROUP]),
        .sum_o    (group_sum[group][0]),
        .carry_o  (group_sum[group][1])
    );

    pcr_cfo_csa #(
        .OPERANDS(GROUP),
        .WIDTH   (COUNT_W)
    ) u_count_group (
        .operand_i(count_operand[group*GROUP+:GROUP]),
        .sum_o    (group_count[group][0]),
        .carry_o  (group_count[group][1])
    );
  end

  // per-beat fields carried down the pipeline, stage by stage
  typedef struct packed {
    logic              restart;
    logic [FREQ_W-1:0] ref_next;
    logic [FREQ_W-1:0] rate;
    logic [SLOT_W-1:0] slot;
  } carry_t;

  typedef logic [PAIRS-1:0][FOLD_W-1:0] folds_t;
  typedef logic [PAIRS-1:0][WEIGHT_W-1:0] weights_t;

  logic                                          valid1_q;
  carry_t                                        carry1_q;
  logic        [ FREQ_W-1:0]                     ref1_q;
  logic        [ GROUPS-1:0][1:0][  SUM_W-1:0]   fold_sum_q;
  logic        [ GROUPS-1:0][1:0][COUNT_W-1:0]   fold_count_q;
  folds_t                                        fold1_q;
  weights_t                                      weight1_q;
  loop_gains_t [  LOOPS-1:0]                     gains1_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      fold_sum_q   <= group_sum;
      fold_count_q <= group_count;
      fold1_q      <= residual;
      weight1_q    <= weight;
      gains1_q     <= loop_gains;
      ref1_q       <= ref_i;
      carry1_q     <= '{restart: restart_i, ref_next: ref_next_i, rate: rate_i, slot: slot_i};
    end
  end

  // d2 rest of the trees, and the final add of the count, which leaves d3 its table and selects
  logic [  SUM_W-1:0] sum_partial;
  logic [  SUM_W-1:0] sum_carry;
  logic [COUNT_W-1:0] count_partial;
  logic [COUNT_W-1:0] count_carry;

  pcr_cfo_csa #(
      .OPERANDS(2 * GROUPS),
      .WIDTH   (SUM_W)
  ) u_sum_tree (
      .operand_i(fold_sum_q),
      .sum_o    (sum_partial),
      .carry_o  (sum_carry)
  );

  pcr_cfo_csa #(
      .OPERANDS(2 * GROUPS),
      .WIDTH   (COUNT_W)
  ) u_count_tree (
      .operand_i(fold_count_q),
      .sum_o    (count_partial),
      .carry_o  (count_carry)
  );

  // gain pairs of the gears, kw = min(ACQ_KW + g, TRK_KW) and kr = min(ACQ_KR + 2g, TRK_KR)
  logic [LOOPS-1:0][GAIN_SHIFT_W-1:0] gain_kw;
  logic [LOOPS-1:0][GAIN_SHIFT_W-1:0] gain_kr;

  always_comb begin
    for (int loop = 0; loop < LOOPS; loop++) begin
      logic [5:0] kw_step;
      logic [5:0] kr_step;
      kw_step = 6'(gains1_q[loop].acq_kw) + 6'(gear1_q[loop]);
      kr_step = 6'(gains1_q[loop].acq_kr) + 6'({gear1_q[loop], 1'b0});
      gain_kw[loop] = kw_step < 6'(gains1_q[loop].trk_kw) ? GAIN_SHIFT_W'(kw_step)
          : GAIN_SHIFT_W'(gains1_q[loop].trk_kw);
      gain_kr[loop] = kr_step < 6'(gains1_q[loop].trk_kr) ? GAIN_SHIFT_W'(kr_step)
          : GAIN_SHIFT_W'(gains1_q[loop].trk_kr);
    end
  end

  logic                                       valid2_q;
  carry_t                                     carry2_q;
  logic        [ FREQ_W-1:0]                  ref2_q;
  logic        [  SUM_W-1:0]                  tree_sum_q;
  logic        [  SUM_W-1:0]                  tree_carry_q;
  logic        [COUNT_W-1:0]                  tree_count_q;
  folds_t                                     fold2_q;
  weights_t                                   weight2_q;
  logic        [  LOOPS-1:0][GAIN_SHIFT_W-1:0]     kw2_q;
  logic        [  LOOPS-1:0][GAIN_SHIFT_W-1:0]     kr2_q;

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      tree_sum_q         <= sum_partial;
      tree_carry_q       <= sum_carry;
      tree_count_q       <= COUNT_W'(add_fast(FREQ_W'(count_partial), FREQ_W'(count_carry), 1'b0));
      ref2_q             <= ref1_q;
      fold2_q            <= fold1_q;
      weight2_q          <= weight1_q;
      kw2_q              <= gain_kw;
      kr2_q              <= gain_kr;
      carry2_q           <= carry1_q;
    end
  end

  // d3 total, reciprocal and the copies of the first sum
  logic   [  SUM_W-1:0]             total;
  logic   [COUNT_W-1:0]             count;
  recip_t                           reciprocal;
  scale_t                           select;
  logic   [        2:0][FREQ_W-1:0] terms;

  assign total = SUM_W'(add_fast(FREQ_W'(tree_sum_q), FREQ_W'(tree_carry_q), 1'b0));
  assign count = tree_count_q;
  assign reciprocal = RECIP[count];
  assign select = scale_select(reciprocal);
  assign terms = scale_terms({{(FREQ_W - SUM_W) {total[SUM_W-1]}}, total}, select);

  logic                                 valid3_q;
  carry_t                               carry3_q;
  logic     [      2:0][FREQ_W-1:0]     terms3_q;
  scale_t                               select3_q;
  logic     [  COUNT_W-1:0]             count3_q;
  logic     [    SUM_W-1:0]             total3_q;
  logic     [   FREQ_W-1:0]             ndref3_q;
  folds_t                               fold3_q;
  weights_t                             weight3_q;
  logic     [    LOOPS-1:0][GAIN_SHIFT_W-1:0] kw3_q;
  logic     [    LOOPS-1:0][GAIN_SHIFT_W-1:0] kr3_q;

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      terms3_q  <= terms;
      select3_q <= select;
      count3_q  <= count;
      total3_q  <= total;
      ndref3_q  <= add_fast(ref2_q, ~carry2_q.ref_next, 1'b1);
      fold3_q   <= fold2_q;
      weight3_q <= weight2_q;
      kw3_q     <= kw2_q;
      kr3_q     <= kr2_q;
      carry3_q  <= carry2_q;
    end
  end

  // d4 first mean mu = (e1*m) >>> s, as eps1 >>> 12, the +1 of a negated copy is the carry in
  logic [FREQ_W-1:0] first_sum;
  logic [FREQ_W-1:0] first_carry;
  logic [FREQ_W-1:0] first_eps;

  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (FREQ_W)
  ) u_first_tree (
      .operand_i(terms3_q),
      .sum_o    (first_sum),
      .carry_o  (first_carry)
  );

  assign first_eps = add_fast(first_sum, first_carry,
                              select3_q.mid_negated || select3_q.low_negated);

  logic unused_first;

  assign unused_first = ^first_eps[REF_SHIFT-1:0];

  // the first mean goes to the pairs in four copies to keep the fan-out low
  logic                                   valid4_q;
  carry_t                                 carry4_q;
  logic     [MEAN_COPIES-1:0][MEAN_W-1:0] mean4_q;
  scale_t                                 select4_q;
  logic     [    COUNT_W-1:0]             count4_q;
  logic     [      SUM_W-1:0]             total4_q;
  logic     [     FREQ_W-1:0]             ndref4_q;
  folds_t                                 fold4_q;
  weights_t                               weight4_q;
  logic     [      LOOPS-1:0][GAIN_SHIFT_W-1:0] kw4_q;
  logic     [      LOOPS-1:0][GAIN_SHIFT_W-1:0] kr4_q;

  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      mean4_q   <= {MEAN_COPIES{first_eps[FREQ_W-1:REF_SHIFT]}};
      select4_q <= select3_q;
      count4_q  <= count3_q;
      total4_q  <= total3_q;
      ndref4_q  <= ndref3_q;
      fold4_q   <= fold3_q;
      weight4_q <= weight3_q;
      kw4_q     <= kw3_q;
      kr4_q     <= kr3_q;
      carry4_q  <= carry3_q;
    end
  end

  // d5 second fold about the first mean
  // fold14(f - mu) differs from f - mu only by a whole turn where the difference leaves
  // -8192 .. 8191, so each pair gives just the sign of that turn
  logic [PAIRS-1:0] turn_up;
  logic [PAIRS-1:0] turn_down;

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      logic signed [MEAN_W:0] difference;
      difference = (MEAN_W + 1)'($signed(fold4_q[pair]))
          - (MEAN_W + 1)'($signed(mean4_q[pair/MEAN_LANES]));
      turn_up[pair]   = difference < -FOLD_HALF;
      turn_down[pair] = difference >= FOLD_HALF;
    end
  end

  logic                            valid5_q;
  carry_t                          carry5_q;
  logic     [      PAIRS-1:0]      turn_up5_q;
  logic     [      PAIRS-1:0]      turn_down5_q;
  weights_t                        weight5_q;
  scale_t                          select5_q;
  logic     [    COUNT_W-1:0]      count5_q;
  logic     [      SUM_W-1:0]      total5_q;
  logic     [     FREQ_W-1:0]      ndref5_q;
  logic     [      LOOPS-1:0][GAIN_SHIFT_W-1:0] kw5_q;
  logic     [      LOOPS-1:0][GAIN_SHIFT_W-1:0] kr5_q;

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      turn_up5_q   <= turn_up;
      turn_down5_q <= turn_down;
      weight5_q    <= weight4_q;
      select5_q    <= select4_q;
      count5_q     <= count4_q;
      total5_q     <= total4_q;
      ndref5_q     <= ndref4_q;
      kw5_q        <= kw4_q;
      kr5_q        <= kr4_q;
      carry5_q     <= carry4_q;
    end
  end

  // d6 c_lo - c_hi, as the weights turned up plus the weights not turned down, less N later
  logic [2*PAIRS-1:0][CROSS_W-1:0] cross_operand;
  logic [CROSS_W-1:0]              cross_sum;
  logic [CROSS_W-1:0]              cross_carry;

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      cross_operand[pair]       = turn_up5_q[pair] ? CROSS_W'(weight5_q[pair]) : '0;
      cross_operand[PAIRS+pair] = turn_down5_q[pair] ? '0 : CROSS_W'(weight5_q[pair]);
    end
  end

  pcr_cfo_csa #(
      .OPERANDS(2 * PAIRS),
      .WIDTH   (CROSS_W)
  ) u_cross_tree (
      .operand_i(cross_operand),
      .sum_o    (cross_sum),
      .carry_o  (cross_carry)
  );

  logic                            valid6_q;
  carry_t                          carry6_q;
  logic     [    CROSS_W-1:0]      cross_sum6_q;
  logic     [    CROSS_W-1:0]      cross_carry6_q;
  scale_t                          select6_q;
  logic     [    COUNT_W-1:0]      count6_q;
  logic     [      SUM_W-1:0]      total6_q;
  logic     [     FREQ_W-1:0]      ndref6_q;
  logic     [      LOOPS-1:0][GAIN_SHIFT_W-1:0] kw6_q;
  logic     [      LOOPS-1:0][GAIN_SHIFT_W-1:0] kr6_q;

  always_ff @(posedge clk_i) begin
    if (valid5_q) begin
      cross_sum6_q   <= cross_sum;
      cross_carry6_q <= cross_carry;
      select6_q      <= select5_q;
      count6_q       <= count5_q;
      total6_q       <= total5_q;
      ndref6_q       <= ndref5_q;
      kw6_q          <= kw5_q;
      kr6_q          <= kr5_q;
      carry6_q       <= carry5_q;
    end
  end

  // d7 e2 = e1 + 2^14 (c_lo - c_hi), and its copies by the selects of the first mean
  // The sum and carry of the counts wrap at CROSS_W bits, which the shift by 14 carries past
  // the top of e2, so they enter without a final adder.
  logic [     3:0][REFOLD_W-1:0] refold_operand;
  logic [REFOLD_W-1:0]           refold_sum;
  logic [REFOLD_W-1:0]           refold_carry;
  logic [REFOLD_W-1:0]           refold_total;
  logic [     2:0][  FREQ_W-1:0] refold_terms;

  assign refold_operand[0] = {total6_q[SUM_W-1], total6_q};
  assign refold_operand[1] = REFOLD_W'(cross_sum6_q) << FOLD_W;
  assign refold_operand[2] = REFOLD_W'(cross_carry6_q) << FOLD_W;
  assign refold_operand[3] = ~(REFOLD_W'(count6_q) << FOLD_W);

  pcr_cfo_csa #(
      .OPERANDS(4),
      .WIDTH   (REFOLD_W)
  ) u_refold_tree (
      .operand_i(refold_operand),
      .sum_o    (refold_sum),
      .carry_o  (refold_carry)
  );

  assign refold_total = REFOLD_W'(add_fast(FREQ_W'(refold_sum), FREQ_W'(refold_carry), 1'b1));
  assign refold_terms = scale_terms({{(FREQ_W - REFOLD_W) {refold_total[REFOLD_W-1]}},
                                     refold_total}, select6_q);

  logic                                valid7_q;
  carry_t                              carry7_q;
  logic     [      2:0][FREQ_W-1:0]    terms7_q;
  logic                                negated7_q;
  logic                                nonzero7_q;
  logic     [   FREQ_W-1:0]            ndref7_q;
  logic     [    LOOPS-1:0][GAIN_SHIFT_W-1:0] kw7_q;
  logic     [    LOOPS-1:0][GAIN_SHIFT_W-1:0] kr7_q;

  always_ff @(posedge clk_i) begin
    if (valid6_q) begin
      terms7_q   <= refold_terms;
      negated7_q <= select6_q.mid_negated || select6_q.low_negated;
      nonzero7_q <= count6_q != '0;
      ndref7_q   <= ndref6_q;
      kw7_q      <= kw6_q;
      kr7_q      <= kr6_q;
      carry7_q   <= carry6_q;
    end
  end

  // d8 eps = (e2*m) << (12 - s), and its first shift steps by kw[4:2] and kr[4:2] for each loop
  // Each shift is formed alone, since an unsigned operand beside it would make it logical.
  // The loops read eps >>> kw and eps >>> kr a clock ahead. Each shift is cut in two one-hot
  // steps, by four here behind the adder and by one in the loop, and the first step is cleared
  // for a beat without a live measurement.
  logic [FREQ_W-1:0]                     second_sum;
  logic [FREQ_W-1:0]                     second_carry;
  logic [FREQ_W-1:0]                     eps;
  logic                                  select_live;
  split_t      [LOOPS-1:0]               kw_split;
  split_t      [LOOPS-1:0]               kr_split;
  logic signed [LOOPS-1:0][FREQ_W-1:0]   eps_coarse;
  logic signed [LOOPS-1:0][FREQ_W-1:0]   eps_r_coarse;

  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (FREQ_W)
  ) u_second_tree (
      .operand_i(terms7_q),
      .sum_o    (second_sum),
      .carry_o  (second_carry)
  );

  assign eps = add_fast(second_sum, second_carry, negated7_q);
  assign select_live = nonzero7_q && live_q[7];

  always_comb begin
    for (int loop = 0; loop < LOOPS; loop++) begin
      kw_split[loop].coarse = select_live ? 8'(1) << kw7_q[loop][4:2] : '0;
      kw_split[loop].fine   = 4'(1) << kw7_q[loop][1:0];
      kr_split[loop].coarse = select_live ? 8'(1) << kr7_q[loop][4:2] : '0;
      kr_split[loop].fine   = 4'(1) << kr7_q[loop][1:0];
      eps_coarse[loop] = '0;
      eps_r_coarse[loop] = '0;
      for (int step = 0; step < 8; step++) begin
        logic signed [FREQ_W-1:0] moved;
        moved = $signed(eps) >>> (4 * step);
        if (kw_split[loop].coarse[step]) eps_coarse[loop] |= moved;
        if (kr_split[loop].coarse[step]) eps_r_coarse[loop] |= moved;
      end
    end
  end

  logic                                 valid8_q;
  carry_t                               carry8_q;
  logic signed [   FREQ_W-1:0]          eps8_q;
  logic signed [    LOOPS-1:0][FREQ_W-1:0] eps_coarse8_q;
  logic                                 measure8_q;
  logic        [   FREQ_W-1:0]          ndref8_q;
  logic signed [    LOOPS-1:0][FREQ_W-1:0] eps_r_coarse8_q;
  split_t      [    LOOPS-1:0]          kw_split8_q;
  split_t      [    LOOPS-1:0]          kr_split8_q;

  always_ff @(posedge clk_i) begin
    if (valid7_q) begin
      eps8_q        <= eps;
      eps_coarse8_q <= eps_coarse;
      measure8_q    <= select_live;
      ndref8_q      <= ndref7_q;
      eps_r_coarse8_q <= eps_r_coarse;
      kw_split8_q   <= kw_split;
      kr_split8_q   <= kr_split;
      carry8_q      <= carry7_q;
    end
  end

  // valid bits, counted in clocks, and the live bit of each stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= '0;
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
      valid5_q <= 1'b0;
      valid6_q <= 1'b0;
      valid7_q <= 1'b0;
      valid8_q <= 1'b0;
    end else begin
      live_q   <= {live_q[6:1], valid_i && live_i};
      valid1_q <= valid_i;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
      valid4_q <= valid3_q;
      valid5_q <= valid4_q;
      valid6_q <= valid5_q;
      valid7_q <= valid6_q;
      valid8_q <= valid7_q;
    end
  end

  assign valid_o      = valid8_q;
  assign restart_o    = carry8_q.restart;
  assign measure_o    = measure8_q;
  assign eps_o        = eps8_q;
  assign eps_coarse_o = eps_coarse8_q;
  assign eps_r_coarse_o = eps_r_coarse8_q;
  assign kw_split_o   = kw_split8_q;
  assign kr_split_o   = kr_split8_q;
  assign ndref_o      = ndref8_q;
  assign ref_next_o   = carry8_q.ref_next;
  assign rate_o       = carry8_q.rate;
  assign slot_o       = carry8_q.slot;

  // checks
  `PCR_ASSERT_KNOWN(valid_known_a, {valid_i, valid1_q, valid2_q, valid3_q, valid4_q, valid5_q,
                                    valid6_q, valid7_q, valid8_q})
  `PCR_ASSERT(count_range_a, valid2_q |-> count <= COUNT_W'(COUNT_MAX))
  `PCR_ASSERT(shift_range_a, valid2_q && count != '0 |-> reciprocal.s <= 4'd12
                             && reciprocal.m inside {[5'd8 : 5'd16]})
  `PCR_ASSERT(gear_rise_a, valid_i && !restart_i |-> gear[0] >= gear1_q[0])
  `PCR_ASSERT(counter_hold_a, !valid_i |=> $stable({beat_q, last_diagonal_q, last_middle_q,
                                                    last_outer_q}))
  `PCR_ASSERT(input_known_a, valid_i |-> !$isunknown({first_i, restart_i, live_i, polar_i, dphi_i,
                                                      fold_ref_i, ref_i, ref_next_i, rate_i,
                                                      open_lane_i, end_lane_i}))
  `PCR_ASSERT(turn_single_a, valid4_q |-> (turn_up & turn_down) == '0)
`ifndef SYNTHESIS
  // the second sum against the pairs folded one by one about the first mean
  logic signed [31:0] refold_expected;

  always_comb begin
    refold_expected = 0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      logic signed [31:0] moved;
      moved = 32'($signed(fold4_q[pair])) - 32'($signed(mean4_q[0]));
      while (moved >= 8192) moved -= 16384;
      while (moved < -8192) moved += 16384;
      refold_expected += 32'(weight4_q[pair]) * (moved + 32'($signed(mean4_q[0])));
    end
  end

  `PCR_ASSERT(refold_total_a, valid4_q |-> ##2 valid6_q && 32'($signed(refold_total)) == $past(
              refold_expected, 2))
`endif

endmodule
