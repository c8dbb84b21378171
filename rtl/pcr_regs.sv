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
  localparam int unsigned STATUS_ACTIVE_BIT = 0;
  localparam int unsigned STATUS_DRAINING_BIT = 1;
  localparam int unsigned STATUS_GATE_BIT = 2;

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
    logic [W_W-1:0]        init_offset;
  } config_reg_t;

  typedef struct packed {
    logic [COUNT_W-1:0] beats;
    logic [COUNT_W-1:0] saturated;
    logic [COUNT_W-1:0] zeros;
  } counters_t;

  typedef enum logic [3:0] {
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

  function automatic logic [COUNT_W-1:0] saturating_add(input logic [COUNT_W-1:0] count,
                                                        input logic [7:0] increment);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(increment);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  config_reg_t                  config_d;
  config_reg_t                  config_q;
  counters_t                    counters_d;
  counters_t                    counters_q;
  select_e                      select;
  logic                         address_error;
  logic                         access_wait;
  logic                         access_done;
  logic                         write_done;
  logic        [APB_DATA_W-1:0] strobe_mask;
  logic        [APB_DATA_W-1:0] read_data;
  logic                         pready_q;
  logic        [APB_DATA_W-1:0] prdata_q;
  logic                         pslverr_q;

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
      default: select = SEL_NONE;
    endcase
  end

  // the burst registers are not built, so they fall into the error range with unmapped offsets
  assign address_error = select == SEL_NONE;

  // access phase, first clock then completion
  assign access_wait = psel_i && penable_i && !pready_q;
  assign access_done = psel_i && penable_i && pready_q;
  assign write_done = access_done && pwrite_i && !address_error;

  // read mux
  always_comb begin
    read_data = '0;
    unique case (select)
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
      SEL_INIT_OFFSET: read_data[W_W-1:0] = config_q.init_offset;
      // a beat is accepted whenever enable is set outside the drain, which includes the clock in
      // which the ingress is still idle after a drain
      SEL_STATUS: begin
        read_data[STATUS_ACTIVE_BIT] = config_q.ctrl.enable && !draining_i;
        read_data[STATUS_DRAINING_BIT] = draining_i;
        read_data[STATUS_GATE_BIT] = 1'b0;
      end
      SEL_W_EST: read_data = {{(APB_DATA_W - W_W) {w_est_i[W_W-1]}}, w_est_i};
      SEL_BEAT_COUNT: read_data = counters_q.beats;
      SEL_SAT_COUNT: read_data = counters_q.saturated;
      SEL_ZERO_COUNT: read_data = counters_q.zeros;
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
      unique case (select)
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
        SEL_GAIN: config_d.gain = (config_q.gain & ~strobe_mask) | (pwdata_i & strobe_mask);
        SEL_INIT_OFFSET: begin
          config_d.init_offset = (config_q.init_offset & ~strobe_mask[W_W-1:0])
              | (pwdata_i[W_W-1:0] & strobe_mask[W_W-1:0]);
        end
        default:  ;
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
    if (write_done && select == SEL_BEAT_COUNT) counters_d.beats = '0;
    if (write_done && select == SEL_SAT_COUNT) counters_d.saturated = '0;
    if (write_done && select == SEL_ZERO_COUNT) counters_d.zeros = '0;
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
      config_q.gain <= GAIN_RESET;
      config_q.init_offset <= '0;
      counters_q <= '0;
    end else begin
      config_q   <= config_d;
      counters_q <= counters_d;
    end
  end

  // read data is taken at the end of the first access clock, so counters lag the bus by one clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= access_wait;
      prdata_q  <= access_wait && !pwrite_i && !address_error ? read_data : '0;
      pslverr_q <= access_wait && address_error;
    end
  end

  assign pready_o = pready_q;
  assign prdata_o = prdata_q;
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
  assign settings_o.init_offset = config_q.init_offset;

  // burst settings, held at zero until the burst registers exist
  assign settings_o.payload_len = '0;
  assign settings_o.preamble_th = '0;
  assign settings_o.sync_th = '0;
  assign settings_o.sync_timeout = '0;

  assign irq_o = 1'b0;

  logic unused_prot;
  assign unused_prot = ^pprot_i;

  `PCR_ASSERT(ReadyInAccess, pready_o |-> psel_i && penable_i)
  `PCR_ASSERT(OneWaitState, psel_i && penable_i && !pready_o |=> pready_o)
  `PCR_ASSERT(ReadyOneClock, pready_o |=> !pready_o)
  `PCR_ASSERT(ResponseOnlyWithReady, !pready_o |-> prdata_o == '0 && !pslverr_o)
  `PCR_ASSERT(ErrorReadsZero, pslverr_o |-> prdata_o == '0)
  `PCR_ASSERT(WriteReadsZero, pready_o && pwrite_i |-> prdata_o == '0)
  `PCR_ASSERT(NoIrq, !irq_o)
  `PCR_ASSERT(ActiveNeedsEnable, active_i |-> $past(enable_o))
  `PCR_ASSERT(ClearWins, write_done && select == SEL_BEAT_COUNT |=> counters_q.beats == '0)
  `PCR_ASSERT(CountersSaturate,
              count_valid_i && !write_done && counters_q.beats == '1 |=> counters_q.beats == '1)
  `PCR_ASSERT_KNOWN(ReadyKnown, pready_o)
  `PCR_ASSERT_KNOWN(ResponseKnown, {prdata_o, pslverr_o})
  `PCR_ASSERT_KNOWN(SettingsKnown, {enable_o, settings_o})

endmodule
