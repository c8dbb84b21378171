module pcr_isolation_gate_check #(
    parameter int unsigned LANES   = 48,
    parameter int unsigned COUNT_W = 17
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               valid6_i,
    input logic               valid7_i,
    input logic               valid8_i,
    input logic [COUNT_W-1:0] need_i,
    input logic [  LANES-1:0] loud_i,
    input logic [  LANES-1:0] quiet_i,
    input logic               open_i,
    input logic               close_i,
    input logic [        1:0] mode_i,
    input logic [        1:0] mode_d_i,
    input logic [COUNT_W-1:0] count_q_i,
    input logic [COUNT_W-1:0] count_d_i,
    input logic [COUNT_W-1:0] reach_i,
    input logic [COUNT_W+1:0] gap_i
);

  localparam int unsigned GAP_W = COUNT_W + 2;

  // encodings of the gate states
  localparam logic [1:0] WAIT = 2'd0;
  localparam logic [1:0] ARMED = 2'd1;
  localparam logic [1:0] OPEN = 2'd2;

  // the flags of stage 6 follow their beat to stage 9 in copies of the checker's own, because
  // the proof front end leaves the gate's own copies in its checking code undriven.
  logic [COUNT_W-1:0] need_7_q;
  logic [COUNT_W-1:0] need_8_q;
  logic [  LANES-1:0] loud_7_q;
  logic [  LANES-1:0] loud_8_q;
  logic [  LANES-1:0] quiet_7_q;
  logic [  LANES-1:0] quiet_8_q;

  always_ff @(posedge clk_i) begin
    if (valid6_i) begin
      need_7_q  <= need_i;
      loud_7_q  <= loud_i;
      quiet_7_q <= quiet_i;
    end
    if (valid7_i) begin
      need_8_q  <= need_7_q;
      loud_8_q  <= loud_7_q;
      quiet_8_q <= quiet_7_q;
    end
  end

  // a lane-by-lane walk of the beat finds the opening lane, and from there the count of quiet
  // lanes starts from zero. The count carried into the beat only decides where the gate arms.
  logic [COUNT_W-1:0] expected;

  always_comb begin
    logic [1:0] mode;
    logic [COUNT_W-1:0] count;
    mode = mode_i;
    count = count_q_i;
    for (int lane = 0; lane < LANES; lane++) begin
      unique case (mode)
        WAIT: begin
          count = !quiet_8_q[lane] ? '0 : count == '1 ? count : count + 1'b1;
          if (count >= need_8_q) mode = ARMED;
        end
        ARMED: begin
          if (loud_8_q[lane]) begin
            mode  = OPEN;
            count = '0;
          end
        end
        default: count = !quiet_8_q[lane] ? '0 : count + 1'b1;
      endcase
    end
    expected = count;
  end

  // the reach of stage 8 has no reset, so until a beat loads it the gap must still hold its
  // reset value
  logic loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (valid7_i) begin
      loaded_q <= 1'b1;
    end
  end

  // whether the last beat that left stage 9 closed the gate
  logic closed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= 1'b0;
    end else if (valid8_i) begin
      closed_q <= close_i;
    end
  end

  // formal form, one expression per clock
  count_restarts :
  assert property (@(posedge clk_i) !rst_ni || !open_i || count_d_i == expected);
  close_arms :
  assert property (@(posedge clk_i) !rst_ni || !close_i || mode_d_i == ARMED && count_d_i == '0);

  // induction lemmas: the gate state is legal and the count that the gap stands for lies
  // between zero and the count's range
  mode_lemma :
  assert property (@(posedge clk_i) !rst_ni || mode_i != 2'd3);
  count_lemma :
  assert property (@(posedge clk_i)
      !rst_ni || (loaded_q ? (GAP_W'(reach_i) - gap_i) >> COUNT_W == '0 : gap_i == '0));

  opening_reached :
  cover property (@(posedge clk_i) rst_ni && open_i && mode_i == WAIT && expected != '0);
  reopening_reached :
  cover property (@(posedge clk_i) rst_ni && open_i && closed_q && mode_i == ARMED);

`ifndef FORMAL
  // concurrent form
  CountRestarts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_i |-> count_d_i == expected);
  CloseArms :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_i |-> mode_d_i == ARMED && count_d_i == '0);
  ModeLegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_i inside {WAIT, ARMED, OPEN});
  CountInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loaded_q ? (GAP_W'(reach_i) - gap_i) >> COUNT_W == '0 : gap_i == '0);
`endif

endmodule
