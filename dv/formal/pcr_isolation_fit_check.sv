module pcr_isolation_fit_check
  import pcr_pkg::*;
#(
    parameter int unsigned PARTS      = 2,
    parameter int unsigned PART_W     = 1,
    parameter int unsigned NW_W       = 51,
    parameter int unsigned NR_W       = 41,
    parameter int unsigned TREE_WORDS = 18
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 valid_i,
    input logic                                 first_i,
    input logic                                 turn_i,
    input logic [     PART_W-1:0]               part_i,
    input logic                                 seed_i,
    input logic                                 valid5_i,
    input logic                                 valid6_i,
    input logic                                 first6_i,
    input logic [TREE_WORDS-1:0][NW_W-1:0]      nw_words6_i,
    input logic [TREE_WORDS-1:0][NR_W-1:0]      nr_words6_i,
    input logic [      NW_W-1:0]                nw_sum_i,
    input logic [      NW_W-1:0]                nw_carry_i,
    input logic [      NR_W-1:0]                nr_sum_i,
    input logic [      NR_W-1:0]                nr_carry_i
);

  // parts of the fit taken since the burst start
  logic             started_q;
  logic [PARTS-1:0] parts_q;
  logic [PARTS-1:0] part_bit;

  assign part_bit = turn_i ? PARTS'(1) << part_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      parts_q   <= '0;
    end else if (valid_i) begin
      started_q <= started_q || first_i;
      parts_q   <= first_i ? '0 : parts_q | part_bit;
    end
  end

  // the previous beat is of the same burst, and the parts come in order
  logic history_current;
  logic parts_in_order;
  logic seed_complete;

  assign history_current = !turn_i || (!first_i && started_q);
  assign parts_in_order = !turn_i || parts_q == part_bit - PARTS'(1);
  assign seed_complete = !seed_i || (!first_i && (parts_q | part_bit) == '1);

  // the first part of the fit, carried down to the sums
  logic start5_q;
  logic start6_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) start5_q <= turn_i && part_i == '0;
    if (valid5_i) start6_q <= start5_q;
  end

  // The reference is the same carry-save adder with zeros in place of the old sums. The check is
  // about which operands enter on the first part, not about the adder, and a sum identity over
  // twenty wide operands does not close in the prover.
  logic [NW_W-1:0] nw_start_sum;
  logic [NW_W-1:0] nw_start_carry;
  logic [NR_W-1:0] nr_start_sum;
  logic [NR_W-1:0] nr_start_carry;

  pcr_cfo_csa #(
      .OPERANDS(TREE_WORDS + 2),
      .WIDTH   (NW_W)
  ) u_nw_start (
      .operand_i({nw_words6_i, NW_W'(0), NW_W'(0)}),
      .sum_o    (nw_start_sum),
      .carry_o  (nw_start_carry)
  );

  pcr_cfo_csa #(
      .OPERANDS(TREE_WORDS + 2),
      .WIDTH   (NR_W)
  ) u_nr_start (
      .operand_i({nr_words6_i, NR_W'(0), NR_W'(0)}),
      .sum_o    (nr_start_sum),
      .carry_o  (nr_start_carry)
  );

  logic [NW_W-1:0] nw_sum_q;
  logic [NW_W-1:0] nw_carry_q;
  logic [NR_W-1:0] nr_sum_q;
  logic [NR_W-1:0] nr_carry_q;
  logic            clear_check_q;
  logic            restart_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_check_q   <= 1'b0;
      restart_check_q <= 1'b0;
      nw_sum_q        <= '0;
      nw_carry_q      <= '0;
      nr_sum_q        <= '0;
      nr_carry_q      <= '0;
    end else begin
      clear_check_q   <= valid6_i && first6_i;
      restart_check_q <= valid6_i && start6_q;
      nw_sum_q        <= nw_start_sum;
      nw_carry_q      <= nw_start_carry;
      nr_sum_q        <= nr_start_sum;
      nr_carry_q      <= nr_start_carry;
    end
  end

  logic sums_clear;
  logic sums_restart;

  assign sums_clear = nw_sum_i == '0 && nw_carry_i == '0 && nr_sum_i == '0 && nr_carry_i == '0;
  assign sums_restart = nw_sum_i == nw_sum_q && nw_carry_i == nw_carry_q &&
      nr_sum_i == nr_sum_q && nr_carry_i == nr_carry_q;

  // formal form, one expression per clock
  fit_history_current :
  assert property (@(posedge clk_i) !rst_ni || !valid_i || history_current);
  fit_parts_in_order :
  assert property (@(posedge clk_i) !rst_ni || !valid_i || parts_in_order);
  fit_seed_complete :
  assert property (@(posedge clk_i) !rst_ni || !valid_i || seed_complete);
  fit_sums_clear :
  assert property (@(posedge clk_i) !rst_ni || !clear_check_q || sums_clear);
  fit_sums_restart :
  assert property (@(posedge clk_i) !rst_ni || !restart_check_q || sums_restart);

  fit_start_reached :
  cover property (@(posedge clk_i) rst_ni && clear_check_q);
  fit_seed_reached :
  cover property (@(posedge clk_i) rst_ni && valid_i && seed_i);
  fit_restart_reached :
  cover property (@(posedge clk_i) rst_ni && valid6_i && first6_i && (nw_sum_i != '0 ||
                  nr_sum_i != '0));

`ifndef FORMAL
  // concurrent form
  FitHistoryCurrent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> history_current);
  FitPartsInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> parts_in_order);
  FitSeedComplete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> seed_complete);
  FitSumsClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_check_q |-> sums_clear);
  FitSumsRestart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_check_q |-> sums_restart);
`endif

endmodule
