/* Teesdale-MIMO registers */

#ifndef TDM_REGS_H
#define TDM_REGS_H

#include <stdint.h>

/* Register addresses */
#define TDM_ID               0x000u
#define TDM_STATUS           0x004u
#define TDM_CONTROL          0x008u
#define TDM_INJECT           0x00Cu
#define TDM_IRQ_STATUS       0x010u
#define TDM_IRQ_ENABLE       0x014u
#define TDM_WATCHDOG         0x020u
#define TDM_RE_INTERVAL      0x024u
#define TDM_WATERMARK        0x028u
#define TDM_TIGHT_SHIFT      0x02Cu
#define TDM_LLR_CLIP         0x030u
#define TDM_DESC0            0x040u
#define TDM_DESC1            0x044u
#define TDM_DESC2            0x048u
#define TDM_DESC3            0x04Cu
#define TDM_PUSH             0x050u
#define TDM_PUSH_RESULT      0x054u
#define TDM_REC0             0x060u
#define TDM_REC1             0x064u
#define TDM_REC2             0x068u
#define TDM_REC3             0x06Cu
#define TDM_REC4             0x070u
#define TDM_REC_POP          0x074u
#define TDM_LOG_STATUS       0x080u
#define TDM_LOG0             0x084u
#define TDM_LOG1             0x088u
#define TDM_LOG_POP          0x08Cu
#define TDM_EVENT_COUNT(k)   (0x0C0u + 4u * (unsigned)(k))
#define TDM_PERF_CYCLES      0x100u
#define TDM_PERF_RES_OUT     0x104u
#define TDM_PERF_QR_BUSY     0x108u
#define TDM_PERF_QR_PRBS     0x10Cu
#define TDM_PERF_LLL_BUSY    0x110u
#define TDM_PERF_LLL_PRBS    0x114u
#define TDM_PERF_CLEAR       0x118u

/* Reset values */
#define TDM_ID_VALUE                 0x54444D01u
#define TDM_WATCHDOG_RESET           8u
#define TDM_RE_INTERVAL_RESET        1953u
#define TDM_WATERMARK_RESET          192u
#define TDM_TIGHT_SHIFT_RESET        1u
#define TDM_LLR_CLIP_RESET           127u

/* Field access */
#define TDM_FIELD_GET(value, shift, width) (((value) >> (shift)) & ((1u << (width)) - 1u))
#define TDM_FIELD_SET(value, shift, width) (((uint32_t)(value) & ((1u << (width)) - 1u)) << (shift))

/* STATUS */
#define TDM_STATUS_IDLE_SHIFT        0
#define TDM_STATUS_IDLE_WIDTH        1
#define TDM_STATUS_QUEUED_SHIFT      4
#define TDM_STATUS_QUEUED_WIDTH      5
#define TDM_STATUS_RUNNING_SHIFT     12
#define TDM_STATUS_RUNNING_WIDTH     5
#define TDM_STATUS_RECORDS_SHIFT     20
#define TDM_STATUS_RECORDS_WIDTH     5

/* CONTROL */
#define TDM_CONTROL_ABORT            (1u << 0)
#define TDM_CONTROL_FLUSH            (1u << 1)

/* INJECT */
#define TDM_INJECT_CHANNEL_BUFFER    (1u << 0)
#define TDM_INJECT_RE_BUFFER         (1u << 1)
#define TDM_INJECT_STATE_BUFFER      (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE */
#define TDM_IRQ_RECORD               (1u << 0)
#define TDM_IRQ_REJECT               (1u << 1)
#define TDM_IRQ_EVENT                (1u << 2)
#define TDM_IRQ_IDLE                 (1u << 3)

/* DESC0 */
#define TDM_DESC0_TAG_SHIFT          0
#define TDM_DESC0_TAG_WIDTH          8
#define TDM_DESC0_LAYERS_SHIFT       8
#define TDM_DESC0_LAYERS_WIDTH       4
#define TDM_DESC0_M_SHIFT            12
#define TDM_DESC0_M_WIDTH            4
#define TDM_DESC0_DELTA_SHIFT        16
#define TDM_DESC0_DELTA_WIDTH        7
#define TDM_DESC0_ADAPTIVE_EN        (1u << 24)
#define TDM_DESC0_LLL_EN             (1u << 25)
#define TDM_DESC0_RESERVED           0xFC800000u

/* DESC1 */
#define TDM_DESC1_FIRST_PRB_SHIFT    0
#define TDM_DESC1_FIRST_PRB_WIDTH    9
#define TDM_DESC1_PRB_COUNT_SHIFT    16
#define TDM_DESC1_PRB_COUNT_WIDTH    9
#define TDM_DESC1_RESERVED           0xFE00FE00u

/* DESC2, modulation of layer l in bits 2l+1:2l */
#define TDM_DESC2_MOD_SHIFT(l)       (2 * (l))
#define TDM_DESC2_MOD_WIDTH          2
#define TDM_DESC2_C_SHIFT            16
#define TDM_DESC2_C_WIDTH            8
#define TDM_DESC2_SWAP_CAP_SHIFT     24
#define TDM_DESC2_SWAP_CAP_WIDTH     8

/* DESC3 */
#define TDM_DESC3_LLR_SCALE_SHIFT    0
#define TDM_DESC3_LLR_SCALE_WIDTH    8
#define TDM_DESC3_RESERVED           0xFFFFFF00u

/* Modulation codes */
#define TDM_MOD_QPSK                 0u
#define TDM_MOD_16QAM                1u
#define TDM_MOD_64QAM                2u
#define TDM_MOD_256QAM               3u

/* Descriptor limits */
#define TDM_FIRST_PRB_MAX            272u
#define TDM_PRB_COUNT_MAX            273u
#define TDM_LAYERS_MAX               8u
#define TDM_DELTA_MIN                50u
#define TDM_DELTA_MAX                99u
#define TDM_M_MAX                    8u
#define TDM_JOBS_MAX                 16u

/* PUSH_RESULT */
#define TDM_PUSH_RESULT_REASON_SHIFT 0
#define TDM_PUSH_RESULT_REASON_WIDTH 4
#define TDM_PUSH_RESULT_SEQ_SHIFT    4
#define TDM_PUSH_RESULT_SEQ_WIDTH    4
#define TDM_PUSH_RESULT_TAG_SHIFT    8
#define TDM_PUSH_RESULT_TAG_WIDTH    8
#define TDM_PUSH_RESULT_COUNT_SHIFT  16
#define TDM_PUSH_RESULT_COUNT_WIDTH  8

/* Rejection codes */
#define TDM_REJ_NONE                 0u
#define TDM_REJ_QUEUE_FULL           1u
#define TDM_REJ_RING_FULL            2u
#define TDM_REJ_FIRST_PRB            3u
#define TDM_REJ_PRB_COUNT            4u
#define TDM_REJ_PRB_RANGE            5u
#define TDM_REJ_LAYERS               6u
#define TDM_REJ_DELTA                7u
#define TDM_REJ_M                    8u
#define TDM_REJ_RESERVED             9u
#define TDM_REJ_SEQ_BUSY             10u
#define TDM_REJ_DUP_TAG              11u

/* Completion record */
#define TDM_REC0_TAG_SHIFT           0
#define TDM_REC0_TAG_WIDTH           8
#define TDM_REC0_STATUS_SHIFT        8
#define TDM_REC0_STATUS_WIDTH        2
#define TDM_REC0_VALID               (1u << 31)
#define TDM_REC1_RE_COUNT_SHIFT      0
#define TDM_REC1_RE_COUNT_WIDTH      16
#define TDM_REC1_ERASED_COUNT_SHIFT  16
#define TDM_REC1_ERASED_COUNT_WIDTH  16
#define TDM_REC2_CLIP_COUNT_SHIFT    0
#define TDM_REC2_CLIP_COUNT_WIDTH    24
#define TDM_REC3_CAPPED_SHIFT        0
#define TDM_REC3_RECOMPUTED_SHIFT    16
#define TDM_REC4_RANK_DEF_SHIFT      0
#define TDM_REC4_ERASED_SHIFT        16
#define TDM_REC_PRBS_WIDTH           9

/* Completion status */
#define TDM_STATUS_OK                0u
#define TDM_STATUS_FLAGGED           1u
#define TDM_STATUS_ABORTED           2u

/* LOG_STATUS */
#define TDM_LOG_STATUS_COUNT_SHIFT   0
#define TDM_LOG_STATUS_COUNT_WIDTH   5
#define TDM_LOG_STATUS_OVERFLOW      (1u << 8)

/* Error-log entry */
#define TDM_LOG0_EVENTS_SHIFT        0
#define TDM_LOG0_EVENTS_WIDTH        14
#define TDM_LOG0_SOURCE_SHIFT        16
#define TDM_LOG0_SOURCE_WIDTH        3
#define TDM_LOG0_REASON_SHIFT        20
#define TDM_LOG0_REASON_WIDTH        4
#define TDM_LOG0_VALID               (1u << 31)
#define TDM_LOG1_PRB_SHIFT           0
#define TDM_LOG1_PRB_WIDTH           9
#define TDM_LOG1_TAG_SHIFT           16
#define TDM_LOG1_TAG_WIDTH           8

/* Event classes, bit numbers in LOG0 and indices of EVENT_COUNT */
#define TDM_EV_FRAMING_CH            0
#define TDM_EV_FRAMING_RE            1
#define TDM_EV_PARITY_CH             2
#define TDM_EV_PARITY_RE             3
#define TDM_EV_PARITY_STATE          4
#define TDM_EV_RANK_DEF              5
#define TDM_EV_LLL_CAP               6
#define TDM_EV_LLL_OVERFLOW          7
#define TDM_EV_WATCHDOG              8
#define TDM_EV_TIGHTENED             9
#define TDM_EV_PRB_ERASED            10
#define TDM_EV_DESC_REJECT           11
#define TDM_EV_ABORT                 12
#define TDM_EV_RING_LOST             13
#define TDM_EV_CLASSES               14

/* Error-log sources */
#define TDM_SRC_CTL                  0u
#define TDM_SRC_INGEST               1u
#define TDM_SRC_QR                   2u
#define TDM_SRC_LLL                  3u
#define TDM_SRC_STATE_BUF            4u
#define TDM_SRC_SEARCH               5u
#define TDM_SRC_LLR                  6u
#define TDM_SRC_OUT                  7u

#endif
