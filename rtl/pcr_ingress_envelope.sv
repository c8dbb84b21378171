`include "pcr_assert.svh"

module pcr_ingress_envelope
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter bit          BURST = 1'b0,
    parameter int unsigned EST_W = 10
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        valid_i,
    input  logic [NUM_POL-1:0][   LANES-1:0][EST_W-1:0] estimate_i,
    input  logic [NUM_POL-1:0][   LANES-1:0]            usable_i,
    input  logic [NUM_POL-1:0][   LANES-1:0]            sat_i,
    input  logic                                        update_i,
    input  logic                                        clear_i,
    input  logic                                        burst_i,
    input  logic                                        guard_i,
    input  logic                                        qpsk_i,
    input  logic                                        dd_valid_i,
    input  logic [NUM_POL-1:0][SAMPLE_W-1:0]            dd_sample_i,
    input  logic [NUM_POL-1:0]                          dd_present_i,
    output logic [NUM_POL-1:0][   ENV_W-1:0]            env_o
);

  localparam int unsigned LAST = LAT_INGRESS + LAT_SIDEBAND;
  localparam int unsigned STATE_W = ENV_W + 7;
  localparam int unsigned SLOW_W = STATE_W + 5;
  localparam int unsigned FAST_W = STATE_W + 2;
  // last beat of the fast gain, counted from the clear; a burst runs it only inside its preamble
  localparam int unsigned FAST_LAST_RUN = 5;
  localparam int unsigned FAST_LAST_BURST = 3;
  localparam int unsigned INDEX_W = $clog2(ENV_LAG + 1);
  localparam int unsigned ENTRY_W = SAMPLE_W + 1;
  localparam int unsigned QUEUE_W = NUM_POL * ENTRY_W;
  localparam int unsigned POINTER_W = $clog2(ENV_LAG);
  localparam int unsigned RETURN = LAT_CORDIC + (BURST ? LAT_DELAY : 0) + LAT_CFO + LAT_MSDD
      + LAT_SLICE + LAT_AMP + 1 - LAT_SIDEBAND;
  localparam int unsigned DISCARD_W = $clog2(RETURN);

  // the pop reads one entry ahead, so a sample must land two clocks before its beat updates
  localparam int unsigned LOOP = RETURN + 2;

  if (ENV_LAG < LOOP) begin : g_bad_lag
    $error("ENV_LAG %0d is shorter than the decision loop of %0d clocks", ENV_LAG, LOOP);
  end

  // blind and refined samples of the beat, in step with the update
  logic sample_valid;
  logic [NUM_POL-1:0][SAMPLE_W-1:0] blind;
  logic [NUM_POL-1:0][SAMPLE_W-1:0] refined;
  logic [NUM_POL-1:0] clipped;
  logic [NUM_POL-1:0] any_usable;

  pcr_ingress_sample #(
      .LANES(LANES),
      .EST_W(EST_W),
      .LAST (LAST)
  ) u_sample (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .estimate_i(estimate_i),
      .usable_i  (usable_i),
      .sat_i     (sat_i),
      .valid_o   (sample_valid),
      .blind_o   (blind),
      .refined_o (refined),
      .clipped_o (clipped),
      .any_o     (any_usable)
  );

  // beat index from the clear, and the mode of the beat in the last stage; the mode and the
  // modulation of the next beat are registered with each update, since only a clear can change
  // them and the sample select sits in front of the update adders
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] index_d;
  logic burst_q;
  logic burst_d;
  logic qpsk_q;
  logic next_load_q;
  logic next_fast_q;
  logic next_decided_q;
  logic next_lag_q;
  logic next_fast;
  logic lag_reached;
  logic load;
  logic fast;
  logic decided;
  logic pop;

  assign lag_reached = !clear_i && next_lag_q;
  assign load = clear_i || next_load_q;
  assign fast = !clear_i && next_fast_q;
  assign decided = !clear_i && next_decided_q;
  assign pop = update_i && lag_reached;

  assign index_d = clear_i ? INDEX_W'(1) : lag_reached ? index_q : index_q + 1'b1;
  assign burst_d = clear_i ? burst_i : burst_q;
  assign next_fast = index_d <= INDEX_W'(burst_d ? FAST_LAST_BURST : FAST_LAST_RUN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      burst_q <= 1'b0;
      qpsk_q <= 1'b0;
      next_load_q <= 1'b1;
      next_fast_q <= 1'b0;
      next_decided_q <= 1'b0;
      next_lag_q <= 1'b0;
    end else if (update_i) begin
      index_q <= index_d;
      burst_q <= burst_d;
      qpsk_q <= qpsk_i;
      next_load_q <= burst_d && index_d == INDEX_W'(1);
      next_fast_q <= !(burst_d && index_d == INDEX_W'(1)) && next_fast;
      next_decided_q <= !next_fast && !qpsk_i;
      next_lag_q <= index_d == INDEX_W'(ENV_LAG);
    end
  end

  // returned samples wait here until the beat ENV_LAG valid beats after their own; samples
  // that return within RETURN clocks of a clear belong to beats before it and are dropped
  logic [DISCARD_W-1:0] discard_q;
  logic [POINTER_W-1:0] write_q;
  logic [POINTER_W-1:0] read_q;
  logic [POINTER_W-1:0] write_d;
  logic [POINTER_W-1:0] read_d;
  logic [POINTER_W:0] count_q;
  logic clear_now;
  logic push;
  logic [QUEUE_W-1:0] entry;
  logic [QUEUE_W-1:0] head;

  function automatic logic [POINTER_W-1:0] next_pointer(input logic [POINTER_W-1:0] pointer);
    return pointer == POINTER_W'(ENV_LAG - 1) ? '0 : pointer + 1'b1;
  endfunction

  assign clear_now = update_i && clear_i;
  assign push = dd_valid_i && discard_q == '0 && !clear_now;
  assign write_d = clear_now ? '0 : push ? next_pointer(write_q) : write_q;
  assign read_d = clear_now ? '0 : pop ? next_pointer(read_q) : read_q;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      entry[ENTRY_W*pol+:ENTRY_W] = {dd_present_i[pol], dd_sample_i[pol]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
      write_q <= '0;
      read_q <= '0;
      count_q <= '0;
    end else begin
      if (clear_now) discard_q <= DISCARD_W'(RETURN - 1);
      else if (discard_q != '0) discard_q <= discard_q - 1'b1;
      write_q <= write_d;
      read_q  <= read_d;
      if (clear_now) count_q <= '0;
      else count_q <= count_q + (POINTER_W + 1)'(push) - (POINTER_W + 1)'(pop);
    end
  end

  // the read address runs one pop ahead, so the head is registered before its beat arrives
  pcr_mem #(
      .WIDTH(QUEUE_W),
      .DEPTH(ENV_LAG)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (push),
      .write_addr_i(write_q),
      .write_data_i(entry),
      .read_i      (1'b1),
      .read_addr_i (read_d),
      .read_data_o (head)
  );

  // the adders that close the envelope loop, written as a parallel prefix with carry-in 1,
  // because synthesis built ripple chains there
  function automatic logic [SLOW_W-1:0] prefix_sum(input logic [SLOW_W-1:0] left,
                                                   input logic [SLOW_W-1:0] right);
    logic [SLOW_W-1:0] carry_generate;
    logic [SLOW_W-1:0] carry_propagate;
    carry_generate = left & right;
    carry_propagate = left ^ right;
    carry_generate[0] = carry_generate[0] || carry_propagate[0];
    for (int span = 1; span < SLOW_W; span *= 2) begin
      for (int position = SLOW_W - 1; position >= span; position--) begin
        carry_generate[position] = carry_generate[position] ||
            (carry_propagate[position] && carry_generate[position-span]);
        carry_propagate[position] = carry_propagate[position] && carry_propagate[position-span];
      end
    end
    return (left ^ right) ^ {carry_generate[SLOW_W-2:0], 1'b1};
  endfunction

  // last stage: E(n) = E + ((U - E) >>> g) written as (U + (2^g - 1)*E) >> g
  logic [NUM_POL-1:0][STATE_W-1:0] state_q;
  logic [NUM_POL-1:0][STATE_W-1:0] state_d;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_update
    logic [SAMPLE_W-1:0] beat_sample;
    logic [SAMPLE_W-1:0] load_sample;
    logic [SAMPLE_W-1:0] sample;
    logic present;
    logic [STATE_W-1:0] target;
    logic [STATE_W-1:0] blind_target;
    logic [STATE_W-1:0] state;
    logic [1:0][SLOW_W-1:0] slow_rows;
    logic [1:0][FAST_W-1:0] fast_rows;
    logic [SLOW_W-1:0] slow_sum;
    logic [FAST_W-1:0] fast_sum;

    // A burst keeps the plain mean unless a symbol of the beat clipped, since part A's ring mix
    // is known. The sums take the sample of a beat without a clear, so the clear from the gate
    // only selects the load at the end. The head is unwritten memory until ENV_LAG beats have
    // passed.
    assign beat_sample = qpsk_q || (burst_q && !clipped[pol]) ? blind[pol] : refined[pol];
    assign load_sample = qpsk_i || (burst_d && !clipped[pol]) ? blind[pol] : refined[pol];
    assign sample = !next_decided_q ? beat_sample : next_lag_q ? head[ENTRY_W*pol+:SAMPLE_W] : '0;
    assign present = decided ? lag_reached && head[ENTRY_W*pol+SAMPLE_W] :
        any_usable[pol] && !guard_i;
    assign target = {sample, 4'b0000};
    assign blind_target = {load_sample, 4'b0000};
    assign state = state_q[pol];

    pcr_ingress_compress #(
        .OPERANDS(3),
        .WIDTH   (SLOW_W)
    ) u_slow (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (update_i),
        .operand_i({SLOW_W'(target), SLOW_W'(state) << 5, ~SLOW_W'(state)}),
        .row_o    (slow_rows)
    );

    pcr_ingress_compress #(
        .OPERANDS(3),
        .WIDTH   (FAST_W)
    ) u_fast (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (update_i),
        .operand_i({FAST_W'(target), FAST_W'(state) << 2, ~FAST_W'(state)}),
        .row_o    (fast_rows)
    );

    assign slow_sum = prefix_sum(slow_rows[0], slow_rows[1]);
    assign fast_sum = FAST_W'(prefix_sum(SLOW_W'(fast_rows[0]), SLOW_W'(fast_rows[1])));

    `PCR_ASSERT(SumsExact,
                update_i |-> slow_sum == SLOW_W'(slow_rows[0] + slow_rows[1] + 1'b1) && fast_sum == FAST_W'(fast_rows[0] + fast_rows[1] + 1'b1))

    always_comb begin
      if (!present) state_d[pol] = load ? '0 : state;
      else if (load) state_d[pol] = blind_target;
      else if (fast) state_d[pol] = STATE_W'(fast_sum >> 2);
      else state_d[pol] = STATE_W'(slow_sum >> 5);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= '0;
    else if (update_i) state_q <= state_d;
  end

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) env_o[pol] = state_q[pol][STATE_W-1-:ENV_W];
  end

  // assertions
`ifndef SYNTHESIS
  logic [NUM_POL-1:0][STATE_W-1:0] state_plain;
  logic [RETURN-1:0] update_shadow_q;
  logic [QUEUE_W-1:0] head_expected;
  logic [QUEUE_W-1:0] queue_shadow[$];

  // the update as the algorithm chapter writes it
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      logic signed [STATE_W+1:0] target;
      logic signed [STATE_W+1:0] state;
      logic present;
      logic [SAMPLE_W-1:0] chosen;
      chosen = refined[pol];
      if (qpsk_i || (burst_d && !clipped[pol])) chosen = blind[pol];
      if (decided) chosen = lag_reached ? head[ENTRY_W*pol+:SAMPLE_W] : '0;
      target  = (STATE_W + 2)'(chosen) <<< 4;
      state   = (STATE_W + 2)'(state_q[pol]);
      present = decided ? lag_reached && head[ENTRY_W*pol+SAMPLE_W] : any_usable[pol];
      if (guard_i) present = 1'b0;
      if (!present) state_plain[pol] = load ? '0 : STATE_W'(state);
      else if (load) state_plain[pol] = STATE_W'(target);
      else if (fast) state_plain[pol] = STATE_W'(state + ((target - state) >>> 2));
      else state_plain[pol] = STATE_W'(state + ((target - state) >>> 5));
    end
  end

  // a sample must return exactly RETURN clocks after the update of its beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) update_shadow_q <= '0;
    else update_shadow_q <= {update_shadow_q[RETURN-2:0], update_i};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_shadow.delete();
    end else begin
      if (clear_now) queue_shadow.delete();
      else if (pop && queue_shadow.size() != 0) void'(queue_shadow.pop_front());
      if (push) queue_shadow.push_back(entry);
    end
  end

  always_comb begin
    head_expected = '0;
    if (queue_shadow.size() != 0) head_expected = queue_shadow[0];
  end

`endif

  `PCR_ASSERT(GuardOnBurstLoad, update_i && guard_i |-> clear_i && burst_i)
  `PCR_ASSERT(UpdateExact, update_i |-> state_d == state_plain)
  `PCR_ASSERT(
      ModeOfIndex,
      update_i && !clear_i |-> load == (burst_q && index_q == INDEX_W'(1)) && fast == (!load && index_q <= INDEX_W'(burst_q ? FAST_LAST_BURST : FAST_LAST_RUN)) && lag_reached == (index_q == INDEX_W'(ENV_LAG)) && decided == (!load && !fast && !qpsk_i))
  `PCR_ASSERT(ModulationHeld, update_i && !load |-> qpsk_i == qpsk_q)
  `PCR_ASSERT(StageOrder, update_i == sample_valid)
  `PCR_ASSERT(SampleReturn, dd_valid_i == update_shadow_q[RETURN-1])
  `PCR_ASSERT(PopHasSample, pop |-> count_q != '0 && head == head_expected)
  `PCR_ASSERT(QueueBounded, count_q <= (POINTER_W + 1)'(ENV_LAG))
  `PCR_ASSERT(StateOnUpdate, !update_i |=> $stable(state_q) && $stable(index_q))
  `PCR_ASSERT(DiscardAfterClear, clear_now |=> discard_q == DISCARD_W'(RETURN - 1))
  `PCR_ASSERT_KNOWN(ControlKnown, {index_q, burst_q, qpsk_q, discard_q, write_q, read_q, count_q})

endmodule
