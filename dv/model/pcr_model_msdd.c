#include <stdlib.h>
#include <string.h>

#include "pcr_model_int.h"

#define PASSES 4
/* pass 1 and the refinement passes 2 and 3 cover 16 symbols whatever L */
#define WINDOW 16
/* the refinement window reaches at most this far ahead, within the beat */
#define AHEAD 8

typedef struct {
  int psi;
  int rho;
  int zero;
  int tap;
  int diagonal;
  int ring;
  int estimate[PASSES + 1];
  int decided[PASSES + 1];
  int x[PASSES + 1];
} msdd_entry_t;

typedef struct {
  int lanes;
  msdd_entry_t history[WINDOW];
  int anchor;
} pcr_msdd_model_t;

void* pcr_msdd_model_new(int lanes) {
  pcr_msdd_model_t* st;
  if (lanes < 1 || lanes > PCR_MAX_LANES) return NULL;
  st = (pcr_msdd_model_t*)calloc(1, sizeof *st);
  if (st == NULL) return NULL;
  st->lanes = lanes;
  pcr_msdd_model_clear(st);
  return st;
}

void pcr_msdd_model_free(void* h) { free(h); }

void pcr_msdd_model_clear(void* h) {
  pcr_msdd_model_t* st = (pcr_msdd_model_t*)h;
  int index;
  for (index = 0; index < WINDOW; index++) {
    memset(&st->history[index], 0, sizeof st->history[index]);
    st->history[index].zero = 1;
  }
  st->anchor = 0;
}

/* weight of a decided ring in passes 2 to 4 */
static int decided_weight(int mod, int ring) {
  if (mod == PCR_MOD_QPSK) return 1;
  if (ring == PCR_RING_MIDDLE) return 5;
  if (ring == PCR_RING_OUTER) return 9;
  return 1;
}

static int nearest_subpoint(int psi, int base) {
  int deviation = pcr_fold8(psi - base);
  return deviation >= 0 ? deviation - PCR_MIDDLE_OFFSET : deviation + PCR_MIDDLE_OFFSET;
}

static void decide(int mod, int env, msdd_entry_t* now, int pass) {
  int folded = pcr_fold8(now->psi - now->estimate[pass]);
  int offset = 0;
  now->decided[pass] =
      (mod == PCR_MOD_QAM16 && !now->zero) ? pcr_ring_rule(now->rho, env, folded) : PCR_RING_INNER;
  if (mod == PCR_MOD_QAM16 && !now->zero && now->decided[pass] == PCR_RING_MIDDLE)
    offset = folded >= 0 ? PCR_MIDDLE_OFFSET : -PCR_MIDDLE_OFFSET;
  now->x[pass] = (int)pcr_uwrap(now->psi - offset, 10);
}

/* passes 2 and 3 leave out every tap whose decided ring contradicts its class on the middle ring */
static int refine_tap(int mod, const msdd_entry_t* old, int pass) {
  if (!old->tap) return 0;
  if (mod == PCR_MOD_QPSK) return 1;
  return (old->decided[pass] == PCR_RING_MIDDLE) == (old->ring == PCR_RING_MIDDLE);
}

/* pass 4 leaves out only an inner or outer symbol decided middle */
static int final_tap(int mod, const msdd_entry_t* old) {
  if (!old->tap) return 0;
  if (mod == PCR_MOD_QPSK) return 1;
  return !(old->decided[3] == PCR_RING_MIDDLE && old->ring != PCR_RING_MIDDLE);
}

static void add_tap(int mod, const msdd_entry_t* now, const msdd_entry_t* old, int pass,
                    int64_t* sum, int* total) {
  int weight = decided_weight(mod, old->decided[pass - 1]);
  *sum += weight * pcr_fold8(old->x[pass - 1] - now->estimate[pass - 1]);
  *total += weight;
}

static void refine(int mod, msdd_entry_t* now, int pass, int lane, int lanes) {
  int ahead = lanes - 1 - lane < AHEAD ? lanes - 1 - lane : AHEAD;
  int64_t sum = 0;
  int total = 0, offset;
  for (offset = -ahead; offset <= WINDOW - ahead; offset++) {
    const msdd_entry_t* old = now - offset;
    if (offset != 0 && refine_tap(mod, old, pass - 1)) add_tap(mod, now, old, pass, &sum, &total);
  }
  now->estimate[pass] = total ? (int)pcr_uwrap(now->estimate[pass - 1] + pcr_corr(sum, total), 10)
                              : now->estimate[pass - 1];
}

void pcr_msdd_model_beat(void* h, int mod, int lsel, int env, const int* psi, const int* mag,
                         const int* zero, const int* sat, const int* ring, int end_lane,
                         int* d_out, int* ring_out) {
  pcr_msdd_model_t* st = (pcr_msdd_model_t*)h;
  int lanes = st->lanes;
  int length = 1 << (lsel & 3);
  msdd_entry_t line[WINDOW + PCR_MAX_LANES];
  int lane, back, pass;
  int last_diagonal = -1, last_middle = -1;

  memcpy(line, st->history, sizeof st->history);
  for (lane = 0; lane < lanes; lane++) {
    msdd_entry_t* now = &line[WINDOW + lane];
    memset(now, 0, sizeof *now);
    now->psi = (int)pcr_uwrap(psi[lane], 10);
    now->rho = mag[lane];
    now->zero = zero[lane] != 0 || lane >= end_lane;
    now->tap = !now->zero && !sat[lane];
    now->ring = ring[lane];
    now->diagonal = now->tap && (mod == PCR_MOD_QPSK || now->ring != PCR_RING_MIDDLE);
    if (now->diagonal) last_diagonal = lane;
    else if (now->tap) last_middle = lane;
  }

  /* pass 1 over diagonal predecessors, or over middle ones at the sub-point nearest the base */
  for (lane = 0; lane < lanes; lane++) {
    msdd_entry_t* now = &line[WINDOW + lane];
    int base1 = st->anchor;
    int64_t sum = 0;
    int total = 0;

    for (back = 1; back <= lane; back++) {
      if ((now - back)->diagonal) {
        base1 = (now - back)->psi;
        break;
      }
    }
    if (mod == PCR_MOD_QAM16) {
      for (back = 1; back <= WINDOW; back++) {
        const msdd_entry_t* old = now - back;
        if (old->tap && old->ring == PCR_RING_OUTER) {
          base1 = old->psi;
          break;
        }
      }
    }
    for (back = 1; back <= WINDOW; back++) {
      const msdd_entry_t* old = now - back;
      if (old->diagonal) {
        int weight = pcr_weight(mod, old->ring);
        sum += weight * pcr_fold8(old->psi - base1);
        total += weight;
      }
    }
    if (total == 0 && mod == PCR_MOD_QAM16) {
      for (back = 1; back <= WINDOW; back++) {
        const msdd_entry_t* old = now - back;
        if (old->tap) {
          sum += nearest_subpoint(old->psi, base1);
          total++;
        }
      }
    }
    now->estimate[1] = total ? (int)pcr_uwrap(base1 + pcr_corr(sum, total), 10) : base1;
    decide(mod, env, now, 1);
  }

  /* anchor for the next beat */
  if (last_diagonal >= 0) {
    st->anchor = line[WINDOW + last_diagonal].psi;
  } else if (mod == PCR_MOD_QAM16 && last_middle >= 0) {
    int middle = line[WINDOW + last_middle].psi;
    int offset = pcr_fold8(middle - st->anchor) >= 0 ? PCR_MIDDLE_OFFSET : -PCR_MIDDLE_OFFSET;
    st->anchor = (int)pcr_uwrap(middle - offset, 10);
  }

  /* passes 2 and 3 on windows around the lane, each from the pass before only */
  for (pass = 2; pass <= 3; pass++) {
    for (lane = 0; lane < lanes; lane++) {
      refine(mod, &line[WINDOW + lane], pass, lane, lanes);
      decide(mod, env, &line[WINDOW + lane], pass);
    }
  }

  /* pass 4 over the L symbols before the lane */
  for (lane = 0; lane < lanes; lane++) {
    msdd_entry_t* now = &line[WINDOW + lane];
    int64_t sum = 0;
    int total = 0;
    for (back = 1; back <= length; back++)
      if (final_tap(mod, now - back)) add_tap(mod, now, now - back, 4, &sum, &total);
    now->estimate[4] =
        total ? (int)pcr_uwrap(now->estimate[3] + pcr_corr(sum, total), 10) : now->estimate[3];
    decide(mod, env, now, 4);
  }

  /* quadrant from the pass-3 decision of the nearest nonzero predecessor */
  for (lane = 0; lane < lanes; lane++) {
    msdd_entry_t* now = &line[WINDOW + lane];
    int ref = now->estimate[4];
    for (back = 1; back <= length; back++) {
      const msdd_entry_t* old = now - back;
      if (!old->zero) {
        ref = (int)pcr_uwrap(old->x[3] + pcr_fold8(now->estimate[4] - old->x[3]), 10);
        break;
      }
    }
    d_out[lane] = (int)pcr_uwrap(now->psi - ref, 10);
    ring_out[lane] = now->decided[4];
  }

  memcpy(st->history, line + lanes, sizeof st->history);
}
