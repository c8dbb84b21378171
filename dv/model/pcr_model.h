#ifndef PCR_MODEL_H
#define PCR_MODEL_H

#include <stdint.h>

/* svdpi.h is optional so the model also builds as a plain C program */
#if !defined(PCR_MODEL_NO_SVDPI) && defined(__has_include)
#if __has_include("svdpi.h")
#include "svdpi.h"
#define PCR_MODEL_HAVE_SVDPI 1
#endif
#elif !defined(PCR_MODEL_NO_SVDPI)
#include "svdpi.h"
#define PCR_MODEL_HAVE_SVDPI 1
#endif

#if !defined(PCR_MODEL_HAVE_SVDPI) && !defined(INCLUDED_SVDPI)
typedef uint32_t svBitVecVal;
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* whole block */
void* pcr_model_new(int lanes, int burst);
void pcr_model_free(void* h);
void pcr_model_reset(void* h);
void pcr_model_beat_in(void* h, long long edge, const svBitVecVal* tdata);
unsigned pcr_model_apb_write(void* h, long long edge, int addr, unsigned data, int strb);
unsigned pcr_model_apb_read(void* h, long long edge, int addr, unsigned* data);
int pcr_model_beat_out(void* h, svBitVecVal* tdata, svBitVecVal* tkeep, svBitVecVal* tuser,
                       int* tlast, long long* edge);
int pcr_model_latency(void* h);
int pcr_model_irq(void* h, long long edge);

/* frequency tracker and derotator, arrays indexed [pol * lanes + lane] */
void* pcr_cfo_model_new(int lanes);
void pcr_cfo_model_clear(void* h, int bypass, int init_offset, uint32_t gain, uint32_t apply_gain);
void pcr_cfo_model_beat(void* h, const int* phase, const int* dphi, const int* zero,
                        const int* sat, const int* ring, int mod, int first_lane, int end_lane,
                        int* psi_out, int* w_out);
void pcr_cfo_model_seed(void* h, int w_seed, int r_seed, int rate_seed);
void pcr_cfo_model_free(void* h);

/* differential detector of one polarization, arrays indexed [lane] */
void* pcr_msdd_model_new(int lanes);
void pcr_msdd_model_clear(void* h);
void pcr_msdd_model_beat(void* h, int mod, int lsel, int env, const int* psi, const int* mag,
                         const int* zero, const int* sat, const int* ring, int end_lane,
                         int* d_out, int* ring_out);
void pcr_msdd_model_free(void* h);

/* preamble unit of the burst build, arrays indexed [pol * lanes + lane] */
void* pcr_pream_model_new(int lanes);
void pcr_pream_model_clear(void* h, int preamble_th, int sync_th, int sync_timeout, int rate_seed);
void pcr_pream_model_beat(void* h, const int* dphi, const int* zero, const int* sat,
                          int first_lane, int* seed, int* w_seed, int* r_seed, int* sync,
                          int* sync_lane, int* nosync);
/* close_lane is the lane of the gate-closing symbol, -1 in a beat without a close */
void pcr_pream_model_beat_close(void* h, const int* dphi, const int* zero, const int* sat,
                                int first_lane, int close_lane, int* seed, int* w_seed,
                                int* r_seed, int* sync, int* sync_lane, int* nosync);
/* a disable ends the search after the last beat of the run */
void pcr_pream_model_cut(void* h);
void pcr_pream_model_free(void* h);

#ifdef __cplusplus
}
#endif

#endif
