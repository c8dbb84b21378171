package pcr_pkg;

  // widths
  localparam int unsigned IQ_W = 10;
  localparam int unsigned PHASE_W = 10;
  localparam int unsigned MAG_W = 9;
  localparam int unsigned ENV_W = 12;
  localparam int unsigned FREQ_W = 28;
  localparam int unsigned W_W = 24;
  localparam int unsigned RAMP_W = 24;
  localparam int unsigned REL_W = 3;
  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned NUM_POL = 2;
  localparam int unsigned MAX_ALIGN = 47;

  // stage counts, input register to output register
  localparam int unsigned LAT_INGRESS = 5;
  localparam int unsigned LAT_CORDIC = 13;
  localparam int unsigned LAT_TRACK = 11;
  localparam int unsigned LAT_CFO = LAT_TRACK + 2;
  localparam int unsigned LAT_MSDD = 25;
  localparam int unsigned LAT_SLICE = 4;
  localparam int unsigned LAT_EGRESS = 1;
  localparam int unsigned LATENCY_CONT = LAT_INGRESS + LAT_CORDIC + LAT_CFO + LAT_MSDD + LAT_SLICE
                                         + LAT_EGRESS;
  localparam int unsigned LAT_DELAY = 10;
  localparam int unsigned PREAM_LAT = 10;
  localparam int unsigned LATENCY_BURST = LATENCY_CONT + LAT_DELAY;
  localparam int unsigned DRAIN_CLOCKS = LATENCY_CONT + 2;

  // the ingress sideband trails its beat, and the decided envelope sample returns to the
  // ingress ENV_LAG valid beats after its own beat
  localparam int unsigned LAT_SIDEBAND = 10;
  localparam int unsigned LAT_AMP = 4;

  // ENV_LAG is fixed rather than summed from the unit latencies, so retiming a unit leaves the
  // envelope bits unchanged; pcr_ingress_envelope stops elaboration if the loop outgrows it
  localparam int unsigned ENV_LAG = 72;
  localparam int unsigned SAMPLE_W = 15;

  // tracker
  localparam int unsigned TRACK_LAG = 13;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned GAIN_SHIFT_W = 5;
  localparam int unsigned FOLD_W = 14;
  localparam int unsigned RAMP_RATE_SHIFT = 10;
  localparam int unsigned RAMP_RATE_W = FREQ_W - RAMP_RATE_SHIFT;
  localparam int signed MIDDLE_OFFSET = 76;

  // a shift of up to 31 as two one-hot selects, by four and by one
  typedef struct packed {
    logic [7:0] coarse;
    logic [3:0] fine;
  } split_t;

  typedef enum logic [1:0] {
    RING_INNER  = 2'd0,
    RING_MIDDLE = 2'd1,
    RING_OUTER  = 2'd2
  } ring_e;

  localparam int unsigned NUM_RINGS = 3;

  typedef enum logic {
    MOD_QAM16 = 1'b0,
    MOD_QPSK  = 1'b1
  } mod_e;

  typedef struct packed {
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } sample_t;

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic [MAG_W-1:0]   mag;
    ring_e              ring;
    logic               zero;
    logic               sat;
  } polar_t;

  typedef struct packed {
    logic [3:0]  acq_kw;
    logic [3:0]  acq_kr;
    logic [3:0]  trk_kw;
    logic [3:0]  trk_kr;
    logic [15:0] gear_len;
  } gains_t;

  typedef struct packed {
    logic [3:0]  acq_kw;
    logic [3:0]  acq_kr;
    logic [3:0]  trk_kw;
    logic [4:0]  trk_kr;
    logic [11:0] gear_len;
  } apply_gains_t;

  typedef struct packed {
    mod_e                   modulation;
    logic [1:0]             lsel;
    logic                   bypass;
    logic                   rate_seed;
    logic [5:0]             delay0;
    logic [5:0]             delay1;
    gains_t                 gains;
    apply_gains_t           apply_gains;
    logic signed [W_W-1:0]  init_offset;
    logic [19:0]            payload_len;
    logic [7:0]             preamble_th;
    logic [7:0]             sync_th;
    logic [15:0]            sync_timeout;
  } settings_t;

  // gate controls, live rather than latched
  typedef struct packed {
    logic [15:0] open_th;
    logic [15:0] close_th;
    logic [15:0] hold;
  } gate_t;

  // burst events and per-burst results, bound to the beat that carries them
  typedef struct packed {
    logic                     gate_close;
    logic [5:0]               gate_close_lane;
    logic [5:0]               open_lane;
    logic [6:0]               end_lane;
    logic [15:0]              sat_count;
    logic                     seed;
    logic signed [W_W-1:0]    w_seed;
    logic signed [FREQ_W-1:0] r_seed;
    logic                     sync;
    logic [5:0]               sync_lane;
    logic                     nosync;
    logic signed [W_W-1:0]    w;
    logic                     out_of_range;
  } burst_sb_t;

  // travels with every beat
  typedef struct packed {
    logic                      first;
    logic [NUM_POL-1:0][ENV_W-1:0] env;
    settings_t                 settings;
    burst_sb_t                 burst;
  } sideband_t;

  typedef struct packed {
    logic signed [W_W-1:0] offset;
    logic [15:0]           lock;
    logic [15:0]           sat;
    logic                  nosync;
    logic                  truncated;
    logic                  out_of_range;
  } report_t;

  localparam int unsigned REPORT_DEPTH = 16;

  // register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_ALIGN = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_GAIN = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_INIT_OFFSET = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_W_EST = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_BEAT_COUNT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_SAT_COUNT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_ZERO_COUNT = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_APPLY_GAIN = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_GATE_OPEN = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_GATE_CLOSE = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_GATE_HOLD = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_PAYLOAD_LEN = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PREAMBLE_TH = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_SYNC_TH = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_SYNC_TIMEOUT = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_BURST_COUNT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_COUNT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_NOSYNC_COUNT = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_EN = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h074;
  localparam logic [APB_ADDR_W-1:0] ADDR_REPORT_OFFSET = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_REPORT_LOCK = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_REPORT_SAT = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_REPORT_FLAGS = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_REPORT_POP = 12'h090;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5043_5201;
  localparam logic [APB_DATA_W-1:0] CTRL_RESET = 32'h0000_000C;
  localparam logic [APB_DATA_W-1:0] GAIN_RESET = 32'h0040_F762;
  localparam logic [APB_DATA_W-1:0] GAIN_RESET_BURST = 32'h0040_F762;
  localparam logic [APB_DATA_W-1:0] APPLY_GAIN_RESET_CONT = 32'h0101_3931;
  localparam logic [APB_DATA_W-1:0] APPLY_GAIN_RESET_BURST = 32'h0401_1873;

  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_MOD_BIT = 1;
  localparam int unsigned CTRL_LSEL_LSB = 2;
  localparam int unsigned CTRL_BYPASS_BIT = 4;
  localparam int unsigned CTRL_RATE_SEED_BIT = 5;

  // arithmetic helpers shared by the units and their testbenches

  function automatic logic signed [7:0] fold8(input logic [PHASE_W-1:0] value);
    return value[7:0];
  endfunction

  // nearest m * 2^-s to 1/x, m in 8..16, for x in 1..127
  typedef struct packed {
    logic [4:0] m;
    logic [3:0] s;
  } recip_t;

  function automatic recip_t recip(input logic [6:0] x);
    recip_t r;
    unique case (x) inside
      7'd1:        r = '{m: 5'd16, s: 4'd4};
      7'd2:        r = '{m: 5'd16, s: 4'd5};
      7'd3:        r = '{m: 5'd11, s: 4'd5};
      7'd4:        r = '{m: 5'd16, s: 4'd6};
      7'd5:        r = '{m: 5'd13, s: 4'd6};
      7'd6:        r = '{m: 5'd11, s: 4'd6};
      7'd7:        r = '{m: 5'd9, s: 4'd6};
      7'd8:        r = '{m: 5'd16, s: 4'd7};
      7'd9:        r = '{m: 5'd14, s: 4'd7};
      7'd10:       r = '{m: 5'd13, s: 4'd7};
      7'd11:       r = '{m: 5'd12, s: 4'd7};
      7'd12:       r = '{m: 5'd11, s: 4'd7};
      7'd13:       r = '{m: 5'd10, s: 4'd7};
      [7'd14:7'd15]: r = '{m: 5'd9, s: 4'd7};
      7'd16:       r = '{m: 5'd16, s: 4'd8};
      7'd17:       r = '{m: 5'd15, s: 4'd8};
      7'd18:       r = '{m: 5'd14, s: 4'd8};
      [7'd19:7'd20]: r = '{m: 5'd13, s: 4'd8};
      [7'd21:7'd22]: r = '{m: 5'd12, s: 4'd8};
      [7'd23:7'd24]: r = '{m: 5'd11, s: 4'd8};
      [7'd25:7'd26]: r = '{m: 5'd10, s: 4'd8};
      [7'd27:7'd30]: r = '{m: 5'd9, s: 4'd8};
      7'd31:       r = '{m: 5'd8, s: 4'd8};
      [7'd32:7'd33]: r = '{m: 5'd16, s: 4'd9};
      [7'd34:7'd35]: r = '{m: 5'd15, s: 4'd9};
      [7'd36:7'd37]: r = '{m: 5'd14, s: 4'd9};
      [7'd38:7'd40]: r = '{m: 5'd13, s: 4'd9};
      [7'd41:7'd44]: r = '{m: 5'd12, s: 4'd9};
      [7'd45:7'd48]: r = '{m: 5'd11, s: 4'd9};
      [7'd49:7'd53]: r = '{m: 5'd10, s: 4'd9};
      [7'd54:7'd60]: r = '{m: 5'd9, s: 4'd9};
      [7'd61:7'd63]: r = '{m: 5'd8, s: 4'd9};
      [7'd64:7'd66]: r = '{m: 5'd16, s: 4'd10};
      [7'd67:7'd70]: r = '{m: 5'd15, s: 4'd10};
      [7'd71:7'd75]: r = '{m: 5'd14, s: 4'd10};
      [7'd76:7'd81]: r = '{m: 5'd13, s: 4'd10};
      [7'd82:7'd89]: r = '{m: 5'd12, s: 4'd10};
      [7'd90:7'd97]: r = '{m: 5'd11, s: 4'd10};
      [7'd98:7'd107]: r = '{m: 5'd10, s: 4'd10};
      [7'd108:7'd120]: r = '{m: 5'd9, s: 4'd10};
      default:     r = '{m: 5'd8, s: 4'd10};
    endcase
    return r;
  endfunction

  // 8 <= m <= 16 as two shifted terms with signs, so no multiplier is inferred
  function automatic logic signed [31:0] scale_by_m(input logic signed [31:0] value,
                                                    input logic [4:0] m);
    logic signed [31:0] result;
    unique case (m)
      5'd8:    result = value <<< 3;
      5'd9:    result = (value <<< 3) + value;
      5'd10:   result = (value <<< 3) + (value <<< 1);
      5'd11:   result = (value <<< 3) + (value <<< 1) + value;
      5'd12:   result = (value <<< 3) + (value <<< 2);
      5'd13:   result = (value <<< 4) - (value <<< 1) - value;
      5'd14:   result = (value <<< 4) - (value <<< 1);
      5'd15:   result = (value <<< 4) - value;
      default: result = value <<< 4;
    endcase
    return result;
  endfunction

  // ring thresholds, (env * c) >> 9 with c written as shifts and adds
  function automatic logic [12:0] threshold_tentative(input logic [ENV_W-1:0] env,
                                                     input logic outer);
    logic [21:0] e;
    logic [21:0] p;
    e = 22'(env);
    if (outer) p = (e << 6) + (e << 4) + (e << 1) + e;  // 83
    else p = (e << 5) + (e << 4) + e;  // 49
    return 13'(p >> 9);
  endfunction

  // slicer ring threshold factors CIN and COUT, entry b for angle bin b
  localparam int unsigned RING_BINS = 8;
  localparam int unsigned RING_FACTOR_W = 10;
  localparam int unsigned RING_CIN[RING_BINS] = '{58, 53, 50, 47, 45, 44, 43, 43};
  localparam int unsigned RING_COUT[RING_BINS] = '{64, 72, 83, 100, 127, 176, 291, 871};

  function automatic logic [12:0] ring_threshold(input logic [ENV_W-1:0] env,
                                                 input int unsigned factor);
    logic [21:0] p;
    p = '0;
    for (int position = 0; position < RING_FACTOR_W; position++) begin
      if (((factor >> position) & 1) != 0) p += 22'(env) << position;
    end
    return 13'(p >> 9);
  endfunction

  function automatic logic [12:0] threshold_inner(input logic [ENV_W-1:0] env,
                                                  input logic [2:0] bin);
    return ring_threshold(env, RING_CIN[bin]);
  endfunction

  function automatic logic [12:0] threshold_outer(input logic [ENV_W-1:0] env,
                                                  input logic [2:0] bin);
    return ring_threshold(env, RING_COUT[bin]);
  endfunction

  // bin of the folded phase for the ring rule
  function automatic logic [2:0] angle_bin(input logic signed [7:0] folded);
    logic [7:0] magnitude;
    magnitude = folded[7] ? 8'(-folded) : 8'(folded);
    if (magnitude >= 8'd112) return 3'd7;
    return magnitude[6:4];
  endfunction

  // non-adjacent form of a constant, least significant digit first, for shift-add products
  function automatic int unsigned naf_count(input longint value);
    longint      rest;
    int unsigned count;
    rest  = value;
    count = 0;
    while (rest != 0) begin
      if (rest[0]) begin
        rest = rest[1] ? rest + 1 : rest - 1;
        count++;
      end
      rest = rest >>> 1;
    end
    return count;
  endfunction

  function automatic int unsigned naf_shift(input longint value, input int unsigned index);
    longint      rest;
    int unsigned count;
    int unsigned shift;
    rest  = value;
    count = 0;
    shift = 0;
    while (rest != 0) begin
      if (rest[0]) begin
        if (count == index) return shift;
        rest = rest[1] ? rest + 1 : rest - 1;
        count++;
      end
      rest = rest >>> 1;
      shift++;
    end
    return 0;
  endfunction

  function automatic bit naf_negative(input longint value, input int unsigned index);
    longint      rest;
    int unsigned count;
    rest  = value;
    count = 0;
    while (rest != 0) begin
      if (rest[0]) begin
        if (count == index) return rest[1];
        rest = rest[1] ? rest + 1 : rest - 1;
        count++;
      end
      rest = rest >>> 1;
    end
    return 1'b0;
  endfunction

endpackage
