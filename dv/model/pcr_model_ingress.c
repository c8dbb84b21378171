#include <string.h>

#include "pcr_model_int.h"

/* nearest m * 2^-s to 1/x, as ranges of x sharing (m, s) */
static const struct {
  int last;
  int m;
  int s;
} recip_table[] = {
    {1, 16, 4},    {2, 16, 5},    {3, 11, 5},    {4, 16, 6},     {5, 13, 6},     {6, 11, 6},
    {7, 9, 6},     {8, 16, 7},    {9, 14, 7},    {10, 13, 7},    {11, 12, 7},    {12, 11, 7},
    {13, 10, 7},   {15, 9, 7},    {16, 16, 8},   {17, 15, 8},    {18, 14, 8},    {20, 13, 8},
    {22, 12, 8},   {24, 11, 8},   {26, 10, 8},   {30, 9, 8},     {31, 8, 8},     {33, 16, 9},
    {35, 15, 9},   {37, 14, 9},   {40, 13, 9},   {44, 12, 9},    {48, 11, 9},    {53, 10, 9},
    {60, 9, 9},    {63, 8, 9},    {66, 16, 10},  {70, 15, 10},   {75, 14, 10},   {81, 13, 10},
    {89, 12, 10},  {97, 11, 10},  {107, 10, 10}, {120, 9, 10},   {127, 8, 10},
    {132, 16, 11}, {141, 15, 11}, {151, 14, 11}, {163, 13, 11},  {178, 12, 11},  {195, 11, 11},
    {215, 10, 11}, {240, 9, 11},  {255, 8, 11},
};

int pcr_recip(int x, int* shift) {
  size_t index;
  for (index = 0; index < sizeof recip_table / sizeof recip_table[0]; index++) {
    if (x <= recip_table[index].last) {
      *shift = recip_table[index].s;
      return recip_table[index].m;
    }
  }
  *shift = 10;
  return 8;
}

int pcr_corr(int64_t sum, int weight) {
  int shift;
  int m = pcr_recip(weight, &shift);
  return (int)pcr_asr(sum * m + (1 << (shift - 1)), shift);
}

static const int cordic_angle[12] = {2048, 1209, 639, 324, 163, 81, 41, 20, 10, 5, 3, 1};

void pcr_convert(int i, int q, int* phase, int* rho) {
  int64_t x, y, z;
  int step;

  if (i == 0 && q == 0) {
    *phase = 0;
    *rho = 0;
    return;
  }

  /* pre-rotation */
  if (i < 0) {
    x = (int64_t)(-i) << 2;
    y = (int64_t)(-q) << 2;
    z = 8192;
  } else {
    x = (int64_t)i << 2;
    y = (int64_t)q << 2;
    z = 0;
  }

  for (step = 0; step < 12; step++) {
    int64_t x_shift = pcr_asr(x, step);
    int64_t y_shift = pcr_asr(y, step);
    if (y >= 0) {
      x = x + y_shift;
      y = y - x_shift;
      z = z + cordic_angle[step];
    } else {
      x = x - y_shift;
      y = y + x_shift;
      z = z - cordic_angle[step];
    }
  }

  z = pcr_uwrap(z, 14);
  *phase = (int)pcr_uwrap((z + 8) >> 4, 10);
  x = (13 * x + 64) >> 7;
  *rho = x > 511 ? 511 : (int)x;
}

int pcr_magnitude_estimate(int i, int q) {
  int abs_i = i < 0 ? -i : i;
  int abs_q = q < 0 ? -q : q;
  int mx = abs_i > abs_q ? abs_i : abs_q;
  int mn = abs_i > abs_q ? abs_q : abs_i;
  int first = (30 * mx + 12 * mn) >> 5;
  int second = (25 * mx + 20 * mn) >> 5;
  int result = mx;
  if (first > result) result = first;
  if (second > result) result = second;
  return result;
}

int pcr_tentative_class(int rho, int env) {
  int inner = (env * 49) >> 9;
  int outer = (env * 83) >> 9;
  if (rho < inner) return PCR_RING_INNER;
  if (rho >= outer) return PCR_RING_OUTER;
  return PCR_RING_MIDDLE;
}

static const int ring_cin[8] = {58, 53, 50, 47, 45, 44, 43, 43};
static const int ring_cout[8] = {64, 72, 83, 100, 127, 176, 291, 871};

int pcr_angle_bin(int folded) {
  int magnitude = folded < 0 ? -folded : folded;
  int bin = magnitude >> 4;
  return bin > 7 ? 7 : bin;
}

int pcr_threshold_inner(int env, int bin) { return (env * ring_cin[bin]) >> 9; }

int pcr_threshold_outer(int env, int bin) { return (env * ring_cout[bin]) >> 9; }

int pcr_ring_rule(int rho, int env, int folded) {
  int bin = pcr_angle_bin(folded);
  if (rho < pcr_threshold_inner(env, bin)) return PCR_RING_INNER;
  if (rho >= pcr_threshold_outer(env, bin)) return PCR_RING_OUTER;
  return PCR_RING_MIDDLE;
}

int pcr_weight(int mod, int ring) {
  if (mod == PCR_MOD_QPSK) return 1;
  if (ring == PCR_RING_MIDDLE) return 4;
  if (ring == PCR_RING_OUTER) return 8;
  return 1;
}

void pcr_ingress_clear(pcr_ingress_t* st, int lanes, int delay0, int delay1) {
  int limit = lanes - 1 < PCR_MAX_ALIGN ? lanes - 1 : PCR_MAX_ALIGN;
  memset(st, 0, sizeof *st);
  st->lanes = lanes;
  st->loads = 1;
  st->delay[0] = delay0 > limit ? limit : delay0;
  st->delay[1] = delay1 > limit ? limit : delay1;
}

void pcr_ingress_restart(pcr_ingress_t* st) {
  st->envelope[0] = st->envelope[1] = 0;
  st->last_phase[0] = st->last_phase[1] = 0;
  st->beat = 0;
  st->loads = 2;
  memset(st->decided_valid, 0, sizeof st->decided_valid);
}

void pcr_ingress_align(pcr_ingress_t* st, const int* in_i, const int* in_q,
                       pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES]) {
  int lanes = st->lanes;
  int pol, lane;

  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    int joined_i[PCR_MAX_ALIGN + PCR_MAX_LANES];
    int joined_q[PCR_MAX_ALIGN + PCR_MAX_LANES];

    memcpy(joined_i, st->history_i[pol], sizeof st->history_i[pol]);
    memcpy(joined_q, st->history_q[pol], sizeof st->history_q[pol]);
    for (lane = 0; lane < lanes; lane++) {
      joined_i[PCR_MAX_ALIGN + lane] = in_i[pol * lanes + lane];
      joined_q[PCR_MAX_ALIGN + lane] = in_q[pol * lanes + lane];
    }
    for (lane = 0; lane < lanes; lane++) {
      pcr_symbol_t* symbol = &symbols[pol][lane];
      int index = PCR_MAX_ALIGN + lane - st->delay[pol];
      symbol->i = joined_i[index];
      symbol->q = joined_q[index];
    }
    memcpy(st->history_i[pol], joined_i + lanes, sizeof st->history_i[pol]);
    memcpy(st->history_q[pol], joined_q + lanes, sizeof st->history_q[pol]);
  }
}

/* lane j stands for itself when usable, else the lowest usable lane above it, else the lowest
   usable lane of the beat */
static void substitute(const pcr_symbol_t* row, int lanes, int* sub) {
  int lane, next = -1;
  for (lane = lanes - 1; lane >= 0; lane--) {
    if (!row[lane].sat && !row[lane].zero) next = lane;
    sub[lane] = next;
  }
  for (lane = 0; lane < lanes; lane++)
    if (sub[lane] < 0) sub[lane] = next;
}

/* step of the in-beat refinement: classes against t1 and t2, then the ring-weighted sum on the
   scale of the blind sample, (107*S + 136*A_in - 26*A_out) >> 7 */
static int64_t refine_step(const int64_t* value, int lanes, int64_t lane_sum, int64_t t1,
                           int64_t t2) {
  int64_t inner = 0, outer = 0, sample;
  int lane;
  for (lane = 0; lane < lanes; lane++) {
    if (value[lane] < t1)
      inner += value[lane];
    else if (value[lane] >= t2)
      outer += value[lane];
  }
  sample = ((107 * lane_sum + 136 * inner - 26 * outer) * (PCR_MAX_LANES / lanes)) >> 7;
  return sample > 32767 ? 32767 : sample;
}

/* blind sample refined twice inside the beat; the first thresholds come from the lane sum with
   saturated lanes at their own magnitude */
int64_t pcr_refine(const int64_t* value, int lanes, int64_t lane_sum, int64_t threshold_sum) {
  int64_t scaled = threshold_sum * (PCR_MAX_LANES / lanes);
  int64_t first = refine_step(value, lanes, lane_sum, (65 * scaled) >> 12, (119 * scaled) >> 12);
  int64_t upper = (473 * first) >> 14;
  int lane;

  for (lane = 0; lane < lanes; lane++)
    if (value[lane] >= upper) return refine_step(value, lanes, lane_sum, (294 * first) >> 14, upper);

  /* no outer symbol at the midway threshold: a two-ring start with outer symbols has put both
     steps above the outer ring, so look again with the threshold at 3.33 d */
  return refine_step(value, lanes, lane_sum, (294 * first) >> 14, (426 * first) >> 14);
}

void pcr_ingress_convert(pcr_ingress_t* st, pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES],
                         int mod, int env[PCR_NUM_POL]) {
  int lanes = st->lanes;
  long long n = st->beat;
  int slot = (int)(n % PCR_ENV_LAG);
  int pol, lane;

  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    int64_t lane_sum = 0, threshold_sum = 0, blind = 0;
    int64_t value[PCR_MAX_LANES];
    int64_t sample = 0, target;
    int have = 0, shift = 0, load = 0, clipped = 0;
    int previous;

    /* flags */
    for (lane = 0; lane < lanes; lane++) {
      pcr_symbol_t* symbol = &symbols[pol][lane];
      symbol->sat = symbol->i == -512 || symbol->i == 511 || symbol->q == -512 || symbol->q == 511;
      symbol->zero = symbol->i == 0 && symbol->q == 0;
      symbol->ahead = lane < st->start_lane;
    }
    substitute(symbols[pol], lanes, st->sub[pol]);

    /* blind sample over the substituted lanes, refined in 16-QAM */
    if (st->sub[pol][0] >= 0) {
      for (lane = 0; lane < lanes; lane++) {
        const pcr_symbol_t* own = &symbols[pol][lane];
        const pcr_symbol_t* stand_in = &symbols[pol][st->sub[pol][lane]];
        value[lane] = pcr_magnitude_estimate(stand_in->i, stand_in->q);
        lane_sum += value[lane];
        threshold_sum += own->sat ? pcr_magnitude_estimate(own->i, own->q) : value[lane];
        clipped |= own->sat;
      }
      /* a burst keeps the plain mean, which part A's known ring mix makes right, unless a symbol
         of the beat clipped */
      if (mod == PCR_MOD_QPSK || (st->loads == 2 && !clipped))
        blind = (57 * lane_sum * (PCR_MAX_LANES / lanes)) >> 6;
      else
        blind = pcr_refine(value, lanes, lane_sum, threshold_sum);
    }

    /* gain mode and sample of this beat */
    if (n < st->loads) {
      load = 1;
      have = st->sub[pol][0] >= 0;
      sample = blind;
    } else {
      /* a burst runs fast only on beats that lie inside its preamble */
      shift = n < (st->loads == 2 ? 4 : st->loads + 5) ? 2 : 5;
      if (shift == 2 || mod == PCR_MOD_QPSK) {
        have = st->sub[pol][0] >= 0;
        sample = blind;
      } else if (n >= PCR_ENV_LAG) {
        have = st->decided_valid[pol][slot];
        sample = st->decided[pol][slot];
      }
    }
    /* the guard ahead of a gate opening above lane 0 would enter the sample */
    if (st->start_lane > 0) have = 0;
    target = sample << 4;
    if (load)
      st->envelope[pol] = have ? target : 0;
    else if (have)
      st->envelope[pol] += pcr_asr(target - st->envelope[pol], shift);
    env[pol] = (int)(st->envelope[pol] >> 7);

    /* converter, class and phase step */
    previous = st->last_phase[pol];
    for (lane = 0; lane < lanes; lane++) {
      pcr_symbol_t* symbol = &symbols[pol][lane];
      pcr_convert(symbol->i, symbol->q, &symbol->phase, &symbol->rho);
      symbol->ring = symbol->sat ? PCR_RING_MIDDLE : pcr_tentative_class(symbol->rho, env[pol]);
      symbol->dphi = (int)pcr_wrap(symbol->phase - previous, 10);
      previous = symbol->phase;
    }
    st->last_phase[pol] = previous;
  }

  st->guarded = st->start_lane > 0;
  st->start_lane = 0;
  st->beat++;
}

/* decision-directed sample of the beat just converted, from the slicer's rings */
void pcr_ingress_decided(pcr_ingress_t* st,
                         const pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES],
                         const int* nibble) {
  int lanes = st->lanes;
  int slot = (int)((st->beat - 1) % PCR_ENV_LAG);
  int pol, lane;

  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    int64_t inner = 0, middle = 0, outer = 0, sample;
    st->decided_valid[pol][slot] = st->sub[pol][0] >= 0 && !st->guarded;
    if (!st->decided_valid[pol][slot]) continue;
    for (lane = 0; lane < lanes; lane++) {
      int stand_in = st->sub[pol][lane];
      int rho = symbols[pol][stand_in].rho;
      int ring = (nibble[pol * lanes + stand_in] >> 2) & 3;
      if (ring == 0)
        inner += rho;
      else if (ring == 3)
        outer += rho;
      else
        middle += rho;
    }
    sample = ((181 * inner + 81 * middle + 60 * outer) * (PCR_MAX_LANES / lanes)) >> 6;
    st->decided[pol][slot] = sample > 32767 ? 32767 : sample;
  }
}

void pcr_ingress_beat(pcr_ingress_t* st, const int* in_i, const int* in_q, int mod,
                      pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES], int env[PCR_NUM_POL]) {
  pcr_ingress_align(st, in_i, in_q, symbols);
  pcr_ingress_convert(st, symbols, mod, env);
}

pcr_decision_t pcr_slice_symbol(int mod, int d, int rho, int env, int zero, int sat,
                                int prev_zero) {
  static const int gray[4] = {0, 1, 3, 2};
  pcr_decision_t result;
  int folded = pcr_fold8(d);
  int magnitude = folded < 0 ? -folded : folded;
  int bin = pcr_angle_bin(folded);
  int inner = pcr_threshold_inner(env, bin);
  int outer = pcr_threshold_outer(env, bin);
  int ring = pcr_ring_rule(rho, env, folded);
  int offset = 0;
  int ring_bits = 0;
  int quadrant, phase_margin, mag_margin, level, shift, rel_phase, rel_mag;

  /* decision */
  if (mod == PCR_MOD_QAM16) {
    if (ring == PCR_RING_MIDDLE) {
      offset = folded >= 0 ? PCR_MIDDLE_OFFSET : -PCR_MIDDLE_OFFSET;
      ring_bits = folded >= 0 ? 1 : 2;
    } else if (ring == PCR_RING_OUTER) {
      ring_bits = 3;
    }
  }
  quadrant = (int)(pcr_uwrap(d - offset + 128, 10) >> 8);
  result.nibble = (ring_bits << 2) | gray[quadrant];

  /* reliability */
  if (mod == PCR_MOD_QPSK || ring != PCR_RING_MIDDLE)
    phase_margin = 128 - magnitude;
  else
    phase_margin = magnitude < 128 - magnitude ? magnitude : 128 - magnitude;
  if (ring == PCR_RING_INNER)
    mag_margin = inner - rho;
  else if (ring == PCR_RING_OUTER)
    mag_margin = rho - outer;
  else
    mag_margin = (rho - inner) < (outer - rho) ? (rho - inner) : (outer - rho);
  level = env >> 3;
  if (level < 1) level = 1;
  shift = -4;
  while (level > 1) {
    level >>= 1;
    shift++;
  }
  if (shift < 0) shift = 0;
  rel_phase = phase_margin >> 3;
  if (rel_phase > 7) rel_phase = 7;
  rel_mag = mag_margin >> shift;
  if (rel_mag > 7) rel_mag = 7;
  result.rel = rel_phase;
  if (mod == PCR_MOD_QAM16 && rel_mag < result.rel) result.rel = rel_mag;
  if (zero || sat || prev_zero) result.rel = 0;
  return result;
}
