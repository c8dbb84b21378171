`include "pcr_assert.svh"

module pcr_pream_detect
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       valid_i,
    input  logic [NUM_POL-1:0][LANES-1:0]              zero_i,
    input  logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_i,
    input  logic                                       first_i,
    input  logic [        7:0]                         threshold_i,
    input  logic                                       rate_seed_i,
    input  logic [        7:0]                         sync_th_i,
    input  logic [       15:0]                         timeout_i,
    output logic                                       valid_o,
    output logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi_o,
    output logic                                       first_o,
    output logic                                       found_o,
    output logic [        5:0]                         lane_o,
    output logic [PHASE_W-1:0]                         base_o,
    output logic                                       rate_seed_o,
    output logic [        7:0]                         sync_th_o,
    output logic [       15:0]                         timeout_o
);

  localparam int unsigned WINDOW = 64;
  localparam int unsigned TAIL = WINDOW - 1;
  localparam int unsigned COUNT_W = $clog2(NUM_POL * WINDOW + 1) - 1;
  localparam int unsigned LIMIT_W = 10;
  localparam int unsigned STEP_LIMIT_BIT = 7;

  // stage 1: agreement of neighbouring steps
  logic [NUM_POL-1:0][PHASE_W-1:0] last_dphi_q;
  logic [NUM_POL-1:0]              last_zero_q;
  logic [NUM_POL-1:0]              last_usable_q;
  logic [NUM_POL-1:0][  LANES-1:0] usable;
  logic [NUM_POL-1:0][  LANES-1:0] agree;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      usable[pol][0] = !zero_i[pol][0] && !first_i && !last_zero_q[pol];
      for (int lane = 1; lane < LANES; lane++) begin
        usable[pol][lane] = !zero_i[pol][lane] && !zero_i[pol][lane-1];
      end
    end
  end

  // z(k) - z(k-1) equals dphi(k) - dphi(k-1), and |change| < 128 excludes -128
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic               usable_before;
        logic [PHASE_W-1:0] change;

        if (lane == 0) begin
          usable_before = !first_i && last_usable_q[pol];
          change = dphi_i[pol][0] - last_dphi_q[pol];
        end else begin
          usable_before = usable[pol][lane-1];
          change = dphi_i[pol][lane] - dphi_i[pol][lane-1];
        end

        agree[pol][lane] = usable[pol][lane] && usable_before
            && (change[PHASE_W-1:STEP_LIMIT_BIT] == '0
                || (change[PHASE_W-1:STEP_LIMIT_BIT] == '1 && change[STEP_LIMIT_BIT-1:0] != '0));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_dphi_q   <= '0;
      last_zero_q   <= '1;
      last_usable_q <= '0;
    end else if (valid_i) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        last_dphi_q[pol]   <= dphi_i[pol][LANES-1];
        last_zero_q[pol]   <= zero_i[pol][LANES-1];
        last_usable_q[pol] <= usable[pol][LANES-1];
      end
    end
  end

  logic                                       valid1_q;
  logic                                       first1_q;
  logic [NUM_POL-1:0][LANES-1:0]              agree1_q;
  logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0] dphi1_q;
  logic [        7:0]                         threshold1_q;
  logic                                       rate_seed1_q;
  logic [        7:0]                         sync_th1_q;
  logic [       15:0]                         timeout1_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      rate_seed1_q <= rate_seed_i;
      sync_th1_q   <= sync_th_i;
      timeout1_q   <= timeout_i;
      first1_q     <= first_i;
      agree1_q     <= agree;
      dphi1_q      <= dphi_i;
      threshold1_q <= threshold_i;
    end
  end

  // stage 2: agreements up to each lane, and the threshold less the window part in older beats
  logic [LANES-1:0][COUNT_W-1:0] count;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_count
    logic [1:0][COUNT_W-1:0] partial;

    pcr_pream_popcount #(
        .BITS (NUM_POL * (lane + 1)),
        .WIDTH(COUNT_W)
    ) u_count_tree (
        .bits_i   ({agree1_q[1][lane:0], agree1_q[0][lane:0]}),
        .partial_o(partial)
    );

    assign count[lane] = partial[0] + partial[1];
  end

  // tail[c] counts the agreements of the last c symbols before the beat
  logic [LANES-1:0][COUNT_W-1:0] count2_q;
  logic [TAIL:1][COUNT_W-1:0] tail_q;
  logic [TAIL:1][COUNT_W-1:0] tail;
  logic [LANES-1:0][LIMIT_W-1:0] limit;

  always_comb begin
    for (int back = 1; back <= TAIL; back++) begin
      if (first1_q) tail[back] = '0;
      else if (back < LANES) tail[back] = count2_q[LANES-1] - count2_q[LANES-1-back];
      else if (back == LANES) tail[back] = count2_q[LANES-1];
      else tail[back] = count2_q[LANES-1] + tail_q[back-LANES];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < TAIL) limit[lane] = LIMIT_W'(threshold1_q) - LIMIT_W'(tail[TAIL-lane]);
      else limit[lane] = LIMIT_W'(threshold1_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count2_q <= '0;
      tail_q   <= '0;
    end else if (valid1_q) begin
      count2_q <= count;
      tail_q   <= tail;
    end
  end

  logic                                         valid2_q;
  logic                                         first2_q;
  logic [  LANES-1:0][LIMIT_W-1:0]              limit2_q;
  logic [NUM_POL-1:0][  LANES-1:0][PHASE_W-1:0] dphi2_q;
  logic                                         rate_seed2_q;
  logic [        7:0]                           sync_th2_q;
  logic [       15:0]                           timeout2_q;

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      rate_seed2_q <= rate_seed1_q;
      sync_th2_q <= sync_th1_q;
      timeout2_q <= timeout1_q;
      first2_q <= first1_q;
      limit2_q <= limit;
      dphi2_q <= dphi1_q;
    end
  end

  // stage 3: first lane whose window reaches the threshold
  logic [LANES-1:0] hit;
  logic [LANES-1:0] earliest;
  logic             search_q;
  logic             search_now;
  logic             found;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      hit[lane] = $signed(LIMIT_W'(count2_q[lane])) >= $signed(limit2_q[lane]);
      earliest[lane] = hit[lane] && !seen;
      seen = seen || hit[lane];
    end
  end

  assign search_now = first2_q || search_q;
  assign found = search_now && (|hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_q <= 1'b0;
    end else if (valid2_q) begin
      search_q <= search_now && !(|hit);
    end
  end

  logic [        5:0] found_lane;
  logic [PHASE_W-1:0] found_base;

  always_comb begin
    found_lane = '0;
    found_base = '0;
    for (int index = 0; index < LANES; index++) begin
      found_lane = found_lane | ({6{earliest[index]}} & 6'(index));
      found_base = found_base | ({PHASE_W{earliest[index]}} & dphi2_q[0][index]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      first_o <= first2_q;
      found_o <= found;
      lane_o <= found_lane;
      base_o <= found_base;
      dphi_o <= dphi2_q;
      rate_seed_o <= rate_seed2_q;
      sync_th_o <= sync_th2_q;
      timeout_o <= timeout2_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid_o  <= 1'b0;
    end else begin
      valid1_q <= valid_i;
      valid2_q <= valid1_q;
      valid_o  <= valid2_q;
    end
  end

  // checks
  `PCR_ASSERT_KNOWN(valid_known_a, {valid_i, valid1_q, valid2_q, valid_o})
  `PCR_ASSERT_KNOWN(state_known_a, {search_q, last_zero_q, last_usable_q})
  `PCR_ASSERT(input_known_a, valid_i |-> !$isunknown({zero_i, dphi_i, first_i, threshold_i,
                                                      rate_seed_i, sync_th_i, timeout_i}))
  `PCR_ASSERT(window_range_a, valid2_q |-> count2_q[LANES-1] <= COUNT_W'(NUM_POL * LANES))
  `PCR_ASSERT(found_once_a, valid2_q && found |=> !search_q)
  `PCR_ASSERT(search_hold_a, !valid2_q |=> $stable(search_q))
  `PCR_ASSERT(window_hold_a, !valid1_q |=> $stable({count2_q, tail_q}))

endmodule
