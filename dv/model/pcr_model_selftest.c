#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pcr_model_int.h"

#define LANES 48
#define IN_WORDS ((LANES * 40 + 31) / 32)
#define OUT_WORDS ((LANES * 8 + 31) / 32)
#define USER_WORDS ((LANES * 6 + 1 + 31) / 32)
#define PI 3.14159265358979323846

static int passed, failed;

static void check(int condition, const char* name) {
  if (condition) {
    passed++;
    if (getenv("PCR_SELFTEST_VERBOSE")) printf("pass %s\n", name);
  } else {
    failed++;
    printf("FAIL %s\n", name);
  }
}

/* small deterministic generator, independent of the C library */
static uint32_t rng_state = 12345u;
static uint32_t rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

static void set_field(svBitVecVal* words, int lsb, int width, unsigned value) {
  int bit;
  for (bit = 0; bit < width; bit++) {
    int position = lsb + bit;
    words[position >> 5] &= ~(1u << (position & 31));
    words[position >> 5] |= ((value >> bit) & 1u) << (position & 31);
  }
}

static unsigned get_field(const svBitVecVal* words, int lsb, int width) {
  unsigned value = 0;
  int bit;
  for (bit = 0; bit < width; bit++) {
    int position = lsb + bit;
    value |= ((words[position >> 5] >> (position & 31)) & 1u) << bit;
  }
  return value;
}

static void put_symbol(svBitVecVal* tdata, int lanes, int pol, int lane, int i, int q) {
  int lsb = (pol * lanes + lane) * 20;
  set_field(tdata, lsb, 10, (unsigned)i & 0x3FF);
  set_field(tdata, lsb + 10, 10, (unsigned)q & 0x3FF);
}

static double circular_error(double value, double reference, double period) {
  double error = fmod(value - reference, period);
  if (error > period / 2) error -= period;
  if (error < -period / 2) error += period;
  return error;
}

/*
 * each of the 12 steps floors y by up to one LSB of the 4x scaled input, which is about
 * 1/(4|v|) rad of phase, so 489/|v| phase LSB over all steps. rounding and the angle table
 * add less than one LSB.
 */
static double phase_bound(double magnitude) { return 1.0 + 489.0 / magnitude; }

/* converter against atan2 and hypot */
static void test_converter(void) {
  double worst_phase = 0, worst_mag = 0, worst_estimate = 0;
  int i, q, bad_phase = 0, bad_mag = 0, bad_estimate = 0, phase, rho;
  char name[96];

  pcr_convert(0, 0, &phase, &rho);
  check(phase == 0 && rho == 0, "converter zero input");

  for (i = -512; i <= 511; i += (i > -16 && i < 16) ? 1 : 3) {
    for (q = -512; q <= 511; q += (q > -16 && q < 16) ? 1 : 3) {
      double exact_phase, exact_mag, error;
      if (i == 0 && q == 0) continue;
      pcr_convert(i, q, &phase, &rho);
      exact_phase = atan2(q, i) / (2 * PI) * 1024.0;
      exact_mag = hypot(i, q);
      error = fabs(circular_error(phase, exact_phase, 1024.0));
      if (error > worst_phase && exact_mag >= 256) worst_phase = error;
      if (error > phase_bound(exact_mag)) bad_phase++;
      error = fabs(rho - 0.669 * exact_mag);
      if (error > worst_mag) worst_mag = error;
      if (error > 1.5 + 0.002 * exact_mag) bad_mag++;
      error = (pcr_magnitude_estimate(i, q) - exact_mag) / exact_mag;
      if (fabs(error) > worst_estimate) worst_estimate = fabs(error);
      if (fabs(pcr_magnitude_estimate(i, q) - exact_mag) > 0.014 * exact_mag + 1.0)
        bad_estimate++;
    }
  }
  snprintf(name, sizeof name, "converter phase within 1 + 489/|v| LSB (worst %.3f above 256)",
           worst_phase);
  check(bad_phase == 0, name);
  snprintf(name, sizeof name, "converter magnitude within 1.5 LSB + 0.2 %% (worst %.3f)",
           worst_mag);
  check(bad_mag == 0, name);
  snprintf(name, sizeof name, "magnitude estimate within 1.4 %% + 1 LSB (worst %.4f)",
           worst_estimate);
  check(bad_estimate == 0, name);

  pcr_convert(-512, 0, &phase, &rho);
  check(phase == 512 && abs(rho - 343) <= 1, "converter at -512 + 0j");
  pcr_convert(-512, -512, &phase, &rho);
  check(phase == 640 && abs(rho - 484) <= 2, "converter at -512 - 512j");
  pcr_convert(0, -512, &phase, &rho);
  check(phase == 768, "converter at -512j");
}

/* reciprocal table against its formula */
static void test_recip(void) {
  int x, bad = 0;
  for (x = 1; x <= 127; x++) {
    int shift, m, log2x = 0, expected_m;
    while ((2 << log2x) <= x) log2x++;
    m = pcr_recip(x, &shift);
    expected_m = ((1 << (log2x + 5)) + x) / (2 * x);
    if (shift != log2x + 4 || m != expected_m || m < 8 || m > 16) bad++;
  }
  check(bad == 0, "recip table matches its formula for 1..127");
}

/* envelope of a constant-magnitude input */
static void test_envelope(void) {
  static const int radius[] = {40, 150, 300, 500};
  size_t index;
  for (index = 0; index < sizeof radius / sizeof radius[0]; index++) {
    pcr_ingress_t ingress;
    pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES];
    int in_i[PCR_NUM_POL * LANES], in_q[PCR_NUM_POL * LANES];
    int env[PCR_NUM_POL] = {0, 0};
    int beat, lane;
    double expected = 0.669 * radius[index];
    char name[96];

    pcr_ingress_clear(&ingress, LANES, 0, 0);
    for (beat = 0; beat < 300; beat++) {
      for (lane = 0; lane < PCR_NUM_POL * LANES; lane++) {
        double angle = 2 * PI * (rng() % 100000) / 100000.0;
        in_i[lane] = (int)lround(radius[index] * cos(angle));
        in_q[lane] = (int)lround(radius[index] * sin(angle));
      }
      pcr_ingress_beat(&ingress, in_i, in_q, symbols, env);
    }
    snprintf(name, sizeof name, "envelope of radius %d is %.2f, expected %.2f", radius[index],
             env[0] / 8.0, expected);
    check(fabs(env[0] / 8.0 - expected) <= 0.02 * expected + 0.5 &&
              fabs(env[1] / 8.0 - expected) <= 0.02 * expected + 0.5,
          name);
  }
}

/* test bench around the whole-block model */
typedef struct {
  void* model;
  int lanes;
  long long edge;
  long long in_edge[4096];
  int beats_in;
} bench_t;

static void bench_open(bench_t* bench, int lanes) {
  memset(bench, 0, sizeof *bench);
  bench->lanes = lanes;
  bench->model = pcr_model_new(lanes, 0);
  if (bench->model == NULL) {
    printf("FAIL model could not be created\n");
    exit(1);
  }
  pcr_model_reset(bench->model);
  bench->edge = 10;
}

/* one APB access completes three edges after the previous event */
static unsigned bench_write(bench_t* bench, int addr, unsigned data, int strb) {
  bench->edge += 3;
  return pcr_model_apb_write(bench->model, bench->edge, addr, data, strb);
}

static unsigned bench_read(bench_t* bench, int addr, unsigned* data) {
  bench->edge += 3;
  return pcr_model_apb_read(bench->model, bench->edge, addr, data);
}

static void bench_beat(bench_t* bench, const svBitVecVal* tdata) {
  bench->edge++;
  pcr_model_beat_in(bench->model, bench->edge, tdata);
  if (bench->beats_in < 4096) bench->in_edge[bench->beats_in] = bench->edge;
  bench->beats_in++;
}

/* differential transmitter of the algorithm chapter */
typedef struct {
  int quadrant[PCR_NUM_POL];
} transmitter_t;

static void transmit(transmitter_t* tx, int mod, int pol, int nibble, double amplitude,
                     double angle, int* i, int* q) {
  static const int inverse_gray[4] = {0, 1, 3, 2};
  static const int point_x[4] = {1, 1, 3, 3};
  static const int point_y[4] = {1, 3, 1, 3};
  int ring = mod == PCR_MOD_QPSK ? 0 : (nibble >> 2) & 3;
  double x, y, turn;

  tx->quadrant[pol] = (tx->quadrant[pol] + inverse_gray[nibble & 3]) & 3;
  turn = tx->quadrant[pol] * PI / 2 + angle;
  x = amplitude * point_x[ring];
  y = amplitude * point_y[ring];
  *i = (int)lround(x * cos(turn) - y * sin(turn));
  *q = (int)lround(x * sin(turn) + y * cos(turn));
  if (*i > 511) *i = 511;
  if (*i < -511) *i = -511;
  if (*q > 511) *q = 511;
  if (*q < -511) *q = -511;
}

typedef struct {
  int mod;
  int lsel;
  double init_offset;
  double delta;
  int delay[PCR_NUM_POL];
  int bubbles;
  int bypass;
  int lanes;
  int beats;
} link_case_t;

typedef struct {
  int errors_after_skip;
  int last_error_beat;
  int zero_rel_after_skip;
  int format_errors;
  int marker_errors;
  int latency_errors;
  int bubble_count;
  long long w_est_error;
} link_result_t;

#define LINK_BEATS_MAX 600
/* beats skipped after a frequency step, the acquisition gear of the reset GAIN */
#define SKIP_BEATS_OFFSET 64

/* one phase LSB per symbol */
#define W_EST_TOLERANCE (1 << 14)

static int sent[PCR_NUM_POL][LINK_BEATS_MAX * LANES];
static int got_nibble[PCR_NUM_POL][LINK_BEATS_MAX * LANES];
static int got_rel[PCR_NUM_POL][LINK_BEATS_MAX * LANES];

static link_result_t run_link(const link_case_t* link, int skip_beats) {
  int lanes = link->lanes ? link->lanes : LANES;
  bench_t bench;
  transmitter_t tx = {{0, 0}};
  link_result_t result;
  svBitVecVal tdata[IN_WORDS];
  svBitVecVal out_data[OUT_WORDS], out_keep[2], out_user[USER_WORDS];
  double amplitude = link->mod == PCR_MOD_QPSK ? 300.0 : 100.0;
  double start_angle[PCR_NUM_POL] = {0.3, -2.1};
  int init_offset = (int)lround(link->init_offset * (1 << 24));
  double frequency = (double)init_offset / (1 << 24) + link->delta;
  int beat, lane, pol, index, tlast, count = 0;
  long long out_edge;
  unsigned ctrl;

  memset(&result, 0, sizeof result);
  result.last_error_beat = -1;
  bench_open(&bench, lanes);

  bench_write(&bench, 0x014, (unsigned)init_offset & 0xFFFFFF, 0xF);
  bench_write(&bench, 0x00C, (unsigned)(link->delay[0] | (link->delay[1] << 8)), 0xF);
  ctrl = 1u | ((unsigned)link->mod << 1) | ((unsigned)link->lsel << 2) |
         ((unsigned)link->bypass << 4);
  bench_write(&bench, 0x008, ctrl, 0xF);

  for (beat = 0; beat < link->beats; beat++) {
    while (link->bubbles && rng() % 4 == 0) {
      bench.edge++;
      result.bubble_count++;
    }
    memset(tdata, 0, sizeof tdata);
    for (pol = 0; pol < PCR_NUM_POL; pol++) {
      for (lane = 0; lane < lanes; lane++) {
        int k = beat * lanes + lane;
        int nibble = (int)(rng() & (link->mod == PCR_MOD_QPSK ? 3 : 15));
        int i, q;
        double angle = start_angle[pol] + 2 * PI * fmod(frequency * k, 1.0);
        sent[pol][k] = nibble;
        transmit(&tx, link->mod, pol, nibble, amplitude, angle, &i, &q);
        put_symbol(tdata, lanes, pol, lane, i, q);
      }
    }
    bench_beat(&bench, tdata);
  }

  /* applied frequency after the run */
  {
    unsigned w_est;
    long long expected = llround(frequency * (1 << 24));
    expected = ((expected + (1 << 23)) & 0xFFFFFF) - (1 << 23);
    pcr_model_apb_read(bench.model, bench.edge + 40, 0x01C, &w_est);
    result.w_est_error = link->bypass ? (long long)w_est : (int)w_est - expected;
  }

  /* collect and check the format */
  while (pcr_model_beat_out(bench.model, out_data, out_keep, out_user, &tlast, &out_edge)) {
    if (count >= link->beats) {
      result.format_errors++;
      break;
    }
    if (out_edge != bench.in_edge[count] + PCR_LATENCY_CONT) result.latency_errors++;
    if (tlast != 0) result.format_errors++;
    for (lane = 0; lane < lanes; lane++)
      if (get_field(out_keep, lane, 1) != 1) result.format_errors++;
    if (lanes < 32 && get_field(out_keep, lanes, 32 - lanes) != 0) result.format_errors++;
    if ((int)get_field(out_user, 6 * lanes, 1) != (count == 0)) result.marker_errors++;
    for (lane = 0; lane < lanes; lane++) {
      for (pol = 0; pol < PCR_NUM_POL; pol++) {
        index = count * lanes + lane;
        got_nibble[pol][index] = (int)get_field(out_data, 8 * lane + 4 * pol, 4);
        got_rel[pol][index] = (int)get_field(out_user, 3 * (2 * lane + pol), 3);
      }
    }
    count++;
  }
  if (count != link->beats) result.format_errors++;

  /*
   * compare from the second symbol of each polarization on. for 16-QAM wait until the first
   * diagonal symbol has left the detector window, because pass 1 has no reference before it.
   */
  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    int delay = link->delay[pol] > 47 ? 47 : link->delay[pol];
    int first_valid = delay + 1;
    if (link->mod == PCR_MOD_QAM16) {
      int first_diagonal = 0;
      while (((sent[pol][first_diagonal] >> 2) & 3) == 1 || ((sent[pol][first_diagonal] >> 2) & 3) == 2)
        first_diagonal++;
      if (delay + first_diagonal + (1 << link->lsel) + 1 > first_valid)
        first_valid = delay + first_diagonal + (1 << link->lsel) + 1;
    }
    for (index = delay + 1; index < count * lanes; index++) {
      int expected = sent[pol][index - delay];
      int decoded = got_nibble[pol][index];
      int after_skip = index / lanes >= skip_beats && index >= first_valid;
      if (link->mod == PCR_MOD_QPSK && (decoded >> 2) != 0) result.format_errors++;
      if (decoded != expected) {
        if (getenv("PCR_SELFTEST_TRACE"))
          printf("  pol %d symbol %d sent %X got %X rel %d\n", pol, index, expected, decoded,
                 got_rel[pol][index]);
        if (index / lanes > result.last_error_beat) result.last_error_beat = index / lanes;
        if (after_skip) result.errors_after_skip++;
      }
      if (after_skip && got_rel[pol][index] == 0) result.zero_rel_after_skip++;
    }
    for (index = 0; index <= delay && index < count * lanes; index++)
      if (got_rel[pol][index] != 0) result.format_errors++;
  }
  pcr_model_free(bench.model);
  return result;
}

static void test_links(void) {
  static const double init_offsets[] = {0.0, 0.3, -0.45};
  static const double deltas[] = {0.0, 0.05, -0.1};
  int mod, lsel;
  size_t offset_index, delta_index;
  char name[160];

  for (mod = 0; mod < 2; mod++) {
    for (lsel = 0; lsel < 4; lsel++) {
      for (offset_index = 0; offset_index < 3; offset_index++) {
        for (delta_index = 0; delta_index < 3; delta_index++) {
          link_case_t link;
          link_result_t result;
          int skip = deltas[delta_index] == 0.0 ? 0 : SKIP_BEATS_OFFSET;
          memset(&link, 0, sizeof link);
          link.mod = mod;
          link.lsel = lsel;
          link.init_offset = init_offsets[offset_index];
          link.delta = deltas[delta_index];
          link.beats = 300;
          result = run_link(&link, skip);
          snprintf(name, sizeof name,
                   "%s L=%d offset %+.2f%+.2f Rs: %d errors after beat %d (last error beat %d), "
                   "%d zero rel, %d format",
                   mod ? "qpsk" : "16qam", 1 << lsel, link.init_offset, link.delta,
                   result.errors_after_skip, skip, result.last_error_beat,
                   result.zero_rel_after_skip, result.format_errors + result.marker_errors +
                   result.latency_errors);
          check(result.errors_after_skip == 0 && result.zero_rel_after_skip == 0 &&
                    result.format_errors == 0 && result.marker_errors == 0 &&
                    result.latency_errors == 0,
                name);
          snprintf(name, sizeof name, "%s L=%d offset %+.2f%+.2f Rs: W_EST off by %lld",
                   mod ? "qpsk" : "16qam", 1 << lsel, link.init_offset, link.delta,
                   result.w_est_error);
          check(llabs(result.w_est_error) <= W_EST_TOLERANCE, name);
        }
      }
    }
  }
}

static void test_link_variants(void) {
  link_case_t link;
  link_result_t result;
  char name[160];
  int mod, skip;

  /*
   * lane alignment with a delay above the limit. the zero symbols ahead of the data pull the
   * envelope down at the start, so 16-QAM is judged after the settling time.
   */
  for (mod = 0; mod < 2; mod++) {
    memset(&link, 0, sizeof link);
    link.mod = mod;
    link.lsel = 3;
    link.init_offset = 0.1;
    link.delay[0] = 5;
    link.delay[1] = 60;
    link.beats = 200;
    skip = mod == PCR_MOD_QPSK ? 0 : SKIP_BEATS_OFFSET;
    result = run_link(&link, skip);
    snprintf(name, sizeof name,
             "%s alignment 5 and 60: %d errors after beat %d (last error beat %d), %d zero rel, "
             "%d format",
             mod ? "qpsk" : "16qam", result.errors_after_skip, skip, result.last_error_beat,
             result.zero_rel_after_skip, result.format_errors);
    check(result.errors_after_skip == 0 && result.zero_rel_after_skip == 0 &&
              result.format_errors == 0,
          name);
  }

  /* bypass with no offset */
  for (mod = 0; mod < 2; mod++) {
    memset(&link, 0, sizeof link);
    link.mod = mod;
    link.lsel = 1;
    link.init_offset = 0.2;
    link.delta = -0.2;
    link.bypass = 1;
    link.beats = 100;
    result = run_link(&link, 0);
    snprintf(name, sizeof name, "%s bypass: %d errors, %d zero rel, W_EST %lld",
             mod ? "qpsk" : "16qam", result.errors_after_skip, result.zero_rel_after_skip,
             result.w_est_error);
    check(result.errors_after_skip == 0 && result.zero_rel_after_skip == 0 &&
              result.w_est_error == 0 && result.format_errors == 0,
          name);
  }

  /* four lanes, as used by the formal proofs */
  for (mod = 0; mod < 2; mod++) {
    memset(&link, 0, sizeof link);
    link.mod = mod;
    link.lsel = 3;
    link.init_offset = -0.3;
    link.delta = 0.05;
    link.delay[0] = 2;
    link.delay[1] = 9;
    link.lanes = 4;
    link.beats = LINK_BEATS_MAX;
    result = run_link(&link, SKIP_BEATS_OFFSET * 2);
    snprintf(name, sizeof name,
             "%s four lanes: %d errors after beat %d (last error beat %d), %d zero rel, "
             "%d format, %d marker, %d latency, W_EST off by %lld",
             mod ? "qpsk" : "16qam", result.errors_after_skip, SKIP_BEATS_OFFSET * 2,
             result.last_error_beat, result.zero_rel_after_skip, result.format_errors,
             result.marker_errors, result.latency_errors, result.w_est_error);
    check(result.errors_after_skip == 0 && result.zero_rel_after_skip == 0 &&
              result.format_errors == 0 && result.marker_errors == 0 &&
              result.latency_errors == 0 && llabs(result.w_est_error) <= W_EST_TOLERANCE,
          name);
  }

  /* bubbles change only the output timing */
  memset(&link, 0, sizeof link);
  link.mod = PCR_MOD_QPSK;
  link.lsel = 2;
  link.init_offset = -0.2;
  link.delta = 0.05;
  link.bubbles = 1;
  link.beats = 300;
  result = run_link(&link, SKIP_BEATS_OFFSET);
  snprintf(name, sizeof name, "bubbles (%d): %d errors, %d latency, %d marker, %d format",
           result.bubble_count, result.errors_after_skip, result.latency_errors,
           result.marker_errors, result.format_errors);
  check(result.bubble_count > 0 && result.errors_after_skip == 0 && result.latency_errors == 0 &&
            result.marker_errors == 0 && result.format_errors == 0,
        name);
}

/* registers, runs and counters as the interface chapter states them */
static void test_registers(void) {
  bench_t bench;
  svBitVecVal tdata[IN_WORDS], out_data[OUT_WORDS], out_keep[2], out_user[USER_WORDS];
  unsigned data, error;
  int tlast, lane, beat;
  long long out_edge, enable_edge, disable_edge, first_edge;
  static const struct {
    int addr;
    unsigned value;
  } resets[] = {{0x000, 0x50435201u}, {0x004, 48u << 8}, {0x008, 0xCu}, {0x00C, 0},
                {0x010, 0x0040B551u}, {0x014, 0},        {0x018, 0},    {0x01C, 0},
                {0x020, 0},           {0x024, 0},        {0x028, 0}};
  static const int bad_addr[] = {0x001, 0x00A, 0x02C, 0x03C, 0x040, 0x058, 0x074, 0x090, 0xFFC};
  size_t index;
  char name[96];

  bench_open(&bench, LANES);
  for (index = 0; index < sizeof resets / sizeof resets[0]; index++) {
    error = bench_read(&bench, resets[index].addr, &data);
    snprintf(name, sizeof name, "reset value of 0x%03X", resets[index].addr);
    check(error == 0 && data == resets[index].value, name);
  }
  for (index = 0; index < sizeof bad_addr / sizeof bad_addr[0]; index++) {
    unsigned write_error = bench_write(&bench, bad_addr[index], 0xFFFFFFFFu, 0xF);
    error = bench_read(&bench, bad_addr[index], &data);
    snprintf(name, sizeof name, "error response at 0x%03X", bad_addr[index]);
    check(write_error == 1 && error == 1 && data == 0, name);
  }
  bench_read(&bench, 0x008, &data);
  check(data == 0xCu, "failed writes change nothing");

  /* read-only, masks and strobes */
  check(bench_write(&bench, 0x000, 0, 0xF) == 0, "write to ID gives no error");
  bench_read(&bench, 0x000, &data);
  check(data == 0x50435201u, "write to ID is ignored");
  bench_write(&bench, 0x00C, 0xFFFFFFFFu, 0xF);
  bench_read(&bench, 0x00C, &data);
  check(data == 0x3F3Fu, "ALIGN keeps its fields");
  bench_write(&bench, 0x014, 0xFFFFFFFFu, 0xF);
  bench_read(&bench, 0x014, &data);
  check(data == 0xFFFFFFu, "INIT_OFFSET keeps 24 bits");
  bench_write(&bench, 0x010, 0xAABBCCDDu, 0x5);
  bench_read(&bench, 0x010, &data);
  check(data == 0x00BBB5DDu, "GAIN honours byte strobes");
  bench_write(&bench, 0x008, 0xFFFFFFC0u, 0xF);
  bench_read(&bench, 0x008, &data);
  check(data == 0, "CTRL unlisted bits read zero");
  bench_write(&bench, 0x014, 0, 0xF);
  bench_write(&bench, 0x00C, 0, 0xF);
  bench_write(&bench, 0x010, 0x0040B551u, 0xF);

  /* activation: the beat at the enabling edge is dropped */
  memset(tdata, 0, sizeof tdata);
  put_symbol(tdata, LANES, 0, 0, 511, 0);
  put_symbol(tdata, LANES, 1, 3, -512, -512);
  put_symbol(tdata, LANES, 0, 5, 100, 100);
  bench_write(&bench, 0x008, 0x1u, 0xF);
  enable_edge = bench.edge;
  pcr_model_beat_in(bench.model, enable_edge, tdata);
  check(pcr_model_beat_out(bench.model, out_data, out_keep, out_user, &tlast, &out_edge) == 0,
        "beat at the enabling edge is dropped");
  bench.edge = enable_edge + 1;
  pcr_model_beat_in(bench.model, bench.edge, tdata);
  first_edge = bench.edge;
  check(pcr_model_beat_out(bench.model, out_data, out_keep, out_user, &tlast, &out_edge) == 1 &&
            out_edge == first_edge + 29 && get_field(out_user, 6 * LANES, 1) == 1,
        "first beat at the edge after enabling, marked, 29 clocks");

  /* counters: visible five edges after acceptance */
  error = pcr_model_apb_read(bench.model, first_edge + 4, 0x020, &data);
  check(error == 0 && data == 0, "beat count not yet visible four edges after acceptance");
  pcr_model_apb_read(bench.model, first_edge + 5, 0x020, &data);
  check(data == 1, "beat count visible five edges after acceptance");
  pcr_model_apb_read(bench.model, first_edge + 8, 0x024, &data);
  check(data == 2, "saturated symbols counted");
  pcr_model_apb_read(bench.model, first_edge + 11, 0x028, &data);
  check(data == 2 * LANES - 3, "zero-magnitude symbols counted");
  bench.edge = first_edge + 11;

  /* clear at edge c discards the beat accepted at c - 3 */
  for (beat = 0; beat < 6; beat++) bench_beat(&bench, tdata);
  pcr_model_apb_write(bench.model, bench.edge, 0x020, 0, 0xF);
  pcr_model_apb_read(bench.model, bench.edge + 3, 0x020, &data);
  check(data == 1, "count after a clear starts with the beat accepted at c - 2");
  pcr_model_apb_read(bench.model, bench.edge + 6, 0x020, &data);
  check(data == 3, "clear discards the beat added in the clock of the write");
  bench.edge += 6;
  pcr_model_apb_read(bench.model, bench.edge + 3, 0x018, &data);
  check(data == 1, "STATUS shows active");
  bench.edge += 3;

  /* deactivation: last beat at the clearing edge, drain of 31 clocks */
  bench_write(&bench, 0x008, 0x0u, 0xF);
  disable_edge = bench.edge;
  pcr_model_beat_in(bench.model, disable_edge, tdata);
  pcr_model_beat_in(bench.model, disable_edge + 1, tdata);
  pcr_model_apb_write(bench.model, disable_edge + 3, 0x008, 0x1u, 0xF);
  pcr_model_apb_read(bench.model, disable_edge + 6, 0x018, &data);
  check(data == 2, "STATUS shows draining");
  pcr_model_beat_in(bench.model, disable_edge + 31, tdata);
  pcr_model_beat_in(bench.model, disable_edge + 32, tdata);
  pcr_model_beat_in(bench.model, disable_edge + 33, tdata);
  index = 0;
  lane = 0;
  while (pcr_model_beat_out(bench.model, out_data, out_keep, out_user, &tlast, &out_edge)) {
    if (out_edge == disable_edge + 29) index |= 1;
    if (out_edge == disable_edge + 30 || out_edge == disable_edge + 60) index |= 2;
    if (out_edge == disable_edge + 61 && get_field(out_user, 6 * LANES, 1) == 1) index |= 4;
    if (out_edge == disable_edge + 62 && get_field(out_user, 6 * LANES, 1) == 0) index |= 8;
    lane++;
  }
  check(index == (1 | 4 | 8), "drain drops beats and the next run starts after it");
  pcr_model_apb_read(bench.model, disable_edge + 36, 0x018, &data);
  check(data == 1, "STATUS active again after the drain");

  /* settings are copied at activation */
  pcr_model_reset(bench.model);
  bench.edge = disable_edge + 100;
  error = bench_read(&bench, 0x008, &data);
  check(error == 0 && data == 0xCu, "reset restores CTRL");
  check(pcr_model_beat_out(bench.model, out_data, out_keep, out_user, &tlast, &out_edge) == 0,
        "reset loses beats in flight");
  pcr_model_free(bench.model);
}

int main(void) {
  test_converter();
  test_recip();
  test_envelope();
  test_registers();
  test_links();
  test_link_variants();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
