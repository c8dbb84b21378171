module pcr_isolation_loop_check
  import pcr_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        valid_i,
    input logic                        restart_i,
    input logic [FREQ_W-1:0]           rate_i,
    input logic [FREQ_W-1:0]           ndref_i,
    input logic [FREQ_W-1:0]           eps_w,
    input logic [FREQ_W-1:0]           eps_r,
    input logic [FREQ_W-1:0]           step_next,
    input logic                        valid9_q,
    input logic                        restart9_q,
    input logic [FREQ_W-1:0]           rate9_q,
    input logic [FREQ_W-1:0]           v_q,
    input logic [FREQ_W-1:0]           r_q,
    input logic [FREQ_W-1:0]           r_before_q
);

  // the step of a restart beat takes the restart rate in place of R and of the pending update
  logic restart_operands;

  assign restart_operands = step_next == FREQ_W'(rate_i + ndref_i + eps_w);

  // The loop does not clear V and R. A restart cancels the state from before instead, so after
  // the update of a restart beat V must hold the step of that beat and R the restart rate plus
  // its own eps >>> kr, whatever the state was.
  logic [2:1] restart_line_q;
  logic [2:1][FREQ_W-1:0] v_expected_q;
  logic [2:1][FREQ_W-1:0] r_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) restart_line_q <= '0;
    else restart_line_q <= {restart_line_q[1], valid_i && restart_i};
  end

  always_ff @(posedge clk_i) begin
    v_expected_q <= {v_expected_q[1], rate_i + ndref_i + eps_w};
    r_expected_q <= {r_expected_q[1], rate_i + eps_r};
  end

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
  loop_restart_state :
  assert property (@(posedge clk_i) !rst_ni || !restart_line_q[2]
                   || (v_q == v_expected_q[2] && r_q == r_expected_q[2]));
  loop_rate_before :
  assert property (@(posedge clk_i) !rst_ni || !restart_seen_q || r_before_q == rate_seen_q);

  loop_restart_reached :
  cover property (@(posedge clk_i) rst_ni && restart_seen_q && v_q != '0);

`ifndef FORMAL
  // concurrent form
  LoopRestartOperands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && restart_i |-> restart_operands);
  LoopRestartState :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && restart_i |-> ##2
                   v_q == $past(rate_i + ndref_i + eps_w, 2) && r_q == $past(rate_i + eps_r, 2));
  LoopRateBefore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid9_q && restart9_q |=> r_before_q == $past(rate9_q));
`endif

endmodule
