#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pcr_model_int.h"

/* read visibility, counted back from the edge at which the read completes */
#define COUNTER_READ_LAG 2
#define COUNTER_ADD_DELAY 3
#define GATE_STATUS_DELAY 9
#define BURST_COUNT_DELAY 10
#define STATUS_READ_LAG 1
/* w is registered as its beat leaves the loop stage of the tracker */
#define W_EST_READ_DELAY (PCR_LAT_INGRESS + PCR_LAT_CORDIC + PCR_LAT_W + COUNTER_READ_LAG)

/* a report of the end-of-burst beat with output edge t is stored at edge t + 1 */
#define REPORT_PUSH_DELAY 1

#define PENDING_SLOTS 64
#define STATE_SLOTS 8
#define COUNTERS 4

enum { RUN_IDLE, RUN_ACTIVE, RUN_DRAINING };

enum {
  ADDR_ID = 0x000,
  ADDR_BUILD = 0x004,
  ADDR_CTRL = 0x008,
  ADDR_ALIGN = 0x00C,
  ADDR_GAIN = 0x010,
  ADDR_INIT_OFFSET = 0x014,
  ADDR_STATUS = 0x018,
  ADDR_W_EST = 0x01C,
  ADDR_BEAT_COUNT = 0x020,
  ADDR_SAT_COUNT = 0x024,
  ADDR_ZERO_COUNT = 0x028,
  ADDR_APPLY_GAIN = 0x02C,
  ADDR_GATE_OPEN = 0x040,
  ADDR_GATE_CLOSE = 0x044,
  ADDR_GATE_HOLD = 0x048,
  ADDR_PAYLOAD_LEN = 0x04C,
  ADDR_PREAMBLE_TH = 0x050,
  ADDR_SYNC_TH = 0x054,
  ADDR_SYNC_TIMEOUT = 0x058,
  ADDR_BURST_COUNT = 0x060,
  ADDR_LOST_COUNT = 0x064,
  ADDR_NOSYNC_COUNT = 0x068,
  ADDR_IRQ_EN = 0x070,
  ADDR_IRQ_STATUS = 0x074,
  ADDR_REPORT_OFFSET = 0x080,
  ADDR_REPORT_LOCK = 0x084,
  ADDR_REPORT_SAT = 0x088,
  ADDR_REPORT_FLAGS = 0x08C,
  ADDR_REPORT_POP = 0x090
};

/* counters fed by accepted beats */
enum { COUNT_BEAT, COUNT_SAT, COUNT_ZERO, COUNT_BURST };

/* egress of the burst build */
enum { EGRESS_IDLE, EGRESS_SEARCH, EGRESS_PAYLOAD };

#define ID_VALUE 0x50435201u
#define CTRL_RESET 0x0000000Cu
#define CTRL_MASK 0x0000003Fu
#define ALIGN_MASK 0x00003F3Fu
#define GAIN_MASK 0xFFFFFFFFu
#define APPLY_GAIN_MASK 0xFFF1FFFFu
#define INIT_OFFSET_MASK 0x00FFFFFFu
#define HALF_WORD_MASK 0x0000FFFFu
#define PAYLOAD_LEN_MASK 0x000FFFFFu
#define BYTE_MASK 0x000000FFu
#define IRQ_EN_MASK 0x00000001u
#define CTRL_RATE_SEED_BIT 5
#define OUT_OF_RANGE_LIMIT (1 << 21)
#define FIELD16_LIMIT 65535

typedef struct {
  uint32_t ctrl;
  uint32_t align;
  uint32_t gain;
  uint32_t apply_gain;
  uint32_t init_offset;
  uint32_t payload_len;
  uint32_t preamble_th;
  uint32_t sync_th;
  uint32_t sync_timeout;
} settings_t;

typedef struct {
  uint32_t open_th;
  uint32_t close_th;
  uint32_t hold;
} gate_regs_t;

typedef struct {
  long long edge;
  long long value[COUNTERS];
  int gate;
} pending_t;

/* updates of one kind, in edge order */
typedef struct {
  pending_t slot[PENDING_SLOTS];
  int head, size;
} pending_ring_t;

typedef struct {
  long long edge;
  pcr_report_t report;
} pending_report_t;

typedef struct {
  long long edge;
  uint32_t* tdata;
  uint32_t* tkeep;
  uint32_t* tuser;
  int tlast;
} out_beat_t;

typedef struct {
  int lanes;
  int burst;
  int latency;
  int drain_clocks_total;
  int w_est_delay;

  /* registers */
  settings_t regs;
  gate_regs_t gate_regs;
  uint32_t irq_en;
  uint64_t counter[COUNTERS];
  uint64_t lost_count, nosync_count;
  long long lost_clear_edge, nosync_clear_edge;
  int w_est;
  int gate_status;

  /* run state by edge */
  int edge_known;
  long long edge;
  int state;
  int drain_clocks;
  int state_at[STATE_SLOTS];
  settings_t active;
  int run_start;

  /* delayed register updates */
  pending_ring_t counts;
  pending_ring_t gates;
  pending_ring_t bursts;
  pending_ring_t w_updates;
  pending_report_t reports[PENDING_SLOTS];
  int reports_head, reports_size;
  pcr_fifo_t fifo;

  /* data path state */
  pcr_ingress_t ingress;
  void* cfo;
  void* msdd[PCR_NUM_POL];
  int slice_prev_zero[PCR_NUM_POL];

  /* burst build */
  pcr_gate_t gate;
  void* pream;
  settings_t burst_settings;
  int tracker_started;
  int seed_reference;
  int egress_state;
  long long burst_beat;
  long long remaining;
  int window_state;
  long long window_remaining;
  int lock;
  int burst_sat;
  int last_w;
  int last_out_of_range;

  /* expected output beats */
  out_beat_t* queue;
  size_t queue_head, queue_size, queue_cap;
  int words_data, words_keep, words_user;
} pcr_model_t;

static void queue_flush(pcr_model_t* st) {
  while (st->queue_size > 0) {
    out_beat_t* beat = &st->queue[st->queue_head];
    free(beat->tdata);
    free(beat->tkeep);
    free(beat->tuser);
    st->queue_head = (st->queue_head + 1) % st->queue_cap;
    st->queue_size--;
  }
  st->queue_head = 0;
}

void* pcr_model_new(int lanes, int burst) {
  pcr_model_t* st;
  if (burst != 0 && burst != 1) {
    fprintf(stderr, "pcr_model: unsupported build %d\n", burst);
    return NULL;
  }
  if (lanes < 1 || lanes > PCR_MAX_LANES || PCR_MAX_LANES % lanes != 0) {
    fprintf(stderr, "pcr_model: unsupported lane count %d\n", lanes);
    return NULL;
  }
  st = (pcr_model_t*)calloc(1, sizeof *st);
  if (st == NULL) return NULL;
  st->lanes = lanes;
  st->burst = burst;
  st->latency = burst ? PCR_LATENCY_BURST : PCR_LATENCY_CONT;
  st->drain_clocks_total = st->latency + 2;
  st->w_est_delay = W_EST_READ_DELAY + (burst ? PCR_LAT_DELAY : 0);
  st->cfo = pcr_cfo_model_new(lanes);
  st->pream = pcr_pream_model_new(lanes);
  st->msdd[0] = pcr_msdd_model_new(lanes);
  st->msdd[1] = pcr_msdd_model_new(lanes);
  st->words_data = (lanes * 8 + 31) / 32;
  st->words_keep = (lanes + 31) / 32;
  st->words_user = (lanes * 6 + 1 + 31) / 32;
  st->queue_cap = 64;
  st->queue = (out_beat_t*)calloc(st->queue_cap, sizeof *st->queue);
  if (st->cfo == NULL || st->pream == NULL || st->msdd[0] == NULL || st->msdd[1] == NULL ||
      st->queue == NULL) {
    pcr_model_free(st);
    return NULL;
  }
  pcr_model_reset(st);
  return st;
}

void pcr_model_free(void* h) {
  pcr_model_t* st = (pcr_model_t*)h;
  if (st == NULL) return;
  if (st->queue != NULL) queue_flush(st);
  free(st->queue);
  pcr_cfo_model_free(st->cfo);
  pcr_pream_model_free(st->pream);
  pcr_msdd_model_free(st->msdd[0]);
  pcr_msdd_model_free(st->msdd[1]);
  free(st);
}

void pcr_model_reset(void* h) {
  pcr_model_t* st = (pcr_model_t*)h;
  int slot;
  st->regs.ctrl = CTRL_RESET;
  st->regs.align = 0;
  st->regs.gain = st->burst ? PCR_GAIN_RESET_BURST : PCR_GAIN_RESET_CONT;
  st->regs.apply_gain = st->burst ? PCR_APPLY_GAIN_RESET_BURST : PCR_APPLY_GAIN_RESET_CONT;
  st->regs.init_offset = 0;
  st->regs.payload_len = 0;
  st->regs.preamble_th = 0;
  st->regs.sync_th = 0;
  st->regs.sync_timeout = 0;
  st->gate_regs.open_th = st->gate_regs.close_th = st->gate_regs.hold = 0;
  st->irq_en = 0;
  memset(st->counter, 0, sizeof st->counter);
  st->lost_count = st->nosync_count = 0;
  st->lost_clear_edge = st->nosync_clear_edge = -1;
  st->w_est = 0;
  st->gate_status = 0;
  st->edge_known = 0;
  st->state = RUN_IDLE;
  st->drain_clocks = 0;
  for (slot = 0; slot < STATE_SLOTS; slot++) st->state_at[slot] = RUN_IDLE;
  st->run_start = 0;
  st->counts.head = st->counts.size = 0;
  st->gates.head = st->gates.size = 0;
  st->bursts.head = st->bursts.size = 0;
  st->w_updates.head = st->w_updates.size = 0;
  st->reports_head = st->reports_size = 0;
  pcr_fifo_clear(&st->fifo);
  pcr_gate_clear(&st->gate);
  st->tracker_started = 0;
  st->egress_state = EGRESS_IDLE;
  st->window_state = EGRESS_IDLE;
  queue_flush(st);
}

int pcr_model_latency(void* h) {
  pcr_model_t* st = (pcr_model_t*)h;
  return st->latency;
}

static void cut_burst(pcr_model_t* st, long long slot_edge);

/* run state */
static void activate(pcr_model_t* st) {
  st->state = RUN_ACTIVE;
  st->active = st->regs;
  st->run_start = 1;
}

static void advance(pcr_model_t* st, long long edge) {
  int enable;
  if (!st->edge_known) {
    st->edge_known = 1;
    st->edge = edge;
    st->state_at[edge & (STATE_SLOTS - 1)] = st->state;
    return;
  }
  enable = st->regs.ctrl & 1;
  while (st->edge < edge) {
    int stable = (st->state == RUN_IDLE && !enable) || (st->state == RUN_ACTIVE && enable);
    if (stable && edge - st->edge > STATE_SLOTS) {
      st->edge = edge - STATE_SLOTS;
      continue;
    }
    switch (st->state) {
      case RUN_IDLE:
        if (enable) activate(st);
        break;
      case RUN_ACTIVE:
        if (!enable) {
          st->state = RUN_DRAINING;
          st->drain_clocks = 1;
          if (st->burst) {
            cut_burst(st, st->edge + 1);
            pcr_pream_model_cut(st->pream);
          }
        }
        break;
      default:
        if (st->drain_clocks < st->drain_clocks_total) {
          st->drain_clocks++;
        } else if (enable) {
          activate(st);
        } else {
          st->state = RUN_IDLE;
        }
        break;
    }
    st->edge++;
    st->state_at[st->edge & (STATE_SLOTS - 1)] = st->state;
  }
}

/* delayed register updates */
static pending_t* ring_front(pending_ring_t* ring, long long last_edge) {
  if (ring->size == 0 || ring->slot[ring->head].edge > last_edge) return NULL;
  return &ring->slot[ring->head];
}

static void ring_drop_front(pending_ring_t* ring) {
  ring->head = (ring->head + 1) % PENDING_SLOTS;
  ring->size--;
}

static void add_counts(pcr_model_t* st, const pending_t* entry) {
  int index;
  for (index = 0; index < COUNTERS; index++) {
    st->counter[index] += (uint64_t)entry->value[index];
    if (st->counter[index] > 0xFFFFFFFFull) st->counter[index] = 0xFFFFFFFFull;
  }
}

static void commit_counts(pcr_model_t* st, long long last_edge) {
  pending_t* entry;
  while ((entry = ring_front(&st->counts, last_edge)) != NULL) {
    add_counts(st, entry);
    ring_drop_front(&st->counts);
  }
  while ((entry = ring_front(&st->bursts, last_edge)) != NULL) {
    add_counts(st, entry);
    ring_drop_front(&st->bursts);
  }
  while ((entry = ring_front(&st->gates, last_edge)) != NULL) {
    st->gate_status = entry->gate;
    ring_drop_front(&st->gates);
  }
}

/* a clear discards the increment of its own counter in the clock of the write */
static void discard_count_at(pcr_model_t* st, long long edge, int index) {
  pending_ring_t* ring = index == COUNT_BURST ? &st->bursts : &st->counts;
  int position;
  for (position = 0; position < ring->size; position++) {
    pending_t* entry = &ring->slot[(ring->head + position) % PENDING_SLOTS];
    if (entry->edge == edge) entry->value[index] = 0;
  }
}

static void commit_w_est(pcr_model_t* st, long long last_edge) {
  pending_t* entry;
  while ((entry = ring_front(&st->w_updates, last_edge)) != NULL) {
    st->w_est = (int)entry->value[0];
    ring_drop_front(&st->w_updates);
  }
}

static uint64_t count_up(uint64_t value) { return value < 0xFFFFFFFFull ? value + 1 : value; }

/* reports enter the FIFO at their edge, after a pop of the same edge */
static void commit_reports(pcr_model_t* st, long long last_edge) {
  while (st->reports_size > 0 && st->reports[st->reports_head].edge <= last_edge) {
    pending_report_t* entry = &st->reports[st->reports_head];
    if (!pcr_fifo_push(&st->fifo, &entry->report) && entry->edge != st->lost_clear_edge)
      st->lost_count = count_up(st->lost_count);
    if (entry->report.nosync && entry->edge != st->nosync_clear_edge)
      st->nosync_count = count_up(st->nosync_count);
    st->reports_head = (st->reports_head + 1) % PENDING_SLOTS;
    st->reports_size--;
  }
}

static void settle(pcr_model_t* st, long long edge) {
  advance(st, edge);
  commit_counts(st, edge - COUNTER_READ_LAG);
  commit_w_est(st, edge);
  commit_reports(st, edge - 1);
}

static pending_t* push_pending(pending_ring_t* ring, long long edge) {
  pending_t* entry;
  if (ring->size >= PENDING_SLOTS) {
    fprintf(stderr, "pcr_model: pending update overflow\n");
    abort();
  }
  entry = &ring->slot[(ring->head + ring->size) % PENDING_SLOTS];
  memset(entry, 0, sizeof *entry);
  entry->edge = edge;
  ring->size++;
  return entry;
}

static void push_report(pcr_model_t* st, long long edge, const pcr_report_t* report) {
  pending_report_t* entry;
  if (st->reports_size >= PENDING_SLOTS) {
    fprintf(stderr, "pcr_model: pending report overflow\n");
    abort();
  }
  entry = &st->reports[(st->reports_head + st->reports_size) % PENDING_SLOTS];
  entry->edge = edge;
  entry->report = *report;
  st->reports_size++;
}

/* output queue */
static out_beat_t* queue_push(pcr_model_t* st) {
  out_beat_t* beat;
  if (st->queue_size == st->queue_cap) {
    size_t cap = st->queue_cap * 2;
    out_beat_t* grown = (out_beat_t*)calloc(cap, sizeof *grown);
    size_t index;
    if (grown == NULL) abort();
    for (index = 0; index < st->queue_size; index++)
      grown[index] = st->queue[(st->queue_head + index) % st->queue_cap];
    free(st->queue);
    st->queue = grown;
    st->queue_cap = cap;
    st->queue_head = 0;
  }
  beat = &st->queue[(st->queue_head + st->queue_size) % st->queue_cap];
  st->queue_size++;
  beat->tdata = (uint32_t*)calloc((size_t)st->words_data, sizeof(uint32_t));
  beat->tkeep = (uint32_t*)calloc((size_t)st->words_keep, sizeof(uint32_t));
  beat->tuser = (uint32_t*)calloc((size_t)st->words_user, sizeof(uint32_t));
  if (beat->tdata == NULL || beat->tkeep == NULL || beat->tuser == NULL) abort();
  return beat;
}

static void put_bits(uint32_t* words, int lsb, int width, unsigned value) {
  int bit;
  for (bit = 0; bit < width; bit++) {
    int position = lsb + bit;
    if ((value >> bit) & 1u) words[position >> 5] |= 1u << (position & 31);
  }
}

static unsigned get_bits(const svBitVecVal* words, int lsb, int width) {
  unsigned value = 0;
  int bit;
  for (bit = 0; bit < width; bit++) {
    int position = lsb + bit;
    value |= ((unsigned)(words[position >> 5] >> (position & 31)) & 1u) << bit;
  }
  return value;
}

/* input symbols and their counts before alignment */
static void read_input(pcr_model_t* st, const svBitVecVal* tdata, int* in_i, int* in_q,
                       long long* sat_count, long long* zero_count) {
  int lanes = st->lanes;
  int pol, lane;
  *sat_count = *zero_count = 0;
  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    for (lane = 0; lane < lanes; lane++) {
      int lsb = (pol * lanes + lane) * 20;
      int i = (int)pcr_wrap(get_bits(tdata, lsb, 10), 10);
      int q = (int)pcr_wrap(get_bits(tdata, lsb + 10, 10), 10);
      in_i[pol * lanes + lane] = i;
      in_q[pol * lanes + lane] = q;
      if (i == -512 || i == 511 || q == -512 || q == 511) (*sat_count)++;
      if (i == 0 && q == 0) (*zero_count)++;
    }
  }
}

static void clear_data_path(pcr_model_t* st, const settings_t* settings) {
  int bypass = (settings->ctrl >> 4) & 1;
  pcr_cfo_model_clear(st->cfo, bypass, (int)(settings->init_offset & INIT_OFFSET_MASK),
                      settings->gain, settings->apply_gain);
  pcr_msdd_model_clear(st->msdd[0]);
  pcr_msdd_model_clear(st->msdd[1]);
  st->slice_prev_zero[0] = st->slice_prev_zero[1] = 1;
}

/* tracker, detector and slicer of one beat */
static void data_path(pcr_model_t* st, const settings_t* settings,
                      pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES], const int* env,
                      int first_lane, int end_lane, int* nibble, int* rel, int* w) {
  int lanes = st->lanes;
  int mod = (settings->ctrl >> 1) & 1;
  int lsel = (settings->ctrl >> 2) & 3;
  int phase[PCR_NUM_POL * PCR_MAX_LANES], dphi[PCR_NUM_POL * PCR_MAX_LANES];
  int zero[PCR_NUM_POL * PCR_MAX_LANES], ring[PCR_NUM_POL * PCR_MAX_LANES];
  int sat[PCR_NUM_POL * PCR_MAX_LANES], absent[PCR_NUM_POL * PCR_MAX_LANES];
  int mag[PCR_NUM_POL * PCR_MAX_LANES], psi[PCR_NUM_POL * PCR_MAX_LANES];
  int d[PCR_NUM_POL * PCR_MAX_LANES], ring1[PCR_NUM_POL * PCR_MAX_LANES];
  int pol, lane;

  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    for (lane = 0; lane < lanes; lane++) {
      const pcr_symbol_t* symbol = &symbols[pol][lane];
      int index = pol * lanes + lane;
      phase[index] = symbol->phase;
      dphi[index] = symbol->dphi;
      zero[index] = symbol->zero;
      sat[index] = symbol->sat;
      absent[index] = symbol->zero || symbol->ahead;
      ring[index] = symbol->ring;
      mag[index] = symbol->rho;
    }
  }

  pcr_cfo_model_beat(st->cfo, phase, dphi, zero, sat, ring, mod, first_lane, end_lane, psi, w);

  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    int base = pol * lanes;
    pcr_msdd_model_beat(st->msdd[pol], mod, lsel, env[pol], psi + base, mag + base,
                        absent + base, sat + base, ring + base, end_lane, d + base, ring1 + base);
  }

  for (lane = 0; lane < lanes; lane++) {
    for (pol = 0; pol < PCR_NUM_POL; pol++) {
      int index = pol * lanes + lane;
      pcr_decision_t decision = pcr_slice_symbol(mod, d[index], mag[index], env[pol], zero[index],
                                                 sat[index], st->slice_prev_zero[pol]);
      st->slice_prev_zero[pol] = zero[index];
      nibble[index] = decision.nibble;
      rel[index] = decision.rel;
    }
  }
  pcr_ingress_decided(&st->ingress, (const pcr_symbol_t(*)[PCR_MAX_LANES])symbols, nibble);
}

static void put_lane(pcr_model_t* st, out_beat_t* out, int lane, const int* nibble,
                     const int* rel) {
  int pol;
  put_bits(out->tkeep, lane, 1, 1);
  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    int index = pol * st->lanes + lane;
    put_bits(out->tdata, 8 * lane + 4 * pol, 4, (unsigned)nibble[index]);
    put_bits(out->tuser, 3 * (2 * lane + pol), 3, (unsigned)rel[index]);
  }
}

/* continuous build */
static void process_beat(pcr_model_t* st, long long edge, const svBitVecVal* tdata) {
  int lanes = st->lanes;
  int in_i[PCR_NUM_POL * PCR_MAX_LANES], in_q[PCR_NUM_POL * PCR_MAX_LANES];
  int nibble[PCR_NUM_POL * PCR_MAX_LANES], rel[PCR_NUM_POL * PCR_MAX_LANES];
  pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES];
  int env[PCR_NUM_POL];
  long long sat_count, zero_count;
  int lane, w;
  int first = 0;
  pending_t* counts;
  out_beat_t* out;

  /* clear at beat 0 of a run */
  if (st->run_start) {
    uint32_t align = st->active.align;
    st->run_start = 0;
    pcr_ingress_clear(&st->ingress, lanes, (int)(align & 0x3F), (int)((align >> 8) & 0x3F));
    clear_data_path(st, &st->active);
    first = 1;
  }

  read_input(st, tdata, in_i, in_q, &sat_count, &zero_count);
  counts = push_pending(&st->counts, edge + COUNTER_ADD_DELAY);
  counts->value[COUNT_BEAT] = 1;
  counts->value[COUNT_SAT] = sat_count;
  counts->value[COUNT_ZERO] = zero_count;

  pcr_ingress_beat(&st->ingress, in_i, in_q, (int)((st->active.ctrl >> 1) & 1), symbols, env);
  data_path(st, &st->active, symbols, env, 0, lanes, nibble, rel, &w);
  push_pending(&st->w_updates, edge + st->w_est_delay)->value[0] = w;

  out = queue_push(st);
  out->edge = edge + st->latency;
  for (lane = 0; lane < lanes; lane++) put_lane(st, out, lane, nibble, rel);
  if (first) put_bits(out->tuser, 6 * lanes, 1, 1);
}

/* burst build: egress and reports */
static void end_burst(pcr_model_t* st, long long edge, int w, int out_of_range, int nosync,
                      int truncated) {
  pcr_report_t report;
  memset(&report, 0, sizeof report);
  report.offset = w;
  report.lock = nosync ? 0 : st->lock;
  report.sat = st->burst_sat;
  report.nosync = nosync;
  report.truncated = truncated;
  report.out_of_range = out_of_range;
  push_report(st, edge + st->latency + REPORT_PUSH_DELAY, &report);
  st->egress_state = EGRESS_IDLE;
}

static void egress_beat(pcr_model_t* st, long long edge, int close_lane, int sync, int sync_lane,
                        int nosync, const int* nibble, const int* rel, int w, int out_of_range) {
  int lanes = st->lanes;
  int start = 0;
  long long here;
  int ends, last_lane, lane;
  out_beat_t* out;

  if (st->egress_state == EGRESS_IDLE) return;

  /* sync search, ended by the gate before any sync of the same beat */
  if (st->egress_state == EGRESS_SEARCH) {
    if (close_lane >= 0) {
      end_burst(st, edge, w, out_of_range, 1, 0);
      return;
    }
    if (nosync) {
      end_burst(st, edge, w, out_of_range, 1, 0);
      return;
    }
    if (!sync) return;
    {
      long long lock = st->burst_beat * lanes + sync_lane + 1;
      st->lock = lock > FIELD16_LIMIT ? FIELD16_LIMIT : (int)lock;
    }
    st->remaining = st->burst_settings.payload_len & PAYLOAD_LEN_MASK;
    st->egress_state = EGRESS_PAYLOAD;
    if (st->remaining == 0) {
      end_burst(st, edge, w, out_of_range, 0, 0);
      return;
    }
    start = sync_lane + 1;
  }

  /* payload lanes of this beat */
  here = lanes - start;
  ends = st->remaining <= here;
  if (ends) here = st->remaining;
  last_lane = start + (int)here - 1;

  /* the gate closing before the last payload symbol truncates at lane 0 of its beat */
  if (close_lane >= 0 && (!ends || close_lane < last_lane)) {
    out = queue_push(st);
    out->edge = edge + st->latency;
    out->tlast = 1;
    end_burst(st, edge, w, out_of_range, 0, 1);
    return;
  }

  if (here > 0) {
    out = queue_push(st);
    out->edge = edge + st->latency;
    for (lane = start; lane <= last_lane; lane++) put_lane(st, out, lane, nibble, rel);
    if (st->remaining == (st->burst_settings.payload_len & PAYLOAD_LEN_MASK))
      put_bits(out->tuser, 6 * lanes, 1, 1);
    out->tlast = ends;
    st->remaining -= here;
  }
  if (ends) end_burst(st, edge, w, out_of_range, 0, 0);
}

/*
 * lanes of the beat that the tracker may measure. the window follows the egress's payload rules
 * on a state of its own, which only a burst start restarts, so a cut burst's window runs on into
 * the next run.
 */
static int tracker_end_lane(pcr_model_t* st, int close_lane, int sync, int sync_lane,
                            int nosync) {
  int lanes = st->lanes;
  long long length = st->burst_settings.payload_len & PAYLOAD_LEN_MASK;
  int end_lane = lanes;

  if (st->window_state == EGRESS_SEARCH) {
    if (close_lane >= 0 || nosync) {
      st->window_state = EGRESS_IDLE;
    } else if (sync) {
      int start = sync_lane + 1;
      if (length <= lanes - start) {
        end_lane = start + (int)length;
        st->window_state = EGRESS_IDLE;
      } else {
        st->window_remaining = length - (lanes - start);
        st->window_state = EGRESS_PAYLOAD;
      }
    }
  } else if (st->window_state == EGRESS_PAYLOAD) {
    int ends = st->window_remaining <= lanes;
    int limit = ends ? (int)st->window_remaining : lanes;
    if (close_lane >= 0 && (!ends || close_lane + 1 < limit)) {
      end_lane = 0;
      st->window_state = EGRESS_IDLE;
    } else {
      end_lane = limit;
      st->window_remaining -= lanes;
      if (ends) st->window_state = EGRESS_IDLE;
    }
  }
  return end_lane;
}

/* a disable ends a burst in flight at the slot after its last accepted beat */
static void cut_burst(pcr_model_t* st, long long slot_edge) {
  out_beat_t* out;
  if (st->egress_state == EGRESS_SEARCH) {
    end_burst(st, slot_edge, st->last_w, st->last_out_of_range, 1, 0);
  } else if (st->egress_state == EGRESS_PAYLOAD) {
    out = queue_push(st);
    out->edge = slot_edge + st->latency;
    out->tlast = 1;
    end_burst(st, slot_edge, st->last_w, st->last_out_of_range, 0, 1);
  }
}

static void process_burst_beat(pcr_model_t* st, long long edge, const svBitVecVal* tdata) {
  int lanes = st->lanes;
  int in_i[PCR_NUM_POL * PCR_MAX_LANES], in_q[PCR_NUM_POL * PCR_MAX_LANES];
  int nibble[PCR_NUM_POL * PCR_MAX_LANES], rel[PCR_NUM_POL * PCR_MAX_LANES];
  int dphi[PCR_NUM_POL * PCR_MAX_LANES], zero[PCR_NUM_POL * PCR_MAX_LANES];
  int sat[PCR_NUM_POL * PCR_MAX_LANES];
  pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES];
  pcr_gate_events_t events;
  int env[PCR_NUM_POL];
  long long sat_count, zero_count;
  int opened = 0, open_lane = 0, close_lane = -1;
  int seed = 0, w_seed = 0, r_seed = 0, sync = 0, sync_lane = 0, nosync = 0;
  int index, pol, lane, w, out_of_range, previous_sat, end_lane;
  pending_t* counts;

  /* a new run restarts alignment and gate, and abandons a burst cut off by the drain */
  if (st->run_start) {
    uint32_t align = st->active.align;
    int last_phase[PCR_NUM_POL];
    st->run_start = 0;
    memcpy(last_phase, st->ingress.last_phase, sizeof last_phase);
    pcr_ingress_clear(&st->ingress, lanes, (int)(align & 0x3F), (int)((align >> 8) & 0x3F));
    /* only a burst start clears the converter's predecessor */
    memcpy(st->ingress.last_phase, last_phase, sizeof last_phase);
    pcr_gate_clear(&st->gate);
    st->egress_state = EGRESS_IDLE;
  }

  read_input(st, tdata, in_i, in_q, &sat_count, &zero_count);
  pcr_ingress_align(&st->ingress, in_i, in_q, symbols);

  /* gate on the live thresholds. no opening follows a close in its beat, so a close in an
     opening beat belongs to the new burst */
  pcr_gate_beat(&st->gate, lanes, (const pcr_symbol_t(*)[PCR_MAX_LANES])symbols,
                (int)st->gate_regs.open_th, (int)st->gate_regs.close_th, (int)st->gate_regs.hold,
                &events);
  for (index = 0; index < events.count; index++) {
    if (events.kind[index] == PCR_GATE_EVENT_OPEN) {
      opened = 1;
      open_lane = events.lane[index];
    } else {
      close_lane = events.lane[index];
    }
  }

  counts = push_pending(&st->counts, edge + COUNTER_ADD_DELAY);
  counts->value[COUNT_BEAT] = 1;
  counts->value[COUNT_SAT] = sat_count;
  counts->value[COUNT_ZERO] = zero_count;
  push_pending(&st->bursts, edge + BURST_COUNT_DELAY)->value[COUNT_BURST] = opened;
  push_pending(&st->gates, edge + GATE_STATUS_DELAY)->gate = pcr_gate_is_open(&st->gate);

  previous_sat = st->burst_sat + (int)sat_count;
  if (previous_sat > FIELD16_LIMIT) previous_sat = FIELD16_LIMIT;

  /* burst start clears every per-burst state and latches the settings */
  if (opened) {
    st->burst_settings = st->regs;
    pcr_ingress_restart(&st->ingress);
    st->ingress.start_lane = open_lane;
    clear_data_path(st, &st->burst_settings);
    pcr_pream_model_clear(st->pream, (int)st->burst_settings.preamble_th,
                          (int)st->burst_settings.sync_th,
                          (int)st->burst_settings.sync_timeout,
                          (int)((st->burst_settings.ctrl >> CTRL_RATE_SEED_BIT) & 1));
    st->seed_reference = (int)pcr_wrap(st->burst_settings.init_offset, 24);
    st->tracker_started = 1;
    st->window_state = EGRESS_SEARCH;
  }

  pcr_ingress_convert(&st->ingress, symbols, (int)((st->burst_settings.ctrl >> 1) & 1), env);
  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    for (lane = 0; lane < lanes; lane++) {
      dphi[pol * lanes + lane] = symbols[pol][lane].dphi;
      zero[pol * lanes + lane] = symbols[pol][lane].zero;
      sat[pol * lanes + lane] = symbols[pol][lane].sat;
    }
  }
  if (st->tracker_started)
    pcr_pream_model_beat_close(st->pream, dphi, zero, sat, open_lane, close_lane, &seed, &w_seed,
                               &r_seed, &sync, &sync_lane, &nosync);

  end_lane = tracker_end_lane(st, close_lane, sync, sync_lane, nosync);
  data_path(st, &st->burst_settings, symbols, env, open_lane, end_lane, nibble, rel, &w);
  if (st->tracker_started)
    push_pending(&st->w_updates, edge + st->w_est_delay)->value[0] = w;
  if (seed) st->seed_reference = w_seed;
  out_of_range = llabs((long long)w - st->seed_reference) >= OUT_OF_RANGE_LIMIT;
  if (seed)
    pcr_cfo_model_seed(st->cfo, w_seed, r_seed,
                       (int)((st->burst_settings.ctrl >> CTRL_RATE_SEED_BIT) & 1));
  st->last_w = w;
  st->last_out_of_range = out_of_range;

  if (opened) {
    st->egress_state = EGRESS_SEARCH;
    st->burst_beat = 0;
    st->burst_sat = (int)(sat_count > FIELD16_LIMIT ? FIELD16_LIMIT : sat_count);
  } else {
    st->burst_sat = previous_sat;
  }
  egress_beat(st, edge, close_lane, sync, sync_lane, nosync, nibble, rel, w, out_of_range);
  st->burst_beat++;
}

void pcr_model_beat_in(void* h, long long edge, const svBitVecVal* tdata) {
  pcr_model_t* st = (pcr_model_t*)h;
  settle(st, edge);
  if (st->state != RUN_ACTIVE) return;
  if (st->burst)
    process_burst_beat(st, edge, tdata);
  else
    process_beat(st, edge, tdata);
}

/* registers */
static int decode(const pcr_model_t* st, int addr) {
  if (addr & 3) return 0;
  if (addr >= ADDR_ID && addr <= ADDR_APPLY_GAIN) return 1;
  if (!st->burst) return 0;
  return (addr >= ADDR_GATE_OPEN && addr <= ADDR_SYNC_TIMEOUT) ||
         (addr >= ADDR_BURST_COUNT && addr <= ADDR_NOSYNC_COUNT) || addr == ADDR_IRQ_EN ||
         addr == ADDR_IRQ_STATUS || (addr >= ADDR_REPORT_OFFSET && addr <= ADDR_REPORT_POP);
}

static uint32_t merge(uint32_t old, uint32_t data, int strb, uint32_t mask) {
  uint32_t bytes = 0;
  int lane;
  for (lane = 0; lane < 4; lane++)
    if ((strb >> lane) & 1) bytes |= 0xFFu << (8 * lane);
  return ((old & ~bytes) | (data & bytes)) & mask;
}

/* each rate shift must exceed its frequency shift, or the recursion does not decay */
static int gain_legal(uint32_t gain) {
  return ((gain >> 4) & 15) > (gain & 15) && ((gain >> 12) & 15) > ((gain >> 8) & 15);
}

/* the tracking kr of APPLY_GAIN has five bits */
static int apply_gain_legal(uint32_t gain) {
  return ((gain >> 4) & 15) > (gain & 15) && ((gain >> 12) & 31) > ((gain >> 8) & 15);
}

static void clear_counter(pcr_model_t* st, long long edge, int index) {
  commit_counts(st, edge - 1);
  discard_count_at(st, edge, index);
  st->counter[index] = 0;
}

unsigned pcr_model_apb_write(void* h, long long edge, int addr, unsigned data, int strb) {
  pcr_model_t* st = (pcr_model_t*)h;
  addr &= 0xFFF;
  settle(st, edge);
  if (!decode(st, addr)) return 1;
  switch (addr) {
    case ADDR_CTRL:
      st->regs.ctrl = merge(st->regs.ctrl, data, strb, CTRL_MASK);
      break;
    case ADDR_ALIGN:
      st->regs.align = merge(st->regs.align, data, strb, ALIGN_MASK);
      break;
    case ADDR_GAIN: {
      uint32_t gain = merge(st->regs.gain, data, strb, GAIN_MASK);
      if (!gain_legal(gain)) return 1;
      st->regs.gain = gain;
      break;
    }
    case ADDR_APPLY_GAIN: {
      uint32_t gain = merge(st->regs.apply_gain, data, strb, APPLY_GAIN_MASK);
      if (!apply_gain_legal(gain)) return 1;
      st->regs.apply_gain = gain;
      break;
    }
    case ADDR_INIT_OFFSET:
      st->regs.init_offset = merge(st->regs.init_offset, data, strb, INIT_OFFSET_MASK);
      break;
    case ADDR_BEAT_COUNT:
    case ADDR_SAT_COUNT:
    case ADDR_ZERO_COUNT:
      clear_counter(st, edge, (addr - ADDR_BEAT_COUNT) >> 2);
      break;
    case ADDR_GATE_OPEN:
      st->gate_regs.open_th = merge(st->gate_regs.open_th, data, strb, HALF_WORD_MASK);
      break;
    case ADDR_GATE_CLOSE:
      st->gate_regs.close_th = merge(st->gate_regs.close_th, data, strb, HALF_WORD_MASK);
      break;
    case ADDR_GATE_HOLD:
      st->gate_regs.hold = merge(st->gate_regs.hold, data, strb, HALF_WORD_MASK);
      break;
    case ADDR_PAYLOAD_LEN:
      st->regs.payload_len = merge(st->regs.payload_len, data, strb, PAYLOAD_LEN_MASK);
      break;
    case ADDR_PREAMBLE_TH:
      st->regs.preamble_th = merge(st->regs.preamble_th, data, strb, BYTE_MASK);
      break;
    case ADDR_SYNC_TH:
      st->regs.sync_th = merge(st->regs.sync_th, data, strb, BYTE_MASK);
      break;
    case ADDR_SYNC_TIMEOUT:
      st->regs.sync_timeout = merge(st->regs.sync_timeout, data, strb, HALF_WORD_MASK);
      break;
    case ADDR_BURST_COUNT:
      clear_counter(st, edge, COUNT_BURST);
      break;
    case ADDR_LOST_COUNT:
      st->lost_count = 0;
      st->lost_clear_edge = edge;
      break;
    case ADDR_NOSYNC_COUNT:
      st->nosync_count = 0;
      st->nosync_clear_edge = edge;
      break;
    case ADDR_IRQ_EN:
      st->irq_en = merge(st->irq_en, data, strb, IRQ_EN_MASK);
      break;
    case ADDR_REPORT_POP:
      pcr_fifo_pop(&st->fifo);
      break;
    default:
      break;
  }
  return 0;
}

unsigned pcr_model_apb_read(void* h, long long edge, int addr, unsigned* data) {
  pcr_model_t* st = (pcr_model_t*)h;
  int status;
  addr &= 0xFFF;
  settle(st, edge);
  *data = 0;
  if (!decode(st, addr)) return 1;
  switch (addr) {
    case ADDR_ID:
      *data = ID_VALUE;
      break;
    case ADDR_BUILD:
      *data = (unsigned)(st->lanes << 8) | (unsigned)st->burst;
      break;
    case ADDR_CTRL:
      *data = st->regs.ctrl;
      break;
    case ADDR_ALIGN:
      *data = st->regs.align;
      break;
    case ADDR_GAIN:
      *data = st->regs.gain;
      break;
    case ADDR_APPLY_GAIN:
      *data = st->regs.apply_gain;
      break;
    case ADDR_INIT_OFFSET:
      *data = st->regs.init_offset;
      break;
    case ADDR_STATUS:
      status = st->state_at[(edge - STATUS_READ_LAG) & (STATE_SLOTS - 1)];
      *data = (status == RUN_ACTIVE ? 1u : 0u) | (status == RUN_DRAINING ? 2u : 0u) |
              (st->gate_status ? 4u : 0u);
      break;
    case ADDR_W_EST:
      *data = (unsigned)st->w_est;
      break;
    case ADDR_BEAT_COUNT:
    case ADDR_SAT_COUNT:
    case ADDR_ZERO_COUNT:
      *data = (unsigned)st->counter[(addr - ADDR_BEAT_COUNT) >> 2];
      break;
    case ADDR_GATE_OPEN:
      *data = st->gate_regs.open_th;
      break;
    case ADDR_GATE_CLOSE:
      *data = st->gate_regs.close_th;
      break;
    case ADDR_GATE_HOLD:
      *data = st->gate_regs.hold;
      break;
    case ADDR_PAYLOAD_LEN:
      *data = st->regs.payload_len;
      break;
    case ADDR_PREAMBLE_TH:
      *data = st->regs.preamble_th;
      break;
    case ADDR_SYNC_TH:
      *data = st->regs.sync_th;
      break;
    case ADDR_SYNC_TIMEOUT:
      *data = st->regs.sync_timeout;
      break;
    case ADDR_BURST_COUNT:
      *data = (unsigned)st->counter[COUNT_BURST];
      break;
    case ADDR_LOST_COUNT:
      *data = (unsigned)st->lost_count;
      break;
    case ADDR_NOSYNC_COUNT:
      *data = (unsigned)st->nosync_count;
      break;
    case ADDR_IRQ_EN:
      *data = st->irq_en;
      break;
    case ADDR_IRQ_STATUS:
      *data = st->fifo.count > 0;
      break;
    case ADDR_REPORT_OFFSET:
    case ADDR_REPORT_LOCK:
    case ADDR_REPORT_SAT:
    case ADDR_REPORT_FLAGS:
      *data = pcr_fifo_read(&st->fifo, (addr - ADDR_REPORT_OFFSET) >> 2);
      break;
    default:
      break;
  }
  return 0;
}

int pcr_model_irq(void* h, long long edge) {
  pcr_model_t* st = (pcr_model_t*)h;
  if (!st->burst) return 0;
  settle(st, edge);
  commit_reports(st, edge);
  return st->fifo.count > 0 && (st->irq_en & 1);
}

int pcr_model_beat_out(void* h, svBitVecVal* tdata, svBitVecVal* tkeep, svBitVecVal* tuser,
                       int* tlast, long long* edge) {
  pcr_model_t* st = (pcr_model_t*)h;
  out_beat_t* beat;
  /* outputs are written on every call because the simulator copies them back regardless */
  if (st->queue_size == 0) {
    memset(tdata, 0, (size_t)st->words_data * sizeof(uint32_t));
    memset(tkeep, 0, (size_t)st->words_keep * sizeof(uint32_t));
    memset(tuser, 0, (size_t)st->words_user * sizeof(uint32_t));
    *tlast = 0;
    *edge = -1;
    return 0;
  }
  beat = &st->queue[st->queue_head];
  memcpy(tdata, beat->tdata, (size_t)st->words_data * sizeof(uint32_t));
  memcpy(tkeep, beat->tkeep, (size_t)st->words_keep * sizeof(uint32_t));
  memcpy(tuser, beat->tuser, (size_t)st->words_user * sizeof(uint32_t));
  *tlast = beat->tlast;
  *edge = beat->edge;
  free(beat->tdata);
  free(beat->tkeep);
  free(beat->tuser);
  st->queue_head = (st->queue_head + 1) % st->queue_cap;
  st->queue_size--;
  return 1;
}
