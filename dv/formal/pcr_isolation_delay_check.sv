module pcr_isolation_delay_check #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic [WIDTH-1:0] data_i,
    input logic             watch_i,
    input logic             valid_o,
    input logic [WIDTH-1:0] data_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // The checker follows one beat at a time, which the watch input picks among the beats that
  // enter while it is free. Its own input leaves the line DEPTH clocks later, whatever was
  // in the line before it.
  logic [COUNT_W-1:0] count_q;
  logic [  WIDTH-1:0] kept_q;
  logic               free;

  assign free = count_q == '0 || count_q == COUNT_W'(DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (free) begin
      count_q <= valid_i && watch_i ? COUNT_W'(1) : '0;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (free && valid_i && watch_i) kept_q <= data_i;
  end

  // formal form, one expression per clock
  delay_beat_kept :
  assert property (@(posedge clk_i) !rst_ni || count_q != COUNT_W'(DEPTH)
                   || (valid_o && data_o == kept_q));

  delay_beat_reached :
  cover property (@(posedge clk_i) rst_ni && count_q == COUNT_W'(DEPTH) && kept_q != '0);

`ifndef FORMAL
  // concurrent form, with its own copy of the line since $past over many clocks is slow
  logic [DEPTH-1:0][WIDTH-1:0] sent_q;

  always_ff @(posedge clk_i) begin
    sent_q <= {sent_q[DEPTH-2:0], data_i};
  end

  DelayBeatKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i |-> ##DEPTH valid_o && data_o == sent_q[DEPTH-1]);
`endif

endmodule
