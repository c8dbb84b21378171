module pcr_apb_assume
  import pcr_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic                  pready_o
);

  // requester side of APB4, held only while out of reset at both edges
  logic                             live_q;
  logic                             setup_q;
  logic                             waiting_q;
  logic                             done_q;
  logic [APB_ADDR_W+APB_DATA_W+4:0] request_q;
  logic [APB_ADDR_W+APB_DATA_W+4:0] request;

  assign request = {pwrite_i, paddr_i, pwdata_i, pstrb_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= 1'b0;
      setup_q   <= 1'b0;
      waiting_q <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      live_q    <= 1'b1;
      setup_q   <= psel_i && !penable_i;
      waiting_q <= psel_i && penable_i && !pready_o;
      done_q    <= psel_i && penable_i && pready_o;
    end
  end

  always_ff @(posedge clk_i) request_q <= request;

  enable_needs_select :
  assume property (@(posedge clk_i) !rst_ni || !penable_i || psel_i);
  access_follows_setup :
  assume property (@(posedge clk_i) !rst_ni || !live_q || !setup_q || psel_i && penable_i);
  access_held :
  assume property (@(posedge clk_i)
      !rst_ni || !live_q || !(setup_q || waiting_q) || psel_i && penable_i && request == request_q);
  access_ends :
  assume property (@(posedge clk_i) !rst_ni || !live_q || !done_q || !penable_i);
  // the requester leaves reset idle, so an access phase always follows its own setup phase
  access_after_setup :
  assume property (@(posedge clk_i) !rst_ni || !penable_i || live_q && (setup_q || waiting_q));

endmodule
