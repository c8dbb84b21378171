#ifndef PCR_REGS_H
#define PCR_REGS_H

/* register offsets, in bytes */
#define PCR_ID_OFFSET            0x000u
#define PCR_BUILD_OFFSET         0x004u
#define PCR_CTRL_OFFSET          0x008u
#define PCR_ALIGN_OFFSET         0x00Cu
#define PCR_GAIN_OFFSET          0x010u
#define PCR_INIT_OFFSET_OFFSET   0x014u
#define PCR_STATUS_OFFSET        0x018u
#define PCR_W_EST_OFFSET         0x01Cu
#define PCR_BEAT_COUNT_OFFSET    0x020u
#define PCR_SAT_COUNT_OFFSET     0x024u
#define PCR_ZERO_COUNT_OFFSET    0x028u
#define PCR_APPLY_GAIN_OFFSET    0x02Cu

/* burst build only */
#define PCR_GATE_OPEN_OFFSET     0x040u
#define PCR_GATE_CLOSE_OFFSET    0x044u
#define PCR_GATE_HOLD_OFFSET     0x048u
#define PCR_PAYLOAD_LEN_OFFSET   0x04Cu
#define PCR_PREAMBLE_TH_OFFSET   0x050u
#define PCR_SYNC_TH_OFFSET       0x054u
#define PCR_SYNC_TIMEOUT_OFFSET  0x058u
#define PCR_BURST_COUNT_OFFSET   0x060u
#define PCR_LOST_COUNT_OFFSET    0x064u
#define PCR_NOSYNC_COUNT_OFFSET  0x068u
#define PCR_IRQ_EN_OFFSET        0x070u
#define PCR_IRQ_STATUS_OFFSET    0x074u
#define PCR_REPORT_OFFSET_OFFSET 0x080u
#define PCR_REPORT_LOCK_OFFSET   0x084u
#define PCR_REPORT_SAT_OFFSET    0x088u
#define PCR_REPORT_FLAGS_OFFSET  0x08Cu
#define PCR_REPORT_POP_OFFSET    0x090u

/* reset values */
#define PCR_ID_RESET             0x50435201u
#define PCR_BUILD_RESET_CONT     0x00003000u
#define PCR_BUILD_RESET_BURST    0x00003001u
#define PCR_CTRL_RESET           0x0000000Cu
#define PCR_ALIGN_RESET          0x00000000u
#define PCR_GAIN_RESET           0x0040F762u
#define PCR_GAIN_RESET_BURST     0x0040F762u
#define PCR_APPLY_GAIN_RESET       0x01013931u
#define PCR_APPLY_GAIN_RESET_BURST 0x04011873u
#define PCR_INIT_OFFSET_RESET    0x00000000u
#define PCR_STATUS_RESET         0x00000000u
#define PCR_W_EST_RESET          0x00000000u
#define PCR_COUNT_RESET          0x00000000u
#define PCR_BURST_REG_RESET      0x00000000u

/* BUILD */
#define PCR_BUILD_BURST_SHIFT    0u
#define PCR_BUILD_BURST_MASK     0x00000001u
#define PCR_BUILD_LANES_SHIFT    8u
#define PCR_BUILD_LANES_MASK     0x0000FF00u

/* CTRL */
#define PCR_CTRL_ENABLE_SHIFT    0u
#define PCR_CTRL_ENABLE_MASK     0x00000001u
#define PCR_CTRL_MOD_SHIFT       1u
#define PCR_CTRL_MOD_MASK        0x00000002u
#define PCR_CTRL_MOD_QAM16       0u
#define PCR_CTRL_MOD_QPSK        1u
#define PCR_CTRL_LSEL_SHIFT      2u
#define PCR_CTRL_LSEL_MASK       0x0000000Cu
#define PCR_CTRL_BYPASS_SHIFT    4u
#define PCR_CTRL_BYPASS_MASK     0x00000010u
#define PCR_CTRL_RATE_SEED_SHIFT 5u
#define PCR_CTRL_RATE_SEED_MASK  0x00000020u

/* ALIGN */
#define PCR_ALIGN_DELAY0_SHIFT   0u
#define PCR_ALIGN_DELAY0_MASK    0x0000003Fu
#define PCR_ALIGN_DELAY1_SHIFT   8u
#define PCR_ALIGN_DELAY1_MASK    0x00003F00u
#define PCR_ALIGN_DELAY_MAX      47u

/* GAIN */
#define PCR_GAIN_ACQ_KW_SHIFT    0u
#define PCR_GAIN_ACQ_KW_MASK     0x0000000Fu
#define PCR_GAIN_ACQ_KR_SHIFT    4u
#define PCR_GAIN_ACQ_KR_MASK     0x000000F0u
#define PCR_GAIN_TRK_KW_SHIFT    8u
#define PCR_GAIN_TRK_KW_MASK     0x00000F00u
#define PCR_GAIN_TRK_KR_SHIFT    12u
#define PCR_GAIN_TRK_KR_MASK     0x0000F000u
#define PCR_GAIN_GEAR_LEN_SHIFT  16u
#define PCR_GAIN_GEAR_LEN_MASK   0xFFFF0000u

/* a write is refused with an error unless each rate shift exceeds its frequency shift */
#define PCR_GAIN_LEGAL(v)                                                              \
  ((((v) & PCR_GAIN_ACQ_KR_MASK) >> PCR_GAIN_ACQ_KR_SHIFT) >                           \
       (((v) & PCR_GAIN_ACQ_KW_MASK) >> PCR_GAIN_ACQ_KW_SHIFT) &&                      \
   (((v) & PCR_GAIN_TRK_KR_MASK) >> PCR_GAIN_TRK_KR_SHIFT) >                           \
       (((v) & PCR_GAIN_TRK_KW_MASK) >> PCR_GAIN_TRK_KW_SHIFT))

/* APPLY_GAIN, the applied loop's gains, with a five-bit tracking kr and bits 19:17 reading 0 */
#define PCR_APPLY_GAIN_ACQ_KW_SHIFT    0u
#define PCR_APPLY_GAIN_ACQ_KW_MASK     0x0000000Fu
#define PCR_APPLY_GAIN_ACQ_KR_SHIFT    4u
#define PCR_APPLY_GAIN_ACQ_KR_MASK     0x000000F0u
#define PCR_APPLY_GAIN_TRK_KW_SHIFT    8u
#define PCR_APPLY_GAIN_TRK_KW_MASK     0x00000F00u
#define PCR_APPLY_GAIN_TRK_KR_SHIFT    12u
#define PCR_APPLY_GAIN_TRK_KR_MASK     0x0001F000u
#define PCR_APPLY_GAIN_GEAR_LEN_SHIFT  20u
#define PCR_APPLY_GAIN_GEAR_LEN_MASK   0xFFF00000u

#define PCR_APPLY_GAIN_LEGAL(v)                                                        \
  ((((v) & PCR_APPLY_GAIN_ACQ_KR_MASK) >> PCR_APPLY_GAIN_ACQ_KR_SHIFT) >               \
       (((v) & PCR_APPLY_GAIN_ACQ_KW_MASK) >> PCR_APPLY_GAIN_ACQ_KW_SHIFT) &&          \
   (((v) & PCR_APPLY_GAIN_TRK_KR_MASK) >> PCR_APPLY_GAIN_TRK_KR_SHIFT) >               \
       (((v) & PCR_APPLY_GAIN_TRK_KW_MASK) >> PCR_APPLY_GAIN_TRK_KW_SHIFT))

/* INIT_OFFSET, two's complement in Rs / 2^24 */
#define PCR_INIT_OFFSET_W0_SHIFT 0u
#define PCR_INIT_OFFSET_W0_MASK  0x00FFFFFFu

/* STATUS */
#define PCR_STATUS_ACTIVE_SHIFT   0u
#define PCR_STATUS_ACTIVE_MASK    0x00000001u
#define PCR_STATUS_DRAINING_SHIFT 1u
#define PCR_STATUS_DRAINING_MASK  0x00000002u
#define PCR_STATUS_GATE_SHIFT     2u
#define PCR_STATUS_GATE_MASK      0x00000004u

/* W_EST, sign extended from 24 bits */
#define PCR_W_EST_W_SHIFT        0u
#define PCR_W_EST_W_MASK         0x00FFFFFFu
#define PCR_W_EST_W_BITS         24u

/* burst build: gate, burst settings and interrupt */
#define PCR_GATE_OPEN_MASK                0x0000FFFFu
#define PCR_GATE_CLOSE_MASK               0x0000FFFFu
#define PCR_GATE_HOLD_MASK                0x0000FFFFu
#define PCR_PAYLOAD_LEN_MASK              0x000FFFFFu
#define PCR_PREAMBLE_TH_MASK              0x000000FFu
#define PCR_PREAMBLE_TH_MAX               128u
#define PCR_SYNC_TH_MASK                  0x000000FFu
#define PCR_SYNC_TH_MAX                   128u
#define PCR_SYNC_TIMEOUT_MASK             0x0000FFFFu
#define PCR_IRQ_EN_REPORT_SHIFT           0u
#define PCR_IRQ_EN_REPORT_MASK            0x00000001u
#define PCR_IRQ_STATUS_REPORT_SHIFT       0u
#define PCR_IRQ_STATUS_REPORT_MASK        0x00000001u

/* report FIFO, REPORT_* read the oldest report and read zero when it is empty,
   REPORT_OFFSET is sign extended from 24 bits */
#define PCR_REPORT_DEPTH                  16u
#define PCR_REPORT_OFFSET_MASK            0x00FFFFFFu
#define PCR_REPORT_OFFSET_BITS            24u
#define PCR_REPORT_LOCK_MASK              0x0000FFFFu
#define PCR_REPORT_SAT_MASK               0x0000FFFFu
#define PCR_REPORT_FLAGS_VALID_SHIFT      0u
#define PCR_REPORT_FLAGS_VALID_MASK       0x00000001u
#define PCR_REPORT_FLAGS_NOSYNC_SHIFT     1u
#define PCR_REPORT_FLAGS_NOSYNC_MASK      0x00000002u
#define PCR_REPORT_FLAGS_TRUNCATED_SHIFT  2u
#define PCR_REPORT_FLAGS_TRUNCATED_MASK   0x00000004u
#define PCR_REPORT_FLAGS_RANGE_SHIFT      3u
#define PCR_REPORT_FLAGS_RANGE_MASK       0x00000008u
#define PCR_REPORT_FLAGS_LOST_SHIFT       4u
#define PCR_REPORT_FLAGS_LOST_MASK        0x00000010u

#endif
