#pragma once

// register offsets of the unit regions that include/drn_regs.h does not name yet
#include <cstdint>

#include "drn_regs.h"

// time
#define DRN_TIME_BASE DRN_REGION_BASE(DRN_REGION_TIME)
#define DRN_TIME_COUNT_LO 0x008u
#define DRN_TIME_COUNT_HI 0x00Cu
#define DRN_TIME_OFFSET_LO 0x010u
#define DRN_TIME_OFFSET_HI 0x014u
#define DRN_TIME_ADJ_AT_LO 0x018u
#define DRN_TIME_ADJ_AT_HI 0x01Cu
#define DRN_TIME_ADJ_OFFSET_LO 0x020u
#define DRN_TIME_ADJ_OFFSET_HI 0x024u
#define DRN_TIME_ADJ_CTRL 0x028u
#define DRN_TIME_EPOCH_CTRL 0x030u
#define DRN_TIME_EPOCH_PERIOD 0x034u
#define DRN_TIME_EPOCH_NEXT_LO 0x038u
#define DRN_TIME_EPOCH_NEXT_HI 0x03Cu
#define DRN_TIME_EPOCH_SKIP 0x040u
#define DRN_TIME_PPS_CTRL 0x050u
#define DRN_TIME_PPS_EN (1u << 0)
#define DRN_TIME_EPOCH_EN (1u << 0)
#define DRN_TIME_PPS_DELAY 0x054u
#define DRN_TIME_PPS_WIDTH 0x058u
#define DRN_TIME_EVT_STATUS 0x060u
#define DRN_TIME_EVT_COUNT_LO 0x064u
#define DRN_TIME_EVT_COUNT_HI 0x068u
#define DRN_TIME_EVT_PHASE 0x06Cu
#define DRN_TIME_EVT_POP 0x070u
#define DRN_TIME_EVT_OVERFLOW 0x074u

#define DRN_TIME_ADJ_CTRL_ARM (1u << 0)
#define DRN_TIME_ADJ_CTRL_CANCEL (1u << 1)
#define DRN_TIME_ADJ_CTRL_ARMED (1u << 0)
#define DRN_TIME_ADJ_CTRL_BUSY (1u << 1)

// front end n
#define DRN_FE_BASE(n) DRN_REGION_BASE(DRN_REGION_FE0 + (n))
#define DRN_FE_CTRL 0x008u
#define DRN_FE_IF_WORD 0x00Cu
#define DRN_FE_STAT_LEN 0x010u
#define DRN_FE_SAT_LIMIT 0x014u
#define DRN_FE_NCO_OFFSET 0x018u
#define DRN_FE_EARLY 0x020u
#define DRN_FE_STALE 0x024u
#define DRN_FE_UNDERRUN 0x028u
#define DRN_FE_DC_I 0x030u
#define DRN_FE_DC_Q 0x034u
#define DRN_FE_STAT_SEQ 0x040u
#define DRN_FE_STAT_MAG 0x044u
#define DRN_FE_STAT_POW 0x048u
#define DRN_FE_STAT_SAT 0x04Cu
#define DRN_FE_STAT_BLANK 0x050u
#define DRN_FE_CLEAN_CTRL 0x060u
#define DRN_FE_BLANK_CAP 0x070u
#define DRN_FE_BLANK_SETTLE 0x074u
#define DRN_FE_BLANK_CAPS 0x07Cu

#define DRN_FE_NOTCH_CFG 0x080u
#define DRN_FE_NOTCH_ZI(k) (0x088u + 8u * (k))
#define DRN_FE_NOTCH_ZQ(k) (0x08Cu + 8u * (k))
#define DRN_FE_HIST_I(b) (0x100u + 4u * (b))
#define DRN_FE_HIST_Q(b) (0x140u + 4u * (b))

#define DRN_FE_CLEAN_EN (1u << 0)
#define DRN_FE_BLANK_EN (1u << 1)
#define DRN_FE_NOTCH_EN(k) (1u << (2 + (k)))
#define DRN_FE_NOTCH_CFG_WORD(pole, step) ((pole) | ((step) << 8))

// acquisition
#define DRN_ACQ_BASE DRN_REGION_BASE(DRN_REGION_ACQ)
#define DRN_ACQ_CMD 0x008u
#define DRN_ACQ_STATUS 0x00Cu
#define DRN_ACQ_REQ_CTRL 0x010u
#define DRN_ACQ_REQ_RANGE 0x014u
#define DRN_ACQ_REQ_NCO 0x018u
#define DRN_ACQ_REQ_THRESH 0x01Cu
#define DRN_ACQ_REQ_TAPS 0x020u
#define DRN_ACQ_RESULT 0x080u
#define DRN_ACQ_RESULT_PHASE 0x084u
#define DRN_ACQ_RESULT_DOPPLER 0x088u
#define DRN_ACQ_RESULT_PEAK 0x08Cu
#define DRN_ACQ_RESULT_SECOND 0x090u
#define DRN_ACQ_RESULT_FLOOR 0x094u
#define DRN_ACQ_RESULT_COUNT_LO 0x098u
#define DRN_ACQ_RESULT_COUNT_HI 0x09Cu

#define DRN_ACQ_CMD_SUBMIT (1u << 0)
#define DRN_ACQ_CMD_ABORT (1u << 1)
#define DRN_ACQ_CMD_FLUSH (1u << 2)
#define DRN_ACQ_STATUS_BUSY (1u << 0)
#define DRN_ACQ_REQ_RANGE_WORD(start, passes) ((start) | ((passes) << 16))
#define DRN_ACQ_REQ_THRESH_WORD(alpha, beta) ((alpha) | ((beta) << 16))
#define DRN_ACQ_REQ_CTRL_WORD(input, prn, n) ((input) | ((prn) << 8) | ((n) << 16))
#define DRN_ACQ_REQ_FULL (1u << 20)
#define DRN_ACQ_REQ_VERIFY (1u << 21)
#define DRN_ACQ_REQ_FRESH (1u << 22)
#define DRN_ACQ_REQ_HANDOVER (1u << 23)
#define DRN_ACQ_REQ_CHANNEL(c) ((c) << 24)
#define DRN_ACQ_OUTCOME(v) ((v) & 0x7u)
#define DRN_ACQ_OUTCOME_FOUND 2u
#define DRN_ACQ_RESULT_HANDED_OVER (1u << 5)
#define DRN_ACQ_RESULT_PRN(v) (((v) >> 8) & 0x3Fu)
#define DRN_ACQ_RESULT_CHANNEL(v) (((v) >> 16) & 0x7Fu)

// correlators
#define DRN_CORR_BASE DRN_REGION_BASE(DRN_REGION_CORR)
#define DRN_CORR_MEAS_DROP_COUNT 0x01Cu

// tracking
#define DRN_TRK_BASE DRN_REGION_BASE(DRN_REGION_TRK)
#define DRN_TRK_FLL_W0 0x01Cu
#define DRN_TRK_FLL_A0 0x020u
#define DRN_TRK_FLL_W1 0x03Cu
#define DRN_TRK_FLL_A1 0x040u
#define DRN_TRK_FILTER 0x060u
#define DRN_TRK_PL_THRESH 0x064u
#define DRN_TRK_PL_CONFIRM 0x068u
#define DRN_TRK_CL_THRESH 0x06Cu
#define DRN_TRK_CL_LIMIT 0x070u
#define DRN_TRK_MAX_ATTEMPTS 0x07Cu
#define DRN_TRK_HO_MARGIN 0x080u
#define DRN_TRK_HO_SPACING 0x084u
#define DRN_TRK_IF(n) (0x090u + 4u * (n))
#define DRN_TRK_STALE_DUMPS 0x0A0u
#define DRN_TRK_HO_DISCARDED 0x0A4u
#define DRN_TRK_HO_TOO_OLD 0x0A8u
#define DRN_TRK_LOSSES 0x0ACu
#define DRN_TRK_RELEASES 0x0B0u
#define DRN_TRK_SLIPS 0x0B4u
#define DRN_TRK_CHAN_STATUS(c) (0x400u + 4u * (c))

#define DRN_TRK_FILTER_WORD(cn0_k, pl_k, fl_k) ((cn0_k) | ((pl_k) << 4) | ((fl_k) << 8))
#define DRN_TRK_CHAN_GEN(v) ((v) & 0xFFu)
#define DRN_TRK_CHAN_ACTIVE (1u << 8)
#define DRN_TRK_CHAN_CODE_LOCK (1u << 9)
#define DRN_TRK_CHAN_PHASE_LOCK (1u << 10)
#define DRN_TRK_CHAN_SENSE (1u << 11)
#define DRN_TRK_CHAN_CN0(v) (((v) >> 16) & 0xFFu)

// frame sync
#define DRN_FSYNC_BASE DRN_REGION_BASE(DRN_REGION_FSYNC)
#define DRN_FSYNC_SOFT_SHIFT 0x008u
#define DRN_FSYNC_LIMITS 0x00Cu
#define DRN_FSYNC_SYNC_COUNT 0x010u
#define DRN_FSYNC_SLIP_COUNT 0x014u
#define DRN_FSYNC_MISS_LOSS_COUNT 0x018u
#define DRN_FSYNC_FAIL_LOSS_COUNT 0x01Cu
#define DRN_FSYNC_INVALID_COUNT 0x020u
#define DRN_FSYNC_JOB_DROP_COUNT 0x024u
#define DRN_FSYNC_STALE_COUNT 0x028u
#define DRN_FSYNC_CHAN_STATE(c) (0x100u + 4u * (c))

#define DRN_FSYNC_CHAN_STARTED (1u << 0)
#define DRN_FSYNC_CHAN_SYNCED (1u << 1)
#define DRN_FSYNC_CHAN_POLARITY (1u << 2)

// decoder
#define DRN_LDPC_BASE DRN_REGION_BASE(DRN_REGION_LDPC)
#define DRN_LDPC_CTRL 0x008u
#define DRN_LDPC_CONFIG 0x00Cu
#define DRN_LDPC_STATUS 0x010u
#define DRN_LDPC_COMMAND 0x014u
#define DRN_LDPC_JOBS 0x020u
#define DRN_LDPC_DECODED 0x024u
#define DRN_LDPC_CONVERGED 0x028u
#define DRN_LDPC_DROP_FULL 0x02Cu
#define DRN_LDPC_DROP_STALE 0x030u
#define DRN_LDPC_DROP_INVALID 0x034u
#define DRN_LDPC_DROP_FLUSH 0x038u
#define DRN_LDPC_TABLE(e) (0x400u + 4u * (e))

#define DRN_LDPC_CTRL_ENABLE (1u << 0)
#define DRN_LDPC_STATUS_BUSY (1u << 0)
#define DRN_LDPC_COMMAND_FLUSH (1u << 0)
#define DRN_LDPC_COMMAND_CLEAR (1u << 1)
#define DRN_LDPC_STATUS_TABLE_READY (1u << 1)
#define DRN_LDPC_STATUS_TABLE_ERROR (1u << 2)
#define DRN_LDPC_TABLE_WORD(column, coeff) ((column) | ((coeff) << 8))

// messages
#define DRN_MSG_BASE DRN_REGION_BASE(DRN_REGION_MSG)
#define DRN_MSG_TYPE_MASK_LO 0x008u
#define DRN_MSG_TYPE_MASK_HI 0x00Cu
#define DRN_MSG_RELEASE_COUNT 0x010u
#define DRN_MSG_DROP_STALE_COUNT 0x014u
#define DRN_MSG_DROP_NOCONV_COUNT 0x018u
#define DRN_MSG_DROP_CRC_COUNT 0x01Cu
#define DRN_MSG_DROP_SOW_COUNT 0x020u
#define DRN_MSG_DROP_MASKED_COUNT 0x024u
#define DRN_MSG_SOW_JUMP_COUNT 0x028u
