`include "pcr_assert.svh"

module pcr_substitute #(
    parameter int unsigned LANES = 48,
    parameter int unsigned WIDTH = 10
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  logic [LANES-1:0][WIDTH-1:0] value_i,
    input  logic [LANES-1:0]            usable_i,
    output logic [LANES-1:0][WIDTH-1:0] value_o,
    output logic                        any_o
);

  // lowest usable lane at or above each lane, as a parallel suffix scan
  logic [LANES-1:0] found;
  logic [LANES-1:0][WIDTH-1:0] pick;

  always_comb begin
    logic [LANES-1:0] found_level;
    logic [LANES-1:0][WIDTH-1:0] pick_level;
    found = usable_i;
    pick  = value_i;
    for (int span = 1; span < LANES; span *= 2) begin
      found_level = found;
      pick_level  = pick;
      for (int lane = 0; lane + span < LANES; lane++) begin
        if (!found_level[lane]) begin
          found[lane] = found_level[lane+span];
          pick[lane]  = pick_level[lane+span];
        end
      end
    end
  end

  // lanes above the last usable lane wrap to the lowest usable lane of the beat
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      value_o[lane] = found[lane] ? pick[lane] : pick[0];
    end
  end

  assign any_o = found[0];

`ifndef SYNTHESIS
  logic [LANES-1:0][WIDTH-1:0] value_plain;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int source;
      source = -1;
      for (int other = LANES - 1; other > lane; other--) begin
        if (usable_i[other]) source = other;
      end
      if (usable_i[lane]) source = lane;
      if (source < 0) begin
        for (int other = LANES - 1; other >= 0; other--) begin
          if (usable_i[other]) source = other;
        end
      end
      value_plain[lane] = source < 0 ? value_o[lane] : value_i[source];
    end
  end
`endif

  `PCR_ASSERT(SubstituteExact, valid_i |-> value_o == value_plain)
  `PCR_ASSERT(AnyUsable, valid_i |-> any_o == (|usable_i))

endmodule
