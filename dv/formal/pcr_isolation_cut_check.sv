module pcr_isolation_cut_check (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic cut_i
);

  // a cut acts in an empty slot behind the last beat of its run. A cut in the same slot as a
  // beat would be older than that beat, and could end a burst that started after it.

  // formal form, one expression per clock
  cut_behind_beats :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && cut_i));

  cut_reached :
  cover property (@(posedge clk_i) rst_ni && cut_i);

`ifndef FORMAL
  // concurrent form
  CutBehindBeats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_i |-> !valid_i);
`endif

endmodule
