#include <stdlib.h>
#include <string.h>

#include "pcr_model_int.h"

/* pass 1 looks back over a fixed window, pass 2 over L */
#define PASS1_WINDOW 16

typedef struct {
  int psi;
  int zero;
  int diagonal;
  int ring;
  int x;
  int ring1;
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

void pcr_msdd_model_beat(void* h, int mod, int lsel, int env, const int* psi, const int* mag,
                         const int* zero, const int* ring, int* d_out, int* ring1_out) {
  pcr_msdd_model_t* st = (pcr_msdd_model_t*)h;
  int lanes = st->lanes;
  int length = 1 << (lsel & 3);
  msdd_entry_t line[PASS1_WINDOW + PCR_MAX_LANES];
  int lane, back;

  memcpy(line, st->history, sizeof st->history);

  for (lane = 0; lane < lanes; lane++) {
    msdd_entry_t* now = &line[PASS1_WINDOW + lane];
    int base1 = st->anchor;
    int64_t sum1 = 0, sum2 = 0;
    int weight1 = 0, weight2 = 0;
    int ref1, ref2, folded1, offset1 = 0, base2 = 0, have_base2 = 0;

    now->psi = (int)pcr_uwrap(psi[lane], 10);
    now->zero = zero[lane] != 0;
    now->ring = ring[lane];
    now->diagonal = !now->zero && (mod == PCR_MOD_QPSK || now->ring != PCR_RING_MIDDLE);

    /* pass 1 over diagonal predecessors */
    for (back = 1; back <= PASS1_WINDOW; back++) {
      const msdd_entry_t* old = now - back;
      if (old->diagonal) {
        int weight = pcr_weight(mod, old->ring);
        sum1 += weight * pcr_fold8(old->psi - base1);
        weight1 += weight;
      }
    }
    ref1 = weight1 ? (int)pcr_uwrap(base1 + pcr_corr(sum1, weight1), 10) : base1;
    folded1 = pcr_fold8(now->psi - ref1);
    now->ring1 = (mod == PCR_MOD_QAM16 && !now->zero) ? pcr_ring_rule(mag[lane], env, folded1)
                                                      : PCR_RING_INNER;
    if (mod == PCR_MOD_QAM16 && !now->zero && now->ring1 == PCR_RING_MIDDLE)
      offset1 = folded1 >= 0 ? PCR_MIDDLE_OFFSET : -PCR_MIDDLE_OFFSET;
    now->x = (int)pcr_uwrap(now->psi - offset1, 10);

    /* pass 2 over nonzero predecessors */
    for (back = 1; back <= length; back++) {
      const msdd_entry_t* old = now - back;
      if (!old->zero) {
        int weight = pcr_weight(mod, old->ring1);
        if (!have_base2) {
          base2 = old->x;
          have_base2 = 1;
        }
        sum2 += weight * pcr_fold8(old->x - base2);
        weight2 += weight;
      }
    }
    ref2 = weight2 ? (int)pcr_uwrap(base2 + pcr_corr(sum2, weight2), 10) : ref1;
    d_out[lane] = (int)pcr_uwrap(now->psi - ref2, 10);
    ring1_out[lane] = now->ring1;

    if (now->diagonal) st->anchor = now->psi;
  }

  memcpy(st->history, line + lanes, sizeof st->history);
}
