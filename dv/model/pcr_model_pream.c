#include <stdlib.h>
#include <string.h>

#include "pcr_model_int.h"

#define WINDOW 64
/* symbols after detection in the fit of the rate seed */
#define FIT_LENGTH 96
#define FIT_SCALE_W 1619
#define FIT_SHIFT_W 27
#define FIT_SCALE_R 759
#define FIT_SHIFT_R 13

enum { SEARCH_DETECT, SEARCH_SEED, SEARCH_SYNC, SEARCH_DONE };

typedef struct {
  int lanes;
  int preamble_th, sync_th, sync_timeout, rate_seed;
  int mode;
  long long symbol;

  /* part A detection */
  int prev_bad[PCR_NUM_POL];
  int prev_usable[PCR_NUM_POL];
  int prev_z[PCR_NUM_POL];
  int agree[WINDOW];
  int agree_sum;

  /* seed windows */
  long long detect;
  int zb;
  int64_t sum_sync;
  int64_t fit_w, fit_r;
  int w_sync;
  int fitting;

  /* sync search, -1 marks a symbol that is not compared */
  int step[PCR_NUM_POL][WINDOW];
} pcr_pream_model_t;

int pcr_sync_step(int index) {
  return (int)((PCR_SYNC_WORD >> index) & 1u) ? 3 : 1;
}

void* pcr_pream_model_new(int lanes) {
  pcr_pream_model_t* st;
  if (lanes < 1 || lanes > PCR_MAX_LANES) return NULL;
  st = (pcr_pream_model_t*)calloc(1, sizeof *st);
  if (st == NULL) return NULL;
  st->lanes = lanes;
  pcr_pream_model_clear(st, 0, 0, 0, 0);
  return st;
}

void pcr_pream_model_free(void* h) { free(h); }

void pcr_pream_model_clear(void* h, int preamble_th, int sync_th, int sync_timeout,
                           int rate_seed) {
  pcr_pream_model_t* st = (pcr_pream_model_t*)h;
  int lanes = st->lanes;
  int pol, index;
  memset(st, 0, sizeof *st);
  st->lanes = lanes;
  st->preamble_th = preamble_th & 0xFF;
  st->sync_th = sync_th & 0xFF;
  st->sync_timeout = sync_timeout & 0xFFFF;
  st->rate_seed = rate_seed != 0;
  st->mode = SEARCH_DETECT;
  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    st->prev_bad[pol] = 1;
    for (index = 0; index < WINDOW; index++) st->step[pol][index] = -1;
  }
}

static int sync_statistic(const pcr_pream_model_t* st) {
  int total = 0;
  int pol, index;
  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    for (index = 0; index < WINDOW; index++) {
      long long k = st->symbol - (WINDOW - 1) + index;
      if (k >= 0 && st->step[pol][k % WINDOW] == pcr_sync_step(index)) total++;
    }
  }
  return total;
}

/* deviation of both polarizations, a missing one stood in for by the other */
static int64_t step_sum(const int* deviation, const int* usable) {
  if (usable[0] && usable[1]) return deviation[0] + deviation[1];
  if (usable[0]) return 2 * deviation[0];
  if (usable[1]) return 2 * deviation[1];
  return 0;
}

void pcr_pream_model_beat(void* h, const int* dphi, const int* zero, const int* sat,
                          int first_lane, int* seed, int* w_seed, int* r_seed, int* sync,
                          int* sync_lane, int* nosync) {
  pcr_pream_model_t* st = (pcr_pream_model_t*)h;
  int lanes = st->lanes;
  int lane, pol;

  *seed = *w_seed = *r_seed = *sync = *sync_lane = *nosync = 0;

  for (lane = 0; lane < lanes; lane++) {
    int z[PCR_NUM_POL], usable[PCR_NUM_POL], deviation[PCR_NUM_POL];
    int slot = (int)(st->symbol % WINDOW);
    int agree_now = 0;

    /* agreement of successive step deviations, on pairs of symbols of the burst that kept a phase */
    for (pol = 0; pol < PCR_NUM_POL; pol++) {
      int index = pol * lanes + lane;
      int bad = zero[index] || sat[index] || lane < first_lane;
      usable[pol] = !bad && !st->prev_bad[pol];
      z[pol] = (int)pcr_wrap(dphi[index] - 512, 10);
      if (usable[pol] && st->prev_usable[pol] &&
          abs((int)pcr_wrap(z[pol] - st->prev_z[pol], 10)) < 128)
        agree_now++;
      st->prev_bad[pol] = bad;
      st->prev_usable[pol] = usable[pol];
      st->prev_z[pol] = z[pol];
    }
    st->agree_sum += agree_now - st->agree[slot];
    st->agree[slot] = agree_now;

    /* seeds: mean step and quadratic fit to the accumulated phase over the seed window */
    if (st->fitting) {
      long long i = st->symbol - st->detect;
      int64_t sum;
      for (pol = 0; pol < PCR_NUM_POL; pol++)
        deviation[pol] = (int)pcr_wrap(z[pol] - st->zb, 10);
      sum = step_sum(deviation, usable);
      if (i <= WINDOW) st->sum_sync += sum;
      st->fit_w += (i - 1) * (97 - i) * (475 * i - 18669) * sum;
      st->fit_r += (i - 1) * (i - 49) * (97 - i) * sum;
      if (i == WINDOW) st->w_sync = (int)pcr_wrap(((int64_t)st->zb << 14) + (st->sum_sync << 7), 24);
      if (i == FIT_LENGTH) {
        st->fitting = 0;
        *seed = 1;
        *w_seed = st->rate_seed ? (int)pcr_wrap(((int64_t)st->zb << 14) +
                                                    pcr_asr(st->fit_w * FIT_SCALE_W, FIT_SHIFT_W),
                                                24)
                                : st->w_sync;
        *r_seed = st->rate_seed ? (int)pcr_wrap(pcr_asr(st->fit_r * FIT_SCALE_R, FIT_SHIFT_R), 28) : 0;
      }
    }

    switch (st->mode) {
      case SEARCH_DETECT:
        if (st->agree_sum >= st->preamble_th) {
          st->detect = st->symbol;
          st->zb = usable[0] ? z[0] : usable[1] ? z[1] : 0;
          st->mode = SEARCH_SEED;
          st->fitting = 1;
        }
        break;

      case SEARCH_SEED:
        if (st->symbol == st->detect + WINDOW) {
          st->mode = SEARCH_SYNC;
          if (st->sync_timeout == 0) {
            *nosync = 1;
            st->mode = SEARCH_DONE;
            st->fitting = 0;
          }
        }
        break;

      case SEARCH_SYNC: {
        int offset = (int)pcr_asr(st->w_sync, 14);
        for (pol = 0; pol < PCR_NUM_POL; pol++) {
          int index = pol * lanes + lane;
          st->step[pol][slot] =
              usable[pol] ? (int)(pcr_uwrap(dphi[index] - offset + 128, 10) >> 8) : -1;
        }
        if (sync_statistic(st) >= st->sync_th) {
          *sync = 1;
          *sync_lane = lane;
          st->mode = SEARCH_DONE;
        } else if (st->symbol >= st->detect + WINDOW + st->sync_timeout) {
          *nosync = 1;
          st->mode = SEARCH_DONE;
          st->fitting = 0;
        }
        break;
      }

      default:
        break;
    }
    st->symbol++;
  }
}
