#include <stdlib.h>
#include <string.h>

#include "pcr_model_int.h"

#define FREQ_BITS 28
/* ramp rate u = R >>> 10, so that G_LANES = 64 gives one beat of rate */
#define RATE_SHIFT 10
/* the acquisition pair has reached any 4 bit tracking pair by gear 15 */
#define GEAR_MAX 15
#define BEAT_LIMIT 65535
/* middle pairs count within this distance of the reference, in fold14 units */
#define MIDDLE_WINDOW 3072

typedef struct {
  int lanes;
  int bypass;
  int acq_kw, acq_kr, trk_kw, trk_kr;
  long long gear_len;

  /* W(m) and R(m) of the last TRACK_LAG beats, slot m mod 8 */
  int64_t w_state[PCR_TRACK_LAG];
  int64_t r_state[PCR_TRACK_LAG];
  int64_t v_last;
  int64_t r_last;

  int64_t ramp;
  int prev_diagonal[PCR_NUM_POL];
  int prev_middle[PCR_NUM_POL];
  long long beat;
} pcr_cfo_model_t;

void* pcr_cfo_model_new(int lanes) {
  pcr_cfo_model_t* st;
  if (lanes < 1 || lanes > PCR_MAX_LANES) return NULL;
  st = (pcr_cfo_model_t*)calloc(1, sizeof *st);
  if (st == NULL) return NULL;
  st->lanes = lanes;
  pcr_cfo_model_clear(st, 0, 0, 1, 5, 5, 11, 64);
  return st;
}

void pcr_cfo_model_free(void* h) { free(h); }

void pcr_cfo_model_clear(void* h, int bypass, int init_offset, int acq_kw, int acq_kr, int trk_kw,
                         int trk_kr, int gear_len) {
  pcr_cfo_model_t* st = (pcr_cfo_model_t*)h;
  int64_t w0 = bypass ? 0 : pcr_wrap(pcr_wrap(init_offset, 24) << 4, FREQ_BITS);
  int slot;

  st->bypass = bypass != 0;
  st->acq_kw = acq_kw & 15;
  st->acq_kr = acq_kr & 15;
  st->trk_kw = trk_kw & 15;
  st->trk_kr = trk_kr & 15;
  st->gear_len = gear_len & 0xffff;
  for (slot = 0; slot < PCR_TRACK_LAG; slot++) {
    st->w_state[slot] = w0;
    st->r_state[slot] = 0;
  }
  st->v_last = 0;
  st->r_last = 0;
  st->ramp = 0;
  st->prev_diagonal[0] = 0;
  st->prev_diagonal[1] = 0;
  st->prev_middle[0] = 0;
  st->prev_middle[1] = 0;
  st->beat = 0;
}

/* gear g holds from beat GEAR_LEN << (g - 1) until beat GEAR_LEN << g, on the saturating count */
static int gear_of(long long beat, long long gear_len) {
  long long count = beat < BEAT_LIMIT ? beat : BEAT_LIMIT;
  int gear = 0;
  while (gear < GEAR_MAX && count >= (gear_len << gear)) gear++;
  return gear;
}

/* nearest integer to 32 j (j - lanes + 2) / lanes, ties upward */
static int ramp_weight(int lane, int lanes) {
  long long twice = 2LL * lanes;
  long long scaled = 64LL * lane * (lane - lanes + 2) + lanes;
  return (int)(scaled >= 0 ? scaled / twice : -((-scaled + twice - 1) / twice));
}

static int is_diagonal(int mod, int zero, int ring) {
  if (zero) return 0;
  return mod == PCR_MOD_QPSK || ring != PCR_RING_MIDDLE;
}

/* a clipped symbol keeps no phase to measure on */
static int is_middle(int mod, int zero, int sat, int ring) {
  return !zero && !sat && mod == PCR_MOD_QAM16 && ring == PCR_RING_MIDDLE;
}

void pcr_cfo_model_beat(void* h, const int* phase, const int* dphi, const int* zero,
                        const int* sat, const int* ring, int mod, int* psi_out, int* w_out) {
  pcr_cfo_model_t* st = (pcr_cfo_model_t*)h;
  int lanes = st->lanes;
  int slot_now = (int)(st->beat & (PCR_TRACK_LAG - 1));
  int slot_next = (int)((st->beat + 1) & (PCR_TRACK_LAG - 1));
  int64_t ref = 0, ref_next = 0, rate = 0, w;
  int64_t error_sum = 0;
  int pairs = 0;
  int pol, lane;

  /* reference, applied frequency and ramp rate */
  if (!st->bypass) {
    ref = pcr_wrap(st->w_state[slot_now] + 7 * st->r_state[slot_now], FREQ_BITS);
    ref_next = pcr_wrap(st->w_state[slot_next] + 7 * st->r_state[slot_next], FREQ_BITS);
    rate = pcr_asr(st->r_state[slot_now], RATE_SHIFT);
  }
  w = pcr_asr(ref, 4);

  /* detector, on the middle pairs in a beat without a diagonal pair */
  {
    int64_t residual[PCR_NUM_POL * PCR_MAX_LANES];
    int diagonal_pair[PCR_NUM_POL * PCR_MAX_LANES];
    int middle_pair[PCR_NUM_POL * PCR_MAX_LANES];
    int any_diagonal = 0;
    int index;

    for (pol = 0; pol < PCR_NUM_POL; pol++) {
      int previous_diagonal = st->prev_diagonal[pol];
      int previous_middle = st->prev_middle[pol];
      for (lane = 0; lane < lanes; lane++) {
        int diagonal, middle;
        index = pol * lanes + lane;
        diagonal = is_diagonal(mod, zero[index], ring[index]);
        middle = is_middle(mod, zero[index], sat[index], ring[index]);
        diagonal_pair[index] = diagonal && previous_diagonal;
        middle_pair[index] = middle && previous_middle;
        any_diagonal |= diagonal_pair[index];
        residual[index] = pcr_wrap((pcr_wrap(dphi[index], 10) << 6) - pcr_asr(ref, 12), 14);
        previous_diagonal = diagonal;
        previous_middle = middle;
      }
      st->prev_diagonal[pol] = previous_diagonal;
      st->prev_middle[pol] = previous_middle;
    }
    for (index = 0; index < PCR_NUM_POL * lanes; index++) {
      int taken = any_diagonal ? diagonal_pair[index]
                               : middle_pair[index] && residual[index] >= -MIDDLE_WINDOW &&
                                     residual[index] < MIDDLE_WINDOW;
      if (taken) {
        error_sum += residual[index];
        pairs++;
      }
    }
  }

  /* update */
  if (!st->bypass) {
    int gear = gear_of(st->beat, st->gear_len);
    int kw = st->acq_kw + gear < st->trk_kw ? st->acq_kw + gear : st->trk_kw;
    int kr = st->acq_kr + 2 * gear < st->trk_kr ? st->acq_kr + 2 * gear : st->trk_kr;
    int64_t dref = pcr_wrap(ref_next - ref, FREQ_BITS);
    int64_t v_prev = st->v_last;
    int64_t r_prev = st->r_last;
    int64_t r_new, v_new;
    if (pairs > 0) {
      int shift;
      int m = pcr_recip(pairs, &shift);
      int64_t eps = pcr_wrap((error_sum * m) << (12 - shift), FREQ_BITS);
      r_new = pcr_wrap(r_prev + pcr_asr(eps, kr) - pcr_asr(v_prev, kr), FREQ_BITS);
      v_new = pcr_wrap(v_prev - dref + r_prev + pcr_asr(eps, kw) - pcr_asr(v_prev, kw), FREQ_BITS);
    } else {
      r_new = r_prev;
      v_new = pcr_wrap(v_prev - dref + r_prev, FREQ_BITS);
    }
    st->v_last = v_new;
    st->r_last = r_new;
    st->w_state[slot_now] = pcr_wrap(ref_next + v_new, FREQ_BITS);
    st->r_state[slot_now] = r_new;
  }

  /* ramp and derotation */
  for (lane = 0; lane < lanes; lane++) {
    int64_t theta = pcr_uwrap(st->ramp + lane * w + ramp_weight(lane, lanes) * rate, 24);
    int rot = (int)pcr_uwrap((theta + 8192) >> 14, 10);
    for (pol = 0; pol < PCR_NUM_POL; pol++) {
      int index = pol * lanes + lane;
      psi_out[index] = (int)pcr_uwrap(phase[index] - rot, 10);
    }
  }
  st->ramp = pcr_uwrap(st->ramp + lanes * w + (rate << 6), 24);

  *w_out = (int)w;
  st->beat++;
}

/*
 * seed after the beat that carried it: the next beat restarts the gear and reads
 * REF = (w_seed << 4) + j * r_seed for j = 0 .. 7, so the lag slots hold W = REF - 7R.
 */
void pcr_cfo_model_seed(void* h, int w_seed, int r_seed) {
  pcr_cfo_model_t* st = (pcr_cfo_model_t*)h;
  int64_t base = pcr_wrap(pcr_wrap(w_seed, 24) << 4, FREQ_BITS);
  int64_t rate = pcr_wrap(r_seed, FREQ_BITS);
  int slot;

  if (st->bypass) return;
  for (slot = 0; slot < PCR_TRACK_LAG; slot++) {
    st->w_state[slot] = pcr_wrap(base + (slot - 7) * rate, FREQ_BITS);
    st->r_state[slot] = rate;
  }
  st->v_last = 0;
  st->r_last = rate;
  st->beat = 0;
}
