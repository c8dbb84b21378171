`include "pcr_assert.svh"

module pcr_cfo_loop
  import pcr_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic                     restart_i,
    input  logic                     measure_i,
    input  logic        [FREQ_W-1:0] rate_i,
    input  logic signed [FREQ_W-1:0] eps_i,
    input  logic signed [FREQ_W-1:0] eps_coarse_i,
    input  logic signed [FREQ_W-1:0] eps_r_coarse_i,
    input  split_t                   kw_split_i,
    input  split_t                   kr_split_i,
    input  logic        [FREQ_W-1:0] ndref_i,
    output logic        [FREQ_W-1:0] v_o,
    output logic        [FREQ_W-1:0] r_o,
    output logic        [FREQ_W-1:0] r_before_o
);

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

  // arithmetic shift in two one-hot steps, by four and by one
  function automatic logic [FREQ_W-1:0] shift_split(input logic signed [FREQ_W-1:0] value,
                                                    input split_t split);
    logic signed [FREQ_W-1:0] coarse;
    logic signed [FREQ_W-1:0] fine;
    logic signed [FREQ_W-1:0] moved;
    coarse = '0;
    for (int step = 0; step < $bits(split.coarse); step++) begin
      moved = value >>> (4 * step);
      if (split.coarse[step]) coarse |= moved;
    end
    fine = '0;
    for (int step = 0; step < $bits(split.fine); step++) begin
      moved = coarse >>> step;
      if (split.fine[step]) fine |= moved;
    end
    return fine;
  endfunction

  // l1 the second shift steps of eps >>> kw and eps >>> kr, whose first steps clear a beat
  // without a measurement
  logic signed [FREQ_W-1:0] eps_w;
  logic signed [FREQ_W-1:0] eps_r;

  always_comb begin
    logic signed [FREQ_W-1:0] moved;
    eps_w = '0;
    eps_r = '0;
    for (int step = 0; step < $bits(kw_split_i.fine); step++) begin
      moved = eps_coarse_i >>> step;
      if (kw_split_i.fine[step]) eps_w |= moved;
      moved = eps_r_coarse_i >>> step;
      if (kr_split_i.fine[step]) eps_r |= moved;
    end
  end

  // loop state
  logic signed [FREQ_W-1:0] v_q;
  logic signed [FREQ_W-1:0] r_q;
  logic        [FREQ_W-1:0] v_step_q;
  logic        [FREQ_W-1:0] eps_r_q;
  logic signed [FREQ_W-1:0] v_shift_w_q;
  logic signed [FREQ_W-1:0] v_shift_r_q;
  logic        [FREQ_W-1:0] v_sum;
  logic        [FREQ_W-1:0] v_carry;
  logic        [FREQ_W-1:0] r_sum;
  logic        [FREQ_W-1:0] r_carry;
  logic        [FREQ_W-1:0] v_next;
  logic        [FREQ_W-1:0] r_next;

  // V takes V + step - copy and R takes R + eps_r - copy. A clock without a beat at the loop
  // holds zero in all three, so the same adders give the unchanged state.
  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (FREQ_W)
  ) u_v_tree (
      .operand_i({~v_shift_w_q, v_step_q, v_q}),
      .sum_o    (v_sum),
      .carry_o  (v_carry)
  );

  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (FREQ_W)
  ) u_r_tree (
      .operand_i({~v_shift_r_q, eps_r_q, r_q}),
      .sum_o    (r_sum),
      .carry_o  (r_carry)
  );

  assign v_next = add_fast(v_sum, v_carry, 1'b1);
  assign r_next = add_fast(r_sum, r_carry, 1'b1);

  // step R(n-1) - dref(n) + (eps >>> kw) of the beat that reaches the loop next, with R(n-1)
  // in the operands of the R adder so it never waits for the new R. The step of a restart beat
  // takes R0 in place of R(n-1) and of the pending update. Both steps are summed and the restart
  // flag picks one at the end, because the flag drives every loop copy and arrives late.
  logic [4:0][FREQ_W-1:0] step_operand;
  logic [FREQ_W-1:0]      step_sum;
  logic [FREQ_W-1:0]      step_carry;
  logic [FREQ_W-1:0]      step_run;
  logic [FREQ_W-1:0]      step_restart_sum;
  logic [FREQ_W-1:0]      step_restart_carry;
  logic [FREQ_W-1:0]      step_restart;
  logic [FREQ_W-1:0]      step_next;

  assign step_operand = {~v_shift_r_q, eps_r_q, r_q, ndref_i, eps_w};

  pcr_cfo_csa #(
      .OPERANDS(5),
      .WIDTH   (FREQ_W)
  ) u_step_tree (
      .operand_i(step_operand),
      .sum_o    (step_sum),
      .carry_o  (step_carry)
  );

  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (FREQ_W)
  ) u_step_restart_tree (
      .operand_i({rate_i, ndref_i, eps_w}),
      .sum_o    (step_restart_sum),
      .carry_o  (step_restart_carry)
  );

  assign step_run = add_fast(step_sum, step_carry, 1'b1);
  assign step_restart = add_fast(step_restart_sum, step_restart_carry, 1'b0);
  assign step_next = restart_i ? step_restart : step_run;

  // A restart replaces the state instead of a shifted copy. V takes its whole state as copy, R
  // a zero copy and the rate operand R0 + eps_r - R(n-1), so the loop adders give V = step and
  // R = R0 + eps_r. Taking R(n-1) out of the operand keeps it off the end of the V copies.
  // eps_r comes last from its shift, so it joins the other operands in the last 3:2 level
  localparam logic [FREQ_W-1:0] TWO = FREQ_W'(2);

  logic [4:0][FREQ_W-1:0] restart_operand;
  logic [FREQ_W-1:0]      restart_sum;
  logic [FREQ_W-1:0]      restart_carry;
  logic [FREQ_W-1:0]      restart_eps_sum;
  logic [FREQ_W-1:0]      restart_eps_carry;
  logic [FREQ_W-1:0]      restart_eps_r;

  assign restart_operand = {rate_i, ~r_q, ~eps_r_q, v_shift_r_q, TWO};

  pcr_cfo_csa #(
      .OPERANDS(5),
      .WIDTH   (FREQ_W)
  ) u_restart_tree (
      .operand_i(restart_operand),
      .sum_o    (restart_sum),
      .carry_o  (restart_carry)
  );

  pcr_cfo_csa #(
      .OPERANDS(3),
      .WIDTH   (FREQ_W)
  ) u_restart_eps_tree (
      .operand_i({eps_r, restart_carry, restart_sum}),
      .sum_o    (restart_eps_sum),
      .carry_o  (restart_eps_carry)
  );

  assign restart_eps_r = add_fast(restart_eps_sum, restart_eps_carry, 1'b0);

  logic              valid9_q;
  logic              restart9_q;
  logic [FREQ_W-1:0] rate9_q;

  // A clock without a beat clears both copies and a restart copies the whole V. Both are folded
  // into the shift selects, away from the loop adders.
  localparam split_t WHOLE = '{coarse: 8'd1, fine: 4'd1};

  split_t w_select;
  split_t r_select;

  always_comb begin
    w_select = kw_split_i;
    r_select = kr_split_i;
    if (!valid_i) begin
      w_select.coarse = '0;
      r_select.coarse = '0;
    end else if (restart_i) begin
      w_select = WHOLE;
      r_select.coarse = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid9_q    <= 1'b0;
      v_step_q    <= '0;
      eps_r_q     <= '0;
      v_shift_w_q <= '0;
      v_shift_r_q <= '0;
    end else begin
      valid9_q    <= valid_i;
      v_shift_w_q <= shift_split(v_next, w_select);
      v_shift_r_q <= shift_split(v_next, r_select);
      if (!valid_i) begin
        v_step_q <= '0;
        eps_r_q  <= '0;
      end else begin
        v_step_q <= step_next;
        eps_r_q  <= restart_i ? restart_eps_r : eps_r;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      restart9_q <= restart_i;
      rate9_q    <= rate_i;
    end
  end

  // l2 one beat per iteration, and the rate the beat found before its update
  logic [FREQ_W-1:0] r_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_q <= '0;
      r_q <= '0;
    end else if (valid9_q) begin
      v_q <= v_next;
      r_q <= r_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid9_q) r_before_q <= restart9_q ? rate9_q : r_q;
  end

  assign v_o        = v_q;
  assign r_o        = r_q;
  assign r_before_o = r_before_q;

  // checks
  `PCR_ASSERT_KNOWN(valid_known_a, valid9_q)
  `PCR_ASSERT_KNOWN(state_known_a, {v_q, r_q})
  `PCR_ASSERT(loop_hold_a, !valid9_q |=> $stable({v_q, r_q}))
  `PCR_ASSERT(bubble_zero_a, !valid_i |=> v_step_q == '0 && eps_r_q == '0 && v_shift_w_q == '0
                             && v_shift_r_q == '0)
  `PCR_ASSERT(split_one_hot_a, valid_i |-> $onehot(kw_split_i.fine) && $onehot(kr_split_i.fine)
                               && $onehot0(kw_split_i.coarse) && $onehot0(kr_split_i.coarse))
  `PCR_ASSERT(eps_w_a, valid_i |-> eps_w == (measure_i ? shift_split(eps_i, kw_split_i) : '0))
  `PCR_ASSERT(eps_r_a, valid_i |-> eps_r == (measure_i ? shift_split(eps_i, kr_split_i) : '0))

  // the state wraps modulo 2^28 and never saturates
  `PCR_ASSERT(v_wrap_a, valid9_q |=> v_q == FREQ_W'($past(v_q + v_step_q - v_shift_w_q)))
  `PCR_ASSERT(r_wrap_a, valid9_q |=> r_q == FREQ_W'($past(r_q + eps_r_q - v_shift_r_q)))
  `PCR_ASSERT(restart_state_a, valid9_q && restart9_q |=> r_q == FREQ_W'($past(r_q + eps_r_q))
                               && v_q == $past(v_step_q))
  `PCR_ASSERT(restart_rate_a, valid_i && restart_i |=> r_next == $past(FREQ_W'(rate_i + eps_r)))

endmodule
