module pcr_isolation_seed_event_check
  import pcr_pkg::*;
#(
    parameter int unsigned LATENCY = 10
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            in_valid_i,
    input logic            in_first_i,
    input logic            in_close_i,
    input logic [     5:0] in_close_lane_i,
    input logic            cut_i,
    input logic            valid_i,
    input logic            first_i,
    input logic            stop_i,
    input logic            stopped_before_i,
    input burst_sb_t       event_i
);

  // stops of the burst up to and with this beat, kept apart from the design
  logic stop_burst_q;
  logic stop_before;

  assign stop_before = !first_i && stop_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stop_burst_q <= 1'b0;
    else if (valid_i) stop_burst_q <= stop_before || stop_i;
  end

  // beats that enter after the cut of a run and before the next burst start
  logic cut_seen_q;
  logic after_cut;

  assign after_cut = cut_seen_q && !in_first_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cut_seen_q <= 1'b0;
    else if (cut_i) cut_seen_q <= 1'b1;
    else if (in_valid_i) cut_seen_q <= after_cut;
  end

  // the flags of each beat, carried to its event
  logic [LATENCY:1]      line_valid_q;
  logic [LATENCY:1]      line_first_q;
  logic [LATENCY:1]      line_close_q;
  logic [LATENCY:1][5:0] line_close_lane_q;
  logic [LATENCY:1]      line_after_cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q      <= '0;
      line_first_q      <= '0;
      line_close_q      <= '0;
      line_close_lane_q <= '0;
      line_after_cut_q  <= '0;
    end else begin
      line_valid_q      <= {line_valid_q[LATENCY-1:1], in_valid_i};
      line_first_q      <= {line_first_q[LATENCY-1:1], in_first_i};
      line_close_q      <= {line_close_q[LATENCY-1:1], in_close_i};
      line_close_lane_q <= {line_close_lane_q[LATENCY-1:1], in_close_lane_i};
      line_after_cut_q  <= {line_after_cut_q[LATENCY-1:1], in_valid_i && after_cut};
    end
  end

  // The search of a burst has ended before a beat after a no-sync, and after a gate close when no
  // beat before the closing beat carried the sync.
  logic out_valid;
  logic out_first;
  logic out_close;
  logic synced_q;
  logic ended_q;
  logic synced_before;
  logic ended_before;

  assign out_valid = line_valid_q[LATENCY];
  assign out_first = line_first_q[LATENCY];
  assign out_close = line_close_q[LATENCY];
  assign synced_before = !out_first && synced_q;
  assign ended_before = !out_first && ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
      ended_q  <= 1'b0;
    end else if (out_valid) begin
      synced_q <= synced_before || event_i.sync;
      ended_q  <= ended_before || event_i.nosync || (out_close && !synced_before);
    end
  end

  logic quiet;
  logic close_order;

  assign quiet = !event_i.seed && !event_i.sync && !event_i.nosync;
  assign close_order = !(out_close && !synced_before && event_i.sync) ||
      event_i.sync_lane <= line_close_lane_q[LATENCY];

  // formal form, one expression per clock
  seed_cancel_current :
  assert property (@(posedge clk_i) !rst_ni || !valid_i || stopped_before_i == stop_before);
  end_quiet :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || !ended_before || quiet);
  cut_quiet :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || !line_after_cut_q[LATENCY] || quiet);
  close_sync_order :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || close_order);

  seed_cancel_reached :
  cover property (@(posedge clk_i) rst_ni && valid_i && first_i && stop_burst_q);
  end_reached :
  cover property (@(posedge clk_i) rst_ni && out_valid && ended_before);
  cut_reached :
  cover property (@(posedge clk_i) rst_ni && out_valid && line_after_cut_q[LATENCY]);

`ifndef FORMAL
  // concurrent form
  SeedCancelCurrent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i |-> stopped_before_i == stop_before);
  EndQuiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid && ended_before |-> quiet);
  CutQuiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid && line_after_cut_q[LATENCY] |-> quiet);
  CloseSyncOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid && out_close && !synced_before && event_i.sync |->
                   event_i.sync_lane <= line_close_lane_q[LATENCY]);
`endif

endmodule
