module pcr_slice_miter_formal
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               valid_i,
    input polar_t    [NUM_POL-1:0][LANES-1:0] polar_i,
    input sideband_t                          sb_i
);

  logic      [1:0]                                       valid;
  logic      [1:0][NUM_POL-1:0][LANES-1:0][NIBBLE_W-1:0] nibble;
  logic      [1:0][NUM_POL-1:0][LANES-1:0][   REL_W-1:0] rel;
  sideband_t [1:0]                                       sb;

  // both copies start from any state, which stands for any two histories, and share every input
  // from the burst-start beat in the first clock on
  no_reset :
  assume property (@(posedge clk_i) rst_ni);

  logic [LAT_SLICE-1:0] entered_q = '0;

  always_ff @(posedge clk_i) entered_q <= {entered_q[LAT_SLICE-2:0], 1'b1};

  start_beat :
  assume property (@(posedge clk_i) entered_q[0] || valid_i && sb_i.first);

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    pcr_slice #(
        .LANES(LANES)
    ) u_slice (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (valid_i),
        .polar_i (polar_i),
        .sb_i    (sb_i),
        .valid_o (valid[copy]),
        .nibble_o(nibble[copy]),
        .rel_o   (rel[copy]),
        .sb_o    (sb[copy])
    );
  end

  // from the clock in which the burst-start beat leaves
  same_outputs :
  assert property (@(posedge clk_i) !entered_q[LAT_SLICE-1] || valid[0] == valid[1]
      && nibble[0] == nibble[1] && rel[0] == rel[1] && sb[0] == sb[1]);

  // induction lemmas, one per stage, because the burst-start beat loads every stage as it passes
  // and from then on each stage of both copies holds the same beats, valid or not
  logic fold_same;
  logic table_same;
  logic margin_same;
  logic start_valid;

  assign fold_same = g_copy[0].u_slice.last_zero_q == g_copy[1].u_slice.last_zero_q
      && g_copy[0].u_slice.valid_fold_q == g_copy[1].u_slice.valid_fold_q
      && g_copy[0].u_slice.fold_q == g_copy[1].u_slice.fold_q
      && g_copy[0].u_slice.inner_sum_q == g_copy[1].u_slice.inner_sum_q
      && g_copy[0].u_slice.inner_carry_q == g_copy[1].u_slice.inner_carry_q
      && g_copy[0].u_slice.outer_sum_q == g_copy[1].u_slice.outer_sum_q
      && g_copy[0].u_slice.outer_carry_q == g_copy[1].u_slice.outer_carry_q
      && g_copy[0].u_slice.shift_fold_q == g_copy[1].u_slice.shift_fold_q
      && g_copy[0].u_slice.sb_fold_q == g_copy[1].u_slice.sb_fold_q;
  assign table_same = g_copy[0].u_slice.valid_table_q == g_copy[1].u_slice.valid_table_q
      && g_copy[0].u_slice.fold_table_q == g_copy[1].u_slice.fold_table_q
      && g_copy[0].u_slice.inner_table_q == g_copy[1].u_slice.inner_table_q
      && g_copy[0].u_slice.outer_table_q == g_copy[1].u_slice.outer_table_q
      && g_copy[0].u_slice.shift_table_q == g_copy[1].u_slice.shift_table_q
      && g_copy[0].u_slice.sb_table_q == g_copy[1].u_slice.sb_table_q;
  assign margin_same = g_copy[0].u_slice.valid_margin_q == g_copy[1].u_slice.valid_margin_q
      && g_copy[0].u_slice.margin_q == g_copy[1].u_slice.margin_q
      && g_copy[0].u_slice.shift_margin_q == g_copy[1].u_slice.shift_margin_q
      && g_copy[0].u_slice.sb_margin_q == g_copy[1].u_slice.sb_margin_q;
  assign start_valid = (!entered_q[0] || entered_q[1] || g_copy[0].u_slice.valid_fold_q)
      && (!entered_q[1] || entered_q[2] || g_copy[0].u_slice.valid_table_q)
      && (!entered_q[2] || entered_q[3] || g_copy[0].u_slice.valid_margin_q);

  entered_lemma :
  assert property (@(posedge clk_i) (entered_q & ~{entered_q[LAT_SLICE-2:0], 1'b1}) == '0);
  start_lemma :
  assert property (@(posedge clk_i) start_valid);
  fold_lemma :
  assert property (@(posedge clk_i) !entered_q[0] || fold_same);
  table_lemma :
  assert property (@(posedge clk_i) !entered_q[1] || table_same);
  margin_lemma :
  assert property (@(posedge clk_i) !entered_q[2] || margin_same);

  output_reached :
  cover property (@(posedge clk_i) entered_q[LAT_SLICE-1] && valid[0] && !sb[0].first);

endmodule
