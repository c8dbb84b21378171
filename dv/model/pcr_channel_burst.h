#ifndef PCR_CHANNEL_BURST_H
#define PCR_CHANNEL_BURST_H

#include <stdint.h>

#if !defined(PCR_CHANNEL_NO_SVDPI) && defined(__has_include)
#if __has_include("svdpi.h")
#include "svdpi.h"
#define PCR_CHANNEL_BURST_HAVE_SVDPI 1
#endif
#endif

#if !defined(PCR_CHANNEL_BURST_HAVE_SVDPI) && !defined(PCR_CHANNEL_HAVE_SVDPI) && \
    !defined(INCLUDED_SVDPI) && !defined(PCR_MODEL_HAVE_SVDPI)
typedef uint32_t svBitVecVal;
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* what a burst carries after part A */
#define PCR_BURST_FULL 0
#define PCR_BURST_NO_SYNC 1
#define PCR_BURST_PART_A_ONLY 2

/* segments that are not bursts */
#define PCR_SEGMENT_GUARD 0
#define PCR_SEGMENT_STEADY 1
#define PCR_SEGMENT_DATA 2

void* pcr_burst_channel_new(int lanes, int seed);
void pcr_burst_channel_free(void* h);

/* settings that apply to the bursts queued after the call */
void pcr_burst_channel_set_modulation(void* h, int qpsk);
void pcr_burst_channel_set_scale(void* h, double lsb_per_unit);
void pcr_burst_channel_set_noise(void* h, int enable, double esn0_db);
void pcr_burst_channel_set_linewidth(void* h, double linewidth_ts);
void pcr_burst_channel_set_chirp(void* h, double chirp_hz_per_s);

/* relative frequencies of inner, middle+, middle- and outer in the payload, all zero for the
   uniform draw */
void pcr_burst_channel_set_ring_weights(void* h, int inner, int middle_plus, int middle_minus,
                                        int outer);

/* amplitude factor of each polarization for the bursts queued afterwards, 1 by default; a
   factor above 1.2 clips outer 16-QAM points */
void pcr_burst_channel_set_pol_gain(void* h, double gain0, double gain1);

/* guard level, rms of each component in input LSB, 0 for zeros */
void pcr_burst_channel_set_guard(void* h, double rms_lsb);

/* queue a burst, returns its number from 0; phase in degrees, power as an amplitude factor */
int pcr_burst_channel_add_burst(void* h, double offset_rs, double phase_deg, double power,
                                int payload_len, int format);
/* the burst falls silent after this many symbols, the rest of it goes out as guard */
void pcr_burst_channel_cut(void* h, int burst, int symbols);
void pcr_burst_channel_add_segment(void* h, int kind, int symbols, double offset_rs,
                                   double power);

/* queued symbols not yet sent, and the symbol index of the next one */
long long pcr_burst_channel_queued(void* h);
long long pcr_burst_channel_position(void* h);

/* one beat of 2*lanes symbols, guard once the queue is empty */
void pcr_burst_channel_beat(void* h, svBitVecVal* tdata);

/* for each lane of the beat just generated: the burst (-1 outside bursts), the payload index
   (-1 outside the payload) and the sent nibble of a payload symbol (-1 otherwise) */
int pcr_burst_channel_burst(void* h, int lane);
int pcr_burst_channel_payload_index(void* h, int lane);
int pcr_burst_channel_sent(void* h, int pol, int lane);

/* per burst: symbol index of preamble symbol 0 and of payload symbol 0, and the burst symbol
   index of payload symbol 0 when the gate opens on preamble symbol 0 */
long long pcr_burst_channel_start(void* h, int burst);
long long pcr_burst_channel_payload_start(void* h, int burst);
int pcr_burst_channel_lock(void* h, int burst);
double pcr_burst_channel_offset(void* h, int burst);

#ifdef __cplusplus
}
#endif

#endif
