module pcr_isolation_envelope_check
  import pcr_pkg::*;
#(
    parameter int unsigned STATE_W   = ENV_W + 7,
    parameter int unsigned INDEX_W   = 7,
    parameter int unsigned POINTER_W = 7,
    parameter int unsigned RETURN    = 60,
    parameter int unsigned DISCARD_W = 6
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  update_i,
    input logic                                  clear_i,
    input logic                                  burst_i,
    input logic                                  guard_i,
    input logic                                  qpsk_i,
    input logic                                  dd_valid_i,
    input logic [NUM_POL-1:0][SAMPLE_W-1:0]      blind,
    input logic [NUM_POL-1:0][SAMPLE_W-1:0]      refined,
    input logic [NUM_POL-1:0]                    clipped,
    input logic [NUM_POL-1:0]                    any_usable,
    input logic [NUM_POL-1:0][ STATE_W-1:0]      state_d,
    input logic [ INDEX_W-1:0]                   index_d,
    input logic                                  burst_d,
    input logic                                  load,
    input logic                                  fast,
    input logic                                  decided,
    input logic                                  lag_reached,
    input logic                                  push,
    input logic [POINTER_W-1:0]                  write_q,
    input logic [POINTER_W-1:0]                  read_q,
    input logic [POINTER_W-1:0]                  read_d,
    input logic [  POINTER_W:0]                  count_q,
    input logic [DISCARD_W-1:0]                  discard_q,
    input logic [ INDEX_W-1:0]                   index_q,
    input logic                                  next_lag_q
);

  localparam int unsigned SINCE_W = $clog2(RETURN + 1);

  // a clear starts the envelope from the beat's own sample, or from zero without one
  logic [NUM_POL-1:0][STATE_W-1:0] start_state;
  logic start_clear;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      logic [SAMPLE_W-1:0] sample;
      sample = qpsk_i || (burst_i && !clipped[pol]) ? blind[pol] : refined[pol];
      start_state[pol] = any_usable[pol] && !guard_i ? STATE_W'({sample, 4'b0000}) : '0;
    end
  end

  assign start_clear = state_d == start_state && index_d == INDEX_W'(1) && burst_d == burst_i
      && load && !fast && !decided && !lag_reached;

  // A decided sample returns RETURN clocks after the update of its beat, so one that returns
  // at least RETURN clocks after the latest clear belongs to the current burst. The checker
  // marks each queue entry with that and requires every popped head to carry the mark.
  logic [SINCE_W-1:0] since_q;
  logic [SINCE_W-1:0] since;
  logic [ENV_LAG-1:0] current_q;
  logic               head_current_q;
  logic               clear_now;

  assign clear_now = update_i && clear_i;
  assign since = clear_now ? '0 : since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q        <= SINCE_W'(RETURN);
      current_q      <= '0;
      head_current_q <= 1'b0;
    end else begin
      since_q <= since == SINCE_W'(RETURN) ? since : since + 1'b1;
      if (clear_now) current_q <= '0;
      else if (push) current_q[write_q] <= since == SINCE_W'(RETURN);
      head_current_q <= !clear_now && current_q[read_d];
    end
  end

  // Induction lemmas. The checker counts the updates since the clear whose samples have not
  // returned, from its own line of the updates, which the proof harness also uses for its
  // assumption. The discard count follows the clocks since the clear, the queue and the
  // samples on their way hold the updates since the clear until the index reaches ENV_LAG, the
  // queue occupies count_q entries from the read pointer, each of them marked, and the head
  // register is marked whenever two entries wait.
  localparam int unsigned FLIGHT_W = $clog2(RETURN + 2);

  logic [RETURN:1] update_line_q;
  logic [FLIGHT_W-1:0] flight_q;
  logic [FLIGHT_W-1:0] flight_d;
  logic [FLIGHT_W-1:0] flight_line;
  logic returned;
  logic queue_lemma;

  assign returned = dd_valid_i && since == SINCE_W'(RETURN);
  assign flight_d = (clear_now ? '0 : flight_q) + FLIGHT_W'(update_i) - FLIGHT_W'(returned);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_line_q <= '0;
      flight_q      <= '0;
    end else begin
      update_line_q <= {update_line_q[RETURN-1:1], update_i};
      flight_q      <= flight_d;
    end
  end

  always_comb begin
    logic [POINTER_W:0] entry;
    flight_line = '0;
    for (int back = 1; back <= RETURN; back++) begin
      if (32'(back) <= 32'(since_q) && update_line_q[back]) flight_line = flight_line + 1'b1;
    end
    queue_lemma = since_q != '0 && since_q <= SINCE_W'(RETURN)
        && 32'(discard_q) == (since_q == SINCE_W'(RETURN) ? 0 : RETURN - 32'(since_q))
        && flight_q == flight_line
        && 32'(count_q) + 32'(flight_q) == 32'(index_q) && index_q <= INDEX_W'(ENV_LAG)
        && next_lag_q == (index_q == INDEX_W'(ENV_LAG))
        && 32'(write_q) == (32'(read_q) + 32'(count_q)) % ENV_LAG
        && write_q < POINTER_W'(ENV_LAG) && read_q < POINTER_W'(ENV_LAG)
        && (count_q < 2 || head_current_q);
    for (int offset = 0; offset < ENV_LAG; offset++) begin
      entry = (POINTER_W + 1)'(read_q) + (POINTER_W + 1)'(offset);
      if (entry >= (POINTER_W + 1)'(ENV_LAG)) entry = entry - (POINTER_W + 1)'(ENV_LAG);
      if (offset < int'(count_q) && !current_q[POINTER_W'(entry)]) queue_lemma = 1'b0;
    end
  end

  // formal form, one expression per clock
  envelope_start_clear :
  assert property (@(posedge clk_i) !rst_ni || !(update_i && clear_i) || start_clear);
  envelope_head_current :
  assert property (@(posedge clk_i) !rst_ni || !(update_i && decided && lag_reached)
                   || head_current_q);

  envelope_queue_lemma :
  assert property (@(posedge clk_i) !rst_ni || queue_lemma);

  envelope_start_reached :
  cover property (@(posedge clk_i) rst_ni && update_i && clear_i && any_usable != '0);
  envelope_head_reached :
  cover property (@(posedge clk_i) rst_ni && update_i && decided && lag_reached
                  && head_current_q);

`ifndef FORMAL
  // concurrent form
  EnvelopeStartClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_i && clear_i |-> start_clear);
  EnvelopeHeadCurrent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update_i && decided && lag_reached |-> head_current_q);
  // the return time that the mark relies on
  EnvelopeReturn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_i |-> ##RETURN dd_valid_i);
`endif

endmodule
