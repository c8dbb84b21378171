#ifndef PCR_MODEL_INT_H
#define PCR_MODEL_INT_H

#include <stdint.h>

#include "pcr_model.h"

#define PCR_NUM_POL 2
#define PCR_MAX_LANES 48
#define PCR_MAX_ALIGN 47
/* register stages of each unit, as rtl/pcr_pkg.sv */
#define PCR_LAT_INGRESS 5
#define PCR_LAT_CORDIC 13
#define PCR_LAT_CFO 13
#define PCR_LAT_MSDD 25
#define PCR_LAT_SLICE 4
#define PCR_LAT_EGRESS 1
#define PCR_LATENCY_CONT \
  (PCR_LAT_INGRESS + PCR_LAT_CORDIC + PCR_LAT_CFO + PCR_LAT_MSDD + PCR_LAT_SLICE + PCR_LAT_EGRESS)
#define PCR_DRAIN_CLOCKS (PCR_LATENCY_CONT + 2)
/* beats from a measurement to the fold reference that uses it */
#define PCR_TRACK_LAG 13
/* tracker stage at which w of a beat is registered, counted from the tracker input */
#define PCR_LAT_W 11
#define PCR_GAIN_RESET_CONT 0x0040F762u
#define PCR_GAIN_RESET_BURST 0x0040F762u
#define PCR_APPLY_GAIN_RESET_CONT 0x01013931u
#define PCR_APPLY_GAIN_RESET_BURST 0x04011873u
#define PCR_MIDDLE_OFFSET 76
#define PCR_MAX_L 8
#define PCR_LAT_DELAY 10
#define PCR_LATENCY_BURST (PCR_LATENCY_CONT + PCR_LAT_DELAY)
/* beats from a slicer decision to the envelope update that uses it, in both builds; fixed, as
   ENV_LAG in rtl/pcr_pkg.sv */
#define PCR_ENV_LAG 72
#define PCR_REPORT_DEPTH 16
#define PCR_GATE_SPAN 32
#define PCR_SYNC_WORD 0x7D59BB49C5E51841ull

enum { PCR_RING_INNER = 0, PCR_RING_MIDDLE = 1, PCR_RING_OUTER = 2 };
enum { PCR_MOD_QAM16 = 0, PCR_MOD_QPSK = 1 };

/* two's complement helpers */
static inline int64_t pcr_asr(int64_t value, int shift) {
  return value >= 0 ? value >> shift : ~((~value) >> shift);
}

static inline int64_t pcr_wrap(int64_t value, int bits) {
  uint64_t mask = (bits >= 64) ? ~0ull : ((1ull << bits) - 1);
  uint64_t u = (uint64_t)value & mask;
  if (u >> (bits - 1)) return (int64_t)u - (int64_t)(1ull << bits);
  return (int64_t)u;
}

static inline int64_t pcr_uwrap(int64_t value, int bits) {
  return (int64_t)((uint64_t)value & ((1ull << bits) - 1));
}

static inline int pcr_fold8(int value) { return (int)pcr_wrap(value, 8); }

/* shared arithmetic */
int pcr_recip(int x, int* shift);
int pcr_corr(int64_t sum, int weight);
void pcr_convert(int i, int q, int* phase, int* rho);
int pcr_magnitude_estimate(int i, int q);
int pcr_tentative_class(int rho, int env);
int pcr_angle_bin(int folded);
int pcr_threshold_inner(int env, int bin);
int pcr_threshold_outer(int env, int bin);
int pcr_ring_rule(int rho, int env, int folded);
int pcr_weight(int mod, int ring);

/* ingress and converter of one beat */
typedef struct {
  int i, q;
  int sat, zero;
  int ahead; /* on the burst-start beat, a lane below the gate-opening symbol */
  int phase, rho, ring, dphi;
} pcr_symbol_t;

typedef struct {
  int lanes;
  int delay[PCR_NUM_POL];
  int history_i[PCR_NUM_POL][PCR_MAX_ALIGN];
  int history_q[PCR_NUM_POL][PCR_MAX_ALIGN];
  int64_t envelope[PCR_NUM_POL];
  int last_phase[PCR_NUM_POL];
  long long beat;
  int loads; /* beats that load the envelope: 1 for a run, 2 for a burst */
  int start_lane; /* lane of the gate-opening symbol on the burst-start beat, else 0 */
  int guarded;    /* the beat just converted opened a burst above lane 0 */

  /* lane that stands in for each lane in the envelope samples, -1 without a usable lane */
  int sub[PCR_NUM_POL][PCR_MAX_LANES];
  /* decision-directed samples of the last PCR_ENV_LAG beats, slot n mod PCR_ENV_LAG */
  int64_t decided[PCR_NUM_POL][PCR_ENV_LAG];
  int decided_valid[PCR_NUM_POL][PCR_ENV_LAG];
} pcr_ingress_t;

int64_t pcr_refine(const int64_t* value, int lanes, int64_t lane_sum, int64_t threshold_sum);
void pcr_ingress_clear(pcr_ingress_t* st, int lanes, int delay0, int delay1);
void pcr_ingress_restart(pcr_ingress_t* st);
void pcr_ingress_align(pcr_ingress_t* st, const int* in_i, const int* in_q,
                       pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES]);
void pcr_ingress_convert(pcr_ingress_t* st, pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES],
                         int mod, int env[PCR_NUM_POL]);
void pcr_ingress_decided(pcr_ingress_t* st,
                         const pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES],
                         const int* nibble);
void pcr_ingress_beat(pcr_ingress_t* st, const int* in_i, const int* in_q, int mod,
                      pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES], int env[PCR_NUM_POL]);

/* slicer of one symbol */
typedef struct {
  int nibble;
  int rel;
} pcr_decision_t;

pcr_decision_t pcr_slice_symbol(int mod, int d, int rho, int env, int zero, int sat,
                                int prev_zero);

/* burst gate on the aligned symbols */
enum { PCR_GATE_EVENT_OPEN = 1, PCR_GATE_EVENT_CLOSE = 2 };

typedef struct {
  int amount[PCR_GATE_SPAN];
  int position;
  int64_t energy;
  int mode;
  long long quiet;
} pcr_gate_t;

typedef struct {
  int count;
  int kind[PCR_MAX_LANES];
  int lane[PCR_MAX_LANES];
} pcr_gate_events_t;

void pcr_gate_clear(pcr_gate_t* gate);
int pcr_gate_is_open(const pcr_gate_t* gate);
void pcr_gate_beat(pcr_gate_t* gate, int lanes,
                   const pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES], int open_th,
                   int close_th, int hold, pcr_gate_events_t* events);

/* sync step i of part B, 1 or 3 */
int pcr_sync_step(int index);

/* report FIFO */
typedef struct {
  int offset;
  int lock;
  int sat;
  int nosync;
  int truncated;
  int out_of_range;
  int lost;
} pcr_report_t;

typedef struct {
  pcr_report_t entry[PCR_REPORT_DEPTH];
  int head, count;
  int lost_pending;
} pcr_fifo_t;

void pcr_fifo_clear(pcr_fifo_t* fifo);
int pcr_fifo_push(pcr_fifo_t* fifo, const pcr_report_t* report);
void pcr_fifo_pop(pcr_fifo_t* fifo);
unsigned pcr_fifo_read(const pcr_fifo_t* fifo, int field);

#endif
