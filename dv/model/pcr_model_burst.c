#include <string.h>

#include "pcr_model_int.h"

/* a closed gate is armed again from the beat after its closing beat */
enum { GATE_WAIT, GATE_ARMED, GATE_OPEN, GATE_CLOSED };

void pcr_gate_clear(pcr_gate_t* gate) {
  memset(gate, 0, sizeof *gate);
  gate->mode = GATE_WAIT;
}

int pcr_gate_is_open(const pcr_gate_t* gate) { return gate->mode == GATE_OPEN; }

void pcr_gate_beat(pcr_gate_t* gate, int lanes,
                   const pcr_symbol_t symbols[PCR_NUM_POL][PCR_MAX_LANES], int open_th,
                   int close_th, int hold, pcr_gate_events_t* events) {
  int lane;
  long long needed = (long long)(hold & 0xFFFF) + 1;

  events->count = 0;
  if (gate->mode == GATE_CLOSED) gate->mode = GATE_ARMED;
  for (lane = 0; lane < lanes; lane++) {
    int slot = gate->position;
    int amount = pcr_magnitude_estimate(symbols[0][lane].i, symbols[0][lane].q) +
                 pcr_magnitude_estimate(symbols[1][lane].i, symbols[1][lane].q);
    int quiet;

    /* energy over the last 32 symbols of both polarizations */
    gate->energy += amount - gate->amount[slot];
    gate->amount[slot] = amount;
    gate->position = (slot + 1) % PCR_GATE_SPAN;
    quiet = gate->energy < close_th;

    switch (gate->mode) {
      case GATE_WAIT:
        gate->quiet = quiet ? gate->quiet + 1 : 0;
        if (gate->quiet >= needed) gate->mode = GATE_ARMED;
        break;
      case GATE_ARMED:
        if (gate->energy >= open_th) {
          gate->mode = GATE_OPEN;
          gate->quiet = 0;
          events->kind[events->count] = PCR_GATE_EVENT_OPEN;
          events->lane[events->count++] = lane;
        }
        break;
      case GATE_OPEN:
        gate->quiet = quiet ? gate->quiet + 1 : 0;
        if (gate->quiet >= needed) {
          gate->mode = GATE_CLOSED;
          gate->quiet = 0;
          events->kind[events->count] = PCR_GATE_EVENT_CLOSE;
          events->lane[events->count++] = lane;
        }
        break;
      default:
        break;
    }
  }
}

void pcr_fifo_clear(pcr_fifo_t* fifo) { memset(fifo, 0, sizeof *fifo); }

/* returns 1 when the report was stored, 0 when it was dropped */
int pcr_fifo_push(pcr_fifo_t* fifo, const pcr_report_t* report) {
  pcr_report_t* slot;
  if (fifo->count == PCR_REPORT_DEPTH) {
    fifo->lost_pending = 1;
    return 0;
  }
  slot = &fifo->entry[(fifo->head + fifo->count) % PCR_REPORT_DEPTH];
  *slot = *report;
  slot->lost = fifo->lost_pending;
  fifo->lost_pending = 0;
  fifo->count++;
  return 1;
}

void pcr_fifo_pop(pcr_fifo_t* fifo) {
  if (fifo->count == 0) return;
  fifo->head = (fifo->head + 1) % PCR_REPORT_DEPTH;
  fifo->count--;
}

unsigned pcr_fifo_read(const pcr_fifo_t* fifo, int field) {
  const pcr_report_t* head;
  if (fifo->count == 0) return 0;
  head = &fifo->entry[fifo->head];
  switch (field) {
    case 0:
      return (unsigned)head->offset;
    case 1:
      return (unsigned)head->lock;
    case 2:
      return (unsigned)head->sat;
    default:
      return 1u | ((unsigned)head->nosync << 1) | ((unsigned)head->truncated << 2) |
             ((unsigned)head->out_of_range << 3) | ((unsigned)head->lost << 4);
  }
}
