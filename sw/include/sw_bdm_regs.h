/* Spreadwing-BDM register map */

#ifndef SW_BDM_REGS_H
#define SW_BDM_REGS_H

#include <stdint.h>

#define SW_BDM_ID_VALUE 0x53574244u
#define SW_BDM_VERSION 1u

/* Global registers */
#define SW_BDM_ID 0x0000u
#define SW_BDM_BUILD 0x0004u
#define SW_BDM_IRQ_STATUS 0x000Cu
#define SW_BDM_IRQ_ENABLE 0x0010u
#define SW_BDM_PPS_COUNT 0x0014u
#define SW_BDM_STRAY_COUNT 0x0018u

#define SW_BDM_BUILD_CHANNELS_SHIFT 0u
#define SW_BDM_BUILD_CHANNELS_MASK 0x000000FFu
#define SW_BDM_BUILD_MAX_DEPTH_SHIFT 8u
#define SW_BDM_BUILD_MAX_DEPTH_MASK 0x00000F00u
#define SW_BDM_BUILD_VERSION_SHIFT 16u
#define SW_BDM_BUILD_VERSION_MASK 0xFFFF0000u

#define SW_BDM_IRQ_REPORT (1u << 0)
#define SW_BDM_IRQ_WINDOW (1u << 1)
#define SW_BDM_IRQ_DROP (1u << 2)
#define SW_BDM_IRQ_PPS (1u << 3)
#define SW_BDM_IRQ_ALL 0x0000000Fu

/* Channel blocks */
#define SW_BDM_CH_BASE 0x1000u
#define SW_BDM_CH_STRIDE 0x80u
#define SW_BDM_CHANNELS_MAX 32u
#define SW_BDM_CH(ch, offset) (SW_BDM_CH_BASE + SW_BDM_CH_STRIDE * (uint32_t)(ch) + (offset))

#define SW_BDM_CH_CFG 0x00u
#define SW_BDM_CH_SYM_RATE 0x04u
#define SW_BDM_CH_THRESHOLD 0x08u
#define SW_BDM_CH_STATUS 0x0Cu
#define SW_BDM_CH_WIN_OPEN_LO 0x10u
#define SW_BDM_CH_WIN_OPEN_HI 0x14u
#define SW_BDM_CH_WIN_LEN 0x18u
#define SW_BDM_CH_WIN_CMD 0x1Cu
#define SW_BDM_CH_SAMPLE_COUNT_LO 0x20u
#define SW_BDM_CH_SAMPLE_COUNT_HI 0x24u
#define SW_BDM_CH_PPS_LATCH_LO 0x28u
#define SW_BDM_CH_PPS_LATCH_HI 0x2Cu
#define SW_BDM_CH_OK 0x30u
#define SW_BDM_CH_RS_FAIL 0x34u
#define SW_BDM_CH_HDR_FAIL 0x38u
#define SW_BDM_CH_TRUNCATED 0x3Cu
#define SW_BDM_CH_UW_MISS 0x40u
#define SW_BDM_CH_PEAK_FAIL 0x44u
#define SW_BDM_CH_DROPPED 0x48u
#define SW_BDM_CH_WIN_DISCARD 0x4Cu
#define SW_BDM_CH_DETECT 0x50u

/* CH_CFG */
#define SW_BDM_CFG_ENABLE (1u << 0)
#define SW_BDM_CFG_UW_SELECT_SHIFT 4u
#define SW_BDM_CFG_UW_SELECT_MASK 0x00000030u
#define SW_BDM_CFG_ACQ_RANGE_SHIFT 8u
#define SW_BDM_CFG_ACQ_RANGE_MASK 0x00003F00u
#define SW_BDM_CFG_ACQ_RANGE_MIN 1u
#define SW_BDM_CFG_ACQ_RANGE_MAX 32u

/* CH_THRESHOLD */
#define SW_BDM_THRESHOLD_MASK 0x00FFFFFFu

/* CH_STATUS */
#define SW_BDM_STATUS_MODE_MASK 0x00000003u
#define SW_BDM_MODE_IDLE 0u
#define SW_BDM_MODE_SEARCH 1u
#define SW_BDM_MODE_ACQUIRE 2u
#define SW_BDM_MODE_TRACK 3u
#define SW_BDM_STATUS_DISABLE_PENDING (1u << 2)
#define SW_BDM_STATUS_ACTIVE_WINDOW (1u << 3)
#define SW_BDM_STATUS_NEXT_WINDOW (1u << 4)

/* CH_WIN_OPEN_HI and CH_WIN_CMD */
#define SW_BDM_WIN_OPEN_HI_MASK 0x0000FFFFu
#define SW_BDM_WIN_FREE_RUN (1u << 31)
#define SW_BDM_WIN_CMD_ARM (1u << 0)
#define SW_BDM_WIN_CMD_CANCEL (1u << 1)

/* The _HI registers return the upper 16 bits latched by the last _LO read */
#define SW_BDM_COUNT_HI_MASK 0x0000FFFFu

/* Every register resets to 0 apart from ID and BUILD */
#define SW_BDM_RESET_VALUE 0x00000000u

/* Report stream, beat 0 */
#define SW_BDM_REPORT_CHANNEL_SHIFT 0u
#define SW_BDM_REPORT_CHANNEL_MASK 0x1Full
#define SW_BDM_REPORT_STATUS_SHIFT 8u
#define SW_BDM_REPORT_STATUS_MASK 0x3ull
#define SW_BDM_REPORT_ROTATION_SHIFT 10u
#define SW_BDM_REPORT_ROTATION_MASK 0x3ull
#define SW_BDM_REPORT_RATE_SHIFT 12u
#define SW_BDM_REPORT_RATE_MASK 0x7ull
#define SW_BDM_REPORT_RS_CODE_SHIFT 15u
#define SW_BDM_REPORT_RS_CODE_MASK 0x1ull
#define SW_BDM_REPORT_DEPTH_SHIFT 16u
#define SW_BDM_REPORT_DEPTH_MASK 0xFull
#define SW_BDM_REPORT_KPRIME_SHIFT 20u
#define SW_BDM_REPORT_KPRIME_MASK 0xFFull
#define SW_BDM_REPORT_SPARE_SHIFT 28u
#define SW_BDM_REPORT_SPARE_MASK 0x1FFFFull
#define SW_BDM_REPORT_BYTES_SHIFT 48u
#define SW_BDM_REPORT_BYTES_MASK 0xFFFFull

#define SW_BDM_STATUS_OK 0u
#define SW_BDM_STATUS_RS_FAIL 1u
#define SW_BDM_STATUS_HDR_FAIL 2u
#define SW_BDM_STATUS_TRUNCATED 3u

/* Beat 1 holds the TOA in bits 51:0, sample count times 16 plus the 1/64-symbol fraction */
#define SW_BDM_REPORT_TOA_MASK 0x000FFFFFFFFFFFFFull
/* Beat 2 holds the frequency offset in Hz in bits 31:0 and Es/N0 in 0.25 dB steps in bits 47:32 */
#define SW_BDM_REPORT_FREQ_MASK 0xFFFFFFFFull
#define SW_BDM_REPORT_ESN0_SHIFT 32u
#define SW_BDM_REPORT_ESN0_MASK 0xFFFFull
/* Beat 3 byte c holds codeword c's corrected count, this value marks a failed codeword */
#define SW_BDM_CODEWORD_FAILED 0xFFu

#endif
