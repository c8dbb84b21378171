`include "pcr_assert.svh"

module pcr_regs
  import pcr_pkg::*;
#(
    parameter int unsigned LANES = 48,
    parameter bit          BURST = 1'b0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic        [APB_ADDR_W-1:0] paddr_i,
    input  logic        [APB_DATA_W-1:0] pwdata_i,
    input  logic        [           3:0] pstrb_i,
    input  logic        [           2:0] pprot_i,
    output logic                         pready_o,
    output logic        [APB_DATA_W-1:0] prdata_o,
    output logic                         pslverr_o,
    output logic                         enable_o,
    output settings_t                    settings_o,
    input  logic                         active_i,
    input  logic                         draining_i,
    input  logic signed [       W_W-1:0] w_est_i,
    input  logic                         count_valid_i,
    input  logic        [           7:0] sat_count_i,
    input  logic        [           7:0] zero_count_i,
    output gate_t                        gate_o,
    input  logic                         gate_i,
    input  logic                         burst_start_i,
    input  logic                         report_valid_i,
    input  report_t                      report_i,
    output logic                         irq_o
);

  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned DELAY_W = 6;
  localparam int unsigned COUNT_W = 32;

  // field positions
  localparam int unsigned BUILD_BURST_BIT = 0;
  localparam int unsigned BUILD_LANES_LSB = 8;
  localparam int unsigned ALIGN_DELAY0_LSB = 0;
  localparam int unsigned ALIGN_DELAY1_LSB = 8;
  localparam int unsigned GAIN_ACQ_KW_LSB = 0;
  localparam int unsigned GAIN_ACQ_KR_LSB = 4;
  localparam int unsigned GAIN_TRK_KW_LSB = 8;
  localparam int unsigned GAIN_TRK_KR_LSB = 12;
  localparam int unsigned GAIN_GEAR_LEN_LSB = 16;
  localparam int unsigned APPLY_GEAR_LEN_LSB = 20;
  // bits 19:17 of APPLY_GAIN are not implemented and read 0
  localparam logic [APB_DATA_W-1:0] APPLY_GAIN_MASK = 32'hFFF1_FFFF;
  localparam int unsigned STATUS_ACTIVE_BIT = 0;
  localparam int unsigned STATUS_DRAINING_BIT = 1;
  localparam int unsigned STATUS_GATE_BIT = 2;
  localparam int unsigned FLAGS_VALID_BIT = 0;
  localparam int unsigned FLAGS_NOSYNC_BIT = 1;
  localparam int unsigned FLAGS_TRUNCATED_BIT = 2;
  localparam int unsigned FLAGS_RANGE_BIT = 3;
  localparam int unsigned FLAGS_LOST_BIT = 4;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned LEN_W = 20;
  localparam int unsigned TH_W = 8;

  typedef struct packed {
    logic       rate_seed;
    logic       bypass;
    logic [1:0] lsel;
    mod_e       modulation;
    logic       enable;
  } ctrl_reg_t;

  typedef struct packed {
    ctrl_reg_t             ctrl;
    logic [DELAY_W-1:0]    delay0;
    logic [DELAY_W-1:0]    delay1;
    logic [APB_DATA_W-1:0] gain;
    logic [APB_DATA_W-1:0] apply_gain;
    logic [W_W-1:0]        init_offset;
  } config_reg_t;

  typedef struct packed {
    logic [HALF_W-1:0] open_th;
    logic [HALF_W-1:0] close_th;
    logic [HALF_W-1:0] hold;
    logic [LEN_W-1:0]  payload_len;
    logic [TH_W-1:0]   preamble_th;
    logic [TH_W-1:0]   sync_th;
    logic [HALF_W-1:0] sync_timeout;
    logic              irq_en;
  } burst_reg_t;

  typedef struct packed {
    logic [COUNT_W-1:0] beats;
    logic [COUNT_W-1:0] saturated;
    logic [COUNT_W-1:0] zeros;
    logic [COUNT_W-1:0] bursts;
  } counters_t;

  typedef struct packed {
    logic [COUNT_W-1:0] lost;
    logic [COUNT_W-1:0] nosync;
  } report_counters_t;

  typedef enum logic [1:0] {
    FIELD_OFFSET,
    FIELD_LOCK,
    FIELD_SAT,
    FIELD_FLAGS
  } report_field_e;

  typedef enum logic [4:0] {
    SEL_ID,
    SEL_BUILD,
    SEL_CTRL,
    SEL_ALIGN,
    SEL_GAIN,
    SEL_INIT_OFFSET,
    SEL_STATUS,
    SEL_W_EST,
    SEL_BEAT_COUNT,
    SEL_SAT_COUNT,
    SEL_ZERO_COUNT,
    SEL_APPLY_GAIN,
    SEL_GATE_OPEN,
    SEL_GATE_CLOSE,
    SEL_GATE_HOLD,
    SEL_PAYLOAD_LEN,
    SEL_PREAMBLE_TH,
    SEL_SYNC_TH,
    SEL_SYNC_TIMEOUT,
    SEL_BURST_COUNT,
    SEL_LOST_COUNT,
    SEL_NOSYNC_COUNT,
    SEL_IRQ_EN,
    SEL_IRQ_STATUS,
    SEL_REPORT_OFFSET,
    SEL_REPORT_LOCK,
    SEL_REPORT_SAT,
    SEL_REPORT_FLAGS,
    SEL_REPORT_POP,
    SEL_NONE
  } select_e;

  function automatic logic [APB_DATA_W-1:0] ctrl_image(input ctrl_reg_t ctrl);
    logic [APB_DATA_W-1:0] image;
    image = '0;
    image[CTRL_ENABLE_BIT] = ctrl.enable;
    image[CTRL_MOD_BIT] = ctrl.modulation;
    image[CTRL_LSEL_LSB+:2] = ctrl.lsel;
    image[CTRL_BYPASS_BIT] = ctrl.bypass;
    image[CTRL_RATE_SEED_BIT] = ctrl.rate_seed;
    return image;
  endfunction

  function automatic logic [DELAY_W-1:0] clamp_delay(input logic [DELAY_W-1:0] delay);
    return delay > DELAY_W'(MAX_ALIGN) ? DELAY_W'(MAX_ALIGN) : delay;
  endfunction

  // each rate shift must exceed its frequency shift, or a gear of the tracker does not decay
  function automatic logic gain_legal(input logic [GAIN_GEAR_LEN_LSB-1:0] gain);
    return gain[GAIN_ACQ_KR_LSB+:4] > gain[GAIN_ACQ_KW_LSB+:4]
        && gain[GAIN_TRK_KR_LSB+:4] > gain[GAIN_TRK_KW_LSB+:4];
  endfunction

  // the tracking kr of APPLY_GAIN has five bits
  function automatic logic apply_gain_legal(input logic [GAIN_TRK_KR_LSB+4:0] gain);
    return gain[GAIN_ACQ_KR_LSB+:4] > gain[GAIN_ACQ_KW_LSB+:4]
        && gain[GAIN_TRK_KR_LSB+:5] > {1'b0, gain[GAIN_TRK_KW_LSB+:4]};
  endfunction

  // The sum is split at the width of the increment, and the upper part is incremented from the
  // register beside the low sum and picked by its carry. Synthesis built the plain 32 bit sum
  // as one carry chain, the longest path of the burst build at +20.6 ps in make synth.
  function automatic logic [COUNT_W-1:0] saturating_add(input logic [COUNT_W-1:0] count,
                                                        input logic [7:0] increment);
    logic [8:0] low;
    logic [COUNT_W-9:0] high;
    low  = {1'b0, count[7:0]} + {1'b0, increment};
    high = count[COUNT_W-1:8] + 1'b1;
    if (!low[8]) return {count[COUNT_W-1:8], low[7:0]};
    return &count[COUNT_W-1:8] ? '1 : {high, low[7:0]};
  endfunction

  // bytes of a register narrower than the bus, under the strobes
  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] data,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  function automatic logic [APB_DATA_W-1:0] report_word(input report_t report, input logic lost,
                                                        input report_field_e field);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    unique case (field)
      FIELD_OFFSET: word = APB_DATA_W'(report.offset);
      FIELD_LOCK: word[HALF_W-1:0] = report.lock;
      FIELD_SAT: word[HALF_W-1:0] = report.sat;
      default: begin
        word[FLAGS_VALID_BIT] = 1'b1;
        word[FLAGS_NOSYNC_BIT] = report.nosync;
        word[FLAGS_TRUNCATED_BIT] = report.truncated;
        word[FLAGS_RANGE_BIT] = report.out_of_range;
        word[FLAGS_LOST_BIT] = lost;
      end
    endcase
    return word;
  endfunction

  config_reg_t                       config_d;
  config_reg_t                       config_q;
  counters_t                         counters_d;
  counters_t                         counters_q;
  burst_reg_t                        burst_d;
  burst_reg_t                        burst_q;
  select_e                           select;
  select_e                           access_select_q;
  logic                              burst_select;
  logic                              address_error;
  logic                              access_error;
  logic                              write_error;
  logic             [APB_DATA_W-1:0] gain_merged;
  logic             [APB_DATA_W-1:0] apply_gain_merged;
  logic                              gain_refused;
  logic                              apply_gain_refused;
  logic                              gain_refused_q;
  logic                              access_wait;
  logic                              access_done;
  logic                              write_done;
  logic                              read_wait;
  logic             [APB_DATA_W-1:0] strobe_mask;
  logic             [APB_DATA_W-1:0] read_data;
  logic                              pready_q;
  logic             [APB_DATA_W-1:0] prdata_q;
  logic                              pslverr_q;
  logic                              report_read;
  logic                              report_read_q;
  report_field_e                     report_field;
  report_field_e                     report_field_q;
  logic                              fifo_pop;
  logic                              setup;
  logic                              pop_setup_q;
  logic                              lost_clear_setup_q;
  logic                              nosync_clear_setup_q;
  logic                              report_read_setup_q;
  logic                              fifo_filled;
  logic                              fifo_dropped;
  report_t                           fifo_head;
  logic                              fifo_head_lost;
  report_counters_t                  report_counters_d;
  report_counters_t                  report_counters_q;
  logic                              irq_pending_q;

  // address decode
  always_comb begin
    unique case (paddr_i)
      ADDR_ID: select = SEL_ID;
      ADDR_BUILD: select = SEL_BUILD;
      ADDR_CTRL: select = SEL_CTRL;
      ADDR_ALIGN: select = SEL_ALIGN;
      ADDR_GAIN: select = SEL_GAIN;
      ADDR_INIT_OFFSET: select = SEL_INIT_OFFSET;
      ADDR_STATUS: select = SEL_STATUS;
      ADDR_W_EST: select = SEL_W_EST;
      ADDR_BEAT_COUNT: select = SEL_BEAT_COUNT;
      ADDR_SAT_COUNT: select = SEL_SAT_COUNT;
      ADDR_ZERO_COUNT: select = SEL_ZERO_COUNT;
      ADDR_APPLY_GAIN: select = SEL_APPLY_GAIN;
      ADDR_GATE_OPEN: select = SEL_GATE_OPEN;
      ADDR_GATE_CLOSE: select = SEL_GATE_CLOSE;
      ADDR_GATE_HOLD: select = SEL_GATE_HOLD;
      ADDR_PAYLOAD_LEN: select = SEL_PAYLOAD_LEN;
      ADDR_PREAMBLE_TH: select = SEL_PREAMBLE_TH;
      ADDR_SYNC_TH: select = SEL_SYNC_TH;
      ADDR_SYNC_TIMEOUT: select = SEL_SYNC_TIMEOUT;
      ADDR_BURST_COUNT: select = SEL_BURST_COUNT;
      ADDR_LOST_COUNT: select = SEL_LOST_COUNT;
      ADDR_NOSYNC_COUNT: select = SEL_NOSYNC_COUNT;
      ADDR_IRQ_EN: select = SEL_IRQ_EN;
      ADDR_IRQ_STATUS: select = SEL_IRQ_STATUS;
      ADDR_REPORT_OFFSET: select = SEL_REPORT_OFFSET;
      ADDR_REPORT_LOCK: select = SEL_REPORT_LOCK;
      ADDR_REPORT_SAT: select = SEL_REPORT_SAT;
      ADDR_REPORT_FLAGS: select = SEL_REPORT_FLAGS;
      ADDR_REPORT_POP: select = SEL_REPORT_POP;
      default: select = SEL_NONE;
    endcase
  end

  // the continuous build answers the burst registers like unmapped offsets
  assign burst_select = select > SEL_APPLY_GAIN && select != SEL_NONE;
  assign address_error = select == SEL_NONE || (!BURST && burst_select);

  // access phase, first clock then completion
  assign access_wait = psel_i && penable_i && !pready_q;
  assign access_done = psel_i && penable_i && pready_q;
  assign write_done = access_done && pwrite_i && !access_error && !gain_refused_q;
  assign read_wait = access_wait && !pwrite_i && !access_error;

  // The access phase uses the address decoded in the setup phase, which keeps the address port
  // off the read data and the register inputs. APB4 holds the address until the access completes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_select_q <= SEL_NONE;
    end else if (psel_i && !penable_i) begin
      access_select_q <= select;
    end
  end

  assign access_error = access_select_q == SEL_NONE || (!BURST && access_select_q > SEL_APPLY_GAIN);

  // A GAIN write is checked on the value merged under the strobes in the first access clock,
  // and the refusal is held for the completion, which keeps pwdata_i off the write enables.
  assign gain_merged = merge(config_q.gain, pwdata_i, strobe_mask);
  assign gain_refused = pwrite_i && access_select_q == SEL_GAIN
      && !gain_legal(gain_merged[GAIN_GEAR_LEN_LSB-1:0]);
  assign apply_gain_merged = merge(config_q.apply_gain, pwdata_i, strobe_mask) & APPLY_GAIN_MASK;
  assign apply_gain_refused = pwrite_i && access_select_q == SEL_APPLY_GAIN
      && !apply_gain_legal(apply_gain_merged[GAIN_TRK_KR_LSB+4:0]);
  assign write_error = access_error || gain_refused || apply_gain_refused;

  // read mux
  always_comb begin
    read_data = '0;
    unique case (access_select_q)
      SEL_ID: read_data = ID_VALUE;
      SEL_BUILD: begin
        read_data[BUILD_BURST_BIT] = BURST;
        read_data[BUILD_LANES_LSB+:8] = 8'(LANES);
      end
      SEL_CTRL: read_data = ctrl_image(config_q.ctrl);
      SEL_ALIGN: begin
        read_data[ALIGN_DELAY0_LSB+:DELAY_W] = config_q.delay0;
        read_data[ALIGN_DELAY1_LSB+:DELAY_W] = config_q.delay1;
      end
      SEL_GAIN: read_data = config_q.gain;
      SEL_APPLY_GAIN: read_data = config_q.apply_gain;
      SEL_INIT_OFFSET: read_data[W_W-1:0] = config_q.init_offset;
      // a beat is accepted whenever enable is set outside the drain, which includes the clock in
      // which the ingress is still idle after a drain
      SEL_STATUS: begin
        read_data[STATUS_ACTIVE_BIT] = config_q.ctrl.enable && !draining_i;
        read_data[STATUS_DRAINING_BIT] = draining_i;
        read_data[STATUS_GATE_BIT] = BURST && gate_i;
      end
      SEL_W_EST: read_data = {{(APB_DATA_W - W_W) {w_est_i[W_W-1]}}, w_est_i};
      SEL_BEAT_COUNT: read_data = counters_q.beats;
      SEL_SAT_COUNT: read_data = counters_q.saturated;
      SEL_ZERO_COUNT: read_data = counters_q.zeros;
      SEL_GATE_OPEN: read_data[HALF_W-1:0] = burst_q.open_th;
      SEL_GATE_CLOSE: read_data[HALF_W-1:0] = burst_q.close_th;
      SEL_GATE_HOLD: read_data[HALF_W-1:0] = burst_q.hold;
      SEL_PAYLOAD_LEN: read_data[LEN_W-1:0] = burst_q.payload_len;
      SEL_PREAMBLE_TH: read_data[TH_W-1:0] = burst_q.preamble_th;
      SEL_SYNC_TH: read_data[TH_W-1:0] = burst_q.sync_th;
      SEL_SYNC_TIMEOUT: read_data[HALF_W-1:0] = burst_q.sync_timeout;
      SEL_BURST_COUNT: read_data = counters_q.bursts;
      SEL_LOST_COUNT: read_data = report_counters_q.lost;
      SEL_NOSYNC_COUNT: read_data = report_counters_q.nosync;
      SEL_IRQ_EN: read_data[0] = burst_q.irq_en;
      SEL_IRQ_STATUS: read_data[0] = fifo_filled;
      default: read_data = '0;
    endcase
  end

  // byte strobes
  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      strobe_mask[8*lane+:8] = {8{pstrb_i[lane]}};
    end
  end

  // register writes, field by field under the byte strobes
  always_comb begin
    config_d = config_q;
    if (write_done) begin
      unique case (access_select_q)
        SEL_CTRL: begin
          if (pstrb_i[0]) begin
            config_d.ctrl.enable = pwdata_i[CTRL_ENABLE_BIT];
            config_d.ctrl.modulation = mod_e'(pwdata_i[CTRL_MOD_BIT]);
            config_d.ctrl.lsel = pwdata_i[CTRL_LSEL_LSB+:2];
            config_d.ctrl.bypass = pwdata_i[CTRL_BYPASS_BIT];
            config_d.ctrl.rate_seed = pwdata_i[CTRL_RATE_SEED_BIT];
          end
        end
        SEL_ALIGN: begin
          if (pstrb_i[0]) config_d.delay0 = pwdata_i[ALIGN_DELAY0_LSB+:DELAY_W];
          if (pstrb_i[1]) config_d.delay1 = pwdata_i[ALIGN_DELAY1_LSB+:DELAY_W];
        end
        SEL_GAIN: config_d.gain = gain_merged;
        SEL_APPLY_GAIN: config_d.apply_gain = apply_gain_merged;
        SEL_INIT_OFFSET: begin
          config_d.init_offset = (config_q.init_offset & ~strobe_mask[W_W-1:0])
              | (pwdata_i[W_W-1:0] & strobe_mask[W_W-1:0]);
        end
        default:  ;
      endcase
    end
  end

  // burst registers, held at their reset values in the continuous build by the decoder
  always_comb begin
    burst_d = burst_q;
    if (write_done) begin
      unique case (access_select_q)
        SEL_GATE_OPEN: begin
          burst_d.open_th = HALF_W'(merge(32'(burst_q.open_th), pwdata_i, strobe_mask));
        end
        SEL_GATE_CLOSE: begin
          burst_d.close_th = HALF_W'(merge(32'(burst_q.close_th), pwdata_i, strobe_mask));
        end
        SEL_GATE_HOLD: burst_d.hold = HALF_W'(merge(32'(burst_q.hold), pwdata_i, strobe_mask));
        SEL_PAYLOAD_LEN: begin
          burst_d.payload_len = LEN_W'(merge(32'(burst_q.payload_len), pwdata_i, strobe_mask));
        end
        SEL_PREAMBLE_TH: begin
          burst_d.preamble_th = TH_W'(merge(32'(burst_q.preamble_th), pwdata_i, strobe_mask));
        end
        SEL_SYNC_TH: burst_d.sync_th = TH_W'(merge(32'(burst_q.sync_th), pwdata_i, strobe_mask));
        SEL_SYNC_TIMEOUT: begin
          burst_d.sync_timeout = HALF_W'(merge(32'(burst_q.sync_timeout), pwdata_i, strobe_mask));
        end
        SEL_IRQ_EN: if (pstrb_i[0]) burst_d.irq_en = pwdata_i[0];
        default: ;
      endcase
    end
  end

  // counters, a clear discards the increment of its own clock
  always_comb begin
    counters_d = counters_q;
    if (count_valid_i) begin
      counters_d.beats = saturating_add(counters_q.beats, 8'd1);
      counters_d.saturated = saturating_add(counters_q.saturated, sat_count_i);
      counters_d.zeros = saturating_add(counters_q.zeros, zero_count_i);
    end
    if (burst_start_i) counters_d.bursts = saturating_add(counters_q.bursts, 8'd1);
    if (write_done && access_select_q == SEL_BEAT_COUNT) counters_d.beats = '0;
    if (write_done && access_select_q == SEL_SAT_COUNT) counters_d.saturated = '0;
    if (write_done && access_select_q == SEL_ZERO_COUNT) counters_d.zeros = '0;
    if (write_done && access_select_q == SEL_BURST_COUNT) counters_d.bursts = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q.ctrl <= ctrl_reg_t'({
        CTRL_RESET[CTRL_RATE_SEED_BIT],
        CTRL_RESET[CTRL_BYPASS_BIT],
        CTRL_RESET[CTRL_LSEL_LSB+:2],
        CTRL_RESET[CTRL_MOD_BIT],
        CTRL_RESET[CTRL_ENABLE_BIT]
      });
      config_q.delay0 <= '0;
      config_q.delay1 <= '0;
      config_q.gain <= BURST ? GAIN_RESET_BURST : GAIN_RESET;
      config_q.apply_gain <= BURST ? APPLY_GAIN_RESET_BURST : APPLY_GAIN_RESET_CONT;
      config_q.init_offset <= '0;
      counters_q <= '0;
      burst_q <= '0;
    end else begin
      config_q   <= config_d;
      counters_q <= counters_d;
      burst_q    <= burst_d;
    end
  end

  // the report FIFO and its counters run one clock ahead of the bus view, so a pop or a clear
  // acts at the end of the first access clock of its write, where reads are sampled as well
  assign fifo_pop = access_wait && pop_setup_q;
  assign report_read = access_wait && report_read_setup_q && fifo_filled;

  // decoded in the setup phase to keep the address off the memory enables, which is safe
  // because APB4 holds the request stable until the access completes
  assign setup = psel_i && !penable_i && !address_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_setup_q <= 1'b0;
      lost_clear_setup_q <= 1'b0;
      nosync_clear_setup_q <= 1'b0;
      report_read_setup_q <= 1'b0;
    end else begin
      pop_setup_q <= setup && pwrite_i && select == SEL_REPORT_POP;
      lost_clear_setup_q <= setup && pwrite_i && select == SEL_LOST_COUNT;
      nosync_clear_setup_q <= setup && pwrite_i && select == SEL_NOSYNC_COUNT;
      report_read_setup_q <= setup && !pwrite_i && select inside {SEL_REPORT_OFFSET,
          SEL_REPORT_LOCK, SEL_REPORT_SAT, SEL_REPORT_FLAGS};
    end
  end

  always_comb begin
    unique case (access_select_q)
      SEL_REPORT_LOCK: report_field = FIELD_LOCK;
      SEL_REPORT_SAT: report_field = FIELD_SAT;
      SEL_REPORT_FLAGS: report_field = FIELD_FLAGS;
      default: report_field = FIELD_OFFSET;
    endcase
  end

  if (BURST) begin : g_reports
    pcr_regs_fifo #(
        .DEPTH(REPORT_DEPTH)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .push_i     (report_valid_i),
        .report_i   (report_i),
        .pop_i      (fifo_pop),
        .read_i     (report_read),
        .filled_o   (fifo_filled),
        .dropped_o  (fifo_dropped),
        .head_o     (fifo_head),
        .head_lost_o(fifo_head_lost)
    );

    `PCR_ASSERT(NoBurstErrors, access_wait && burst_select |=> !pslverr_o)
  end else begin : g_no_reports
    assign fifo_filled = 1'b0;
    assign fifo_dropped = 1'b0;
    assign fifo_head = '0;
    assign fifo_head_lost = 1'b0;

    logic unused_report;
    assign unused_report = ^{report_valid_i, report_i};

    `PCR_ASSERT(NoIrq, !irq_o)
  end

  // report counters, in step with the FIFO
  always_comb begin
    report_counters_d = report_counters_q;
    if (fifo_dropped) report_counters_d.lost = saturating_add(report_counters_q.lost, 8'd1);
    if (BURST && report_valid_i && report_i.nosync) begin
      report_counters_d.nosync = saturating_add(report_counters_q.nosync, 8'd1);
    end
    if (access_wait && lost_clear_setup_q) report_counters_d.lost = '0;
    if (access_wait && nosync_clear_setup_q) report_counters_d.nosync = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_counters_q <= '0;
      irq_pending_q <= 1'b0;
    end else begin
      report_counters_q <= report_counters_d;
      irq_pending_q <= fifo_filled;
    end
  end

  // read data is taken at the end of the first access clock, so counters lag the bus by one clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      prdata_q <= '0;
      pslverr_q <= 1'b0;
      gain_refused_q <= 1'b0;
      report_read_q <= 1'b0;
      report_field_q <= FIELD_OFFSET;
    end else begin
      pready_q <= access_wait;
      prdata_q <= read_wait ? read_data : '0;
      pslverr_q <= access_wait && write_error;
      gain_refused_q <= access_wait && (gain_refused || apply_gain_refused);
      report_read_q <= report_read;
      report_field_q <= report_field;
    end
  end

  // the report fields come from the FIFO's read register, loaded at the same edge as prdata_q
  assign pready_o = pready_q;
  assign prdata_o = report_read_q ? report_word(
      fifo_head, fifo_head_lost, report_field_q
  ) : prdata_q;
  assign pslverr_o = pslverr_q;

  // settings seen by the ingress
  assign enable_o = config_q.ctrl.enable;
  assign settings_o.modulation = config_q.ctrl.modulation;
  assign settings_o.lsel = config_q.ctrl.lsel;
  assign settings_o.bypass = config_q.ctrl.bypass;
  assign settings_o.rate_seed = config_q.ctrl.rate_seed;
  assign settings_o.delay0 = clamp_delay(config_q.delay0);
  assign settings_o.delay1 = clamp_delay(config_q.delay1);
  assign settings_o.gains.acq_kw = config_q.gain[GAIN_ACQ_KW_LSB+:4];
  assign settings_o.gains.acq_kr = config_q.gain[GAIN_ACQ_KR_LSB+:4];
  assign settings_o.gains.trk_kw = config_q.gain[GAIN_TRK_KW_LSB+:4];
  assign settings_o.gains.trk_kr = config_q.gain[GAIN_TRK_KR_LSB+:4];
  assign settings_o.gains.gear_len = config_q.gain[GAIN_GEAR_LEN_LSB+:16];
  assign settings_o.apply_gains.acq_kw = config_q.apply_gain[GAIN_ACQ_KW_LSB+:4];
  assign settings_o.apply_gains.acq_kr = config_q.apply_gain[GAIN_ACQ_KR_LSB+:4];
  assign settings_o.apply_gains.trk_kw = config_q.apply_gain[GAIN_TRK_KW_LSB+:4];
  assign settings_o.apply_gains.trk_kr = config_q.apply_gain[GAIN_TRK_KR_LSB+:5];
  assign settings_o.apply_gains.gear_len = config_q.apply_gain[APPLY_GEAR_LEN_LSB+:12];
  assign settings_o.init_offset = config_q.init_offset;

  // burst settings and the live gate controls
  assign settings_o.payload_len = burst_q.payload_len;
  assign settings_o.preamble_th = burst_q.preamble_th;
  assign settings_o.sync_th = burst_q.sync_th;
  assign settings_o.sync_timeout = burst_q.sync_timeout;
  assign gate_o.open_th = burst_q.open_th;
  assign gate_o.close_th = burst_q.close_th;
  assign gate_o.hold = burst_q.hold;

  assign irq_o = irq_pending_q && burst_q.irq_en;

  logic unused_prot;
  assign unused_prot = ^pprot_i;

  `PCR_ASSERT(ReadyInAccess, pready_o |-> psel_i && penable_i)
  `PCR_ASSERT(OneWaitState, psel_i && penable_i && !pready_o |=> pready_o)
  `PCR_ASSERT(ReadyOneClock, pready_o |=> !pready_o)
  `PCR_ASSERT(ResponseOnlyWithReady, !pready_o |-> prdata_o == '0 && !pslverr_o)
  `PCR_ASSERT(ErrorReadsZero, pslverr_o |-> prdata_o == '0)
  `PCR_ASSERT(WriteReadsZero, pready_o && pwrite_i |-> prdata_o == '0)
  `PCR_ASSERT(ActiveNeedsEnable, active_i |-> $past(enable_o))
  `PCR_ASSERT(ClearWins, write_done && select == SEL_BEAT_COUNT |=> counters_q.beats == '0)
  `PCR_ASSERT(CountersSaturate,
              count_valid_i && !write_done && counters_q.beats == '1 |=> counters_q.beats == '1)
  `PCR_ASSERT_KNOWN(ReadyKnown, pready_o)
  `PCR_ASSERT_KNOWN(ResponseKnown, {prdata_o, pslverr_o})
  `PCR_ASSERT_KNOWN(SettingsKnown, {enable_o, settings_o, gate_o})
  `PCR_ASSERT_KNOWN(IrqKnown, irq_o)
  `PCR_ASSERT(AccessDecodeHolds, access_wait && $past(psel_i && !penable_i)
                                 |-> access_select_q == select)
  `PCR_ASSERT(PopCompletes, fifo_pop |=> write_done && select == SEL_REPORT_POP)
  `PCR_ASSERT(ReportReadCompletes, report_read_q |-> pready_o && !pwrite_i)
  `PCR_ASSERT(ClearDiscardsDrop,
              access_wait && pwrite_i && select == SEL_LOST_COUNT |=> report_counters_q.lost == '0)
  `PCR_ASSERT(
      SetupDecodeHolds,
      access_wait && (pop_setup_q || lost_clear_setup_q || nosync_clear_setup_q || report_read_setup_q) |-> !address_error)
  `PCR_ASSERT(GainLegal, gain_legal(config_q.gain[GAIN_GEAR_LEN_LSB-1:0]))
  `PCR_ASSERT(IrqFollowsFifo, irq_o |-> burst_q.irq_en && $past(fifo_filled))

endmodule
