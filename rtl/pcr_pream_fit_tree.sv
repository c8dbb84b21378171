module pcr_pream_fit_tree
  import pcr_pkg::*;
#(
    parameter int unsigned LANES  = 48,
    parameter int unsigned PARTS  = 2,
    parameter int unsigned STEP_W = PHASE_W + 1,
    parameter int unsigned KIND   = 0,
    parameter int unsigned WIDTH  = 51,
    parameter int unsigned WORDS  = 18
) (
    input  logic [LANES-1:0][STEP_W-1:0] step_i,
    input  logic [PARTS-1:0]             select_i,
    output logic [WORDS-1:0][ WIDTH-1:0] word_o
);

  // weight of step i in Nw (kind 0) or Nr (kind 1)
  function automatic longint fit_weight(input int unsigned index);
    longint i;
    i = longint'(index);
    if (KIND == 0) return (i - 1) * (97 - i) * (475 * i - 18669);
    return (i - 1) * (i - 49) * (97 - i);
  endfunction

  function automatic int unsigned lane_operands(input int unsigned lane);
    int unsigned most;
    most = 0;
    for (int unsigned part = 0; part < PARTS; part++) begin
      int unsigned count;
      count = naf_count(fit_weight(part * LANES + lane + 1));
      if (count > most) most = count;
    end
    return most;
  endfunction

  function automatic int unsigned lane_offset(input int unsigned lane);
    int unsigned offset;
    offset = 0;
    for (int unsigned earlier = 0; earlier < lane; earlier++) offset += lane_operands(earlier);
    return offset;
  endfunction

  // A step enters as t + 1024 on eleven bits, complemented for a negative digit. The part's
  // bias takes off 1024 << s for every positive digit and 1023 << s for every negative one.
  function automatic longint part_bias(input int unsigned part);
    longint bias;
    bias = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      longint weight;
      weight = fit_weight(part * LANES + lane + 1);
      for (int unsigned index = 0; index < naf_count(weight); index++) begin
        if (naf_negative(weight, index)) begin
          bias -= longint'((1 << (STEP_W - 1)) - 1) <<< naf_shift(weight, index);
        end else begin
          bias -= longint'(1 << (STEP_W - 1)) <<< naf_shift(weight, index);
        end
      end
    end
    return bias;
  endfunction

  localparam int unsigned OPERANDS = lane_offset(LANES) + 1;

  logic [OPERANDS-1:0][WIDTH-1:0] operand;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned BASE = lane_offset(lane);

    logic [STEP_W-1:0] biased;

    assign biased = {~step_i[lane][STEP_W-1], step_i[lane][STEP_W-2:0]};

    // a step whose weight is zero in every virtual beat has no operand
    if (lane_operands(lane) == 0) begin : g_unused
      logic unused_step;
      assign unused_step = ^biased;
    end

    for (genvar index = 0; index < lane_operands(lane); index++) begin : g_operand
      logic [PARTS-1:0][WIDTH-1:0] choice;

      for (genvar part = 0; part < PARTS; part++) begin : g_part
        localparam longint WEIGHT = fit_weight(part * LANES + lane + 1);

        if (index < naf_count(WEIGHT)) begin : g_digit
          localparam int unsigned SHIFT = naf_shift(WEIGHT, index);

          if (naf_negative(WEIGHT, index)) begin : g_minus
            logic [STEP_W-1:0] flipped;
            assign flipped = ~biased;
            assign choice[part] = WIDTH'(flipped) << SHIFT;
          end else begin : g_plus
            assign choice[part] = WIDTH'(biased) << SHIFT;
          end
        end else begin : g_none
          assign choice[part] = '0;
        end
      end

      logic [WIDTH-1:0] picked;

      always_comb begin
        picked = '0;
        for (int part = 0; part < PARTS; part++) begin
          if (select_i[part]) picked = picked | choice[part];
        end
      end

      assign operand[BASE+index] = picked;
    end
  end

  logic [PARTS-1:0][WIDTH-1:0] bias_choice;
  logic [WIDTH-1:0] bias;

  for (genvar part = 0; part < PARTS; part++) begin : g_bias
    localparam longint BIAS = part_bias(part);

    assign bias_choice[part] = WIDTH'(BIAS);
  end

  always_comb begin
    bias = '0;
    for (int part = 0; part < PARTS; part++) begin
      if (select_i[part]) bias = bias | bias_choice[part];
    end
  end

  assign operand[OPERANDS-1] = bias;

  pcr_pream_compress #(
      .OPERANDS(OPERANDS),
      .WIDTH   (WIDTH),
      .WORDS   (WORDS)
  ) u_tree (
      .operand_i(operand),
      .word_o   (word_o)
  );

endmodule
