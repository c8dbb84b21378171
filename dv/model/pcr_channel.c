#include "pcr_channel.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define NUM_POL 2
#define SYMBOL_RATE 28.8e9
#define IQ_MIN (-512)
#define IQ_MAX 511
#define TWO_PI 6.283185307179586

/* a distorted symbol is the pass-1 base until the next diagonal symbol, and stays in the
   windows of the detector for up to eight symbols after that */
#define SPOIL_SYMBOLS 8

enum { RING_INNER = 0, RING_MIDDLE_PLUS = 1, RING_MIDDLE_MINUS = 2, RING_OUTER = 3 };

typedef struct {
  int lanes;
  uint64_t state[4];
  int have_spare;
  double spare;

  int qpsk;
  double scale;
  int weight[4];
  int pattern_length;
  int pattern;
  int spoil;

  int noise;
  double esn0_db;
  double carrier[NUM_POL];
  double linewidth_ts;
  double offset_rs;
  double chirp_rs2;
  int skew[NUM_POL];
  double pol_gain[NUM_POL];

  long long time;
  double ramp;
  double frequency;
  double laser;
  double last_frequency;
  long long last_time;

  /* transmitter state per polarization */
  long long sent_count[NUM_POL];
  int quadrant[NUM_POL];
  int cartesian_previous[NUM_POL];
  int cartesian_valid[NUM_POL];
  int spoil_next[NUM_POL];
  int spoil_base[NUM_POL];

  int* force;
  int* sent;
  int* cartesian;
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

static double uniform(channel_t* c) { return ((next_u64(c) >> 11) + 0.5) * (1.0 / 9007199254740992.0); }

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

static void ring_point(int ring, int qpsk, double* x, double* y) {
  static const double px[4] = {1.0, 1.0, 3.0, 3.0};
  static const double py[4] = {1.0, 3.0, 1.0, 3.0};
  if (qpsk) ring = RING_INNER;
  *x = px[ring];
  *y = py[ring];
}

static void rotate_quadrant(int quadrant, double* x, double* y) {
  double u = *x, v = *y;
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
      break;
  }
}

static int slice_level(double v) {
  if (v < -2.0) return -3;
  if (v < 0.0) return -1;
  if (v < 2.0) return 1;
  return 3;
}

/* absolute decision as quadrant * 4 + ring */
static int cartesian_point(double x, double y, int qpsk) {
  int sx = slice_level(x), sy = slice_level(y);
  int quadrant, u, v, ring;
  if (sx > 0 && sy > 0) {
    quadrant = 0;
    u = sx;
    v = sy;
  } else if (sx < 0 && sy > 0) {
    quadrant = 1;
    u = sy;
    v = -sx;
  } else if (sx < 0 && sy < 0) {
    quadrant = 2;
    u = -sx;
    v = -sy;
  } else {
    quadrant = 3;
    u = -sy;
    v = sx;
  }
  if (qpsk)
    ring = RING_INNER;
  else if (u == 1)
    ring = (v == 1) ? RING_INNER : RING_MIDDLE_PLUS;
  else
    ring = (v == 1) ? RING_MIDDLE_MINUS : RING_OUTER;
  return quadrant * 4 + ring;
}

static int quantize(double v) {
  double r = floor(v + 0.5);
  if (r < IQ_MIN) return IQ_MIN;
  if (r > IQ_MAX) return IQ_MAX;
  return (int)r;
}

/* api */

void* pcr_channel_new(int lanes, int seed) {
  channel_t* c = (channel_t*)calloc(1, sizeof(channel_t));
  uint64_t x = (uint64_t)(uint32_t)seed ^ 0x5043520000000000ULL;
  int i;
  if (!c) return NULL;
  c->lanes = lanes;
  for (i = 0; i < 4; i++) c->state[i] = splitmix64(&x);
  c->scale = 100.0;
  c->spoil = 1;
  c->pol_gain[0] = c->pol_gain[1] = 1.0;
  for (i = 0; i < 4; i++) c->weight[i] = 1;
  c->esn0_db = 100.0;
  c->force = (int*)malloc(sizeof(int) * NUM_POL * (size_t)lanes);
  c->sent = (int*)malloc(sizeof(int) * NUM_POL * (size_t)lanes);
  c->cartesian = (int*)malloc(sizeof(int) * NUM_POL * (size_t)lanes);
  if (!c->force || !c->sent || !c->cartesian) {
    pcr_channel_free(c);
    return NULL;
  }
  for (i = 0; i < NUM_POL * lanes; i++) {
    c->force[i] = -1;
    c->sent[i] = PCR_NIBBLE_NONE;
    c->cartesian[i] = PCR_NIBBLE_NONE;
  }
  return c;
}

void pcr_channel_free(void* h) {
  channel_t* c = (channel_t*)h;
  if (!c) return;
  free(c->force);
  free(c->sent);
  free(c->cartesian);
  free(c);
}

void pcr_channel_set_modulation(void* h, int qpsk) { ((channel_t*)h)->qpsk = qpsk != 0; }

void pcr_channel_set_scale(void* h, double lsb_per_unit) { ((channel_t*)h)->scale = lsb_per_unit; }

void pcr_channel_set_ring_weights(void* h, int inner, int middle_plus, int middle_minus,
                                  int outer) {
  channel_t* c = (channel_t*)h;
  c->weight[RING_INNER] = inner;
  c->weight[RING_MIDDLE_PLUS] = middle_plus;
  c->weight[RING_MIDDLE_MINUS] = middle_minus;
  c->weight[RING_OUTER] = outer;
  c->pattern_length = 0;
}

/* ring k of the pattern is bits [2k+1:2k] */
void pcr_channel_set_ring_pattern(void* h, int length, int pattern) {
  channel_t* c = (channel_t*)h;
  c->pattern_length = (length > 16) ? 16 : length;
  c->pattern = pattern;
}

void pcr_channel_set_spoil(void* h, int enable) { ((channel_t*)h)->spoil = enable != 0; }

void pcr_channel_set_noise(void* h, int enable, double esn0_db) {
  channel_t* c = (channel_t*)h;
  c->noise = enable;
  c->esn0_db = esn0_db;
}

void pcr_channel_set_phase(void* h, double phase0_deg, double phase1_deg, double linewidth_ts) {
  channel_t* c = (channel_t*)h;
  c->carrier[0] = phase0_deg * TWO_PI / 360.0;
  c->carrier[1] = phase1_deg * TWO_PI / 360.0;
  c->linewidth_ts = linewidth_ts;
}

/* offset in Rs, chirp in Hz/s at the nominal symbol rate */
void pcr_channel_set_frequency(void* h, double offset_rs, double chirp_hz_per_s) {
  channel_t* c = (channel_t*)h;
  c->offset_rs = offset_rs;
  c->chirp_rs2 = chirp_hz_per_s / (SYMBOL_RATE * SYMBOL_RATE);
  c->frequency = offset_rs;
}

void pcr_channel_set_skew(void* h, int skew0, int skew1) {
  channel_t* c = (channel_t*)h;
  c->skew[0] = skew0;
  c->skew[1] = skew1;
}

void pcr_channel_set_pol_gain(void* h, double gain0, double gain1) {
  channel_t* c = (channel_t*)h;
  c->pol_gain[0] = gain0;
  c->pol_gain[1] = gain1;
}

void pcr_channel_force(void* h, int pol, int lane, int kind) {
  channel_t* c = (channel_t*)h;
  if (pol < 0 || pol >= NUM_POL || lane < 0 || lane >= c->lanes) return;
  c->force[pol * c->lanes + lane] = kind;
}

static int draw_ring(channel_t* c, long long index) {
  int total, pick, r;
  if (c->qpsk) return RING_INNER;
  if (c->pattern_length > 0) return (c->pattern >> (2 * (int)(index % c->pattern_length))) & 3;
  total = c->weight[0] + c->weight[1] + c->weight[2] + c->weight[3];
  if (total <= 0) return RING_INNER;
  pick = below(c, total);
  for (r = 0; r < 3; r++) {
    if (pick < c->weight[r]) return r;
    pick -= c->weight[r];
  }
  return RING_OUTER;
}

static void put_sample(svBitVecVal* tdata, int position, int i, int q) {
  uint32_t field = ((uint32_t)i & 0x3FFu) | (((uint32_t)q & 0x3FFu) << 10);
  int bit = position * 20;
  int word = bit >> 5, shift = bit & 31;
  tdata[word] |= field << shift;
  if (shift > 12) tdata[word + 1] |= field >> (32 - shift);
}

void pcr_channel_beat(void* h, svBitVecVal* tdata) {
  channel_t* c = (channel_t*)h;
  int lanes = c->lanes;
  int words = (lanes * 40 + 31) / 32;
  double energy = c->qpsk ? 2.0 : 10.0;
  double sigma = 0.0;
  int lane, pol, w;

  for (w = 0; w < words; w++) tdata[w] = 0;
  if (c->noise) sigma = c->scale * sqrt(energy / (2.0 * pow(10.0, c->esn0_db / 10.0)));
  c->last_frequency = c->frequency;
  c->last_time = c->time;

  for (lane = 0; lane < lanes; lane++) {
    double angle_common = c->ramp + c->laser;

    for (pol = 0; pol < NUM_POL; pol++) {
      int index = pol * lanes + lane;
      int kind = c->force[index];
      long long sent_index = c->time - c->skew[pol];
      int nibble = PCR_NIBBLE_NONE, cart = PCR_NIBBLE_NONE;
      int iq_i = 0, iq_q = 0;

      if (sent_index >= 0) {
        int ring, bits, step;
        double x, y, xr, yr, angle, ca, sa, noise_i, noise_q;
        int next_is_zero = (lane + 1 < lanes) && c->force[index + 1] == PCR_FORCE_ZERO;

        ring = draw_ring(c, sent_index);
        if (kind == PCR_FORCE_CORNER || kind == PCR_FORCE_OUTER || next_is_zero) ring = RING_OUTER;
        bits = below(c, 4);
        step = step_of_gray[bits];
        /* an erased symbol carries no quadrant step, so its successor still decodes */
        if (kind == PCR_FORCE_ZERO) {
          step = 0;
          bits = 0;
        }
        c->quadrant[pol] = (c->quadrant[pol] + step) & 3;
        if (c->qpsk) ring = RING_INNER;
        nibble = (ring << 2) | gray_of_step[step];

        ring_point(ring, c->qpsk, &x, &y);
        rotate_quadrant(c->quadrant[pol], &x, &y);
        angle = angle_common + c->carrier[pol];
        ca = cos(angle);
        sa = sin(angle);
        xr = c->pol_gain[pol] * c->scale * (x * ca - y * sa);
        yr = c->pol_gain[pol] * c->scale * (x * sa + y * ca);
        noise_i = sigma > 0.0 ? sigma * gaussian(c) : 0.0;
        noise_q = sigma > 0.0 ? sigma * gaussian(c) : 0.0;
        iq_i = quantize(xr + noise_i);
        iq_q = quantize(yr + noise_q);

        if ((c->spoil_base[pol] || c->spoil_next[pol] > 0) && kind != PCR_FORCE_ZERO) {
          nibble = PCR_NIBBLE_NONE;
          if (c->spoil_base[pol]) {
            if (ring == RING_INNER || ring == RING_OUTER) {
              c->spoil_base[pol] = 0;
              c->spoil_next[pol] = SPOIL_SYMBOLS;
            }
          } else {
            c->spoil_next[pol]--;
          }
        }
        if (sent_index == 0) nibble = PCR_NIBBLE_NONE;

        if (kind == PCR_FORCE_ZERO) {
          iq_i = 0;
          iq_q = 0;
          nibble = PCR_NIBBLE_NONE;
        } else if (kind == PCR_FORCE_CORNER) {
          double corner;
          iq_i = (xr < 0.0) ? IQ_MIN : IQ_MAX;
          iq_q = (yr < 0.0) ? IQ_MIN : IQ_MAX;
          corner = atan2((double)iq_q, (double)iq_i) - atan2(yr, xr);
          corner = fabs(remainder(corner, TWO_PI));
          if (corner > 10.0 * TWO_PI / 360.0) {
            nibble = PCR_NIBBLE_NONE;
            c->spoil_base[pol] = c->spoil;
          }
        } else if (kind == PCR_FORCE_RAIL_I) {
          iq_i = (xr < 0.0) ? IQ_MIN : IQ_MAX;
          nibble = PCR_NIBBLE_NONE;
          c->spoil_base[pol] = c->spoil;
        }

        /* decision of a receiver that knows the carrier phase */
        {
          double di = (iq_i * ca + iq_q * sa) / (c->pol_gain[pol] * c->scale);
          double dq = (-iq_i * sa + iq_q * ca) / (c->pol_gain[pol] * c->scale);
          int point = cartesian_point(di, dq, c->qpsk);
          if (c->cartesian_valid[pol] && nibble != PCR_NIBBLE_NONE) {
            int delta = ((point >> 2) - (c->cartesian_previous[pol] >> 2)) & 3;
            cart = ((c->qpsk ? 0 : (point & 3)) << 2) | gray_of_step[delta];
          }
          if (kind != PCR_FORCE_ZERO) {
            c->cartesian_previous[pol] = point;
            c->cartesian_valid[pol] = 1;
          }
        }
        c->sent_count[pol]++;
      } else if (kind == PCR_FORCE_CORNER || kind == PCR_FORCE_RAIL_I) {
        iq_i = IQ_MIN;
        iq_q = (kind == PCR_FORCE_CORNER) ? IQ_MIN : 0;
      }

      put_sample(tdata, index, iq_i, iq_q);
      c->sent[index] = nibble;
      c->cartesian[index] = cart;
      c->force[index] = -1;
    }

    c->ramp = remainder(c->ramp + TWO_PI * c->frequency, TWO_PI);
    c->frequency += c->chirp_rs2;
    if (c->linewidth_ts > 0.0)
      c->laser = remainder(c->laser + sqrt(TWO_PI * c->linewidth_ts) * gaussian(c), TWO_PI);
    c->time++;
  }
}

int pcr_channel_sent(void* h, int pol, int lane) {
  channel_t* c = (channel_t*)h;
  if (pol < 0 || pol >= NUM_POL || lane < 0 || lane >= c->lanes) return PCR_NIBBLE_NONE;
  return c->sent[pol * c->lanes + lane];
}

int pcr_channel_cartesian(void* h, int pol, int lane) {
  channel_t* c = (channel_t*)h;
  if (pol < 0 || pol >= NUM_POL || lane < 0 || lane >= c->lanes) return PCR_NIBBLE_NONE;
  return c->cartesian[pol * c->lanes + lane];
}

double pcr_channel_frequency_rs(void* h) { return ((channel_t*)h)->last_frequency; }

long long pcr_channel_symbol_index(void* h) { return ((channel_t*)h)->last_time; }
