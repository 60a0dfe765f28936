/* Machala-MC register map: byte offsets, field shifts and masks, reset values */
#ifndef MCH_REGS_H
#define MCH_REGS_H

/* Build limits. Registers of hosts or subchannels that a build lacks are
 * unmapped and answer with a slave error. */
#define MCH_MAX_HOSTS 16u
#define MCH_MAX_SUBCH 4u
#define MCH_POOL_EXTENTS 64u
#define MCH_INIT_ENTRIES 32u
#define MCH_NUM_CHIPS 10u
#define MCH_RECORD_DEPTH 32u

/* Identification */
#define MCH_ID 0x0000u
#define MCH_ID_RESET 0x4D430001u

/* Control */
#define MCH_CTRL 0x0004u
#define MCH_CTRL_RESET 0x00000000u
#define MCH_CTRL_INIT_START_SHIFT 0u
#define MCH_CTRL_INIT_START_MASK 0x00000001u
#define MCH_CTRL_REFRESH_EN_SHIFT 1u
#define MCH_CTRL_REFRESH_EN_MASK 0x00000002u
#define MCH_CTRL_REFRESH_SAME_BANK_SHIFT 2u
#define MCH_CTRL_REFRESH_SAME_BANK_MASK 0x00000004u

/* Status, read only */
#define MCH_STATUS 0x0008u
#define MCH_STATUS_INIT_DONE_SHIFT 0u
#define MCH_STATUS_INIT_DONE_MASK 0x0000000Fu
#define MCH_STATUS_IDLE_SHIFT 8u
#define MCH_STATUS_IDLE_MASK 0x00000100u
#define MCH_STATUS_PHY_ERROR_SHIFT 12u
#define MCH_STATUS_PHY_ERROR_MASK 0x0000F000u
#define MCH_STATUS_SUBCH_FAILED_SHIFT 16u
#define MCH_STATUS_SUBCH_FAILED_MASK 0x000F0000u
#define MCH_STATUS_SCRUB_BUSY_SHIFT 20u
#define MCH_STATUS_SCRUB_BUSY_MASK 0x00F00000u

/* Interrupt, IRQ_STATUS is write-one-to-clear. The same bits enable each
 * source in IRQ_ENABLE. */
#define MCH_IRQ_STATUS 0x000Cu
#define MCH_IRQ_STATUS_RESET 0x00000000u
#define MCH_IRQ_ENABLE 0x0010u
#define MCH_IRQ_ENABLE_RESET 0x00000000u
#define MCH_IRQ_ENABLE_MASK 0x0000003Fu
#define MCH_IRQ_PHY_ERROR_SHIFT 0u
#define MCH_IRQ_PHY_ERROR_MASK 0x00000001u
#define MCH_IRQ_RECORD_SHIFT 1u
#define MCH_IRQ_RECORD_MASK 0x00000002u
#define MCH_IRQ_CHIP_FAILED_SHIFT 2u
#define MCH_IRQ_CHIP_FAILED_MASK 0x00000004u
#define MCH_IRQ_SUBCH_FAILED_SHIFT 3u
#define MCH_IRQ_SUBCH_FAILED_MASK 0x00000008u
#define MCH_IRQ_ROW_HAMMER_SHIFT 4u
#define MCH_IRQ_ROW_HAMMER_MASK 0x00000010u
#define MCH_IRQ_REFRESH_LOST_SHIFT 5u
#define MCH_IRQ_REFRESH_LOST_MASK 0x00000020u

/* Init table length, 0 to 32 entries */
#define MCH_INIT_LENGTH 0x0014u
#define MCH_INIT_LENGTH_RESET 0x00000000u
#define MCH_INIT_LENGTH_SHIFT 0u
#define MCH_INIT_LENGTH_MASK 0x0000003Fu

/* Replay window in cycles */
#define MCH_REPLAY_WINDOW 0x0018u
#define MCH_REPLAY_WINDOW_RESET 0x00000010u
#define MCH_REPLAY_WINDOW_SHIFT 0u
#define MCH_REPLAY_WINDOW_MASK 0x000000FFu

/* Refresh debt limit, 1 to 8. A write of 0 or above 8 reads back as written
 * and acts as 8. */
#define MCH_REFRESH_DEBT_LIMIT 0x001Cu
#define MCH_REFRESH_DEBT_LIMIT_RESET 0x00000008u
#define MCH_REFRESH_DEBT_LIMIT_SHIFT 0u
#define MCH_REFRESH_DEBT_LIMIT_MASK 0x0000000Fu

/* Write drain watermarks in write entries */
#define MCH_WRITE_WATERMARK 0x0020u
#define MCH_WRITE_WATERMARK_RESET 0x00000818u
#define MCH_WRITE_WATERMARK_HIGH_SHIFT 0u
#define MCH_WRITE_WATERMARK_HIGH_MASK 0x0000003Fu
#define MCH_WRITE_WATERMARK_LOW_SHIFT 8u
#define MCH_WRITE_WATERMARK_LOW_MASK 0x00003F00u

/* Age limits in cycles */
#define MCH_SCHED_AGE_CAP 0x0024u
#define MCH_SCHED_AGE_CAP_RESET 0x000000A0u
#define MCH_SCHED_AGE_CAP_MASK 0x0000FFFFu
#define MCH_ARB_AGE_LIMIT 0x0028u
#define MCH_ARB_AGE_LIMIT_RESET 0x00000400u
#define MCH_ARB_AGE_LIMIT_MASK 0x0000FFFFu

/* Refresh debt per subchannel, read only */
#define MCH_REFRESH_DEBT 0x002Cu
#define MCH_REFRESH_DEBT_SHIFT(s) (4u * (s))
#define MCH_REFRESH_DEBT_MASK(s) (0xFu << MCH_REFRESH_DEBT_SHIFT(s))

/* Refresh ticks lost at full debt per subchannel, saturating, read only */
#define MCH_REFRESH_LOST 0x0030u
#define MCH_REFRESH_LOST_RESET 0x00000000u
#define MCH_REFRESH_LOST_SHIFT(s) (8u * (s))
#define MCH_REFRESH_LOST_MASK(s) (0xFFu << MCH_REFRESH_LOST_SHIFT(s))

/* Failed chip per subchannel */
#define MCH_FAILED_CHIP(s) (0x0040u + 4u * (s))
#define MCH_FAILED_CHIP_RESET 0x00000000u
#define MCH_FAILED_CHIP_CHIP_SHIFT 0u
#define MCH_FAILED_CHIP_CHIP_MASK 0x0000000Fu
#define MCH_FAILED_CHIP_VALID_SHIFT 4u
#define MCH_FAILED_CHIP_VALID_MASK 0x00000010u

/* Error record queue, read only except RECORD_POP. RECORD_INFO reads 0 when
 * the queue is empty. */
#define MCH_RECORD_STATUS 0x0060u
#define MCH_RECORD_STATUS_RESET 0x00000000u
#define MCH_RECORD_STATUS_COUNT_SHIFT 0u
#define MCH_RECORD_STATUS_COUNT_MASK 0x0000003Fu
#define MCH_RECORD_STATUS_LOST_SHIFT 16u
#define MCH_RECORD_STATUS_LOST_MASK 0xFFFF0000u

#define MCH_RECORD_INFO 0x0064u
#define MCH_RECORD_INFO_KIND_SHIFT 0u
#define MCH_RECORD_INFO_KIND_MASK 0x00000007u
#define MCH_RECORD_INFO_SOURCE_SHIFT 4u
#define MCH_RECORD_INFO_SOURCE_MASK 0x00000030u
#define MCH_RECORD_INFO_SUBCH_SHIFT 8u
#define MCH_RECORD_INFO_SUBCH_MASK 0x00000300u
#define MCH_RECORD_INFO_CHIP_SHIFT 12u
#define MCH_RECORD_INFO_CHIP_MASK 0x0000F000u
#define MCH_RECORD_INFO_HOST_SHIFT 16u
#define MCH_RECORD_INFO_HOST_MASK 0x000F0000u
#define MCH_RECORD_INFO_CODEWORD_SHIFT 24u
#define MCH_RECORD_INFO_CODEWORD_MASK 0x07000000u
#define MCH_RECORD_INFO_VALID_SHIFT 31u
#define MCH_RECORD_INFO_VALID_MASK 0x80000000u

#define MCH_RECORD_KIND_CORRECTED 0u
#define MCH_RECORD_KIND_UNCORRECTABLE 1u
#define MCH_RECORD_KIND_ROW_HAMMER 2u
#define MCH_RECORD_KIND_REPLAY_FAILURE 3u
#define MCH_RECORD_KIND_PHY_DATA 4u
#define MCH_RECORD_SOURCE_HOST_READ 0u
#define MCH_RECORD_SOURCE_MERGE 1u
#define MCH_RECORD_SOURCE_SCRUB 2u
#define MCH_RECORD_SOURCE_COMMAND 3u

/* DRAM address of the oldest record */
#define MCH_RECORD_ADDR 0x0068u
#define MCH_RECORD_ADDR_COL_SHIFT 0u
#define MCH_RECORD_ADDR_COL_MASK 0x0000007Fu
#define MCH_RECORD_ADDR_ROW_SHIFT 7u
#define MCH_RECORD_ADDR_ROW_MASK 0x007FFF80u
#define MCH_RECORD_ADDR_BANK_SHIFT 23u
#define MCH_RECORD_ADDR_BANK_MASK 0x01800000u
#define MCH_RECORD_ADDR_BG_SHIFT 25u
#define MCH_RECORD_ADDR_BG_MASK 0x0E000000u

#define MCH_RECORD_SYNDROME 0x006Cu
#define MCH_RECORD_SYNDROME_S0_SHIFT 0u
#define MCH_RECORD_SYNDROME_S0_MASK 0x000000FFu
#define MCH_RECORD_SYNDROME_S1_SHIFT 8u
#define MCH_RECORD_SYNDROME_S1_MASK 0x0000FF00u

/* Write 1 to bit 0 to remove the oldest record, reads 0 */
#define MCH_RECORD_POP 0x0070u
#define MCH_RECORD_POP_MASK 0x00000001u

/* Events dropped at a full event FIFO per subchannel, saturating, read only */
#define MCH_EVENT_OVERFLOW 0x0074u
#define MCH_EVENT_OVERFLOW_RESET 0x00000000u
#define MCH_EVENT_OVERFLOW_SHIFT(s) (8u * (s))
#define MCH_EVENT_OVERFLOW_MASK(s) (0xFFu << MCH_EVENT_OVERFLOW_SHIFT(s))

/* Corrected errors of one chip that mark it failed, 0 turns marking off */
#define MCH_ERROR_THRESHOLD 0x0078u
#define MCH_ERROR_THRESHOLD_RESET 0x00000010u
#define MCH_ERROR_THRESHOLD_MASK 0x0000FFFFu

/* Line address of the oldest record, bits 31:0 in RECORD_LINE_LO and bits
 * 33:32 in bits 1:0 of RECORD_LINE_HI. Both read 0 when the queue is empty. */
#define MCH_RECORD_LINE_LO 0x007Cu
#define MCH_RECORD_LINE_LO_MASK 0xFFFFFFFFu
#define MCH_RECORD_LINE_HI 0x00A0u
#define MCH_RECORD_LINE_HI_MASK 0x00000003u

/* Patrol scrub. Before writing a register that needs an idle controller,
 * clear ENABLE and wait until STATUS.SCRUB_BUSY reads zero. */
#define MCH_SCRUB_CTRL 0x0080u
#define MCH_SCRUB_CTRL_RESET 0x00000000u
#define MCH_SCRUB_CTRL_ENABLE_SHIFT 0u
#define MCH_SCRUB_CTRL_ENABLE_MASK 0x00000001u

/* Cycles from one scrub of a subchannel to its next, 0 acts as 1 */
#define MCH_SCRUB_PERIOD 0x0084u
#define MCH_SCRUB_PERIOD_RESET 0x00000080u
#define MCH_SCRUB_PERIOD_MASK 0x00FFFFFFu

/* Rows of the walk, FIRST must not exceed LAST */
#define MCH_SCRUB_ROWS 0x0088u
#define MCH_SCRUB_ROWS_RESET 0xFFFF0000u
#define MCH_SCRUB_ROWS_FIRST_SHIFT 0u
#define MCH_SCRUB_ROWS_FIRST_MASK 0x0000FFFFu
#define MCH_SCRUB_ROWS_LAST_SHIFT 16u
#define MCH_SCRUB_ROWS_LAST_MASK 0xFFFF0000u

/* Completed scrubs per subchannel, wrapping, read only */
#define MCH_SCRUB_COUNT(s) (0x0090u + 4u * (s))
#define MCH_SCRUB_COUNT_RESET 0x00000000u

/* Row hammer and refresh management. Change only while idle or with
 * RH_CTRL.ENABLE clear. */
#define MCH_RH_CTRL 0x00D0u
#define MCH_RH_CTRL_RESET 0x00000000u
#define MCH_RH_CTRL_ENABLE_SHIFT 0u
#define MCH_RH_CTRL_ENABLE_MASK 0x00000001u
#define MCH_RH_CTRL_RFM_ALL_BANK_SHIFT 1u
#define MCH_RH_CTRL_RFM_ALL_BANK_MASK 0x00000002u

/* Activations that make a row hot, 0 acts as 1 */
#define MCH_RH_LIMIT 0x00D4u
#define MCH_RH_LIMIT_RESET 0x00000200u
#define MCH_RH_LIMIT_MASK 0x0000FFFFu

/* Refresh ticks between clears of the row-hammer tables, 0 never clears */
#define MCH_RH_CLEAR_PERIOD 0x00D8u
#define MCH_RH_CLEAR_PERIOD_RESET 0x00002000u
#define MCH_RH_CLEAR_PERIOD_MASK 0x0000FFFFu

/* RAA thresholds, INITIAL at least 1 and MAX at least INITIAL */
#define MCH_RAA_THRESHOLDS 0x00DCu
#define MCH_RAA_THRESHOLDS_RESET 0x00600020u
#define MCH_RAA_THRESHOLDS_INITIAL_SHIFT 0u
#define MCH_RAA_THRESHOLDS_INITIAL_MASK 0x000003FFu
#define MCH_RAA_THRESHOLDS_MAX_SHIFT 16u
#define MCH_RAA_THRESHOLDS_MAX_MASK 0x03FF0000u

/* RAA lowering by each REF */
#define MCH_RAA_REF_DECREMENT 0x00E0u
#define MCH_RAA_REF_DECREMENT_RESET 0x00000010u
#define MCH_RAA_REF_DECREMENT_MASK 0x000003FFu

/* Rows made hot per subchannel, saturating, read only */
#define MCH_RH_EVENTS 0x00E4u
#define MCH_RH_EVENTS_RESET 0x00000000u
#define MCH_RH_EVENTS_SHIFT(s) (8u * (s))
#define MCH_RH_EVENTS_MASK(s) (0xFFu << MCH_RH_EVENTS_SHIFT(s))
/* Alerts in a row with no command retiring after which a subchannel fails,
 * 0 acts as 1 */
#define MCH_REPLAY_RETRY_LIMIT 0x00C0u
#define MCH_REPLAY_RETRY_LIMIT_RESET 0x00000004u
#define MCH_REPLAY_RETRY_LIMIT_MASK 0x0000000Fu

/* Command parity alerts per subchannel, saturating, read only */
#define MCH_ALERT_COUNT 0x00C4u
#define MCH_ALERT_COUNT_RESET 0x00000000u
#define MCH_ALERT_COUNT_SHIFT(s) (8u * (s))
#define MCH_ALERT_COUNT_MASK(s) (0xFFu << MCH_ALERT_COUNT_SHIFT(s))

/* Read margin, kept so that firmware that writes it still runs. It reads
 * back as written and has no effect, since a RD retires only once its burst
 * is whole. */
#define MCH_READ_MARGIN 0x00C8u
#define MCH_READ_MARGIN_RESET 0x00000004u
#define MCH_READ_MARGIN_MASK 0x000000FFu

/* Corrected errors per subchannel and chip, saturating. A write of any value
 * clears the count. */
#define MCH_CHIP_ERRORS(s, c) (0x0400u + 64u * (s) + 4u * (c))
#define MCH_CHIP_ERRORS_RESET 0x00000000u
#define MCH_CHIP_ERRORS_MASK 0x0000FFFFu

/* DRAM timing in nCK, bits 9:0 except T_REFI in bits 15:0 */
#define MCH_TIMING(i) (0x0100u + 4u * (i))
#define MCH_TIMING_MASK 0x000003FFu
#define MCH_T_CL MCH_TIMING(0)
#define MCH_T_CL_RESET 26u
#define MCH_T_CWL MCH_TIMING(1)
#define MCH_T_CWL_RESET 24u
#define MCH_T_RCD MCH_TIMING(2)
#define MCH_T_RCD_RESET 26u
#define MCH_T_RP MCH_TIMING(3)
#define MCH_T_RP_RESET 26u
#define MCH_T_RAS MCH_TIMING(4)
#define MCH_T_RAS_RESET 52u
#define MCH_T_RC MCH_TIMING(5)
#define MCH_T_RC_RESET 78u
#define MCH_T_RRD_S MCH_TIMING(6)
#define MCH_T_RRD_S_RESET 8u
#define MCH_T_RRD_L MCH_TIMING(7)
#define MCH_T_RRD_L_RESET 8u
#define MCH_T_FAW MCH_TIMING(8)
#define MCH_T_FAW_RESET 32u
#define MCH_T_CCD_S MCH_TIMING(9)
#define MCH_T_CCD_S_RESET 8u
#define MCH_T_CCD_L MCH_TIMING(10)
#define MCH_T_CCD_L_RESET 8u
#define MCH_T_CCD_L_WR MCH_TIMING(11)
#define MCH_T_CCD_L_WR_RESET 32u
#define MCH_T_WTR_S MCH_TIMING(12)
#define MCH_T_WTR_S_RESET 4u
#define MCH_T_WTR_L MCH_TIMING(13)
#define MCH_T_WTR_L_RESET 16u
#define MCH_T_RTW MCH_TIMING(14)
#define MCH_T_RTW_RESET 12u
#define MCH_T_RTP MCH_TIMING(15)
#define MCH_T_RTP_RESET 12u
#define MCH_T_WR MCH_TIMING(16)
#define MCH_T_WR_RESET 48u
#define MCH_T_MRD MCH_TIMING(17)
#define MCH_T_MRD_RESET 23u
#define MCH_T_MRW MCH_TIMING(18)
#define MCH_T_MRW_RESET 8u
#define MCH_T_RFC MCH_TIMING(19)
#define MCH_T_RFC_RESET 472u
#define MCH_T_RFCSB MCH_TIMING(20)
#define MCH_T_RFCSB_RESET 208u
#define MCH_T_REFSBRD MCH_TIMING(21)
#define MCH_T_REFSBRD_RESET 48u
#define MCH_T_REFI MCH_TIMING(22)
#define MCH_T_REFI_RESET 6240u
#define MCH_T_REFI_MASK 0x0000FFFFu

/* Address map. MAP_SEL[i] holds fields 4i to 4i + 3, field 4i + j in bits
 * 8j + 5:8j. A select of 34 or more reads as zero. The reset values depend
 * on the channel count, and those without a suffix are the two-channel ones. */
#define MCH_MAP_SEL(i) (0x0200u + 4u * (i))
#define MCH_MAP_SEL_REGS 8u
#define MCH_MAP_SEL_FIELD_SHIFT(j) (8u * (j))
#define MCH_MAP_SEL_FIELD_MASK(j) (0x3Fu << MCH_MAP_SEL_FIELD_SHIFT(j))
#define MCH_MAP_FIELD_CHANNEL 0u
#define MCH_MAP_FIELD_SUBCH 1u
#define MCH_MAP_FIELD_BG(b) (2u + (b))
#define MCH_MAP_FIELD_BANK(b) (5u + (b))
#define MCH_MAP_FIELD_ROW(b) (7u + (b))
#define MCH_MAP_FIELD_COL(b) (23u + (b))
#define MCH_MAP_SEL0_RESET 0x03020100u
#define MCH_MAP_SEL1_RESET 0x0E0D0C04u
#define MCH_MAP_SEL2_RESET 0x1211100Fu
#define MCH_MAP_SEL3_RESET 0x16151413u
#define MCH_MAP_SEL4_RESET 0x1A191817u
#define MCH_MAP_SEL5_RESET 0x051D1C1Bu
#define MCH_MAP_SEL6_RESET 0x09080706u
#define MCH_MAP_SEL7_RESET 0x00000B0Au
#define MCH_MAP_SEL0_RESET_ONE_CHANNEL 0x0201003Fu
#define MCH_MAP_SEL1_RESET_ONE_CHANNEL 0x0D0C0B03u
#define MCH_MAP_SEL2_RESET_ONE_CHANNEL 0x11100F0Eu
#define MCH_MAP_SEL3_RESET_ONE_CHANNEL 0x15141312u
#define MCH_MAP_SEL4_RESET_ONE_CHANNEL 0x19181716u
#define MCH_MAP_SEL5_RESET_ONE_CHANNEL 0x041C1B1Au
#define MCH_MAP_SEL6_RESET_ONE_CHANNEL 0x08070605u
#define MCH_MAP_SEL7_RESET_ONE_CHANNEL 0x00000A09u

/* Per host */
#define MCH_HOST_QUANTUM(h) (0x0300u + 4u * (h))
#define MCH_HOST_QUANTUM_RESET 0x00000004u
#define MCH_HOST_QUANTUM_MASK 0x000000FFu

/* Entries per subchannel that a host may hold, per kind. A field written 0
 * or 1 stores and reads back 2, the smallest cap for which the arbiter's age
 * bound holds. */
#define MCH_HOST_CAP(h) (0x0340u + 4u * (h))
#define MCH_HOST_CAP_RESET 0x00000808u
#define MCH_HOST_CAP_READ_SHIFT 0u
#define MCH_HOST_CAP_READ_MASK 0x0000003Fu
#define MCH_HOST_CAP_WRITE_SHIFT 8u
#define MCH_HOST_CAP_WRITE_MASK 0x00003F00u

#define MCH_HOST_CREDITS(h) (0x0380u + 4u * (h))
#define MCH_HOST_CREDITS_RESET(num_hosts) (32u / (num_hosts))
#define MCH_HOST_CREDITS_MASK 0x0000003Fu

/* Requests accepted on either port and not yet granted or rejected, read only */
#define MCH_HOST_PENDING(h) (0x03C0u + 4u * (h))
#define MCH_HOST_PENDING_MASK 0x0000007Fu

/* Pool extents, granules of 2^22 lines */
#define MCH_POOL_EXTENT(e) (0x0800u + 4u * (e))
#define MCH_POOL_EXTENT_RESET 0x00000000u
#define MCH_POOL_EXTENT_BASE_SHIFT 0u
#define MCH_POOL_EXTENT_BASE_MASK 0x00000FFFu
#define MCH_POOL_EXTENT_LIMIT_SHIFT 12u
#define MCH_POOL_EXTENT_LIMIT_MASK 0x00FFF000u
#define MCH_POOL_EXTENT_HOST_SHIFT 24u
#define MCH_POOL_EXTENT_HOST_MASK 0x0F000000u
#define MCH_POOL_EXTENT_READ_ONLY_SHIFT 30u
#define MCH_POOL_EXTENT_READ_ONLY_MASK 0x40000000u
#define MCH_POOL_EXTENT_VALID_SHIFT 31u
#define MCH_POOL_EXTENT_VALID_MASK 0x80000000u

/* Init command table */
#define MCH_INIT_CMD(i) (0x1000u + 8u * (i))
#define MCH_INIT_CMD_RESET 0x00000000u
#define MCH_INIT_CMD_CMD_SHIFT 0u
#define MCH_INIT_CMD_CMD_MASK 0x0000000Fu
#define MCH_INIT_CMD_BG_SHIFT 4u
#define MCH_INIT_CMD_BG_MASK 0x00000070u
#define MCH_INIT_CMD_BANK_SHIFT 8u
#define MCH_INIT_CMD_BANK_MASK 0x00000300u
#define MCH_INIT_CMD_MR_ADDR_SHIFT 16u
#define MCH_INIT_CMD_MR_ADDR_MASK 0x00FF0000u
#define MCH_INIT_CMD_MR_OP_SHIFT 24u
#define MCH_INIT_CMD_MR_OP_MASK 0xFF000000u

#define MCH_INIT_WAIT(i) (0x1004u + 8u * (i))
#define MCH_INIT_WAIT_RESET 0x00000000u
#define MCH_INIT_WAIT_MASK 0x0000FFFFu

/* Init table command codes */
#define MCH_CMD_NOP 0u
#define MCH_CMD_ACT 1u
#define MCH_CMD_RD 2u
#define MCH_CMD_WR 3u
#define MCH_CMD_PRE 4u
#define MCH_CMD_PREAB 5u
#define MCH_CMD_PRESB 6u
#define MCH_CMD_REFAB 7u
#define MCH_CMD_REFSB 8u
#define MCH_CMD_RFMAB 9u
#define MCH_CMD_RFMSB 10u
#define MCH_CMD_MRW 11u

#endif /* MCH_REGS_H */
