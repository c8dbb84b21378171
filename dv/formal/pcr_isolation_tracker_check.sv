module pcr_isolation_tracker_check
  import pcr_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    valid_i,
    input logic                    first_i,
    input logic                    bypass_i,
    input logic signed [W_W-1:0]   init_offset_i,
    input logic        [FREQ_W-1:0] ref_now,
    input logic        [FREQ_W-1:0] ref_next_now,
    input logic        [FREQ_W-1:0] fold_ref,
    input logic        [FREQ_W-1:0] restart_rate,
    input logic                    tracking,
    input logic        [SLOT_W-1:0] slot_q,
    input logic        [SLOT_W-1:0] slot_new,
    input logic        [      31:0] since_q,
    input logic        [      31:0] since_new,
    input logic        [FREQ_W-1:0] base_new,
    input logic        [FREQ_W-1:0] base_next_new,
    input logic        [FREQ_W-1:0] base_rate_new,
    input logic        [FREQ_W-1:0] ref_q,
    input logic        [FREQ_W-1:0] ref_next_q,
    input logic                    valid10_q,
    input logic        [SLOT_W-1:0] slot10_q
);

  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned HISTORY_LAT = LAT_TRACK - 1;

  // restart values of a burst's first beat
  logic [FREQ_W-1:0] initial_ref;
  logic [FREQ_W-1:0] offset_ref;
  logic restart_clear;

  assign offset_ref = {init_offset_i, (FREQ_W - W_W)'(0)};
  assign initial_ref = bypass_i ? '0 : offset_ref;

  assign restart_clear = ref_now == initial_ref && ref_next_now == initial_ref
      && fold_ref == offset_ref && restart_rate == '0 && !tracking && since_new == 32'd1
      && base_new == initial_ref && base_next_new == initial_ref && base_rate_new == '0;

  // The history is read TRACK_LAG beats back, so the entry must belong to a beat of the
  // current burst and that beat must have written it. The checker marks each slot when a beat
  // takes it at the input, as of the current burst, and as pending until the history write of
  // its beat.
  logic [SLOTS-1:0] current_q;
  logic [SLOTS-1:0] pending_q;
  logic [SLOT_W-1:0] read_slot;
  logic [SLOT_W-1:0] read_next_slot;
  logic history_fresh;

  assign read_slot = slot_new - SLOT_W'(TRACK_LAG);
  assign read_next_slot = slot_new + 1'b1 - SLOT_W'(TRACK_LAG);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      pending_q <= '0;
    end else begin
      if (valid10_q) pending_q[slot10_q] <= 1'b0;
      if (valid_i) begin
        if (first_i) current_q <= '0;
        current_q[slot_q] <= 1'b1;
        pending_q[slot_q] <= 1'b1;
      end
    end
  end

  // until the history holds the beat TRACK_LAG back, the reference comes from the restart ramp
  logic ramp_check_q;
  logic ramp_next_check_q;
  logic [FREQ_W-1:0] ramp_expected_q;
  logic [FREQ_W-1:0] ramp_next_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_check_q      <= 1'b0;
      ramp_next_check_q <= 1'b0;
    end else begin
      ramp_check_q      <= valid_i && since_new < 32'(TRACK_LAG);
      ramp_next_check_q <= valid_i && since_new < 32'(TRACK_LAG - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    ramp_expected_q      <= base_new;
    ramp_next_expected_q <= base_next_new;
  end

  assign history_fresh =
      (since_new < 32'(TRACK_LAG) || (current_q[read_slot] && !pending_q[read_slot]))
      && (since_new < 32'(TRACK_LAG - 1)
          || (current_q[read_next_slot] && !pending_q[read_next_slot]));

  // Induction lemmas. The checker keeps its own line of the beats on their way to the history
  // write, which the tracker's line must match. Each beat on the line took its slot fewer beats
  // ago than the beats behind it, and at most as many beats ago as it has been clocks. The
  // pending slots are those of the line, and the slots behind the input up to the count since
  // the restart belong to the current burst.
  logic [HISTORY_LAT:1] line_valid_q;
  logic [HISTORY_LAT:1][SLOT_W-1:0] line_slot_q;
  logic line_lemma;
  logic history_lemma;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q <= {line_valid_q[HISTORY_LAT-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) line_slot_q <= {line_slot_q[HISTORY_LAT-1:1], slot_q};

  always_comb begin
    logic [SLOT_W-1:0] distance;
    logic [SLOT_W-1:0] nearer;
    logic [SLOTS-1:0] on_line;
    line_lemma = valid10_q == line_valid_q[HISTORY_LAT]
        && (!valid10_q || slot10_q == line_slot_q[HISTORY_LAT]);
    history_lemma = since_q <= 32'(TRACK_LAG);
    on_line = '0;
    nearer = '0;
    for (int stage = 1; stage <= HISTORY_LAT; stage++) begin
      distance = slot_q - line_slot_q[stage];
      if (line_valid_q[stage]) begin
        on_line[line_slot_q[stage]] = 1'b1;
        if (distance <= nearer || 32'(distance) > stage) history_lemma = 1'b0;
        nearer = distance;
      end
    end
    if (pending_q != on_line) history_lemma = 1'b0;
    for (int back = 1; back < TRACK_LAG; back++) begin
      if (32'(back) <= since_q && !current_q[slot_q-SLOT_W'(back)]) history_lemma = 1'b0;
    end
  end

  // formal form, one expression per clock
  tracker_restart_clear :
  assert property (@(posedge clk_i) !rst_ni || !(valid_i && first_i) || restart_clear);
  tracker_history_fresh :
  assert property (@(posedge clk_i) !rst_ni || !valid_i || history_fresh);
  tracker_ramp_reference :
  assert property (@(posedge clk_i) !rst_ni || !ramp_check_q || ref_q == ramp_expected_q);
  tracker_ramp_next_reference :
  assert property (@(posedge clk_i) !rst_ni || !ramp_next_check_q
                   || ref_next_q == ramp_next_expected_q);
  tracker_line_lemma :
  assert property (@(posedge clk_i) !rst_ni || line_lemma);
  tracker_history_lemma :
  assert property (@(posedge clk_i) !rst_ni || history_lemma);

  tracker_start_reached :
  cover property (@(posedge clk_i) rst_ni && valid_i && first_i);
  tracker_history_reached :
  cover property (@(posedge clk_i) rst_ni && valid_i && current_q != '1
                  && since_new >= 32'(TRACK_LAG));

`ifndef FORMAL
  // concurrent form
  TrackerRestartClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && first_i |-> restart_clear);
  TrackerRampReference :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && since_new < 32'(TRACK_LAG) |=> ref_q == $past(base_new));
  TrackerRampNextReference :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && since_new < 32'(TRACK_LAG - 1) |=> ref_next_q == $past(base_next_new));
  TrackerHistoryFresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> history_fresh);
`endif

endmodule
