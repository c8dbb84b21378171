#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pcr_channel.h"
#include "pcr_model.h"

#define NUM_POL 2
#define MAX_LANES 48
#define SYMBOL_RATE 28.8e9

#define ADDR_CTRL 0x008
#define ADDR_GAIN 0x010
#define ADDR_INIT_OFFSET 0x014
#define ADDR_W_EST 0x01C
#define GAIN_RESET 0x0040F762u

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
          "                [-n beats] [-s skip_beats] [-r run_from_beat] [-g gain] [-S seed]\n");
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
  opt->gain = GAIN_RESET;
  for (index = 1; index < argc; index++) {
    const char* flag = argv[index];
    const char* value = (index + 1 < argc) ? argv[index + 1] : NULL;
    if (strcmp(flag, "-b") == 0) {
      opt->bypass = 1;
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
        break;
      case 'S':
        opt->seed = (int)number(value);
        break;
      default:
        usage();
    }
  }
  if (opt->beats < 1 || opt->skip < 0 || opt->skip >= opt->beats || opt->run_from < 0) usage();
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
  if (pcr_model_apb_write(model, edge, ADDR_GAIN, opt.gain, 0xF)) fail("GAIN write failed");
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

  /* final applied frequency, visible 16 clocks after the last beat */
  edge += 20;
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
