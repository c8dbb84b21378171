module pcr_latency_check
  import pcr_pkg::*;
#(
    parameter bit BURST = 1'b0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  s_tvalid_i,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic                  pready_o,
    input logic                  egress_valid_i,
    input logic                  m_tvalid_o,
    input logic                  report_valid_i
);

  localparam int unsigned LATENCY = BURST ? LATENCY_BURST : LATENCY_CONT;
  localparam int unsigned DRAIN = LATENCY + 2;
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 1);

  // CTRL.ENABLE as written over APB
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) enable_q <= 1'b0;
    else if (psel_i && penable_i && pready_o && pwrite_i && paddr_i == ADDR_CTRL && pstrb_i[0])
      enable_q <= pwdata_i[CTRL_ENABLE_BIT];
  end

  // run state of the interface chapter: a disable drains for LATENCY + 2 clocks
  logic               active_q;
  logic [DRAIN_W-1:0] drain_q;
  logic               drain_start;
  logic               draining;
  logic               accepted;

  assign drain_start = active_q && !enable_q;
  assign draining = drain_start || drain_q != '0;
  assign accepted = s_tvalid_i && enable_q && !draining;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      drain_q  <= '0;
    end else begin
      active_q <= enable_q && !draining;
      if (drain_start) drain_q <= DRAIN_W'(DRAIN - 1);
      else if (drain_q != '0) drain_q <= drain_q - 1'b1;
    end
  end

  logic [LATENCY-1:0] accepted_q;
  logic [LATENCY-1:0] cut_q;
  logic               slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      cut_q <= '0;
    end else begin
      accepted_q <= {accepted_q[LATENCY-2:0], accepted};
      cut_q <= {cut_q[LATENCY-2:0], BURST && drain_start};
    end
  end

  // a burst cut by a disable closes in the slot after the run's last beat
  assign slot = accepted_q[LATENCY-1] || cut_q[LATENCY-1];

  // formal form, one expression per clock
  egress_in_step :
  assert property (@(posedge clk_i) !rst_ni || egress_valid_i == accepted_q[LATENCY-2]);
  output_in_step :
  assert property (@(posedge clk_i)
      !rst_ni || (BURST ? !m_tvalid_o || slot : m_tvalid_o == accepted_q[LATENCY-1]));
  report_in_step :
  assert property (@(posedge clk_i) !rst_ni || !report_valid_i || slot);

  // a beat leaves during the drain, and a new run starts after it
  logic drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drained_q <= 1'b0;
    else if (drain_start) drained_q <= 1'b1;
  end

  leaves_in_drain :
  cover property (@(posedge clk_i) rst_ni && draining && accepted_q[LATENCY-1]);
  rerun_reached :
  cover property (@(posedge clk_i) rst_ni && drained_q && accepted && !active_q);

`ifndef FORMAL
  // concurrent form
  EgressInStep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accepted |-> ##(LATENCY - 1) egress_valid_i);
  NoEgressUnaccepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !accepted |-> ##(LATENCY - 1) !egress_valid_i);
  OutputInStep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_tvalid_o || report_valid_i |-> slot);
  if (!BURST) begin : g_every_beat
    EveryBeatLeaves :
    assert property (@(posedge clk_i) disable iff (!rst_ni) accepted |-> ##LATENCY m_tvalid_o);
  end
`endif

endmodule
