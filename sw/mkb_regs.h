#ifndef MKB_REGS_H
#define MKB_REGS_H

/* Byte offsets in the 4 KB APB window. Every register is 32 bits wide and
   word aligned. */

/* identification and control */
#define MKB_ID                    0x000u
#define MKB_CTRL                  0x004u
#define MKB_STATUS                0x008u
#define MKB_IRQ_ENABLE            0x00Cu
#define MKB_STATE                 0x010u
#define MKB_TED_FREQ              0x014u
#define MKB_FOE_STEP_STATUS       0x018u
#define MKB_INGRESS_POWER         0x01Cu
#define MKB_ADAPT_ERROR           0x020u

/* counters, cleared by any write with a byte strobe set */
#define MKB_CNT_SLIP_X            0x040u
#define MKB_CNT_SLIP_Y            0x044u
#define MKB_CNT_PILOT_ERRORS_X    0x048u
#define MKB_CNT_PILOT_ERRORS_Y    0x04Cu
#define MKB_CNT_DROPPED_SF        0x050u
#define MKB_CNT_ABORTS            0x054u
#define MKB_CNT_OVERFLOWS         0x058u
#define MKB_CNT_PREAMBLE_MISSES   0x05Cu
#define MKB_CNT_LOCK_LOSSES       0x060u
#define MKB_CNT_RELOCKS           0x064u
#define MKB_CNT_TIMEOUTS          0x068u
#define MKB_CNT_SINGULAR          0x06Cu
#define MKB_CNT_GUARD_LIMIT       0x070u
#define MKB_CNT_RETURN_LIMIT      0x074u
#define MKB_CNT_EARLY_LOSSES      0x078u

/* monitor results */
#define MKB_MON_EVM               0x080u
#define MKB_MON_SNR               0x084u
#define MKB_MON_NOISE_VAR         0x088u
#define MKB_MON_PHASE_VAR         0x08Cu
#define MKB_MON_OFFSET            0x090u
#define MKB_MON_LLR_SCALE         0x094u
#define MKB_MON_SIGMA_P           0x098u
#define MKB_MON_SIGMA_N           0x09Cu
#define MKB_MON_IMPLIED_L         0x0A0u
#define MKB_MON_IMPLIED_ALPHA     0x0A4u

/* settings */
#define MKB_MODULATION            0x100u
#define MKB_INGRESS_DELAY         0x110u
#define MKB_INGRESS_FRAC          0x114u
#define MKB_INGRESS_LOOP          0x118u
#define MKB_INGRESS_AGC_TARGET    0x11Cu
#define MKB_INGRESS_LOS_THRESHOLD 0x120u
#define MKB_TED_GAIN              0x130u
#define MKB_TED_LOCK_ERROR        0x134u
#define MKB_TED_LOCK_DRIFT        0x138u
#define MKB_TED_LOCK_WINDOW       0x13Cu
#define MKB_ADAPT_MU              0x140u
#define MKB_ADAPT_LEAK            0x144u
#define MKB_ADAPT_BYPASS          0x148u
#define MKB_ADAPT_CMA_RADIUS      0x14Cu
#define MKB_ADAPT_RDE_INNER       0x150u
#define MKB_ADAPT_RDE_MIDDLE      0x154u
#define MKB_ADAPT_RDE_OUTER       0x158u
#define MKB_ADAPT_SINGULAR        0x15Cu
#define MKB_FOE_LEAK              0x160u
#define MKB_FOE_RING_INNER        0x164u
#define MKB_FOE_RING_OUTER        0x168u
#define MKB_FOE_STEP              0x16Cu
#define MKB_CPR_ALPHA             0x180u
#define MKB_CPR_WINDOW            0x184u
#define MKB_CPR_FLOOR             0x188u
#define MKB_CPR_RELATIVE_LEAK     0x18Cu
#define MKB_FRAME_THRESHOLD       0x1A0u
#define MKB_SLIP_ENABLE           0x1B0u
#define MKB_DEMAP_CTRL            0x1C0u
#define MKB_DEMAP_SCALE           0x1C4u
#define MKB_MONITOR_WINDOW        0x1D0u
#define MKB_MONITOR_LIMITS        0x1D4u
#define MKB_ACQ_CTRL              0x200u
#define MKB_ACQ_TIMEOUT_TIMING    0x204u
#define MKB_ACQ_TIMEOUT_CMA       0x208u
#define MKB_ACQ_TIMEOUT_FOE       0x20Cu
#define MKB_ACQ_TIMEOUT_RDE       0x210u
#define MKB_ACQ_TIMEOUT_FRAME     0x214u
#define MKB_ACQ_TIMEOUT_DD        0x218u
#define MKB_ACQ_CMA_BLOCKS        0x220u
#define MKB_ACQ_FOE_BLOCKS        0x224u
#define MKB_ACQ_RDE_BLOCKS        0x228u
#define MKB_ACQ_DD_BLOCKS         0x22Cu
#define MKB_ACQ_PILOT_LIMIT       0x230u
#define MKB_ACQ_PILOT_WINDOW      0x234u
#define MKB_ACQ_GUARD             0x238u
#define MKB_ACQ_RETURNS           0x23Cu

/* capture buffer */
#define MKB_CAPTURE_CTRL          0x300u
#define MKB_CAPTURE_CMD           0x304u
#define MKB_CAPTURE_STATUS        0x308u
#define MKB_CAPTURE_ADDR          0x30Cu
#define MKB_CAPTURE_DATA          0x310u
#define MKB_CAPTURE_SYMBOLS       4096u

/* ID fields */
#define MKB_ID_VERSION(v)         ((v) & 0xFFu)
#define MKB_ID_LANES(v)           (((v) >> 8) & 0xFFu)
#define MKB_ID_NTAPS(v)           (((v) >> 16) & 0xFFu)
#define MKB_ID_GRAD_LANES(v)      (((v) >> 24) & 0xFFu)

/* CTRL */
#define MKB_CTRL_SRST             (1u << 0)
#define MKB_CTRL_HOLD             (1u << 1)
#define MKB_CTRL_COMMIT           (1u << 2)

/* STATUS and IRQ_ENABLE */
#define MKB_ST_OVERFLOW           (1u << 0)
#define MKB_ST_ABORT              (1u << 1)
#define MKB_ST_SLIP_X             (1u << 2)
#define MKB_ST_SLIP_Y             (1u << 3)
#define MKB_ST_PREAMBLE_MISS      (1u << 4)
#define MKB_ST_LOCK_LOST          (1u << 5)
#define MKB_ST_RELOCK             (1u << 6)
#define MKB_ST_SINGULAR           (1u << 7)
#define MKB_ST_ACQ_TIMEOUT        (1u << 8)
#define MKB_ST_CAPTURE_DONE       (1u << 9)
#define MKB_ST_LOS                (1u << 10)
#define MKB_ST_LOCKED             (1u << 11)
#define MKB_ST_MONITOR_UPDATE     (1u << 12)
#define MKB_ST_SF_DROPPED         (1u << 13)
#define MKB_ST_SNR_LOW            (1u << 14)
#define MKB_ST_PHASE_VAR_HIGH     (1u << 15)
#define MKB_ST_GUARD_LIMIT        (1u << 16)
#define MKB_ST_RETURN_LIMIT       (1u << 17)
#define MKB_ST_ALL                0x3FFFFu

/* STATE */
#define MKB_STATE_ACQ(v)          ((v) & 0xFu)
#define MKB_STATE_TED_LOCKED      (1u << 4)
#define MKB_STATE_FRAME_LOCKED    (1u << 5)
#define MKB_STATE_LOS             (1u << 6)
#define MKB_STATE_CPR_PENDING     (1u << 7)
#define MKB_STATE_JOINT_ACTIVE    (1u << 8)
#define MKB_STATE_FLOOR_HOLD      (1u << 9)
#define MKB_STATE_SWAP_DETECTED   (1u << 10)
#define MKB_STATE_SHADOW_PENDING  (1u << 11)
#define MKB_STATE_CAPTURE_ARMED   (1u << 12)
#define MKB_STATE_CAPTURE_FILLING (1u << 13)
#define MKB_STATE_CAPTURE_DONE    (1u << 14)
#define MKB_STATE_COMMIT_PENDING  (1u << 15)

/* acquisition states */
#define MKB_ACQ_LOS               0u
#define MKB_ACQ_TIMING            1u
#define MKB_ACQ_CMA               2u
#define MKB_ACQ_FOE               3u
#define MKB_ACQ_RDE               4u
#define MKB_ACQ_FRAME             5u
#define MKB_ACQ_DD                6u
#define MKB_ACQ_LOCKED            7u

/* setting fields */
#define MKB_MODULATION_QAM16      (1u << 0)
#define MKB_DELAY_XI(v)           ((v) & 0x1Fu)
#define MKB_DELAY_XQ(v)           (((v) & 0x1Fu) << 8)
#define MKB_DELAY_YI(v)           (((v) & 0x1Fu) << 16)
#define MKB_DELAY_YQ(v)           (((v) & 0x1Fu) << 24)
#define MKB_DELAY_MAX             16u
#define MKB_FRAC_XI(v)            ((v) & 0xFFu)
#define MKB_FRAC_XQ(v)            (((v) & 0xFFu) << 8)
#define MKB_FRAC_YI(v)            (((v) & 0xFFu) << 16)
#define MKB_FRAC_YQ(v)            (((v) & 0xFFu) << 24)
#define MKB_INGRESS_DC_LEAK(v)    ((v) & 0xFu)
#define MKB_INGRESS_IQ_STEP(v)    (((v) & 0xFu) << 8)
#define MKB_INGRESS_AGC_STEP(v)   (((v) & 0xFu) << 16)
#define MKB_INGRESS_IQ_STEP_MIN   3u
#define MKB_INGRESS_AGC_STEP_MIN  6u
#define MKB_INGRESS_AGC_TARGET_MIN 36u
#define MKB_LOS_THRESHOLD(v)      ((v) & 0xFFFFu)
#define MKB_LOS_WINDOW_SHIFT(v)   (((v) & 0xFu) << 16)
#define MKB_LOS_SET_WINDOWS(v)    (((v) & 0xFu) << 20)
#define MKB_LOS_CLEAR_WINDOWS(v)  (((v) & 0xFu) << 24)
#define MKB_TED_KP_SHIFT(v)       ((v) & 0xFu)
#define MKB_TED_KI_SHIFT(v)       (((v) & 0x1Fu) << 8)
#define MKB_FOE_RING_LOW(v)       ((v) & 0xFFFFu)
#define MKB_FOE_RING_HIGH(v)      (((v) & 0xFFFFu) << 16)
#define MKB_FOE_STEP_VALUE(v)     ((v) & 0xFFFFFu)
#define MKB_CPR_ALPHA_MIN         0x2000u
#define MKB_CPR_ALPHA_ONE         0x8000u
#define MKB_CPR_WINDOW_L(v)       ((v) & 0x3Fu)
#define MKB_CPR_WINDOW_MAX        32u
#define MKB_CPR_JOINT             (1u << 8)
#define MKB_ADAPT_MU_BLIND(v)     ((v) & 0xFFFFu)
#define MKB_ADAPT_MU_DD(v)        (((v) & 0xFFFFu) << 16)
#define MKB_ADAPT_SINGULAR_THRESHOLD(v) ((v) & 0xFFFFu)
#define MKB_ADAPT_SINGULAR_ENABLE (1u << 16)
#define MKB_FOE_STEP_OVERRIDE     (1u << 31)
#define MKB_DEMAP_OVERRIDE        (1u << 0)
#define MKB_DEMAP_SCALE_X(v)      ((v) & 0xFFFFu)
#define MKB_DEMAP_SCALE_Y(v)      (((v) & 0xFFFFu) << 16)
#define MKB_ACQ_MANUAL            (1u << 0)
#define MKB_ACQ_MANUAL_STATE(s)   (((s) & 0xFu) << 8)
#define MKB_ACQ_GUARD_RESTARTS(v) ((v) & 0xFFu)
#define MKB_ACQ_RETURNS_FRAME(v)  ((v) & 0xFFu)
#define MKB_FRAME_DETECT(v)       ((v) & 0x7Fu)
#define MKB_FRAME_CHECK(v)        (((v) & 0x7Fu) << 8)
#define MKB_FRAME_MISS_LIMIT(v)   (((v) & 0xFu) << 16)
#define MKB_MONITOR_SNR_LOW(v)    ((v) & 0xFFFFu)
#define MKB_MONITOR_PHASE_HIGH(v) (((v) & 0xFFFFu) << 16)
#define MKB_MON_LOW(v)            ((v) & 0xFFFFu)
#define MKB_MON_HIGH(v)           (((v) >> 16) & 0xFFFFu)
#define MKB_MON_L_X(v)            ((v) & 0x3Fu)
#define MKB_MON_L_Y(v)            (((v) >> 16) & 0x3Fu)

/* CAPTURE_CTRL, CAPTURE_CMD and CAPTURE_STATUS */
#define MKB_CAPTURE_ENABLE        (1u << 0)
#define MKB_CAPTURE_SOURCE_CPR    (1u << 4)
#define MKB_CAPTURE_TRIG_SOFTWARE (1u << 8)
#define MKB_CAPTURE_TRIG_SLIP     (1u << 9)
#define MKB_CAPTURE_TRIG_LOCKLOSS (1u << 10)
#define MKB_CAPTURE_CMD_ARM       (1u << 0)
#define MKB_CAPTURE_CMD_TRIGGER   (1u << 1)
#define MKB_CAPTURE_ARMED         (1u << 0)
#define MKB_CAPTURE_FILLING       (1u << 1)
#define MKB_CAPTURE_DONE          (1u << 2)

#endif
