`include "pcr_assert.svh"

module pcr_delay #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [WIDTH-1:0] data_i,
    output logic             valid_o,
    output logic [WIDTH-1:0] data_o
);

  localparam int unsigned ENTRIES = DEPTH - 1;
  localparam int unsigned MEM_LIMIT = 4096;

  if (DEPTH < 2) begin : g_depth_check
    $error("pcr_delay needs DEPTH >= 2");
  end

  // valid bits, counted in clocks
  logic [DEPTH:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-1:1], valid_i};
    end
  end

  assign valid_o = valid_q[DEPTH];

  if (WIDTH * ENTRIES > MEM_LIMIT) begin : g_mem
    localparam int unsigned ADDR_W = ENTRIES > 1 ? $clog2(ENTRIES) : 1;

    logic [ADDR_W-1:0] slot_q;

    // The read and the write of a clock share one slot. The wrapper returns the old word
    // then, which is the beat written DEPTH - 1 clocks before, so the buffer needs one entry less.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_q <= '0;
      end else begin
        slot_q <= slot_q == ADDR_W'(ENTRIES - 1) ? '0 : slot_q + 1'b1;
      end
    end

    pcr_mem #(
        .WIDTH(WIDTH),
        .DEPTH(ENTRIES)
    ) u_line (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .write_i     (valid_i),
        .write_addr_i(slot_q),
        .write_data_i(data_i),
        .read_i      (valid_q[DEPTH-1]),
        .read_addr_i (slot_q),
        .read_data_o (data_o)
    );
  end else begin : g_flops
    logic [DEPTH:1][WIDTH-1:0] data_q;

    always_ff @(posedge clk_i) begin
      if (valid_i) data_q[1] <= data_i;
      for (int stage = 2; stage <= DEPTH; stage++) begin
        if (valid_q[stage-1]) data_q[stage] <= data_q[stage-1];
      end
    end

    assign data_o = data_q[DEPTH];
  end

  // checks
  `PCR_ASSERT_KNOWN(valid_known_a, {valid_i, valid_q})
  `PCR_ASSERT(valid_kept_a, valid_i |-> ##(DEPTH) valid_o)
  `PCR_ASSERT(bubble_kept_a, !valid_i |-> ##(DEPTH) !valid_o)
`ifndef SYNTHESIS
  logic [DEPTH:1][WIDTH-1:0] shadow_q;

  always_ff @(posedge clk_i) shadow_q <= {shadow_q[DEPTH-1:1], data_i};

  `PCR_ASSERT(beat_kept_a, valid_o |-> data_o == shadow_q[DEPTH])
`endif

endmodule
