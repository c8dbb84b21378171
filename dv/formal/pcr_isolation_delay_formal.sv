module pcr_isolation_delay_formal
  import pcr_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = LAT_DELAY
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic [WIDTH-1:0] data_i,
    input logic             watch_i
);

  logic             valid;
  logic [WIDTH-1:0] data;

  pcr_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  pcr_delay #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (data_i),
      .valid_o(valid),
      .data_o (data)
  );

  // induction lemma of the memory build: the slot counter stays within the entries
  if (WIDTH * (DEPTH - 1) > 4096) begin : g_memory
    slot_lemma :
    assert property (@(posedge clk_i) !rst_ni || u_delay.g_mem.slot_q < DEPTH - 1);
  end

  // the solver picks the followed beat, so the proof holds for every beat
  pcr_isolation_delay_check #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (data_i),
      .watch_i(watch_i),
      .valid_o(valid),
      .data_o (data)
  );

endmodule
