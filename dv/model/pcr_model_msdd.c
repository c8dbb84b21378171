#include <stdlib.h>
#include <string.h>

#include "pcr_model_int.h"

/* pass 1 looks back over a fixed window, pass 2 over eight symbols, pass 3 over L */
#define PASS1_WINDOW 16
#define PASS2_WINDOW 8
#define PASSES 3
/* 16-QAM taps further than this from the estimate of the pass before are left out */
#define TAP_LIMIT 64

typedef struct {
  int psi;
  int rho;
  int zero;
  int diagonal;
  int ring;
  int estimate[PASSES + 1];
  int decided[PASSES + 1];
  int x[PASSES + 1];
} msdd_entry_t;

typedef struct {
  int lanes;
  msdd_entry_t history[PASS1_WINDOW];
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
  for (index = 0; index < PASS1_WINDOW; index++) {
    memset(&st->history[index], 0, sizeof st->history[index]);
    st->history[index].zero = 1;
  }
  st->anchor = 0;
}

/* weight of a decided ring in passes 2 and 3 */
static int decided_weight(int mod, int ring) {
  if (mod == PCR_MOD_QPSK) return 1;
  if (ring == PCR_RING_MIDDLE) return 5;
  if (ring == PCR_RING_OUTER) return 9;
  return 1;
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

/* a decided ring that contradicts the magnitude class on the middle ring leaves its tap out */
static int usable(int mod, const msdd_entry_t* old, int pass) {
  if (old->zero) return 0;
  if (mod == PCR_MOD_QPSK) return 1;
  return (old->decided[pass] == PCR_RING_MIDDLE) == (old->ring == PCR_RING_MIDDLE);
}

/* estimate of pass 2 or 3 about the lane's own estimate of the pass before */
static int refine(int mod, const msdd_entry_t* now, int pass, int window) {
  int base = now->estimate[pass - 1];
  int64_t sum = 0;
  int total = 0, back;
  for (back = 1; back <= window; back++) {
    const msdd_entry_t* old = now - back;
    int weight, deviation;
    if (!usable(mod, old, pass - 1)) continue;
    deviation = pcr_fold8(old->x[pass - 1] - base);
    if (mod == PCR_MOD_QAM16 && (deviation > TAP_LIMIT || deviation < -TAP_LIMIT)) continue;
    weight = decided_weight(mod, old->decided[pass - 1]);
    sum += weight * deviation;
    total += weight;
  }
  return total ? (int)pcr_uwrap(base + pcr_corr(sum, total), 10) : base;
}

void pcr_msdd_model_beat(void* h, int mod, int lsel, int env, const int* psi, const int* mag,
                         const int* zero, const int* ring, int* d_out, int* ring_out) {
  pcr_msdd_model_t* st = (pcr_msdd_model_t*)h;
  int lanes = st->lanes;
  int length = 1 << (lsel & 3);
  msdd_entry_t line[PASS1_WINDOW + PCR_MAX_LANES];
  int lane, back;

  memcpy(line, st->history, sizeof st->history);
  for (lane = 0; lane < lanes; lane++) {
    msdd_entry_t* now = &line[PASS1_WINDOW + lane];
    memset(now, 0, sizeof *now);
    now->psi = (int)pcr_uwrap(psi[lane], 10);
    now->rho = mag[lane];
    now->zero = zero[lane] != 0;
    now->ring = ring[lane];
    now->diagonal = !now->zero && (mod == PCR_MOD_QPSK || now->ring != PCR_RING_MIDDLE);
  }

  /* pass 1 over diagonal predecessors */
  for (lane = 0; lane < lanes; lane++) {
    msdd_entry_t* now = &line[PASS1_WINDOW + lane];
    int base1 = st->anchor;
    int64_t sum = 0;
    int total = 0;

    /* the latest outer symbol of the window is the better base, the anchor the fallback */
    if (mod == PCR_MOD_QAM16) {
      for (back = 1; back <= PASS1_WINDOW; back++) {
        const msdd_entry_t* old = now - back;
        if (!old->zero && old->ring == PCR_RING_OUTER) {
          base1 = old->psi;
          break;
        }
      }
    }
    for (back = 1; back <= PASS1_WINDOW; back++) {
      const msdd_entry_t* old = now - back;
      if (old->diagonal) {
        int weight = pcr_weight(mod, old->ring);
        sum += weight * pcr_fold8(old->psi - base1);
        total += weight;
      }
    }
    now->estimate[1] = total ? (int)pcr_uwrap(base1 + pcr_corr(sum, total), 10) : base1;
    decide(mod, env, now, 1);
    if (now->diagonal) st->anchor = now->psi;
  }

  /* passes 2 and 3 each use only the pass before, in this beat and the last */
  for (lane = 0; lane < lanes; lane++) {
    msdd_entry_t* now = &line[PASS1_WINDOW + lane];
    now->estimate[2] = refine(mod, now, 2, PASS2_WINDOW);
    decide(mod, env, now, 2);
  }
  for (lane = 0; lane < lanes; lane++) {
    msdd_entry_t* now = &line[PASS1_WINDOW + lane];
    now->estimate[3] = refine(mod, now, 3, length);
    decide(mod, env, now, 3);
  }

  /* quadrant from the pass-2 decision of the nearest nonzero predecessor */
  for (lane = 0; lane < lanes; lane++) {
    msdd_entry_t* now = &line[PASS1_WINDOW + lane];
    int ref = now->estimate[3];
    for (back = 1; back <= length; back++) {
      const msdd_entry_t* old = now - back;
      if (!old->zero) {
        ref = (int)pcr_uwrap(old->x[2] + pcr_fold8(now->estimate[3] - old->x[2]), 10);
        break;
      }
    }
    d_out[lane] = (int)pcr_uwrap(now->psi - ref, 10);
    ring_out[lane] = now->decided[3];
  }

  memcpy(st->history, line + lanes, sizeof st->history);
}
