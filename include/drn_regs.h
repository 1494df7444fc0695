#ifndef DRN_REGS_H
#define DRN_REGS_H

/* register offsets from the block base; every register is 32 bits */

/* regions */
#define DRN_REGION_SIZE 0x1000u
#define DRN_REGION_HOST 0x0u
#define DRN_REGION_TIME 0x1u
#define DRN_REGION_FE0 0x2u
#define DRN_REGION_FE1 0x3u
#define DRN_REGION_FE2 0x4u
#define DRN_REGION_SNAP 0x5u
#define DRN_REGION_ACQ 0x6u
#define DRN_REGION_CORR 0x7u
#define DRN_REGION_TRK 0x8u
#define DRN_REGION_FSYNC 0x9u
#define DRN_REGION_LDPC 0xAu
#define DRN_REGION_MSG 0xBu
#define DRN_NUM_REGIONS 12u

#define DRN_REGION_BASE(region) ((region) * DRN_REGION_SIZE)

/* common to every region */
#define DRN_ID 0x000u
#define DRN_VERSION 0x004u
#define DRN_ID_VALUE(region) (0xD7A00000u | (region))
#define DRN_VERSION_VALUE 0x00010000u
/* acquisition and tracking maps, revised */
#define DRN_ACQ_VERSION_VALUE 0x00010002u
#define DRN_TRK_VERSION_VALUE 0x00010002u
#define DRN_REGION_VERSION(region) \
  ((region) == DRN_REGION_ACQ   ? DRN_ACQ_VERSION_VALUE \
   : (region) == DRN_REGION_TRK ? DRN_TRK_VERSION_VALUE \
                                : DRN_VERSION_VALUE)

/* interrupt sources, bit numbers in DRN_HOST_IRQ_* */
#define DRN_IRQ_ACQ_DONE 0u
#define DRN_IRQ_ACQ_HANDOVER 1u
#define DRN_IRQ_CMD_DONE 2u
#define DRN_IRQ_START_FAIL 3u
#define DRN_IRQ_LOCK_LOST 4u
#define DRN_IRQ_CHAN_RELEASED 5u
#define DRN_IRQ_SLIP 6u
#define DRN_IRQ_FRAME_SYNC 7u
#define DRN_IRQ_LDPC_DROP 8u
#define DRN_IRQ_MSG_DROP 9u
#define DRN_IRQ_MSG_RING 10u
#define DRN_IRQ_MEAS_RING 11u
#define DRN_IRQ_MSG_HALT 12u
#define DRN_IRQ_MEAS_HALT 13u
#define DRN_IRQ_EVENT 14u
#define DRN_IRQ_PPS 15u
#define DRN_IRQ_FE_BLANK_CAP 16u
#define DRN_IRQ_FE_SAT 17u
#define DRN_NUM_IRQ 18u

/* host region (drn_host) */
#define DRN_HOST_BASE DRN_REGION_BASE(DRN_REGION_HOST)
#define DRN_HOST_HW_CONFIG 0x008u
#define DRN_HOST_BUS_TIMEOUTS 0x00Cu
#define DRN_HOST_IRQ_RAW 0x010u
#define DRN_HOST_IRQ_ENABLE 0x014u
#define DRN_HOST_IRQ_STATUS 0x018u
#define DRN_HOST_CMD 0x020u
#define DRN_HOST_CMD_STATUS 0x024u
#define DRN_HOST_STG_SELECT 0x030u
#define DRN_HOST_STG_TAPS 0x034u
#define DRN_HOST_STG_INIT 0x038u
#define DRN_HOST_STG_OUT 0x03Cu
#define DRN_HOST_STG_LENGTH 0x040u
#define DRN_HOST_STG_CARRIER 0x044u
#define DRN_HOST_STG_CODE 0x048u
#define DRN_HOST_STG_FRACTION 0x04Cu
#define DRN_HOST_STG_START_LO 0x050u
#define DRN_HOST_STG_START_HI 0x054u

#define DRN_HOST_HW_CONFIG_CHANNELS(v) ((v) & 0xFFu)
#define DRN_HOST_HW_CONFIG_INPUTS(v) (((v) >> 8) & 0xFFu)
#define DRN_HOST_HW_CONFIG_ENGINES(v) (((v) >> 16) & 0xFFFFu)

#define DRN_CMD_START 1u
#define DRN_CMD_STOP 2u
#define DRN_CMD_UPDATE 3u
#define DRN_HOST_CMD_WORD(op, channel) ((op) | ((channel) << 8))

#define DRN_HOST_CMD_STATUS_BUSY (1u << 0)
#define DRN_HOST_CMD_STATUS_DONE (1u << 1)
#define DRN_HOST_CMD_STATUS_CODE(v) (((v) >> 4) & 0x7u)
#define DRN_HOST_CMD_STATUS_CHANNEL(v) (((v) >> 8) & 0x7Fu)
#define DRN_CMD_OK 0u
#define DRN_CMD_NOT_RUNNING 1u
#define DRN_CMD_START_LATE 2u
#define DRN_CMD_STALE 3u
#define DRN_CMD_BAD_CHANNEL 4u

#define DRN_HOST_STG_SELECT_WORD(input, prn, spacing) \
  ((input) | ((prn) << 8) | ((spacing) << 16))
#define DRN_HOST_STG_PAIR(low, high) ((low) | ((high) << 16))

/* ring blocks */
#define DRN_HOST_MSG_RING 0x100u
#define DRN_HOST_MEAS_RING 0x200u
#define DRN_RING_CTRL 0x00u
#define DRN_RING_STATUS 0x04u
#define DRN_RING_BASE_LO 0x08u
#define DRN_RING_BASE_HI 0x0Cu
#define DRN_RING_SIZE 0x10u
#define DRN_RING_WMARK 0x14u
#define DRN_RING_ISSUE 0x18u
#define DRN_RING_WRITE 0x1Cu
#define DRN_RING_READ 0x20u
#define DRN_RING_OFFERED 0x24u
#define DRN_RING_PUBLISHED 0x28u
#define DRN_RING_DROPPED 0x2Cu
#define DRN_RING_DROP_FULL 0x30u
#define DRN_RING_DROP_OFF 0x34u
#define DRN_RING_DROP_FIFO 0x38u
#define DRN_RING_DROP_BUS 0x3Cu
#define DRN_RING_DROP_OVERRUN 0x40u

#define DRN_RING_CTRL_ENABLE (1u << 0)
#define DRN_RING_CTRL_RESET (1u << 1)
#define DRN_RING_CTRL_RESUME (1u << 2)

#define DRN_RING_STATUS_RUNNING (1u << 0)
#define DRN_RING_STATUS_HALTED (1u << 1)
#define DRN_RING_STATUS_IDLE (1u << 2)
#define DRN_RING_STATUS_RESET_PENDING (1u << 3)
#define DRN_RING_STATUS_DRAINING (1u << 4)
#define DRN_RING_STATUS_FULL (1u << 5)
#define DRN_RING_STATUS_OUTSTANDING(v) (((v) >> 8) & 0x7u)
#define DRN_RING_STATUS_QUEUED(v) (((v) >> 12) & 0x7u)

#define DRN_RING_INDEX_MASK 0xFFFFu
#define DRN_RING_MAX_LOG2 15u
#define DRN_MSG_ENTRY_BYTES 128u
#define DRN_MEAS_ENTRY_BYTES 64u
#define DRN_MSG_MARKER 0xB2B0u
#define DRN_MEAS_MARKER 0xB2B1u

/* tracking region (drn_trk) */
#define DRN_TRK_BASE DRN_REGION_BASE(DRN_REGION_TRK)
/* a gain register is a set base plus one of the gain offsets */
#define DRN_TRK_GAIN0 0x010u
#define DRN_TRK_GAIN1 0x030u
#define DRN_TRK_PLL_P 0x000u
#define DRN_TRK_PLL_W 0x004u
#define DRN_TRK_PLL_A 0x008u
#define DRN_TRK_FLL_W 0x00Cu
#define DRN_TRK_FLL_A 0x010u
#define DRN_TRK_DLL_GAIN 0x050u
#define DRN_TRK_DLL_GAIN1 0x054u
#define DRN_TRK_WEAK_CN0 0x058u
#define DRN_TRK_PL_HOLD 0x05Cu
#define DRN_TRK_FILTER 0x060u
#define DRN_TRK_PL_THRESH 0x064u
#define DRN_TRK_PL_CONFIRM 0x068u
#define DRN_TRK_CL_THRESH 0x06Cu
#define DRN_TRK_CL_LIMIT 0x070u
#define DRN_TRK_FL_THRESH 0x074u
#define DRN_TRK_FL_CONFIRM 0x078u
#define DRN_TRK_MAX_ATTEMPTS 0x07Cu
#define DRN_TRK_HO_MARGIN 0x080u
#define DRN_TRK_HO_SPACING 0x084u
#define DRN_TRK_CODE_NOMINAL 0x088u
#define DRN_TRK_PULL_LIMIT 0x08Cu
#define DRN_TRK_IF(input) (0x090u + 4u * (input))
#define DRN_TRK_STALE_DUMPS 0x0A0u
#define DRN_TRK_HO_DISCARDED 0x0A4u
#define DRN_TRK_HO_TOO_OLD 0x0A8u
#define DRN_TRK_LOSSES 0x0ACu
#define DRN_TRK_RELEASES 0x0B0u
#define DRN_TRK_SLIPS 0x0B4u
#define DRN_TRK_CHAN_STATUS(channel) (0x400u + 4u * (channel))

#define DRN_TRK_GAIN_WORD(mantissa, shift) ((mantissa) | ((shift) << 16))

#define DRN_TRK_STATUS_GEN(v) ((v) & 0xFFu)
#define DRN_TRK_STATUS_ACTIVE (1u << 8)
#define DRN_TRK_STATUS_CODE_LOCK (1u << 9)
#define DRN_TRK_STATUS_PHASE_LOCK (1u << 10)
#define DRN_TRK_STATUS_SENSE (1u << 11)
#define DRN_TRK_STATUS_ATTEMPTS(v) (((v) >> 12) & 0xFu)
#define DRN_TRK_STATUS_CN0(v) (((v) >> 16) & 0xFFu)
#define DRN_TRK_STATUS_RESEARCH (1u << 24)
#define DRN_TRK_STATUS_LOSS (1u << 25)
#define DRN_TRK_STATUS_OUTCOME(v) (((v) >> 26) & 0x3u)
#define DRN_TRK_STATUS_OUTCOME_FOUND 0u
#define DRN_TRK_STATUS_OUTCOME_NOT_FOUND 1u
#define DRN_TRK_STATUS_OUTCOME_REJECTED 2u
#define DRN_TRK_STATUS_OUTCOME_ABORTED 3u
#define DRN_TRK_STATUS_RELEASED (1u << 28)
#define DRN_TRK_STATUS_OUTSTANDING (1u << 29)
#define DRN_TRK_FLL_W0 0x01Cu
#define DRN_TRK_FLL_A0 0x020u
#define DRN_TRK_FLL_W1 0x03Cu
#define DRN_TRK_FLL_A1 0x040u

#define DRN_TRK_FILTER_WORD(cn0_k, pl_k, fl_k) ((cn0_k) | ((pl_k) << 4) | ((fl_k) << 8))
#define DRN_TRK_CHAN_GEN(v) ((v) & 0xFFu)
#define DRN_TRK_CHAN_ACTIVE (1u << 8)
#define DRN_TRK_CHAN_CODE_LOCK (1u << 9)
#define DRN_TRK_CHAN_PHASE_LOCK (1u << 10)
#define DRN_TRK_CHAN_SENSE (1u << 11)
#define DRN_TRK_CHAN_CN0(v) (((v) >> 16) & 0xFFu)

/* front-end regions (drn_fe), one per input */
#define DRN_FE_BASE(input) DRN_REGION_BASE(DRN_REGION_FE0 + (input))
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
#define DRN_FE_SNAP_MAG 0x038u
#define DRN_FE_SNAP_THRESH 0x03Cu
#define DRN_FE_STAT_SEQ 0x040u
#define DRN_FE_STAT_MAG 0x044u
#define DRN_FE_STAT_POW 0x048u
#define DRN_FE_STAT_SAT 0x04Cu
#define DRN_FE_STAT_BLANK 0x050u
#define DRN_FE_CLEAN_CTRL 0x060u
#define DRN_FE_BLANK_THRESH 0x064u
#define DRN_FE_BLANK_SHIFT 0x068u
#define DRN_FE_BLANK_WINDOW 0x06Cu
#define DRN_FE_BLANK_CAP 0x070u
#define DRN_FE_BLANK_SETTLE 0x074u
#define DRN_FE_BLANK_EST 0x078u
#define DRN_FE_BLANK_CAPS 0x07Cu
#define DRN_FE_NOTCH_CFG 0x080u
#define DRN_FE_NOTCH0_ZI 0x088u
#define DRN_FE_NOTCH0_ZQ 0x08Cu
#define DRN_FE_NOTCH1_ZI 0x090u
#define DRN_FE_NOTCH1_ZQ 0x094u
#define DRN_FE_BLANK_RESUME 0x098u
#define DRN_FE_BLANK_CLIP 0x09Cu
#define DRN_FE_HIST_I(code) (0x100u + 4u * (code))
#define DRN_FE_HIST_Q(code) (0x140u + 4u * (code))

#define DRN_FE_CTRL_DC_EN (1u << 0)
#define DRN_FE_CTRL_WORD(dc_en, dc_shift, req_shift) \
  ((dc_en) | ((dc_shift) << 4) | ((req_shift) << 8))
#define DRN_FE_CLEAN_EN (1u << 0)
#define DRN_FE_BLANK_EN (1u << 1)
#define DRN_FE_NOTCH_EN(notch) (1u << (2 + (notch)))
#define DRN_FE_BLANK_SHIFT_WORD(est, slow) ((est) | ((slow) << 8))
#define DRN_FE_BLANK_WINDOW_WORD(pre, post) ((pre) | ((post) << 8))
#define DRN_FE_NOTCH_CFG_WORD(pole, step) ((pole) | ((step) << 8))
#define DRN_FE_BLANK_RESUME_RESET 64u
#define DRN_FE_BLANK_CLIP_RESET 12u

#define DRN_FE_NOTCH_ZI(k) (0x088u + 8u * (k))
#define DRN_FE_NOTCH_ZQ(k) (0x08Cu + 8u * (k))

/* snapshot region (drn_snap) */
#define DRN_SNAP_BASE DRN_REGION_BASE(DRN_REGION_SNAP)
#define DRN_SNAP_CTRL 0x008u
#define DRN_SNAP_MAX_AGE 0x00Cu
#define DRN_SNAP_STATUS 0x010u
#define DRN_SNAP_START_LO 0x014u
#define DRN_SNAP_START_HI 0x018u
#define DRN_SNAP_NCO 0x01Cu
#define DRN_SNAP_LENGTH 0x020u
#define DRN_SNAP_AGE 0x024u
#define DRN_SNAP_PRN_LO 0x028u
#define DRN_SNAP_PRN_HI 0x02Cu
#define DRN_SNAP_CAPTURES 0x030u
#define DRN_SNAP_REUSES 0x034u
#define DRN_SNAP_ABORTS 0x038u

#define DRN_SNAP_CTRL_INVALIDATE (1u << 0)
#define DRN_SNAP_STATUS_VALID (1u << 0)
#define DRN_SNAP_STATUS_CAPTURE_BUSY (1u << 1)
#define DRN_SNAP_STATUS_REPLAY_BUSY (1u << 2)
#define DRN_SNAP_STATUS_INPUT(v) (((v) >> 4) & 0x3u)
#define DRN_SNAP_STATUS_NONCOH(v) (((v) >> 8) & 0xFu)

/* time base region (drn_time) */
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

/* acquisition region (drn_acq) */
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
#define DRN_ACQ_REQ_INIT 0x024u
#define DRN_ACQ_REQ_OUT 0x028u
#define DRN_ACQ_REQ_LENGTH 0x02Cu
#define DRN_ACQ_SCALE 0x040u
#define DRN_ACQ_DRIFT 0x044u
#define DRN_ACQ_VERIFY 0x048u
#define DRN_ACQ_EDGE 0x04Cu
#define DRN_ACQ_MAX_AGE 0x050u
#define DRN_ACQ_RESEARCH 0x054u
#define DRN_ACQ_RESEARCH_THRESH 0x058u
#define DRN_ACQ_CYCLES 0x060u
#define DRN_ACQ_SEARCHES 0x064u
#define DRN_ACQ_DROPS 0x068u
#define DRN_ACQ_RESULT_AGE 0x0A0u
#define DRN_ACQ_RESULT_FINE 0x0A4u

#define DRN_ACQ_CMD_SUBMIT (1u << 0)
#define DRN_ACQ_CMD_ABORT (1u << 1)
#define DRN_ACQ_CMD_FLUSH (1u << 2)
#define DRN_ACQ_STATUS_BUSY (1u << 0)
#define DRN_ACQ_STATUS_FULL (1u << 1)
#define DRN_ACQ_STATUS_QUEUED(v) (((v) >> 16) & 0xFu)
#define DRN_ACQ_REQ_RANGE_WORD(start, passes) ((start) | ((passes) << 16))
#define DRN_ACQ_REQ_THRESH_WORD(alpha, beta) ((alpha) | ((beta) << 16))
#define DRN_ACQ_REQ_CTRL_WORD(input, prn, n) ((input) | ((prn) << 8) | ((n) << 16))
#define DRN_ACQ_REQ_FULL (1u << 20)
#define DRN_ACQ_REQ_VERIFY (1u << 21)
#define DRN_ACQ_REQ_FRESH (1u << 22)
#define DRN_ACQ_REQ_HANDOVER (1u << 23)
#define DRN_ACQ_REQ_CHANNEL(c) ((c) << 24)
#define DRN_ACQ_SCALE_WORD(partial, power) ((partial) | ((power) << 8))
#define DRN_ACQ_VERIFY_WORD(alpha, edge_alpha) ((alpha) | ((edge_alpha) << 16))
#define DRN_ACQ_RESEARCH_THRESH_WORD(alpha, beta) ((alpha) | ((beta) << 16))
#define DRN_ACQ_DROPS_DUPLICATE(v) ((v) & 0xFFFFu)
#define DRN_ACQ_DROPS_STALE(v) (((v) >> 16) & 0xFFFFu)
#define DRN_ACQ_OUTCOME(v) ((v) & 0x7u)
#define DRN_ACQ_OUTCOME_NOT_FOUND 1u
#define DRN_ACQ_OUTCOME_FOUND 2u
#define DRN_ACQ_OUTCOME_VERIFIED 3u
#define DRN_ACQ_OUTCOME_REJECTED 4u
#define DRN_ACQ_OUTCOME_STALE 5u
#define DRN_ACQ_OUTCOME_ABORTED 6u
#define DRN_ACQ_RESULT_HANDED_OVER (1u << 5)
#define DRN_ACQ_RESULT_RESEARCH (1u << 6)
#define DRN_ACQ_RESULT_REUSED (1u << 7)
#define DRN_ACQ_RESULT_PRN(v) (((v) >> 8) & 0x3Fu)
#define DRN_ACQ_RESULT_CHANNEL(v) (((v) >> 16) & 0x7Fu)

/* correlator region (drn_corr) */
#define DRN_CORR_BASE DRN_REGION_BASE(DRN_REGION_CORR)
#define DRN_CORR_CONFIG 0x008u
#define DRN_CORR_DISCARD_COUNT 0x010u
#define DRN_CORR_LATE_COUNT 0x014u
#define DRN_CORR_DUMP_DROP_COUNT 0x018u
#define DRN_CORR_MEAS_DROP_COUNT 0x01Cu
#define DRN_CORR_CHAN_STATUS(c) (0x100u + 8u * (c))
#define DRN_CORR_CHAN_EPOCH(c) (0x104u + 8u * (c))

#define DRN_CORR_CONFIG_CHANNELS(v) ((v) & 0xFFu)
#define DRN_CORR_CONFIG_ENGINES(v) (((v) >> 8) & 0xFu)
#define DRN_CORR_CONFIG_INPUTS(v) (((v) >> 12) & 0x3u)
#define DRN_CORR_CHAN_SLOT_STATE(v) ((v) & 0x3u)
#define DRN_CORR_SLOT_IDLE 0u
#define DRN_CORR_SLOT_ARMED 1u
#define DRN_CORR_SLOT_RUNNING 2u
#define DRN_CORR_CHAN_GEN(v) (((v) >> 8) & 0xFFu)
#define DRN_CORR_CHAN_MBOX_BUSY (1u << 16)

/* frame sync region (drn_fsync) */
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
#define DRN_FSYNC_CHAN_EXCLUDED (1u << 3)
#define DRN_FSYNC_CHAN_CANDIDATES(v) (((v) >> 4) & 0x7u)
#define DRN_FSYNC_CHAN_MISSED(v) (((v) >> 8) & 0xFu)
#define DRN_FSYNC_CHAN_FAILED(v) (((v) >> 12) & 0xFu)
#define DRN_FSYNC_CHAN_POSITION(v) (((v) >> 16) & 0x3FFu)
#define DRN_FSYNC_LIMITS_WORD(miss, fail) ((miss) | ((fail) << 8))

/* decoder region (drn_ldpc) */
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
#define DRN_LDPC_LAST_CYCLES 0x03Cu
#define DRN_LDPC_LAST_RESULT 0x040u

#define DRN_LDPC_CTRL_ENABLE (1u << 0)
#define DRN_LDPC_STATUS_BUSY (1u << 0)
#define DRN_LDPC_COMMAND_FLUSH (1u << 0)
#define DRN_LDPC_COMMAND_CLEAR (1u << 1)
#define DRN_LDPC_STATUS_TABLE_READY (1u << 1)
#define DRN_LDPC_STATUS_TABLE_ERROR (1u << 2)
#define DRN_LDPC_TABLE_WORD(column, coeff) ((column) | ((coeff) << 8))
#define DRN_LDPC_CONFIG_WORD(limit, offset) ((limit) | ((offset) << 8))
#define DRN_LDPC_STATUS_CHECKING (1u << 3)
#define DRN_LDPC_STATUS_FRAME_PENDING (1u << 4)
#define DRN_LDPC_STATUS_QUEUE_COUNT(v) (((v) >> 16) & 0xFFu)
#define DRN_LDPC_LAST_RESULT_ITERATIONS(v) ((v) & 0x3Fu)
#define DRN_LDPC_LAST_RESULT_CONVERGED (1u << 8)
#define DRN_LDPC_TABLE_ENTRY(column, coeff) ((column) | ((coeff) << 8))

/* message region (drn_msg) */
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

#endif
