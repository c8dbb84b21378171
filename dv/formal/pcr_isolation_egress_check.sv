module pcr_isolation_egress_check #(
    parameter int unsigned INDEX_W = 17
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               valid_i,
    input logic               first_i,
    input logic               sync_i,
    input logic               gate_close_i,
    input logic               nosync_i,
    input logic               cut_i,
    input logic [        1:0] mode_i,
    input logic [        1:0] mode_q_i,
    input logic [INDEX_W-1:0] base_i
);

  // encodings of the egress states
  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] SEARCH = 2'd1;
  localparam logic [1:0] PAYLOAD = 2'd2;

  // the payload count, lock index and marker are left over from the last burst and are not
  // cleared at a start. The checker marks them fresh when a sync of this burst loads them, and
  // every read must find them fresh.
  logic loads_payload;
  logic reads_payload;
  logic fresh_q;

  assign loads_payload = valid_i && mode_i == SEARCH && sync_i && !gate_close_i && !nosync_i;
  assign reads_payload = (valid_i && mode_i == PAYLOAD) || (!valid_i && cut_i && mode_q_i == PAYLOAD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fresh_q <= 1'b0;
    else if (loads_payload) fresh_q <= 1'b1;
    else if (valid_i && first_i) fresh_q <= 1'b0;
  end

  // formal form, one expression per clock
  start_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && first_i)
      || mode_i == SEARCH && base_i == '0);
  payload_fresh :
  assert property (@(posedge clk_i) !rst_ni || !reads_payload || fresh_q);

  start_reached :
  cover property (@(posedge clk_i) rst_ni && valid_i && first_i && mode_q_i == PAYLOAD);
  payload_read :
  cover property (@(posedge clk_i) rst_ni && reads_payload && fresh_q);

`ifndef FORMAL
  // concurrent form
  StartClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && first_i |-> mode_i == SEARCH && base_i == '0);
  PayloadFresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_payload |-> fresh_q);
`endif

endmodule
