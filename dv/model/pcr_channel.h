#ifndef PCR_CHANNEL_H
#define PCR_CHANNEL_H

#include <stdint.h>

#if !defined(PCR_CHANNEL_NO_SVDPI) && defined(__has_include)
#if __has_include("svdpi.h")
#include "svdpi.h"
#define PCR_CHANNEL_HAVE_SVDPI 1
#endif
#endif

#if !defined(PCR_CHANNEL_HAVE_SVDPI) && !defined(INCLUDED_SVDPI) && !defined(PCR_MODEL_HAVE_SVDPI)
typedef uint32_t svBitVecVal;
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* forcing kinds for pcr_channel_force */
#define PCR_FORCE_ZERO 0
#define PCR_FORCE_CORNER 1
#define PCR_FORCE_RAIL_I 2
#define PCR_FORCE_OUTER 3

/* sent nibble of a position that has no defined decision */
#define PCR_NIBBLE_NONE (-1)

void* pcr_channel_new(int lanes, int seed);
void pcr_channel_free(void* h);

/* transmitter */
void pcr_channel_set_modulation(void* h, int qpsk);
void pcr_channel_set_scale(void* h, double lsb_per_unit);
void pcr_channel_set_ring_weights(void* h, int inner, int middle_plus, int middle_minus,
                                  int outer);
void pcr_channel_set_ring_pattern(void* h, int length, int pattern);
/* with spoiling off only a distorted symbol itself has no defined decision, not the symbols
   whose reference it enters */
void pcr_channel_set_spoil(void* h, int enable);

/* channel */
void pcr_channel_set_noise(void* h, int enable, double esn0_db);
void pcr_channel_set_phase(void* h, double phase0_deg, double phase1_deg, double linewidth_ts);
void pcr_channel_set_frequency(void* h, double offset_rs, double chirp_hz_per_s);
void pcr_channel_set_skew(void* h, int skew0, int skew1);
/* amplitude factor of each polarization, 1 by default; above 1.2 outer 16-QAM points clip */
void pcr_channel_set_pol_gain(void* h, double gain0, double gain1);
void pcr_channel_force(void* h, int pol, int lane, int kind);

/* one beat of 2*lanes symbols, lanes*40 bits */
void pcr_channel_beat(void* h, svBitVecVal* tdata);

/* results for the beat just generated */
int pcr_channel_sent(void* h, int pol, int lane);
int pcr_channel_cartesian(void* h, int pol, int lane);
double pcr_channel_frequency_rs(void* h);
long long pcr_channel_symbol_index(void* h);

#ifdef __cplusplus
}
#endif

#endif
