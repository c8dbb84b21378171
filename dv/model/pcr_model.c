#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pcr_model_int.h"

/* read visibility, counted back from the edge at which the read completes */
#define COUNTER_READ_LAG 2
#define COUNTER_ADD_DELAY 3
#define STATUS_READ_LAG 1
#define W_EST_READ_DELAY 16

#define PENDING_SLOTS 64
#define STATE_SLOTS 8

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
  ADDR_ZERO_COUNT = 0x028
};

#define ID_VALUE 0x50435201u
#define CTRL_RESET 0x0000000Cu
#define GAIN_RESET 0x0040B551u
#define CTRL_MASK 0x0000003Fu
#define ALIGN_MASK 0x00003F3Fu
#define GAIN_MASK 0xFFFFFFFFu
#define INIT_OFFSET_MASK 0x00FFFFFFu

typedef struct {
  uint32_t ctrl;
  uint32_t align;
  uint32_t gain;
  uint32_t init_offset;
} settings_t;

typedef struct {
  long long edge;
  long long value[3];
} pending_t;

typedef struct {
  long long edge;
  uint32_t* tdata;
  uint32_t* tkeep;
  uint32_t* tuser;
} out_beat_t;

typedef struct {
  int lanes;

  /* registers */
  settings_t regs;
  uint64_t counter[3];
  int w_est;

  /* run state by edge */
  int edge_known;
  long long edge;
  int state;
  int drain_clocks;
  int state_at[STATE_SLOTS];
  settings_t active;
  int run_start;

  /* delayed register updates */
  pending_t counts[PENDING_SLOTS];
  int counts_head, counts_size;
  pending_t w_updates[PENDING_SLOTS];
  int w_head, w_size;

  /* data path state */
  pcr_ingress_t ingress;
  void* cfo;
  void* msdd[PCR_NUM_POL];
  int slice_prev_zero[PCR_NUM_POL];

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
  if (burst != 0) {
    fprintf(stderr, "pcr_model: the burst build is not modelled\n");
    return NULL;
  }
  if (lanes < 1 || lanes > PCR_MAX_LANES || PCR_MAX_LANES % lanes != 0) {
    fprintf(stderr, "pcr_model: unsupported lane count %d\n", lanes);
    return NULL;
  }
  st = (pcr_model_t*)calloc(1, sizeof *st);
  if (st == NULL) return NULL;
  st->lanes = lanes;
  st->cfo = pcr_cfo_model_new(lanes);
  st->msdd[0] = pcr_msdd_model_new(lanes);
  st->msdd[1] = pcr_msdd_model_new(lanes);
  st->words_data = (lanes * 8 + 31) / 32;
  st->words_keep = (lanes + 31) / 32;
  st->words_user = (lanes * 6 + 1 + 31) / 32;
  st->queue_cap = 64;
  st->queue = (out_beat_t*)calloc(st->queue_cap, sizeof *st->queue);
  if (st->cfo == NULL || st->msdd[0] == NULL || st->msdd[1] == NULL || st->queue == NULL) {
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
  pcr_msdd_model_free(st->msdd[0]);
  pcr_msdd_model_free(st->msdd[1]);
  free(st);
}

void pcr_model_reset(void* h) {
  pcr_model_t* st = (pcr_model_t*)h;
  int slot;
  st->regs.ctrl = CTRL_RESET;
  st->regs.align = 0;
  st->regs.gain = GAIN_RESET;
  st->regs.init_offset = 0;
  st->counter[0] = st->counter[1] = st->counter[2] = 0;
  st->w_est = 0;
  st->edge_known = 0;
  st->state = RUN_IDLE;
  st->drain_clocks = 0;
  for (slot = 0; slot < STATE_SLOTS; slot++) st->state_at[slot] = RUN_IDLE;
  st->run_start = 0;
  st->counts_head = st->counts_size = 0;
  st->w_head = st->w_size = 0;
  queue_flush(st);
}

int pcr_model_latency(void* h) {
  (void)h;
  return PCR_LATENCY_CONT;
}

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
        }
        break;
      default:
        if (st->drain_clocks < PCR_DRAIN_CLOCKS) {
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
static void commit_counts(pcr_model_t* st, long long last_edge) {
  while (st->counts_size > 0 && st->counts[st->counts_head].edge <= last_edge) {
    pending_t* entry = &st->counts[st->counts_head];
    int index;
    for (index = 0; index < 3; index++) {
      st->counter[index] += (uint64_t)entry->value[index];
      if (st->counter[index] > 0xFFFFFFFFull) st->counter[index] = 0xFFFFFFFFull;
    }
    st->counts_head = (st->counts_head + 1) % PENDING_SLOTS;
    st->counts_size--;
  }
}

static void drop_counts_at(pcr_model_t* st, long long edge) {
  while (st->counts_size > 0 && st->counts[st->counts_head].edge == edge) {
    st->counts_head = (st->counts_head + 1) % PENDING_SLOTS;
    st->counts_size--;
  }
}

static void commit_w_est(pcr_model_t* st, long long last_edge) {
  while (st->w_size > 0 && st->w_updates[st->w_head].edge <= last_edge) {
    st->w_est = (int)st->w_updates[st->w_head].value[0];
    st->w_head = (st->w_head + 1) % PENDING_SLOTS;
    st->w_size--;
  }
}

static void settle(pcr_model_t* st, long long edge) {
  advance(st, edge);
  commit_counts(st, edge - COUNTER_READ_LAG);
  commit_w_est(st, edge);
}

static void push_pending(pending_t* ring, int head, int* size, long long edge, long long a,
                         long long b, long long c) {
  pending_t* entry;
  if (*size >= PENDING_SLOTS) {
    fprintf(stderr, "pcr_model: pending update overflow\n");
    abort();
  }
  entry = &ring[(head + *size) % PENDING_SLOTS];
  entry->edge = edge;
  entry->value[0] = a;
  entry->value[1] = b;
  entry->value[2] = c;
  (*size)++;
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

/* data path of one accepted beat */
static void process_beat(pcr_model_t* st, long long edge, const svBitVecVal* tdata) {
  int lanes = st->lanes;
  uint32_t ctrl = st->active.ctrl;
  uint32_t gain = st->active.gain;
  int mod = (ctrl >> 1) & 1;
  int lsel = (ctrl >> 2) & 3;
  int bypass = (ctrl >> 4) & 1;
  int in_i[PCR_NUM_POL * PCR_MAX_LANES], in_q[PCR_NUM_POL * PCR_MAX_LANES];
  int phase[PCR_NUM_POL * PCR_MAX_LANES], dphi[PCR_NUM_POL * PCR_MAX_LANES];
  int zero[PCR_NUM_POL * PCR_MAX_LANES], ring[PCR_NUM_POL * PCR_MAX_LANES];
  int mag[PCR_NUM_POL * PCR_MAX_LANES], psi[PCR_NUM_POL * PCR_MAX_LANES];
  int d[PCR_NUM_POL * PCR_MAX_LANES], ring1[PCR_NUM_POL * PCR_MAX_LANES];
  pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES];
  int env[PCR_NUM_POL];
  long long sat_count = 0, zero_count = 0;
  int pol, lane, w;
  int first = 0;
  out_beat_t* out;

  /* clear at beat 0 of a run */
  if (st->run_start) {
    uint32_t align = st->active.align;
    st->run_start = 0;
    pcr_ingress_clear(&st->ingress, lanes, (int)(align & 0x3F), (int)((align >> 8) & 0x3F));
    pcr_cfo_model_clear(st->cfo, bypass, (int)(st->active.init_offset & INIT_OFFSET_MASK),
                        (int)(gain & 15), (int)((gain >> 4) & 15), (int)((gain >> 8) & 15),
                        (int)((gain >> 12) & 15), (int)(gain >> 16));
    pcr_msdd_model_clear(st->msdd[0]);
    pcr_msdd_model_clear(st->msdd[1]);
    st->slice_prev_zero[0] = st->slice_prev_zero[1] = 1;
    first = 1;
  }

  /* input symbols and counters */
  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    for (lane = 0; lane < lanes; lane++) {
      int lsb = (pol * lanes + lane) * 20;
      int i = (int)pcr_wrap(get_bits(tdata, lsb, 10), 10);
      int q = (int)pcr_wrap(get_bits(tdata, lsb + 10, 10), 10);
      in_i[pol * lanes + lane] = i;
      in_q[pol * lanes + lane] = q;
      if (i == -512 || i == 511 || q == -512 || q == 511) sat_count++;
      if (i == 0 && q == 0) zero_count++;
    }
  }
  push_pending(st->counts, st->counts_head, &st->counts_size, edge + COUNTER_ADD_DELAY, 1,
               sat_count, zero_count);

  /* ingress and converter */
  pcr_ingress_beat(&st->ingress, in_i, in_q, symbols, env);
  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    for (lane = 0; lane < lanes; lane++) {
      const pcr_symbol_t* symbol = &symbols[pol][lane];
      int index = pol * lanes + lane;
      phase[index] = symbol->phase;
      dphi[index] = symbol->dphi;
      zero[index] = symbol->zero;
      ring[index] = symbol->ring;
      mag[index] = symbol->rho;
    }
  }

  /* tracker and derotation */
  pcr_cfo_model_beat(st->cfo, phase, dphi, zero, ring, mod, psi, &w);
  push_pending(st->w_updates, st->w_head, &st->w_size, edge + W_EST_READ_DELAY, w, 0, 0);

  /* detector per polarization */
  for (pol = 0; pol < PCR_NUM_POL; pol++) {
    int base = pol * lanes;
    pcr_msdd_model_beat(st->msdd[pol], mod, lsel, env[pol], psi + base, mag + base, zero + base,
                        ring + base, d + base, ring1 + base);
  }

  /* slicer and egress */
  out = queue_push(st);
  out->edge = edge + PCR_LATENCY_CONT;
  for (lane = 0; lane < lanes; lane++) {
    put_bits(out->tkeep, lane, 1, 1);
    for (pol = 0; pol < PCR_NUM_POL; pol++) {
      int index = pol * lanes + lane;
      pcr_decision_t decision = pcr_slice_symbol(mod, d[index], mag[index], env[pol], zero[index],
                                                 st->slice_prev_zero[pol]);
      st->slice_prev_zero[pol] = zero[index];
      put_bits(out->tdata, 8 * lane + 4 * pol, 4, (unsigned)decision.nibble);
      put_bits(out->tuser, 3 * (2 * lane + pol), 3, (unsigned)decision.rel);
    }
  }
  if (first) put_bits(out->tuser, 6 * lanes, 1, 1);
}

void pcr_model_beat_in(void* h, long long edge, const svBitVecVal* tdata) {
  pcr_model_t* st = (pcr_model_t*)h;
  settle(st, edge);
  if (st->state == RUN_ACTIVE) process_beat(st, edge, tdata);
}

/* registers */
static int decode(int addr) {
  if (addr & 3) return 0;
  return addr >= ADDR_ID && addr <= ADDR_ZERO_COUNT;
}

static uint32_t merge(uint32_t old, uint32_t data, int strb, uint32_t mask) {
  uint32_t bytes = 0;
  int lane;
  for (lane = 0; lane < 4; lane++)
    if ((strb >> lane) & 1) bytes |= 0xFFu << (8 * lane);
  return ((old & ~bytes) | (data & bytes)) & mask;
}

unsigned pcr_model_apb_write(void* h, long long edge, int addr, unsigned data, int strb) {
  pcr_model_t* st = (pcr_model_t*)h;
  addr &= 0xFFF;
  settle(st, edge);
  if (!decode(addr)) return 1;
  switch (addr) {
    case ADDR_CTRL:
      st->regs.ctrl = merge(st->regs.ctrl, data, strb, CTRL_MASK);
      break;
    case ADDR_ALIGN:
      st->regs.align = merge(st->regs.align, data, strb, ALIGN_MASK);
      break;
    case ADDR_GAIN:
      st->regs.gain = merge(st->regs.gain, data, strb, GAIN_MASK);
      break;
    case ADDR_INIT_OFFSET:
      st->regs.init_offset = merge(st->regs.init_offset, data, strb, INIT_OFFSET_MASK);
      break;
    case ADDR_BEAT_COUNT:
    case ADDR_SAT_COUNT:
    case ADDR_ZERO_COUNT:
      commit_counts(st, edge - 1);
      drop_counts_at(st, edge);
      st->counter[(addr - ADDR_BEAT_COUNT) >> 2] = 0;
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
  if (!decode(addr)) return 1;
  switch (addr) {
    case ADDR_ID:
      *data = ID_VALUE;
      break;
    case ADDR_BUILD:
      *data = (unsigned)(st->lanes << 8);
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
    case ADDR_INIT_OFFSET:
      *data = st->regs.init_offset;
      break;
    case ADDR_STATUS:
      status = st->state_at[(edge - STATUS_READ_LAG) & (STATE_SLOTS - 1)];
      *data = (status == RUN_ACTIVE ? 1u : 0u) | (status == RUN_DRAINING ? 2u : 0u);
      break;
    case ADDR_W_EST:
      *data = (unsigned)st->w_est;
      break;
    default:
      *data = (unsigned)st->counter[(addr - ADDR_BEAT_COUNT) >> 2];
      break;
  }
  return 0;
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
  *tlast = 0;
  *edge = beat->edge;
  free(beat->tdata);
  free(beat->tkeep);
  free(beat->tuser);
  st->queue_head = (st->queue_head + 1) % st->queue_cap;
  st->queue_size--;
  return 1;
}
