#include <stdlib.h>
#include <string.h>

#include "pcr_model_int.h"

#define WINDOW 64
#define SEED_HALF 32

enum { SEARCH_DETECT, SEARCH_SEED, SEARCH_SYNC, SEARCH_DONE };

typedef struct {
  int lanes;
  int preamble_th, sync_th, sync_timeout, rate_seed;
  int mode;
  long long symbol;

  /* part A detection */
  int prev_zero[PCR_NUM_POL];
  int prev_usable[PCR_NUM_POL];
  int prev_z[PCR_NUM_POL];
  int agree[WINDOW];
  int agree_sum;

  /* seed window */
  long long detect;
  int zb;
  int64_t sum1, sum2;
  int w_seed;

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
    st->prev_zero[pol] = 1;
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

/* the preamble unit keeps only zero-magnitude symbols out of its pairs */
void pcr_pream_model_beat(void* h, const int* dphi, const int* zero, const int* sat,
                          int first_lane, int* seed, int* w_seed, int* r_seed, int* sync,
                          int* sync_lane, int* nosync) {
  pcr_pream_model_t* st = (pcr_pream_model_t*)h;
  int lanes = st->lanes;
  int lane, pol;

  (void)sat;
  (void)first_lane;
  *seed = *w_seed = *r_seed = *sync = *sync_lane = *nosync = 0;

  for (lane = 0; lane < lanes; lane++) {
    int z[PCR_NUM_POL];
    int slot = (int)(st->symbol % WINDOW);
    int agree_now = 0;

    /* agreement of successive step deviations */
    for (pol = 0; pol < PCR_NUM_POL; pol++) {
      int index = pol * lanes + lane;
      int symbol_zero = zero[index] != 0;
      int usable = !symbol_zero && !st->prev_zero[pol];
      z[pol] = (int)pcr_wrap(dphi[index] - 512, 10);
      if (usable && st->prev_usable[pol] && abs((int)pcr_wrap(z[pol] - st->prev_z[pol], 10)) < 128)
        agree_now++;
      st->prev_zero[pol] = symbol_zero;
      st->prev_usable[pol] = usable;
      st->prev_z[pol] = z[pol];
    }
    st->agree_sum += agree_now - st->agree[slot];
    st->agree[slot] = agree_now;

    switch (st->mode) {
      case SEARCH_DETECT:
        if (st->agree_sum >= st->preamble_th) {
          st->detect = st->symbol;
          st->zb = z[0];
          st->mode = SEARCH_SEED;
        }
        break;

      case SEARCH_SEED:
        for (pol = 0; pol < PCR_NUM_POL; pol++) {
          int64_t deviation = pcr_wrap(z[pol] - st->zb, 10);
          if (st->symbol <= st->detect + SEED_HALF)
            st->sum1 += deviation;
          else
            st->sum2 += deviation;
        }
        if (st->symbol == st->detect + WINDOW) {
          int64_t spread = st->sum2 - st->sum1;
          st->w_seed = (int)pcr_wrap(((int64_t)st->zb << 14) + ((st->sum1 + st->sum2) << 7), 24);
          *seed = 1;
          *w_seed = st->w_seed;
          *r_seed = st->rate_seed ? (int)pcr_wrap((spread << 12) + (spread << 11), 28) : 0;
          st->mode = SEARCH_SYNC;
          if (st->sync_timeout == 0) {
            *nosync = 1;
            st->mode = SEARCH_DONE;
          }
        }
        break;

      case SEARCH_SYNC: {
        int offset = (int)pcr_asr(st->w_seed, 14);
        for (pol = 0; pol < PCR_NUM_POL; pol++) {
          int index = pol * lanes + lane;
          st->step[pol][slot] = (int)(pcr_uwrap(dphi[index] - offset + 128, 10) >> 8);
        }
        if (sync_statistic(st) >= st->sync_th) {
          *sync = 1;
          *sync_lane = lane;
          st->mode = SEARCH_DONE;
        } else if (st->symbol >= st->detect + WINDOW + st->sync_timeout) {
          *nosync = 1;
          st->mode = SEARCH_DONE;
        }
        break;
      }

      default:
        break;
    }
    st->symbol++;
  }
}
