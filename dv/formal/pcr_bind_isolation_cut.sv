`default_nettype none

bind pcr_egress pcr_isolation_cut_check u_cut_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .cut_i  (g_burst.cut)
);

`default_nettype wire
