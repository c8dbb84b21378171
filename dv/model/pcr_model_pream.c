#include <stdlib.h>
#include <string.h>

#include "pcr_model_int.h"

#define WINDOW 64
/* fit window: symbols FIT_START + 1 .. FIT_START + FIT_LENGTH after the gate-opening symbol */
#define FIT_START 32
#define FIT_LENGTH 96
#define FIT_SCALE_W 1619
#define FIT_SHIFT_W 27
#define FIT_SCALE_R 759
#define FIT_SHIFT_R 13

/* found: sync found, seeds still due at e; ended: nothing more of the burst */
enum { SEARCH_DETECT, SEARCH_SEED, SEARCH_SYNC, SEARCH_FOUND, SEARCH_ENDED };

typedef struct {
  int lanes;
  int preamble_th, sync_th, sync_timeout, rate_seed;
  int mode;
  long long symbol;
  long long open;

  /* symbol and pair classes of the previous symbol */
  int prev_kept[PCR_NUM_POL], prev_clean[PCR_NUM_POL];
  int prev_pair_kept[PCR_NUM_POL], prev_pair_clean[PCR_NUM_POL];
  int prev_z[PCR_NUM_POL];

  /* part A detection */
  int agree[WINDOW];
  int agree_sum;

  /* mean step after detection */
  long long detect;
  int zd;
  int64_t sum_sync;
  int w_sync;
  int seed_pending;

  /* quadratic fit over the fit window */
  int zf;
  int64_t fit_w, fit_r;

  /* sync search, -1 marks a symbol that is not compared */
  int step[PCR_NUM_POL][WINDOW];
  int weight[WINDOW];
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
  for (pol = 0; pol < PCR_NUM_POL; pol++)
    for (index = 0; index < WINDOW; index++) st->step[pol][index] = -1;
}

static int sync_statistic(const pcr_pream_model_t* st) {
  int total = 0;
  int pol, index;
  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    for (index = 0; index < WINDOW; index++) {
      long long k = st->symbol - (WINDOW - 1) + index;
      if (k >= 0 && st->step[pol][k % WINDOW] == pcr_sync_step(index))
        total += st->weight[k % WINDOW];
    }
  }
  return total;
}

/* sum over both polarizations, a missing one stood in for by the other */
static int64_t pair_sum(const int64_t* value, const int* usable) {
  if (usable[0] && usable[1]) return value[0] + value[1];
  if (usable[0]) return 2 * value[0];
  if (usable[1]) return 2 * value[1];
  return 0;
}

/* clean pairs where a polarization has one, else the kept pairs */
static void choose(const int* clean, const int* kept, int* usable) {
  int pol, any_clean = clean[0] || clean[1];
  for (pol = 0; pol < PCR_NUM_POL; pol++) usable[pol] = any_clean ? clean[pol] : kept[pol];
}

static int64_t step_sum(const int* z, const int* usable, int reference) {
  int64_t deviation[PCR_NUM_POL];
  int pol;
  for (pol = 0; pol < PCR_NUM_POL; pol++) deviation[pol] = pcr_wrap(z[pol] - reference, 10);
  return pair_sum(deviation, usable);
}

static long long seed_symbol(const pcr_pream_model_t* st) {
  long long mean_end = st->detect + WINDOW;
  long long fit_end = st->open + FIT_START + FIT_LENGTH;
  return mean_end > fit_end ? mean_end : fit_end;
}

static int step_reference(const int* z, const int* usable) {
  return usable[0] ? z[0] : usable[1] ? z[1] : 0;
}

/* end of the search without sync, which cancels a seed still due */
static void end_search(pcr_pream_model_t* st) {
  st->mode = SEARCH_ENDED;
  st->seed_pending = 0;
}

void pcr_pream_model_cut(void* h) { end_search((pcr_pream_model_t*)h); }

void pcr_pream_model_beat(void* h, const int* dphi, const int* zero, const int* sat,
                          int first_lane, int* seed, int* w_seed, int* r_seed, int* sync,
                          int* sync_lane, int* nosync) {
  pcr_pream_model_beat_close(h, dphi, zero, sat, first_lane, -1, seed, w_seed, r_seed, sync,
                             sync_lane, nosync);
}

void pcr_pream_model_beat_close(void* h, const int* dphi, const int* zero, const int* sat,
                                int first_lane, int close_lane, int* seed, int* w_seed,
                                int* r_seed, int* sync, int* sync_lane, int* nosync) {
  pcr_pream_model_t* st = (pcr_pream_model_t*)h;
  int lanes = st->lanes;
  int found_before = st->mode == SEARCH_FOUND;
  int lane, pol;

  *seed = *w_seed = *r_seed = *sync = *sync_lane = *nosync = 0;
  if (st->symbol == 0) st->open = first_lane;

  for (lane = 0; lane < lanes; lane++) {
    int z[PCR_NUM_POL], usable[PCR_NUM_POL], agreeing[PCR_NUM_POL];
    int kept[PCR_NUM_POL], clean[PCR_NUM_POL], twice_kept[PCR_NUM_POL], twice_clean[PCR_NUM_POL];
    int64_t agree_bit[PCR_NUM_POL];
    int slot = (int)(st->symbol % WINDOW);
    long long i = st->symbol - st->open - FIT_START;

    for (pol = 0; pol < PCR_NUM_POL; pol++) {
      int index = pol * lanes + lane;
      int kept_symbol = !zero[index] && st->symbol >= st->open;
      int clean_symbol = kept_symbol && !sat[index];
      z[pol] = (int)pcr_wrap(dphi[index] - 512, 10);
      kept[pol] = kept_symbol && st->prev_kept[pol];
      clean[pol] = clean_symbol && st->prev_clean[pol];
      twice_kept[pol] = kept[pol] && st->prev_pair_kept[pol];
      twice_clean[pol] = clean[pol] && st->prev_pair_clean[pol];
      agree_bit[pol] = abs((int)pcr_wrap(z[pol] - st->prev_z[pol], 10)) < 128;
      st->prev_kept[pol] = kept_symbol;
      st->prev_clean[pol] = clean_symbol;
      st->prev_pair_kept[pol] = kept[pol];
      st->prev_pair_clean[pol] = clean[pol];
      st->prev_z[pol] = z[pol];
    }
    choose(clean, kept, usable);
    choose(twice_clean, twice_kept, agreeing);

    /* agreement of successive steps, both polarizations scaled to two */
    {
      int agree_now = (int)pair_sum(agree_bit, agreeing);
      st->agree_sum += agree_now - st->agree[slot];
      st->agree[slot] = agree_now;
    }

    /* quadratic fit to the accumulated phase, whatever the search does */
    if (i == 0) st->zf = step_reference(z, usable);
    if (i >= 1 && i <= FIT_LENGTH) {
      int64_t t = step_sum(z, usable, st->zf);
      st->fit_w += (i - 1) * (97 - i) * (475 * i - 18669) * t;
      st->fit_r += (i - 1) * (i - 49) * (97 - i) * t;
    }

    /* mean step of the 64 symbols after detection */
    if (st->mode == SEARCH_SEED || st->mode == SEARCH_SYNC) {
      long long j = st->symbol - st->detect;
      if (j <= WINDOW) st->sum_sync += step_sum(z, usable, st->zd);
      if (j == WINDOW)
        st->w_sync = (int)pcr_wrap(((int64_t)st->zd << 14) + (st->sum_sync << 7), 24);
    }

    /* seeds once both the mean and the fit are complete */
    if (st->seed_pending && st->symbol == seed_symbol(st)) {
      st->seed_pending = 0;
      *seed = 1;
      *w_seed = st->rate_seed ? (int)pcr_wrap(((int64_t)st->zf << 14) +
                                                  pcr_asr(st->fit_w * FIT_SCALE_W, FIT_SHIFT_W),
                                              24)
                              : st->w_sync;
      *r_seed = st->rate_seed ? (int)pcr_wrap(pcr_asr(st->fit_r * FIT_SCALE_R, FIT_SHIFT_R), 28) : 0;
    }

    switch (st->mode) {
      case SEARCH_DETECT:
        if (st->agree_sum >= st->preamble_th) {
          st->detect = st->symbol;
          st->zd = step_reference(z, usable);
          st->mode = SEARCH_SEED;
          st->seed_pending = 1;
        }
        break;

      case SEARCH_SEED:
        if (st->symbol == st->detect + WINDOW) {
          st->mode = SEARCH_SYNC;
          if (st->sync_timeout == 0) {
            *nosync = 1;
            end_search(st);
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
        st->weight[slot] = usable[0] && usable[1] ? 1 : 2;
        if (sync_statistic(st) >= st->sync_th) {
          *sync = 1;
          *sync_lane = lane;
          st->mode = SEARCH_FOUND;
        } else if (st->symbol >= st->detect + WINDOW + st->sync_timeout) {
          *nosync = 1;
          end_search(st);
        }
        break;
      }

      default:
        break;
    }

    /* a sync of the closing beat does not hold off the end at the close */
    if (lane == close_lane && !found_before) end_search(st);
    st->symbol++;
  }
}
