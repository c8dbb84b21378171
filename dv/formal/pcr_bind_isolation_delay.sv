`default_nettype none

bind pcr_delay pcr_isolation_delay_check #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_isolation_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .data_i (data_i),
    .watch_i(1'b1),
    .valid_o(valid_o),
    .data_o (data_o)
);

`default_nettype wire
