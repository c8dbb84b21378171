module pcr_isolation_loop_check
  import pcr_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        valid_i,
    input logic                        restart_i,
    input logic [FREQ_W-1:0]           rate_i,
    input logic [       4:0][FREQ_W-1:0] step_operand,
    input logic                        valid9_q,
    input logic                        restart9_q,
    input logic [FREQ_W-1:0]           rate9_q,
    input logic [FREQ_W-1:0]           v_q,
    input logic [FREQ_W-1:0]           r_q,
    input logic [FREQ_W-1:0]           v_shift_w_q,
    input logic [FREQ_W-1:0]           v_shift_r_q,
    input logic [FREQ_W-1:0]           r_before_q
);

  // the step of a restart beat reads the restart rate in place of R and of the pending update
  logic restart_operands;

  assign restart_operands = step_operand[2] == rate_i && step_operand[3] == '0
      && step_operand[4] == '1;

  // The loop does not clear V and R. A restart loads the whole state into the subtracted
  // copies instead, so the update of the restart beat and the step of the beat after it
  // cancel every bit of the state from before.
  logic state_cancelled;

  assign state_cancelled = v_shift_w_q == v_q && v_shift_r_q == r_q;

  // the applied frequency of a restart beat takes the restart rate as R(n-1)
  logic restart_seen_q;
  logic [FREQ_W-1:0] rate_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) restart_seen_q <= 1'b0;
    else restart_seen_q <= valid9_q && restart9_q;
  end

  always_ff @(posedge clk_i) rate_seen_q <= rate9_q;

  // formal form, one expression per clock
  loop_restart_operands :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && restart_i) || restart_operands);
  loop_state_cancelled :
  assert property (@(posedge clk_i) !rst_ni || !(valid9_q && restart9_q) || state_cancelled);
  loop_rate_before :
  assert property (@(posedge clk_i) !rst_ni || !restart_seen_q || r_before_q == rate_seen_q);

  loop_restart_reached :
  cover property (@(posedge clk_i) rst_ni && restart_seen_q && v_q != '0);

`ifndef FORMAL
  // concurrent form
  LoopRestartOperands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && restart_i |-> restart_operands);
  LoopStateCancelled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid9_q && restart9_q |-> state_cancelled);
  LoopRateBefore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid9_q && restart9_q |=> r_before_q == $past(rate9_q));
`endif

endmodule
