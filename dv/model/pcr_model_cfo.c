#include <stdlib.h>
#include <string.h>

#include "pcr_model_int.h"

#define FREQ_BITS 28
/* ramp rate u = R2 >>> 10, so that G_LANES = 64 gives one beat of rate */
#define RATE_SHIFT 10
/* the acquisition pair has reached any tracking pair by gear 15 */
#define GEAR_MAX 15
#define BEAT_LIMIT 65535
/* middle pairs count within this distance of the reference, in fold14 units */
#define MIDDLE_WINDOW 3072
#define QUARTER 16384
#define EIGHTH 8192
#define HISTORY 16
#ifndef PAIR_WEIGHT_OUTER
#define PAIR_WEIGHT_OUTER 4
#define PAIR_WEIGHT_MIXED 2
#endif

typedef struct {
  int acq_kw, acq_kr, trk_kw, trk_kr;
  long long gear_len;
  int tracking;
  int64_t v_last;
  int64_t r_last;
} pcr_loop_t;

typedef struct {
  int lanes;
  int bypass;
  pcr_loop_t reference;
  pcr_loop_t applied;

  /* W(m) and R(m) of the reference loop, slot m mod HISTORY */
  int64_t w_state[HISTORY];
  int64_t r_state[HISTORY];

  int64_t ramp;
  int prev_diagonal[PCR_NUM_POL];
  int prev_middle[PCR_NUM_POL];
  int prev_outer[PCR_NUM_POL];
  long long beat;
} pcr_cfo_model_t;

void* pcr_cfo_model_new(int lanes) {
  pcr_cfo_model_t* st;
  if (lanes < 1 || lanes > PCR_MAX_LANES) return NULL;
  st = (pcr_cfo_model_t*)calloc(1, sizeof *st);
  if (st == NULL) return NULL;
  st->lanes = lanes;
  pcr_cfo_model_clear(st, 0, 0, PCR_GAIN_RESET_CONT, PCR_APPLY_GAIN_RESET_CONT);
  return st;
}

void pcr_cfo_model_free(void* h) { free(h); }

/* history as after a clear or seed whose first beat is n0: W(m) = base + (m - n0 + 1) rate */
static void fill_history(pcr_cfo_model_t* st, int64_t base, int64_t rate) {
  int offset;
  for (offset = 1; offset <= PCR_TRACK_LAG; offset++) {
    int slot = (int)((st->beat - offset) & (HISTORY - 1));
    st->w_state[slot] = pcr_wrap(base + (1 - offset) * rate, FREQ_BITS);
    st->r_state[slot] = rate;
  }
}

void pcr_cfo_model_clear(void* h, int bypass, int init_offset, uint32_t gain, uint32_t apply_gain) {
  pcr_cfo_model_t* st = (pcr_cfo_model_t*)h;
  int64_t w0 = bypass ? 0 : pcr_wrap(pcr_wrap(init_offset, 24) << 4, FREQ_BITS);

  st->bypass = bypass != 0;
  st->reference.acq_kw = (int)(gain & 15);
  st->reference.acq_kr = (int)((gain >> 4) & 15);
  st->reference.trk_kw = (int)((gain >> 8) & 15);
  st->reference.trk_kr = (int)((gain >> 12) & 15);
  st->reference.gear_len = (gain >> 16) & 0xFFFF;
  st->applied.acq_kw = (int)(apply_gain & 15);
  st->applied.acq_kr = (int)((apply_gain >> 4) & 15);
  st->applied.trk_kw = (int)((apply_gain >> 8) & 15);
  st->applied.trk_kr = (int)((apply_gain >> 12) & 31);
  st->applied.gear_len = (apply_gain >> 20) & 0xFFF;
  st->reference.v_last = st->applied.v_last = 0;
  st->reference.r_last = st->applied.r_last = 0;
  st->reference.tracking = st->applied.tracking = 0;
  st->beat = 0;
  fill_history(st, w0, 0);
  st->ramp = 0;
  st->prev_diagonal[0] = st->prev_diagonal[1] = 0;
  st->prev_middle[0] = st->prev_middle[1] = 0;
  st->prev_outer[0] = st->prev_outer[1] = 0;
}

/* gear g holds from beat GEAR_LEN << (g - 1) until beat GEAR_LEN << g, on the saturating count */
static int gear_of(long long beat, long long gear_len) {
  long long count = beat < BEAT_LIMIT ? beat : BEAT_LIMIT;
  int gear = 0;
  while (gear < GEAR_MAX && count >= (gear_len << gear)) gear++;
  return gear;
}

/* recip of the algorithm chapter for the weighted pair count, which reaches 384 */
static int weight_recip(int x, int* shift) {
  int s = 4;
  while ((2 << (s - 4)) <= x) s++;
  *shift = s;
  return ((1 << (s + 1)) + x) / (2 * x);
}

/* nearest integer to 32 j (j - lanes + 2) / lanes, ties upward */
static int ramp_weight(int lane, int lanes) {
  long long twice = 2LL * lanes;
  long long scaled = 64LL * lane * (lane - lanes + 2) + lanes;
  return (int)(scaled >= 0 ? scaled / twice : -((-scaled + twice - 1) / twice));
}

/* clipped and zero-magnitude symbols keep no phase to measure on */
static int is_diagonal(int mod, int zero, int sat, int ring) {
  if (zero || sat) return 0;
  return mod == PCR_MOD_QPSK || ring != PCR_RING_MIDDLE;
}

static int is_middle(int mod, int zero, int sat, int ring) {
  return !zero && !sat && mod == PCR_MOD_QAM16 && ring == PCR_RING_MIDDLE;
}

/*
 * one beat of a loop; returns the estimate after the measurement, W(n-1) + innovation >>> kw, and
 * leaves R(n) in *rate
 */
static int64_t loop_beat(pcr_loop_t* loop, long long beat, int measured, int64_t eps, int64_t ref,
                         int64_t dref, int64_t* rate) {
  int gear = loop->tracking ? GEAR_MAX : gear_of(beat, loop->gear_len);
  int kw = loop->acq_kw + gear < loop->trk_kw ? loop->acq_kw + gear : loop->trk_kw;
  int kr = loop->acq_kr + 2 * gear < loop->trk_kr ? loop->acq_kr + 2 * gear : loop->trk_kr;
  int64_t v_prev = loop->v_last;
  int64_t r_prev = loop->r_last;
  int64_t step_w = 0, step_r = 0;

  if (measured) {
    step_w = pcr_asr(eps, kw) - pcr_asr(v_prev, kw);
    step_r = pcr_asr(eps, kr) - pcr_asr(v_prev, kr);
  }
  loop->r_last = pcr_wrap(r_prev + step_r, FREQ_BITS);
  loop->v_last = pcr_wrap(v_prev - dref + r_prev + step_w, FREQ_BITS);
  *rate = loop->r_last;
  return pcr_wrap(ref + v_prev + step_w, FREQ_BITS);
}

void pcr_cfo_model_beat(void* h, const int* phase, const int* dphi, const int* zero,
                        const int* sat, const int* ring, int mod, int first_lane, int end_lane,
                        int* psi_out, int* w_out) {
  pcr_cfo_model_t* st = (pcr_cfo_model_t*)h;
  int lanes = st->lanes;
  int slot_now = (int)((st->beat - PCR_TRACK_LAG) & (HISTORY - 1));
  int slot_next = (int)((st->beat + 1 - PCR_TRACK_LAG) & (HISTORY - 1));
  int64_t ref = 0, ref_next = 0, applied = 0, rate = 0, w;
  int64_t sum_first = 0, sum_second;
  int pairs = 0, above = 0, below = 0;
  int64_t residual[PCR_NUM_POL * PCR_MAX_LANES];
  int taken[PCR_NUM_POL * PCR_MAX_LANES];
  int weight[PCR_NUM_POL * PCR_MAX_LANES];
  int pol, lane, index;

  if (!st->bypass) {
    ref = pcr_wrap(st->w_state[slot_now] + (PCR_TRACK_LAG - 1) * st->r_state[slot_now], FREQ_BITS);
    ref_next =
        pcr_wrap(st->w_state[slot_next] + (PCR_TRACK_LAG - 1) * st->r_state[slot_next], FREQ_BITS);
  }

  /* first fold about the reference, middle pairs in a beat without a diagonal pair */
  {
    int diagonal_pair[PCR_NUM_POL * PCR_MAX_LANES];
    int middle_pair[PCR_NUM_POL * PCR_MAX_LANES];
    int any_diagonal = 0;

    for (pol = 0; pol < PCR_NUM_POL; pol++) {
      int previous_diagonal = st->prev_diagonal[pol];
      int previous_middle = st->prev_middle[pol];
      int previous_outer = st->prev_outer[pol];
      for (lane = 0; lane < lanes; lane++) {
        int inside = lane >= first_lane && lane < end_lane;
        int diagonal, middle, outer;
        index = pol * lanes + lane;
        diagonal = inside && is_diagonal(mod, zero[index], sat[index], ring[index]);
        middle = inside && is_middle(mod, zero[index], sat[index], ring[index]);
        diagonal_pair[index] = diagonal && previous_diagonal;
        middle_pair[index] = middle && previous_middle;
        any_diagonal |= diagonal_pair[index];
        outer = mod == PCR_MOD_QAM16 && ring[index] == PCR_RING_OUTER;
        weight[index] = !diagonal_pair[index] || mod == PCR_MOD_QPSK ? 1
                        : outer && previous_outer                    ? PAIR_WEIGHT_OUTER
                        : outer || previous_outer                    ? PAIR_WEIGHT_MIXED
                                                                     : 1;
        previous_outer = outer;
        residual[index] = pcr_wrap((pcr_wrap(dphi[index], 10) << 6) - pcr_asr(ref, 12), 14);
        previous_diagonal = diagonal;
        previous_middle = middle;
      }
      st->prev_diagonal[pol] = previous_diagonal;
      st->prev_middle[pol] = previous_middle;
      st->prev_outer[pol] = previous_outer;
    }
    for (index = 0; index < PCR_NUM_POL * lanes; index++) {
      taken[index] = any_diagonal ? diagonal_pair[index]
                                  : middle_pair[index] && residual[index] >= -MIDDLE_WINDOW &&
                                        residual[index] < MIDDLE_WINDOW;
      if (taken[index]) {
        sum_first += weight[index] * residual[index];
        pairs += weight[index];
      }
    }
  }

  /* second fold about the first mean, on the same pairs */
  {
    int shift = 0;
    int m = pairs > 0 ? weight_recip(pairs, &shift) : 0;
    int64_t eps = 0, dref = 0;
    int64_t rate_reference;

    if (pairs > 0) {
      int64_t mean = pcr_asr(sum_first * m, shift);
      for (index = 0; index < PCR_NUM_POL * lanes; index++) {
        int64_t distance = residual[index] - mean;
        if (!taken[index]) continue;
        if (distance >= EIGHTH) above += weight[index];
        if (distance < -EIGHTH) below += weight[index];
      }
      sum_second = sum_first + (int64_t)QUARTER * (below - above);
      eps = pcr_wrap(pcr_asr(sum_second * m * 4096, shift), FREQ_BITS);
    }

    /* reference loop, then the applied loop on the same measurement */
    if (!st->bypass) {
      dref = pcr_wrap(ref_next - ref, FREQ_BITS);
      loop_beat(&st->reference, st->beat, pairs > 0, eps, ref, dref, &rate_reference);
      st->w_state[st->beat & (HISTORY - 1)] = pcr_wrap(ref_next + st->reference.v_last, FREQ_BITS);
      st->r_state[st->beat & (HISTORY - 1)] = rate_reference;
      applied = loop_beat(&st->applied, st->beat, pairs > 0, eps, ref, dref, &rate);
      rate = pcr_asr(rate, RATE_SHIFT);
    }
  }
  w = pcr_asr(applied, 4);

  /* ramp and derotation */
  for (lane = 0; lane < lanes; lane++) {
    int64_t theta = pcr_uwrap(st->ramp + lane * w + ramp_weight(lane, lanes) * rate, 24);
    int rot = (int)pcr_uwrap((theta + 8192) >> 14, 10);
    for (pol = 0; pol < PCR_NUM_POL; pol++) {
      index = pol * lanes + lane;
      psi_out[index] = (int)pcr_uwrap(phase[index] - rot, 10);
    }
  }
  st->ramp = pcr_uwrap(st->ramp + lanes * w + (rate << 6), 24);

  *w_out = (int)w;
  st->beat++;
}

/*
 * seed after the beat that carried it: the next beat restarts the gears, both loops start from
 * W = (w_seed << 4) + r_seed and R = r_seed, and the history reads as if they had always held it.
 * a seed without a rate puts the applied loop straight into its tracking pair.
 */
void pcr_cfo_model_seed(void* h, int w_seed, int r_seed, int rate_seed) {
  pcr_cfo_model_t* st = (pcr_cfo_model_t*)h;
  int64_t rate = pcr_wrap(r_seed, FREQ_BITS);
  int64_t base = pcr_wrap((pcr_wrap(w_seed, 24) << 4) + rate, FREQ_BITS);

  if (st->bypass) return;
  st->beat = 0;
  fill_history(st, base, rate);
  st->reference.v_last = st->applied.v_last = 0;
  st->reference.r_last = st->applied.r_last = rate;
  st->applied.tracking = !rate_seed;
}
