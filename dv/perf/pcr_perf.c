#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pcr_channel.h"
#include "pcr_channel_burst.h"
#include "pcr_model.h"

#define NUM_POL 2
#define MAX_LANES 48
#define SYMBOL_RATE 28.8e9

#define ADDR_CTRL 0x008
#define ADDR_GAIN 0x010
#define ADDR_INIT_OFFSET 0x014
#define ADDR_W_EST 0x01C
#define ADDR_APPLY_GAIN 0x02C
#define ADDR_GATE_OPEN 0x040
#define ADDR_GATE_CLOSE 0x044
#define ADDR_GATE_HOLD 0x048
#define ADDR_PAYLOAD_LEN 0x04C
#define ADDR_PREAMBLE_TH 0x050
#define ADDR_SYNC_TH 0x054
#define ADDR_SYNC_TIMEOUT 0x058
#define CTRL_RATE_SEED 0x20u

/* burst settings of the measurements */
#define GATE_OPEN 600
#define GATE_CLOSE 400
#define GATE_HOLD 47
#define PREAMBLE_TH 100
#define SYNC_TH 110
#define SYNC_TIMEOUT 400
#define LEAD_GUARD 480
#define MAX_BURSTS 4096
#define OFFSET_PATTERN 4
typedef struct {
  int qpsk;
  int lsel;
  int bypass;
  double esn0_db;
  double offset_rs;
  double init_offset_rs;
  double chirp_hz_per_s;
  double linewidth_hz;
  double phase_deg;
  long long beats;
  long long skip;
  long long run_from;
  int seed;
  unsigned gain;
  unsigned apply_gain;
  int gain_set;
  int apply_gain_set;
  int burst;
  int bursts;
  int payload;
  int guard;
  double step_rs;
  int rate_seed;
} options_t;

typedef struct {
  long long bits;
  long long bit_errors;
  long long symbols;
  long long symbol_errors;
  long long ring_bit_errors;
} tally_t;

static void usage(void) {
  fprintf(stderr,
          "usage: pcr_perf [-m qam16|qpsk] [-l lsel] [-b] [-e esn0_db] [-f offset_rs]\n"
          "                [-i init_offset_rs] [-c chirp_hz_per_s] [-w linewidth_hz] [-p phase_deg]\n"
          "                [-n beats] [-s skip_beats] [-r run_from_beat] [-g gain] [-a apply_gain]\n"
          "                [-S seed]\n"
          "       pcr_perf -B [-m qam16|qpsk] [-l lsel] [-e esn0_db] [-f offset_rs] [-d step_rs]\n"
          "                [-N bursts] [-P payload] [-G guard] [-c chirp_hz_per_s] [-w linewidth_hz]\n"
          "                [-R] [-g gain] [-a apply_gain] [-S seed]\n");
  exit(2);
}

static double number(const char* text) {
  char* end;
  double value = strtod(text, &end);
  if (end == text || *end != '\0') usage();
  return value;
}

static void parse(int argc, char** argv, options_t* opt) {
  int index;
  memset(opt, 0, sizeof *opt);
  opt->lsel = 3;
  opt->esn0_db = 20.0;
  opt->beats = 4096;
  opt->skip = 128;
  opt->run_from = 1;
  opt->seed = 1;
  opt->bursts = 64;
  opt->payload = 4096;
  opt->guard = 192;
  for (index = 1; index < argc; index++) {
    const char* flag = argv[index];
    const char* value = (index + 1 < argc) ? argv[index + 1] : NULL;
    if (strcmp(flag, "-b") == 0) {
      opt->bypass = 1;
      continue;
    }
    if (strcmp(flag, "-B") == 0) {
      opt->burst = 1;
      continue;
    }
    if (strcmp(flag, "-R") == 0) {
      opt->rate_seed = 1;
      continue;
    }
    if (value == NULL || flag[0] != '-' || strlen(flag) != 2) usage();
    index++;
    switch (flag[1]) {
      case 'm':
        if (strcmp(value, "qpsk") == 0)
          opt->qpsk = 1;
        else if (strcmp(value, "qam16") == 0)
          opt->qpsk = 0;
        else
          usage();
        break;
      case 'l':
        opt->lsel = (int)number(value);
        if (opt->lsel < 0 || opt->lsel > 3) usage();
        break;
      case 'e':
        opt->esn0_db = number(value);
        break;
      case 'f':
        opt->offset_rs = number(value);
        break;
      case 'i':
        opt->init_offset_rs = number(value);
        break;
      case 'c':
        opt->chirp_hz_per_s = number(value);
        break;
      case 'w':
        opt->linewidth_hz = number(value);
        break;
      case 'p':
        opt->phase_deg = number(value);
        break;
      case 'n':
        opt->beats = (long long)number(value);
        break;
      case 's':
        opt->skip = (long long)number(value);
        break;
      case 'r':
        opt->run_from = (long long)number(value);
        break;
      case 'g':
        opt->gain = (unsigned)strtoul(value, NULL, 0);
        opt->gain_set = 1;
        break;
      case 'a':
        opt->apply_gain = (unsigned)strtoul(value, NULL, 0);
        opt->apply_gain_set = 1;
        break;
      case 'S':
        opt->seed = (int)number(value);
        break;
      case 'N':
        opt->bursts = (int)number(value);
        break;
      case 'P':
        opt->payload = (int)number(value);
        break;
      case 'G':
        opt->guard = (int)number(value);
        break;
      case 'd':
        opt->step_rs = number(value);
        break;
      default:
        usage();
    }
  }
  if (opt->beats < 1 || opt->skip < 0 || opt->skip >= opt->beats || opt->run_from < 0) usage();
  if (opt->bursts < 1 || opt->bursts > MAX_BURSTS || opt->payload < 1 || opt->payload > 0xFFFFF ||
      opt->guard < 192)
    usage();
}

static unsigned get_bits(const svBitVecVal* words, int lsb, int width) {
  unsigned value = 0;
  int bit;
  for (bit = 0; bit < width; bit++) {
    int position = lsb + bit;
    value |= ((unsigned)(words[position >> 5] >> (position & 31)) & 1u) << bit;
  }
  return value;
}

static int popcount4(unsigned value) {
  return (int)((value & 1u) + ((value >> 1) & 1u) + ((value >> 2) & 1u) + ((value >> 3) & 1u));
}

static void fail(const char* message) {
  fprintf(stderr, "pcr_perf: %s\n", message);
  exit(1);
}

/* bursts separated by guards, each burst's payload compared from its symbol 0 */
#define HEAD_SYMBOLS 1024

static int run_burst(const options_t* opt) {
  static const int pattern[OFFSET_PATTERN] = {0, 1, 0, -1};
  const int lanes = MAX_LANES;
  svBitVecVal tdata[MAX_LANES * 40 / 32 + 1];
  svBitVecVal out_data[MAX_LANES * 8 / 32 + 1];
  svBitVecVal out_keep[MAX_LANES / 32 + 1];
  svBitVecVal out_user[(MAX_LANES * 6 + 1) / 32 + 1];
  tally_t counted = {0, 0, 0, 0, 0}, head = {0, 0, 0, 0, 0};
  long long run_length[NUM_POL] = {0, 0}, longest_run = 0, longest_run_index = -1;
  long long edge, first_beat_edge, beat, beats, out_edge, latency;
  long long* payload_start;
  long long* burst_longest_run;
  int* delivered;
  signed char* sent;
  int bits_per_symbol = opt->qpsk ? 2 : 4, mask = opt->qpsk ? 3 : 15;
  int missed = 0, stray = 0, current = -1, longest_run_burst = -1, tlast, burst, pol, lane;
  long long count = 0;
  unsigned ctrl;
  void* model;
  void* channel;

  if ((long long)opt->bursts * opt->payload > (1LL << 24)) fail("too many payload symbols");
  model = pcr_model_new(lanes, 1);
  channel = pcr_burst_channel_new(lanes, opt->seed);
  sent = (signed char*)malloc((size_t)opt->bursts * (size_t)opt->payload * NUM_POL);
  delivered = (int*)calloc((size_t)opt->bursts, sizeof *delivered);
  payload_start = (long long*)malloc((size_t)opt->bursts * sizeof *payload_start);
  burst_longest_run = (long long*)calloc((size_t)opt->bursts, sizeof *burst_longest_run);
  if (model == NULL || channel == NULL || sent == NULL || delivered == NULL || payload_start == NULL ||
      burst_longest_run == NULL)
    fail("cannot create the model, the channel or the tallies");
  memset(sent, -1, (size_t)opt->bursts * (size_t)opt->payload * NUM_POL);
  pcr_model_reset(model);

  /* bursts, with the offset stepping by step_rs in the cycle 0, +1, 0, -1 */
  pcr_burst_channel_set_modulation(channel, opt->qpsk);
  pcr_burst_channel_set_noise(channel, 1, opt->esn0_db);
  pcr_burst_channel_set_linewidth(channel, opt->linewidth_hz / SYMBOL_RATE);
  pcr_burst_channel_set_chirp(channel, opt->chirp_hz_per_s);
  pcr_burst_channel_add_segment(channel, PCR_SEGMENT_GUARD, LEAD_GUARD, 0.0, 0.0);
  for (burst = 0; burst < opt->bursts; burst++) {
    double offset = opt->offset_rs + opt->step_rs * pattern[burst % OFFSET_PATTERN];
    double phase = fmod(97.3 * burst + 41.0 * opt->seed, 360.0);
    if (pcr_burst_channel_add_burst(channel, offset, phase, 1.0, opt->payload, PCR_BURST_FULL) !=
        burst)
      fail("cannot queue a burst");
    pcr_burst_channel_add_segment(channel, PCR_SEGMENT_GUARD, opt->guard, 0.0, 0.0);
    payload_start[burst] = pcr_burst_channel_payload_start(channel, burst);
  }

  /* settings, then enable */
  edge = 2;
  {
    static const int addresses[] = {ADDR_GATE_OPEN,   ADDR_GATE_CLOSE,  ADDR_GATE_HOLD,
                                    ADDR_PAYLOAD_LEN, ADDR_PREAMBLE_TH, ADDR_SYNC_TH,
                                    ADDR_SYNC_TIMEOUT, ADDR_GAIN,       ADDR_APPLY_GAIN};
    unsigned values[9];
    int set[9] = {1, 1, 1, 1, 1, 1, 1, 0, 0};
    int index;
    set[7] = opt->gain_set;
    set[8] = opt->apply_gain_set;
    values[7] = opt->gain;
    values[8] = opt->apply_gain;
    values[0] = GATE_OPEN;
    values[1] = GATE_CLOSE;
    values[2] = GATE_HOLD;
    values[3] = (unsigned)opt->payload;
    values[4] = PREAMBLE_TH;
    values[5] = SYNC_TH;
    values[6] = SYNC_TIMEOUT;
    for (index = 0; index < 9; index++, edge += 2)
      if (set[index] && pcr_model_apb_write(model, edge, addresses[index], values[index], 0xF))
        fail("register write failed");
  }
  ctrl = 1u | ((unsigned)opt->qpsk << 1) | ((unsigned)opt->lsel << 2) |
         ((unsigned)opt->bypass << 4) | (opt->rate_seed ? CTRL_RATE_SEED : 0u);
  if (pcr_model_apb_write(model, edge, ADDR_CTRL, ctrl, 0xF)) fail("CTRL write failed");
  first_beat_edge = edge + 1;
  latency = pcr_model_latency(model);
  beats = (pcr_burst_channel_queued(channel) + lanes - 1) / lanes + latency + 4;

  for (beat = 0; beat < beats; beat++) {
    edge = first_beat_edge + beat;
    pcr_burst_channel_beat(channel, tdata);
    for (lane = 0; lane < lanes; lane++) {
      int index = pcr_burst_channel_payload_index(channel, lane);
      int owner = pcr_burst_channel_burst(channel, lane);
      if (index < 0 || owner < 0 || owner >= opt->bursts) continue;
      for (pol = 0; pol < NUM_POL; pol++)
        sent[((size_t)owner * opt->payload + index) * NUM_POL + pol] =
            (signed char)pcr_burst_channel_sent(channel, pol, lane);
    }
    pcr_model_beat_in(model, edge, tdata);

    /* payload lanes in order, each burst found by the lane of its start marker */
    while (pcr_model_beat_out(model, out_data, out_keep, out_user, &tlast, &out_edge)) {
      long long in_beat = out_edge - latency - first_beat_edge;
      int first_lane = -1;
      for (lane = 0; lane < lanes && first_lane < 0; lane++)
        if (get_bits(out_keep, lane, 1)) first_lane = lane;
      if (get_bits(out_user, 6 * lanes, 1) && first_lane >= 0) {
        long long symbol = in_beat * lanes + first_lane;
        current = -1;
        for (burst = 0; burst < opt->bursts; burst++)
          if (payload_start[burst] == symbol && delivered[burst] == 0) current = burst;
        if (current < 0) stray++;
        count = 0;
        run_length[0] = run_length[1] = 0;
      }
      for (lane = 0; lane < lanes; lane++) {
        if (!get_bits(out_keep, lane, 1)) continue;
        if (current < 0 || count >= opt->payload) {
          stray++;
          continue;
        }
        for (pol = 0; pol < NUM_POL; pol++) {
          int expected = sent[((size_t)current * opt->payload + count) * NUM_POL + pol];
          unsigned difference;
          int wrong;
          if (expected < 0) fail("payload symbol without a sent nibble");
          difference = (get_bits(out_data, 8 * lane + 4 * pol, 4) ^ (unsigned)expected) & (unsigned)mask;
          wrong = difference != 0;
          counted.bits += bits_per_symbol;
          counted.bit_errors += popcount4(difference);
          counted.symbols++;
          counted.symbol_errors += wrong;
          counted.ring_bit_errors += popcount4(difference & 12u);
          if (count < HEAD_SYMBOLS) {
            head.bits += bits_per_symbol;
            head.bit_errors += popcount4(difference);
          }
          run_length[pol] = wrong ? run_length[pol] + 1 : 0;
          if (run_length[pol] > burst_longest_run[current]) burst_longest_run[current] = run_length[pol];
          if (run_length[pol] > longest_run) {
            longest_run = run_length[pol];
            longest_run_burst = current;
            longest_run_index = count;
          }
        }
        count++;
      }
      if (tlast && current >= 0) {
        delivered[current] = (int)count;
        current = -1;
      }
    }
  }
  for (burst = 0; burst < opt->bursts; burst++) missed += delivered[burst] != opt->payload;
  if (counted.bits == 0) fail("no bits counted");

  printf("mod=%s burst=1 lsel=%d esn0_db=%.4f offset_rs=%.6f step_rs=%.6f chirp_hz_per_s=%.6g "
         "linewidth_hz=%.6g bypass=%d rate_seed=%d seed=%d bursts=%d payload=%d guard=%d bits=%lld "
         "bit_errors=%lld ring_bit_errors=%lld ber=%.6e symbols=%lld symbol_errors=%lld "
         "head_bits=%lld head_bit_errors=%lld head_ber=%.6e longest_run=%lld longest_run_burst=%d "
         "longest_run_index=%lld missed=%d stray=%d burst_runs=",
         opt->qpsk ? "qpsk" : "qam16", opt->lsel, opt->esn0_db, opt->offset_rs, opt->step_rs,
         opt->chirp_hz_per_s, opt->linewidth_hz, opt->bypass, opt->rate_seed, opt->seed, opt->bursts, opt->payload,
         opt->guard, counted.bits, counted.bit_errors, counted.ring_bit_errors,
         (double)counted.bit_errors / (double)counted.bits, counted.symbols, counted.symbol_errors,
         head.bits, head.bit_errors, head.bits ? (double)head.bit_errors / (double)head.bits : 0.0,
         longest_run, longest_run_burst, longest_run_index, missed, stray);
  for (burst = 0; burst < opt->bursts; burst++)
    printf("%s%lld", burst ? "," : "", burst_longest_run[burst]);
  printf("\n");

  free(sent);
  free(delivered);
  free(payload_start);
  free(burst_longest_run);
  pcr_model_free(model);
  pcr_burst_channel_free(channel);
  return 0;
}

int main(int argc, char** argv) {
  options_t opt;
  const int lanes = MAX_LANES;
  svBitVecVal tdata[MAX_LANES * 40 / 32 + 1];
  svBitVecVal out_data[MAX_LANES * 8 / 32 + 1];
  svBitVecVal out_keep[MAX_LANES / 32 + 1];
  svBitVecVal out_user[(MAX_LANES * 6 + 1) / 32 + 1];
  int sent[NUM_POL][MAX_LANES];
  int cartesian[NUM_POL][MAX_LANES];
  tally_t counted = {0, 0, 0, 0, 0}, known = {0, 0, 0, 0, 0}, from_start = {0, 0, 0, 0, 0};
  long long run_length[NUM_POL] = {0, 0}, counted_run_length[NUM_POL] = {0, 0};
  long long longest_run = 0, longest_run_symbol = -1, longest_run_counted = 0;
  long long edge = 0, beat, first_beat_edge, out_edge;
  int bits_per_symbol, mask, tlast, pol, lane, w_code;
  unsigned w_est = 0, ctrl, init_code;
  void* model;
  void* channel;

  parse(argc, argv, &opt);
  if (opt.burst) return run_burst(&opt);
  bits_per_symbol = opt.qpsk ? 2 : 4;
  mask = opt.qpsk ? 3 : 15;

  model = pcr_model_new(lanes, 0);
  channel = pcr_channel_new(lanes, opt.seed);
  if (model == NULL || channel == NULL) fail("cannot create the model or the channel");
  pcr_model_reset(model);

  /* transmitter and channel */
  pcr_channel_set_modulation(channel, opt.qpsk);
  pcr_channel_set_scale(channel, opt.qpsk ? 250.0 : 100.0);
  pcr_channel_set_noise(channel, 1, opt.esn0_db);
  pcr_channel_set_phase(channel, opt.phase_deg, opt.phase_deg, opt.linewidth_hz / SYMBOL_RATE);
  pcr_channel_set_frequency(channel, opt.offset_rs, opt.chirp_hz_per_s);

  /* settings, then enable */
  init_code = (unsigned)llround(opt.init_offset_rs * 16777216.0) & 0xFFFFFFu;
  ctrl = 1u | ((unsigned)opt.qpsk << 1) | ((unsigned)opt.lsel << 2) | ((unsigned)opt.bypass << 4);
  edge = 2;
  if (opt.gain_set && pcr_model_apb_write(model, edge, ADDR_GAIN, opt.gain, 0xF))
    fail("GAIN write failed");
  edge += 2;
  if (opt.apply_gain_set && pcr_model_apb_write(model, edge, ADDR_APPLY_GAIN, opt.apply_gain, 0xF))
    fail("APPLY_GAIN write failed");
  edge += 2;
  if (pcr_model_apb_write(model, edge, ADDR_INIT_OFFSET, init_code, 0xF))
    fail("INIT_OFFSET write failed");
  edge += 2;
  if (pcr_model_apb_write(model, edge, ADDR_CTRL, ctrl, 0xF)) fail("CTRL write failed");
  first_beat_edge = edge + 1;

  for (beat = 0; beat < opt.beats; beat++) {
    edge = first_beat_edge + beat;
    pcr_channel_beat(channel, tdata);
    for (pol = 0; pol < NUM_POL; pol++) {
      for (lane = 0; lane < lanes; lane++) {
        sent[pol][lane] = pcr_channel_sent(channel, pol, lane);
        cartesian[pol][lane] = pcr_channel_cartesian(channel, pol, lane);
      }
    }
    pcr_model_beat_in(model, edge, tdata);
    if (!pcr_model_beat_out(model, out_data, out_keep, out_user, &tlast, &out_edge))
      fail("accepted beat produced no output beat");
    if (out_edge != edge + pcr_model_latency(model)) fail("output beat at an unexpected edge");
    if (beat == 0 && !get_bits(out_user, 6 * lanes, 1)) fail("start marker missing on beat 0");

    /* decisions against the sent nibbles */
    for (lane = 0; lane < lanes; lane++) {
      for (pol = 0; pol < NUM_POL; pol++) {
        unsigned decided = get_bits(out_data, 8 * lane + 4 * pol, 4);
        unsigned difference;
        int wrong;
        long long symbol = beat * lanes + lane;
        if (sent[pol][lane] == PCR_NIBBLE_NONE) continue;
        difference = (decided ^ (unsigned)sent[pol][lane]) & (unsigned)mask;
        wrong = difference != 0;
        if (beat >= opt.run_from) {
          from_start.bits += bits_per_symbol;
          from_start.bit_errors += popcount4(difference);
          from_start.symbols++;
          from_start.symbol_errors += wrong;
          run_length[pol] = wrong ? run_length[pol] + 1 : 0;
          if (run_length[pol] > longest_run) {
            longest_run = run_length[pol];
            longest_run_symbol = symbol;
          }
        }
        if (beat >= opt.skip) {
          counted.bits += bits_per_symbol;
          counted.bit_errors += popcount4(difference);
          counted.symbols++;
          counted.symbol_errors += wrong;
          counted.ring_bit_errors += popcount4(difference & 12u);
          counted_run_length[pol] = wrong ? counted_run_length[pol] + 1 : 0;
          if (counted_run_length[pol] > longest_run_counted)
            longest_run_counted = counted_run_length[pol];
          if (cartesian[pol][lane] != PCR_NIBBLE_NONE) {
            unsigned known_difference =
                ((unsigned)cartesian[pol][lane] ^ (unsigned)sent[pol][lane]) & (unsigned)mask;
            known.bits += bits_per_symbol;
            known.bit_errors += popcount4(known_difference);
            known.symbols++;
            known.symbol_errors += known_difference != 0;
            known.ring_bit_errors += popcount4(known_difference & 12u);
          }
        }
      }
    }
  }

  /* final applied frequency, visible 31 clocks after the last beat in the continuous build */
  edge += 40;
  if (pcr_model_apb_read(model, edge, ADDR_W_EST, &w_est)) fail("W_EST read failed");
  w_code = (int)(w_est & 0xFFFFFFu);
  if (w_code & 0x800000) w_code -= 0x1000000;
  if (counted.bits == 0) fail("no bits counted");

  printf("mod=%s lsel=%d bypass=%d esn0_db=%.4f offset_rs=%.6f init_offset_rs=%.6f "
         "chirp_hz_per_s=%.6g linewidth_hz=%.6g seed=%d beats=%lld skip=%lld run_from=%lld "
         "bits=%lld bit_errors=%lld ring_bit_errors=%lld ber=%.6e symbols=%lld symbol_errors=%lld "
         "known_bits=%lld known_bit_errors=%lld known_ring_bit_errors=%lld known_ber=%.6e "
         "start_bits=%lld start_bit_errors=%lld start_ber=%.6e longest_run=%lld "
         "longest_run_end=%lld longest_run_counted=%lld w_final_rs=%.6f channel_frequency_rs=%.6f\n",
         opt.qpsk ? "qpsk" : "qam16", opt.lsel, opt.bypass, opt.esn0_db, opt.offset_rs,
         opt.init_offset_rs, opt.chirp_hz_per_s, opt.linewidth_hz, opt.seed, opt.beats, opt.skip,
         opt.run_from, counted.bits, counted.bit_errors, counted.ring_bit_errors,
         (double)counted.bit_errors / (double)counted.bits, counted.symbols, counted.symbol_errors,
         known.bits, known.bit_errors, known.ring_bit_errors, known.bits ? (double)known.bit_errors / (double)known.bits : 0.0,
         from_start.bits, from_start.bit_errors,
         from_start.bits ? (double)from_start.bit_errors / (double)from_start.bits : 0.0, longest_run,
         longest_run_symbol, longest_run_counted, w_code / 16777216.0, pcr_channel_frequency_rs(channel));

  pcr_model_free(model);
  pcr_channel_free(channel);
  return 0;
}
