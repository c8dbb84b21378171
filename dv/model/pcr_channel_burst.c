#include "pcr_channel_burst.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define NUM_POL 2
#define SYMBOL_RATE 28.8e9
#define IQ_MIN (-512)
#define IQ_MAX 511
#define TWO_PI 6.283185307179586
#define MAX_SEGMENTS 4096

#define PART_A_SYMBOLS 192
#define SYNC_SYMBOLS 64
#define PREAMBLE_SYMBOLS (PART_A_SYMBOLS + SYNC_SYMBOLS)
#define SYNC_WORD 0x7D59BB49C5E51841ull

enum { RING_INNER = 0, RING_MIDDLE_PLUS = 1, RING_MIDDLE_MINUS = 2, RING_OUTER = 3 };
enum { SEGMENT_BURST = 16 };

typedef struct {
  int kind;
  int format;
  int number;
  long long length;
  long long payload_len;
  long long start;
  long long cut;
  double offset_rs;
  double phase;
  double power;
  int qpsk;
  double scale;
  int noise;
  double esn0_db;
  double linewidth_ts;
  double chirp_rs2;
  int steady_step;
  int weight[4];
  double pol_gain[NUM_POL];
} segment_t;

typedef struct {
  int lanes;
  uint64_t state[4];
  int have_spare;
  double spare;

  /* settings for segments queued next */
  int qpsk;
  double scale;
  int noise;
  double esn0_db;
  double linewidth_ts;
  double chirp_rs2;
  double guard_rms;
  int weight[4];
  double pol_gain[NUM_POL];

  segment_t* segments;
  int segment_count;
  int bursts;
  long long queued_end;

  /* symbol generator */
  int current;
  long long position;
  long long offset_in_segment;
  double ramp;
  double frequency;
  double laser;
  int quadrant[NUM_POL];

  int* burst_of;
  int* payload_of;
  int* sent;
} channel_t;

/* random numbers */

static uint64_t splitmix64(uint64_t* x) {
  uint64_t z = (*x += 0x9E3779B97F4A7C15ULL);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t next_u64(channel_t* c) {
  uint64_t* s = c->state;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

static double uniform(channel_t* c) {
  return ((next_u64(c) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

static double gaussian(channel_t* c) {
  double u1, u2, r;
  if (c->have_spare) {
    c->have_spare = 0;
    return c->spare;
  }
  u1 = uniform(c);
  u2 = uniform(c);
  r = sqrt(-2.0 * log(u1));
  c->spare = r * sin(TWO_PI * u2);
  c->have_spare = 1;
  return r * cos(TWO_PI * u2);
}

static int below(channel_t* c, int n) { return (int)(next_u64(c) % (uint64_t)n); }

/* constellation */

static const int gray_of_step[4] = {0, 1, 3, 2};
static const int step_of_gray[4] = {0, 1, 3, 2};

static void ring_point(int ring, int quadrant, double* x, double* y) {
  static const double px[4] = {1.0, 1.0, 3.0, 3.0};
  static const double py[4] = {1.0, 3.0, 1.0, 3.0};
  double u = px[ring], v = py[ring];
  switch (quadrant & 3) {
    case 1:
      *x = -v;
      *y = u;
      break;
    case 2:
      *x = -u;
      *y = -v;
      break;
    case 3:
      *x = v;
      *y = -u;
      break;
    default:
      *x = u;
      *y = v;
      break;
  }
}

static int quantize(double v) {
  double r = floor(v + 0.5);
  if (r < IQ_MIN) return IQ_MIN;
  if (r > IQ_MAX) return IQ_MAX;
  return (int)r;
}

static void put_sample(svBitVecVal* tdata, int position, int i, int q) {
  uint32_t field = ((uint32_t)i & 0x3FFu) | (((uint32_t)q & 0x3FFu) << 10);
  int bit = position * 20;
  int word = bit >> 5, shift = bit & 31;
  tdata[word] |= field << shift;
  if (shift > 12) tdata[word + 1] |= field >> (32 - shift);
}

static int preamble_outer(int index) {
  switch (index % 16) {
    case 0:
    case 2:
    case 4:
    case 6:
    case 8:
    case 9:
    case 11:
    case 13:
    case 15:
      return 1;
    default:
      return 0;
  }
}

/* api */

void* pcr_burst_channel_new(int lanes, int seed) {
  channel_t* c = (channel_t*)calloc(1, sizeof(channel_t));
  uint64_t x = (uint64_t)(uint32_t)seed ^ 0x5043524200000000ULL;
  int i;
  if (!c) return NULL;
  c->lanes = lanes;
  for (i = 0; i < 4; i++) c->state[i] = splitmix64(&x);
  c->scale = 100.0;
  c->esn0_db = 100.0;
  c->guard_rms = 3.0;
  c->pol_gain[0] = c->pol_gain[1] = 1.0;
  c->current = -1;
  c->segments = (segment_t*)calloc(MAX_SEGMENTS, sizeof(segment_t));
  c->burst_of = (int*)malloc(sizeof(int) * (size_t)lanes);
  c->payload_of = (int*)malloc(sizeof(int) * (size_t)lanes);
  c->sent = (int*)malloc(sizeof(int) * NUM_POL * (size_t)lanes);
  if (!c->segments || !c->burst_of || !c->payload_of || !c->sent) {
    pcr_burst_channel_free(c);
    return NULL;
  }
  for (i = 0; i < lanes; i++) c->burst_of[i] = c->payload_of[i] = -1;
  for (i = 0; i < NUM_POL * lanes; i++) c->sent[i] = -1;
  return c;
}

void pcr_burst_channel_free(void* h) {
  channel_t* c = (channel_t*)h;
  if (!c) return;
  free(c->segments);
  free(c->burst_of);
  free(c->payload_of);
  free(c->sent);
  free(c);
}

void pcr_burst_channel_set_modulation(void* h, int qpsk) {
  channel_t* c = (channel_t*)h;
  c->qpsk = qpsk != 0;
  c->scale = c->qpsk ? 250.0 : 100.0;
}

void pcr_burst_channel_set_scale(void* h, double lsb_per_unit) {
  ((channel_t*)h)->scale = lsb_per_unit;
}

void pcr_burst_channel_set_noise(void* h, int enable, double esn0_db) {
  channel_t* c = (channel_t*)h;
  c->noise = enable != 0;
  c->esn0_db = esn0_db;
}

void pcr_burst_channel_set_linewidth(void* h, double linewidth_ts) {
  ((channel_t*)h)->linewidth_ts = linewidth_ts;
}

void pcr_burst_channel_set_chirp(void* h, double chirp_hz_per_s) {
  ((channel_t*)h)->chirp_rs2 = chirp_hz_per_s / (SYMBOL_RATE * SYMBOL_RATE);
}

void pcr_burst_channel_set_guard(void* h, double rms_lsb) { ((channel_t*)h)->guard_rms = rms_lsb; }

void pcr_burst_channel_set_pol_gain(void* h, double gain0, double gain1) {
  channel_t* c = (channel_t*)h;
  c->pol_gain[0] = gain0;
  c->pol_gain[1] = gain1;
}

void pcr_burst_channel_set_ring_weights(void* h, int inner, int middle_plus, int middle_minus,
                                        int outer) {
  channel_t* c = (channel_t*)h;
  c->weight[RING_INNER] = inner;
  c->weight[RING_MIDDLE_PLUS] = middle_plus;
  c->weight[RING_MIDDLE_MINUS] = middle_minus;
  c->weight[RING_OUTER] = outer;
}

static segment_t* push_segment(channel_t* c, int kind, long long length, double offset_rs,
                               double power) {
  segment_t* s;
  if (c->segment_count >= MAX_SEGMENTS || length <= 0) return NULL;
  if (c->queued_end < c->position) c->queued_end = c->position;
  s = &c->segments[c->segment_count++];
  memset(s, 0, sizeof *s);
  s->kind = kind;
  s->number = -1;
  s->length = length;
  s->cut = length;
  s->start = c->queued_end;
  s->offset_rs = offset_rs;
  s->power = power;
  s->qpsk = c->qpsk;
  s->scale = c->scale;
  s->noise = c->noise;
  s->esn0_db = c->esn0_db;
  s->linewidth_ts = c->linewidth_ts;
  s->chirp_rs2 = c->chirp_rs2;
  memcpy(s->weight, c->weight, sizeof s->weight);
  memcpy(s->pol_gain, c->pol_gain, sizeof s->pol_gain);
  c->queued_end += length;
  return s;
}

int pcr_burst_channel_add_burst(void* h, double offset_rs, double phase_deg, double power,
                                int payload_len, int format) {
  channel_t* c = (channel_t*)h;
  long long length;
  segment_t* s;
  if (format == PCR_BURST_PART_A_ONLY)
    length = PART_A_SYMBOLS + (long long)payload_len;
  else
    length = PREAMBLE_SYMBOLS + (long long)payload_len;
  s = push_segment(c, SEGMENT_BURST, length, offset_rs, power);
  if (!s) return -1;
  s->format = format;
  s->number = c->bursts++;
  s->payload_len = payload_len;
  s->phase = phase_deg * TWO_PI / 360.0;
  return s->number;
}

void pcr_burst_channel_add_segment(void* h, int kind, int symbols, double offset_rs,
                                   double power) {
  channel_t* c = (channel_t*)h;
  segment_t* s = push_segment(c, kind, symbols, offset_rs, power);
  if (s && kind == PCR_SEGMENT_STEADY) s->steady_step = below(c, 1024);
}

void pcr_burst_channel_cut(void* h, int burst, int symbols) {
  channel_t* c = (channel_t*)h;
  int i;
  for (i = 0; i < c->segment_count; i++)
    if (c->segments[i].kind == SEGMENT_BURST && c->segments[i].number == burst)
      c->segments[i].cut = symbols;
}

long long pcr_burst_channel_queued(void* h) {
  channel_t* c = (channel_t*)h;
  return c->queued_end > c->position ? c->queued_end - c->position : 0;
}

long long pcr_burst_channel_position(void* h) { return ((channel_t*)h)->position; }

static const segment_t* find_burst(const channel_t* c, int burst) {
  int i;
  for (i = 0; i < c->segment_count; i++)
    if (c->segments[i].kind == SEGMENT_BURST && c->segments[i].number == burst)
      return &c->segments[i];
  return NULL;
}

long long pcr_burst_channel_start(void* h, int burst) {
  const segment_t* s = find_burst((channel_t*)h, burst);
  return s ? s->start : -1;
}

long long pcr_burst_channel_payload_start(void* h, int burst) {
  const segment_t* s = find_burst((channel_t*)h, burst);
  if (!s || s->format != PCR_BURST_FULL) return -1;
  return s->start + PREAMBLE_SYMBOLS;
}

int pcr_burst_channel_lock(void* h, int burst) {
  channel_t* c = (channel_t*)h;
  const segment_t* s = find_burst(c, burst);
  if (!s || s->format != PCR_BURST_FULL) return 0;
  return PREAMBLE_SYMBOLS + (int)(s->start % c->lanes);
}

double pcr_burst_channel_offset(void* h, int burst) {
  const segment_t* s = find_burst((channel_t*)h, burst);
  return s ? s->offset_rs : 0.0;
}

/* move to the segment that holds the next symbol and set up its carrier, staying on the last
   segment once the queue runs dry so that segments queued later are entered in turn */
static const segment_t* advance(channel_t* c) {
  for (;;) {
    if (c->current >= 0 && c->current < c->segment_count &&
        c->offset_in_segment < c->segments[c->current].length)
      return &c->segments[c->current];
    if (c->current + 1 >= c->segment_count) return NULL;
    c->current++;
    c->offset_in_segment = 0;
    {
      const segment_t* s = &c->segments[c->current];
      c->ramp = s->phase;
      c->frequency = s->offset_rs;
      c->laser = 0.0;
      c->quadrant[0] = c->quadrant[1] = 0;
    }
  }
}

/* one symbol of both polarizations */
static void next_symbol(channel_t* c, int lane, int* iq) {
  const segment_t* s = advance(c);
  long long index = c->offset_in_segment;
  int pol;

  c->burst_of[lane] = -1;
  c->payload_of[lane] = -1;
  for (pol = 0; pol < NUM_POL; pol++) c->sent[pol * c->lanes + lane] = -1;

  if (!s || s->kind == PCR_SEGMENT_GUARD || index >= s->cut) {
    if (s && s->kind == SEGMENT_BURST) {
      long long preamble = s->format == PCR_BURST_PART_A_ONLY ? PART_A_SYMBOLS : PREAMBLE_SYMBOLS;
      c->burst_of[lane] = s->number;
      if (index >= preamble && s->format == PCR_BURST_FULL) c->payload_of[lane] = (int)(index - preamble);
    }
    for (pol = 0; pol < NUM_POL; pol++) {
      double rms = c->guard_rms;
      iq[2 * pol] = rms > 0.0 ? quantize(rms * gaussian(c)) : 0;
      iq[2 * pol + 1] = rms > 0.0 ? quantize(rms * gaussian(c)) : 0;
    }
  } else {
    double energy = s->qpsk ? 2.0 : 10.0;
    double amplitude = s->scale * s->power;
    double sigma = s->noise ? amplitude * sqrt(energy / (2.0 * pow(10.0, s->esn0_db / 10.0))) : 0.0;
    int in_payload = 0;
    long long payload_index = 0;

    if (s->kind == SEGMENT_BURST) {
      long long preamble = s->format == PCR_BURST_PART_A_ONLY ? PART_A_SYMBOLS : PREAMBLE_SYMBOLS;
      c->burst_of[lane] = s->number;
      if (index >= preamble) {
        payload_index = index - preamble;
        in_payload = s->format == PCR_BURST_FULL;
        if (in_payload) c->payload_of[lane] = (int)payload_index;
      }
    }

    for (pol = 0; pol < NUM_POL; pol++) {
      int ring, step, bits;
      double x, y, angle, ca, sa;

      if (s->kind == SEGMENT_BURST && index < PART_A_SYMBOLS) {
        step = 2;
        ring = preamble_outer((int)index) ? RING_OUTER : RING_INNER;
      } else if (s->kind == SEGMENT_BURST && index < PREAMBLE_SYMBOLS &&
                 s->format == PCR_BURST_FULL) {
        step = ((SYNC_WORD >> (index - PART_A_SYMBOLS)) & 1u) ? 3 : 1;
        ring = preamble_outer((int)index) ? RING_OUTER : RING_INNER;
      } else if (s->kind == PCR_SEGMENT_STEADY) {
        step = 0;
        ring = RING_OUTER;
      } else if (s->weight[0] + s->weight[1] + s->weight[2] + s->weight[3] > 0) {
        int pick;
        step = step_of_gray[below(c, 4)];
        pick = below(c, s->weight[0] + s->weight[1] + s->weight[2] + s->weight[3]);
        for (ring = RING_INNER; ring < RING_OUTER && pick >= s->weight[ring]; ring++)
          pick -= s->weight[ring];
      } else {
        bits = below(c, 16);
        step = step_of_gray[bits & 3];
        ring = bits >> 2;
      }
      if (s->qpsk) ring = RING_INNER;
      c->quadrant[pol] = (c->quadrant[pol] + step) & 3;
      if (in_payload) c->sent[pol * c->lanes + lane] = (ring << 2) | gray_of_step[step];

      ring_point(ring, c->quadrant[pol], &x, &y);
      angle = c->ramp + c->laser + (pol == 1 ? 0.7 : 0.0);
      if (s->kind == PCR_SEGMENT_STEADY) angle += TWO_PI * s->steady_step * (double)index / 1024.0;
      ca = cos(angle);
      sa = sin(angle);
      iq[2 * pol] = quantize(s->pol_gain[pol] * amplitude * (x * ca - y * sa) +
                             (sigma > 0.0 ? sigma * gaussian(c) : 0.0));
      iq[2 * pol + 1] = quantize(s->pol_gain[pol] * amplitude * (x * sa + y * ca) +
                                 (sigma > 0.0 ? sigma * gaussian(c) : 0.0));
    }

    c->ramp = remainder(c->ramp + TWO_PI * c->frequency, TWO_PI);
    c->frequency += s->chirp_rs2;
    if (s->linewidth_ts > 0.0)
      c->laser = remainder(c->laser + sqrt(TWO_PI * s->linewidth_ts) * gaussian(c), TWO_PI);
  }

  if (s) c->offset_in_segment++;
  c->position++;
}

void pcr_burst_channel_beat(void* h, svBitVecVal* tdata) {
  channel_t* c = (channel_t*)h;
  int lanes = c->lanes;
  int words = (lanes * 40 + 31) / 32;
  int lane, w;

  for (w = 0; w < words; w++) tdata[w] = 0;
  for (lane = 0; lane < lanes; lane++) {
    int iq[2 * NUM_POL];
    int pol;
    next_symbol(c, lane, iq);
    for (pol = 0; pol < NUM_POL; pol++) put_sample(tdata, pol * lanes + lane, iq[2 * pol], iq[2 * pol + 1]);
  }
}

int pcr_burst_channel_burst(void* h, int lane) {
  channel_t* c = (channel_t*)h;
  if (lane < 0 || lane >= c->lanes) return -1;
  return c->burst_of[lane];
}

int pcr_burst_channel_payload_index(void* h, int lane) {
  channel_t* c = (channel_t*)h;
  if (lane < 0 || lane >= c->lanes) return -1;
  return c->payload_of[lane];
}

int pcr_burst_channel_sent(void* h, int pol, int lane) {
  channel_t* c = (channel_t*)h;
  if (pol < 0 || pol >= NUM_POL || lane < 0 || lane >= c->lanes) return -1;
  return c->sent[pol * c->lanes + lane];
}
