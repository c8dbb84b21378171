module pcr_tb_cov_top
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter bit          BURST = 1'b0
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       s_tvalid_i,
    input logic                       psel_i,
    input logic                       penable_i,
    input logic                       pwrite_i,
    input logic      [APB_ADDR_W-1:0] paddr_i,
    input logic      [APB_DATA_W-1:0] pwdata_i,
    input logic      [           3:0] pstrb_i,
    input logic                       pready_i,
    input logic                       irq_i,
    input logic                       active_i,
    input logic                       draining_i,
    input logic                       ingress_sb_valid_i,
    input sideband_t                  ingress_sb_i,
    input logic                       egress_valid_i,
    input sideband_t                  egress_sb_i,
    input logic                       report_valid_i,
    input report_t                    report_i
);

  localparam int unsigned ALIGN_LIMIT = MAX_ALIGN < LANES - 1 ? MAX_ALIGN : LANES - 1;
  localparam int unsigned STAGES = BURST ? LATENCY_BURST : LATENCY_CONT;

  typedef enum logic [1:0] {
    RUN_IDLE,
    RUN_ACTIVE,
    RUN_DRAINING
  } run_e;

  logic write_done;
  logic align_write;
  run_e run_state;
  run_e run_state_q;
  logic released_q = 1'b0;

  assign write_done  = psel_i && penable_i && pready_i && pwrite_i;
  assign align_write = write_done && paddr_i == ADDR_ALIGN;
  assign run_state   = draining_i ? RUN_DRAINING : active_i ? RUN_ACTIVE : RUN_IDLE;

  // settings of every run or burst
  covergroup settings_cg;
    modulation: coverpoint ingress_sb_i.settings.modulation {
      bins qam16 = {MOD_QAM16}; bins qpsk = {MOD_QPSK};
    }
    lsel: coverpoint ingress_sb_i.settings.lsel {
      bins l1 = {0}; bins l2 = {1}; bins l4 = {2}; bins l8 = {3};
    }
    modulation_x_lsel: cross modulation, lsel;
    bypass: coverpoint ingress_sb_i.settings.bypass {bins off = {0}; bins on = {1};}
    delay0: coverpoint ingress_sb_i.settings.delay0 {
      bins zero = {0}; bins between = {[1 : ALIGN_LIMIT - 1]}; bins limit = {ALIGN_LIMIT};
    }
    delay1: coverpoint ingress_sb_i.settings.delay1 {
      bins zero = {0}; bins between = {[1 : ALIGN_LIMIT - 1]}; bins limit = {ALIGN_LIMIT};
    }
  endgroup

  // ALIGN fields written beyond the limit, which the block clamps
  covergroup align_write_cg;
    clamp0: coverpoint pwdata_i[5:0] > 6'(ALIGN_LIMIT) {bins above = {1};}
    clamp1: coverpoint pwdata_i[13:8] > 6'(ALIGN_LIMIT) {bins above = {1};}
  endgroup

  covergroup reset_cg with function sample (run_e state);
    state: coverpoint state {
      bins idle = {RUN_IDLE}; bins active = {RUN_ACTIVE}; bins draining = {RUN_DRAINING};
    }
  endgroup

  settings_cg settings = new;
  align_write_cg align_writes = new;
  reset_cg resets = new;

  always @(posedge clk_i) begin
    if (rst_ni && ingress_sb_valid_i && ingress_sb_i.first) settings.sample();
    if (rst_ni && align_write) align_writes.sample();
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_state_q <= RUN_IDLE;
    end else begin
      run_state_q <= run_state;
      released_q  <= 1'b1;
    end
  end

  // the state before the reset edge, with the reset at time 0 left out
  always @(negedge rst_ni) begin
    if (released_q) resets.sample(run_state_q);
  end

  if (BURST) begin : g_burst
    // the ingress sideband trails its beat, which entered SIDEBAND clocks before it
    localparam int SIDEBAND = LAT_INGRESS + LAT_SIDEBAND;
    localparam int HISTORY = STAGES + SIDEBAND - 1;

    typedef enum logic [1:0] {
      PHASE_GUARD,
      PHASE_PREAMBLE,
      PHASE_SEARCH,
      PHASE_PAYLOAD
    } phase_e;

    phase_e               phase_q;
    phase_e               phase;
    logic   [HISTORY-1:0] valid_history_q;
    int                   distance_q;
    logic                 burst_start;
    logic                 irq_en_write;
    logic                 irq_en_q;
    logic   [        1:0] irq_en_history_q;
    logic                 irq_en_change;
    logic                 irq_q;

    assign phase = egress_sb_i.first ? PHASE_PREAMBLE : phase_q;
    assign burst_start = ingress_sb_valid_i && ingress_sb_i.first;
    assign irq_en_write = write_done && paddr_i == ADDR_IRQ_EN && pstrb_i[0];
    assign irq_en_change = (irq_en_write && pwdata_i[0] != irq_en_q) ||
        irq_en_q != irq_en_history_q[0] || irq_en_history_q[0] != irq_en_history_q[1];

    // burst phase of the beat at the egress input
    covergroup burst_cg;
      gate_close: coverpoint phase iff (egress_sb_i.burst.gate_close) {
        bins preamble = {PHASE_PREAMBLE};
        bins search = {PHASE_SEARCH};
        bins payload = {PHASE_PAYLOAD};
      }
      search_end: coverpoint {
        egress_sb_i.burst.sync, egress_sb_i.burst.nosync, egress_sb_i.burst.gate_close
      } iff (phase == PHASE_PREAMBLE || phase == PHASE_SEARCH) {
        bins sync = {3'b100, 3'b101}; bins timeout = {3'b010}; bins gate_close = {3'b001, 3'b011};
      }
    endgroup

    covergroup report_cg;
      kind: coverpoint {
        report_i.nosync, report_i.truncated
      } {
        bins complete = {2'b00}; bins nosync = {2'b10}; bins truncated = {2'b01};
      }
      out_of_range: coverpoint report_i.out_of_range {bins set = {1};}
    endgroup

    // clocks from the burst-start beat to a bubble, negative for a bubble ahead of it
    covergroup bubble_cg with function sample (int distance);
      distance: coverpoint distance {
        bins ahead[] = {[-(STAGES - 1) : -1]}; bins behind[] = {[1 : STAGES - 1]};
      }
    endgroup

    covergroup burst_reset_cg with function sample (phase_e state);
      state: coverpoint state {
        bins guard = {PHASE_GUARD};
        bins preamble = {PHASE_PREAMBLE};
        bins search = {PHASE_SEARCH};
        bins payload = {PHASE_PAYLOAD};
      }
    endgroup

    // an edge of irq_o up to two clocks after a change of IRQ_EN is put down to IRQ_EN
    covergroup irq_cg with function sample (logic rise, logic enable);
      cause: coverpoint {
        rise, enable
      } {
        bins raised_by_report = {2'b10};
        bins raised_by_enable = {2'b11};
        bins lowered_by_pop = {2'b00};
        bins lowered_by_enable = {2'b01};
      }
    endgroup

    burst_cg burst = new;
    report_cg reports = new;
    bubble_cg bubbles = new;
    burst_reset_cg burst_resets = new;
    irq_cg irq = new;

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q <= PHASE_GUARD;
        valid_history_q <= '1;
        distance_q <= STAGES;
        irq_q <= 1'b0;
        irq_en_q <= 1'b0;
        irq_en_history_q <= '0;
      end else begin
        // burst phase
        if (egress_valid_i) begin
          burst.sample();
          if (egress_sb_i.burst.gate_close || egress_sb_i.burst.nosync) phase_q <= PHASE_GUARD;
          else if (egress_sb_i.burst.sync) phase_q <= PHASE_PAYLOAD;
          else if (egress_sb_i.burst.seed && phase == PHASE_PREAMBLE) phase_q <= PHASE_SEARCH;
          else phase_q <= phase;
        end
        if (report_valid_i) begin
          reports.sample();
          if (phase_q == PHASE_PAYLOAD) phase_q <= PHASE_GUARD;
        end

        valid_history_q <= {valid_history_q[HISTORY-2:0], s_tvalid_i};
        if (burst_start) begin
          for (int index = 0; index < HISTORY; index++) begin
            if (!valid_history_q[index] && index != SIDEBAND - 1) begin
              bubbles.sample(SIDEBAND - 1 - index);
            end
          end
          if (!s_tvalid_i) bubbles.sample(SIDEBAND);
          distance_q <= SIDEBAND + 1;
        end else if (distance_q < STAGES) begin
          if (!s_tvalid_i) bubbles.sample(distance_q);
          distance_q <= distance_q + 1;
        end

        // interrupt edges
        irq_q <= irq_i;
        if (irq_en_write) irq_en_q <= pwdata_i[0];
        irq_en_history_q <= {irq_en_history_q[0], irq_en_q};
        if (irq_i != irq_q) irq.sample(irq_i, irq_en_change);
      end
    end

    always @(negedge rst_ni) begin
      if (released_q) burst_resets.sample(phase_q);
    end
  end

endmodule

module pcr_tb_cov_gate
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter int unsigned EST_W = 10
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      valid_i,
    input logic                                      clear_i,
    input logic                                      restart_i,
    input logic  [NUM_POL-1:0][LANES-1:0][EST_W-1:0] estimate_i,
    input gate_t                                     gate_i,
    input logic                                      open_i
);

  localparam int unsigned SPAN = 32;

  typedef enum {
    GATE_WAIT,
    GATE_ARMED,
    GATE_OPEN
  } gate_e;

  // The opening lane is not a port of the gate, so the gate rule of the burst chapter is run
  // here on the gate inputs, and each lane it finds is taken by the next open_i.
  gate_e       mode;
  int unsigned amounts    [SPAN];
  int unsigned slot;
  int unsigned energy;
  int unsigned quiet;
  int unsigned open_lane;
  int unsigned lanes_found[   $];

  covergroup open_cg;
    lane: coverpoint open_lane {bins lane[] = {[0 : LANES - 1]};}
  endgroup

  open_cg opens = new;

  function automatic void restart();
    mode = GATE_WAIT;
    amounts = '{default: 0};
    slot = 0;
    energy = 0;
    quiet = 0;
  endfunction

  function automatic void beat();
    int unsigned needed = int'(gate_i.hold) + 1;
    bit closed = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned amount = int'(estimate_i[0][lane]) + int'(estimate_i[1][lane]);
      energy = energy + amount - amounts[slot];
      amounts[slot] = amount;
      slot = (slot + 1) % SPAN;
      unique case (mode)
        GATE_WAIT: begin
          quiet = energy < gate_i.close_th ? quiet + 1 : 0;
          if (quiet >= needed) mode = GATE_ARMED;
        end
        GATE_ARMED: begin
          if (energy >= gate_i.open_th && !closed) begin
            mode  = GATE_OPEN;
            quiet = 0;
            lanes_found.push_back(lane);
          end
        end
        default: begin
          quiet = energy < gate_i.close_th ? quiet + 1 : 0;
          if (quiet >= needed) begin
            mode   = GATE_ARMED;
            quiet  = 0;
            closed = 1'b1;
          end
        end
      endcase
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart();
      lanes_found.delete();
    end else begin
      if (open_i && lanes_found.size() != 0) begin
        open_lane = lanes_found.pop_front();
        opens.sample();
      end
      if (clear_i) restart();
      if (valid_i) begin
        if (restart_i) restart();
        beat();
      end
    end
  end

endmodule

module pcr_tb_cov_pream
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48
) (
    input logic      clk_i,
    input logic      rst_ni,
    input burst_sb_t event_i
);

  // payload symbol 0 in the same beat, on the last lane or in the next beat
  covergroup sync_cg;
    lane: coverpoint event_i.sync_lane {
      bins first = {0};
      bins inner = {[1 : LANES - 3]};
      bins last_but_one = {LANES - 2};
      bins last = {LANES - 1};
    }
  endgroup

  sync_cg syncs = new;

  always @(posedge clk_i) begin
    if (rst_ni && event_i.sync) syncs.sample();
  end

endmodule

module pcr_tb_cov_cfo
  import pcr_pkg::*;
#(
    parameter bit BURST = 1'b0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      valid_i,
    input sideband_t sb_i
);

  typedef enum logic [2:0] {
    GEAR_ACQUIRE,
    GEAR_CHANGE,
    GEAR_TRACK,
    GEAR_TRACK_ONLY
  } gear_e;

  logic  [16:0] index_q;
  logic  [16:0] index;
  logic         seeded_q;
  gear_e        gear;

  // the gear count restarts on the first beat and on the beat after a seed
  assign index = sb_i.first || seeded_q ? '0 : index_q + 1'b1;

  always_comb begin
    if (sb_i.settings.gains.gear_len == '0) gear = GEAR_TRACK_ONLY;
    else if (index < 17'(sb_i.settings.gains.gear_len)) gear = GEAR_ACQUIRE;
    else if (index == 17'(sb_i.settings.gains.gear_len)) gear = GEAR_CHANGE;
    else gear = GEAR_TRACK;
  end

  covergroup gear_cg;
    gear: coverpoint gear {
      bins acquire = {GEAR_ACQUIRE};
      bins change = {GEAR_CHANGE};
      bins track = {GEAR_TRACK};
      bins track_only = {GEAR_TRACK_ONLY};
    }
    restart: coverpoint seeded_q {bins seed = {1};}
  endgroup

  gear_cg gears = new;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q  <= '0;
      seeded_q <= 1'b0;
    end else if (valid_i) begin
      gears.sample();
      index_q  <= index == '1 ? index_q : index;
      seeded_q <= BURST && sb_i.burst.seed && !sb_i.settings.bypass;
    end
  end

endmodule

module pcr_tb_cov_fifo
  import pcr_pkg::*;
#(
    parameter int unsigned DEPTH = REPORT_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic pop_i,
    input logic dropped_i
);

  // entry count rebuilt from the ports, since a pop of an empty FIFO does nothing
  logic [$clog2(DEPTH):0] count_q;
  logic                   stored;
  logic                   popped;

  assign stored = push_i && !dropped_i;
  assign popped = pop_i && count_q != '0;

  covergroup fifo_cg;
    push: coverpoint count_q iff (push_i && !pop_i) {
      bins empty = {0}; bins filling = {[1 : DEPTH - 1]}; bins full = {DEPTH};
    }
    pop: coverpoint count_q iff (pop_i && !push_i) {
      bins empty = {0}; bins last = {1}; bins draining = {[2 : DEPTH]};
    }
    push_meets_pop: coverpoint count_q iff (push_i && pop_i) {
      bins empty = {0}; bins filled = {[1 : DEPTH - 1]}; bins full = {DEPTH};
    }
    lost: coverpoint dropped_i {bins report = {1};}
  endgroup

  fifo_cg fifo = new;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      if (push_i || pop_i) fifo.sample();
      if (stored != popped) count_q <= stored ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

endmodule

bind pcr_top pcr_tb_cov_top #(
    .LANES(LANES),
    .BURST(BURST)
) u_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_tvalid_i     (s_tvalid_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pready_i       (pready_o),
    .irq_i          (irq_o),
    .active_i       (active),
    .draining_i     (draining),
    .ingress_sb_valid_i(ingress_sb_valid),
    .ingress_sb_i   (ingress_sb),
    .egress_valid_i (slice_valid),
    .egress_sb_i    (slice_sb),
    .report_valid_i (report_valid),
    .report_i       (report)
);

bind pcr_ingress_gate pcr_tb_cov_gate #(
    .LANES(LANES),
    .EST_W(EST_W)
) u_cov (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .valid_i   (valid_i),
    .clear_i   (clear_i),
    .restart_i (restart_i),
    .estimate_i(estimate_i),
    .gate_i    (gate_i),
    .open_i    (open_o)
);

bind pcr_pream pcr_tb_cov_pream #(
    .LANES(LANES)
) u_cov (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(event_o)
);

bind pcr_cfo pcr_tb_cov_cfo #(
    .BURST(BURST)
) u_cov (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .sb_i   (sb_i)
);

bind pcr_regs_fifo pcr_tb_cov_fifo #(
    .DEPTH(DEPTH)
) u_cov (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .push_i   (push_i),
    .pop_i    (pop_i),
    .dropped_i(dropped_o)
);
