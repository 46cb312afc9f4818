/* Margaretville-FRB register map */

#ifndef MFRB_REGS_H
#define MFRB_REGS_H

#include <stdint.h>

/* Global registers */
#define MFRB_ID                 0x000u
#define MFRB_HWCFG              0x004u
#define MFRB_CONTROL            0x008u
#define MFRB_STATUS             0x00Cu
#define MFRB_EVENT              0x010u
#define MFRB_IRQ_ENABLE         0x014u
#define MFRB_LAG_LIMIT          0x018u
#define MFRB_IN_FIFO_HWM        0x01Cu
#define MFRB_IN_FIFO_LEVEL      0x020u
#define MFRB_RFI_SEED           0x024u
#define MFRB_MM_WEIGHT          0x028u
#define MFRB_MM_STATUS          0x02Cu
#define MFRB_BEAM_SEL           0x030u
#define MFRB_BEAM_EXP_LO        0x034u
#define MFRB_BEAM_EXP_HI        0x038u

#define MFRB_ID_VALUE           0x4D465242u

#define MFRB_CONTROL_ENABLE         (1u << 0)
#define MFRB_CONTROL_SEARCH_RESET   (1u << 1)

#define MFRB_STATUS_SEARCH_RESET_BUSY (1u << 0)
#define MFRB_STATUS_MM_IDLE           (1u << 1)
#define MFRB_STATUS_FIFO_EMPTY        (1u << 2)
#define MFRB_STATUS_BEAM_LOST         (1u << 3)
#define MFRB_STATUS_FRONT_END_IDLE    (1u << 4)
#define MFRB_STATUS_SEARCH_IDLE       (1u << 5)

#define MFRB_BEAM_EXP_HI_STARTED  (1u << 16)
#define MFRB_BEAM_EXP_HI_LOST     (1u << 17)
#define MFRB_BEAM_EXP_HI_HELD     (1u << 18)

/* Event bits of EVENT and IRQ_ENABLE */
#define MFRB_EVT_HDR_ERR            (1u << 0)
#define MFRB_EVT_BEAM_ERR           (1u << 1)
#define MFRB_EVT_LEN_ERR            (1u << 2)
#define MFRB_EVT_DUP                (1u << 3)
#define MFRB_EVT_JUMP               (1u << 4)
#define MFRB_EVT_RESYNC             (1u << 5)
#define MFRB_EVT_GAP                (1u << 6)
#define MFRB_EVT_LAG_FILL           (1u << 7)
#define MFRB_EVT_BEAM_LOST          (1u << 8)
#define MFRB_EVT_RING_OVERRUN       (1u << 9)
#define MFRB_EVT_COMMIT_REFUSED     (1u << 10)
#define MFRB_EVT_MEM_ERR            (1u << 11)
#define MFRB_EVT_RESYNC_DROP        (1u << 12)
#define MFRB_EVT_SEARCH_RESET_DONE  (1u << 13)
#define MFRB_EVT_FLAGGED            (1u << 14)
#define MFRB_EVT_CANDIDATE          (1u << 16)
#define MFRB_EVT_TRIGGER            (1u << 17)
#define MFRB_EVT_CAND_DROP          (1u << 18)
#define MFRB_EVT_TRIG_DROP          (1u << 19)
#define MFRB_EVT_CLUSTER_EVICT      (1u << 20)
#define MFRB_EVT_LATE_DROP          (1u << 21)
#define MFRB_EVT_CUTOUT_DONE        (1u << 22)
#define MFRB_EVT_CUTOUT_REFUSED     (1u << 23)
#define MFRB_EVT_CUTOUT_INCOMPLETE  (1u << 24)
#define MFRB_EVT_CUTOUT_TIMEOUT     (1u << 25)

/* Memory registers, base registers hold address bits 33:12 */
#define MFRB_HIST_BASE          0x040u
#define MFRB_P1_BASE            0x044u
#define MFRB_P2_BASE            0x048u
#define MFRB_FDMT_BASE          0x04Cu
#define MFRB_PLANE_BASE         0x050u
#define MFRB_CUTOUT_BASE        0x054u
#define MFRB_CUTOUT_SLOTS       0x058u
#define MFRB_CUTOUT_SLOT_SIZE   0x05Cu
#define MFRB_CUTOUT_RELEASE     0x060u
#define MFRB_CUTOUT_FILL        0x064u
#define MFRB_PAGE_SHIFT         12u

/* Configuration commits */
#define MFRB_COMMIT_SEQ_LO      0x080u
#define MFRB_COMMIT_SEQ_HI      0x084u
#define MFRB_COMMIT             0x088u
#define MFRB_COMMIT_STATUS      0x08Cu
#define MFRB_BANK_EFF_LO(k)     (0x090u + 8u * (uint32_t)(k))
#define MFRB_BANK_EFF_HI(k)     (0x094u + 8u * (uint32_t)(k))

#define MFRB_COMMIT_STATUS_REFUSED        (1u << 0)
#define MFRB_COMMIT_STATUS_REASON(v)      (((v) >> 1) & 0x3u)
#define MFRB_COMMIT_STATUS_PENDING        (1u << 3)
#define MFRB_COMMIT_STATUS_LAST_BANK(v)   (((v) >> 4) & 0x3u)
#define MFRB_COMMIT_STATUS_VALID_BANKS(v) (((v) >> 8) & 0xFu)

#define MFRB_REASON_NOT_BEYOND_INGEST 1u
#define MFRB_REASON_NOT_BEYOND_SET    2u
#define MFRB_REASON_NO_FREE_BANK      3u

/* Counters, cleared by any write */
#define MFRB_CNT_HDR_ERR            0x100u
#define MFRB_CNT_BEAM_ERR           0x104u
#define MFRB_CNT_LEN_ERR            0x108u
#define MFRB_CNT_DUP                0x10Cu
#define MFRB_CNT_JUMP               0x110u
#define MFRB_CNT_RESYNC             0x114u
#define MFRB_CNT_GAP_SAMPLES        0x118u
#define MFRB_CNT_LAG_SAMPLES        0x11Cu
#define MFRB_CNT_FLAGGED            0x120u
#define MFRB_CNT_BEAM_LOST          0x124u
#define MFRB_CNT_RING_OVERRUN       0x128u
#define MFRB_CNT_COMMIT_REFUSED     0x12Cu
#define MFRB_CNT_MEM_ERR            0x130u
#define MFRB_CNT_RESYNC_DROP        0x134u
#define MFRB_CNT_IN_STALL           0x138u
#define MFRB_CNT_SPECTRA            0x13Cu
#define MFRB_CNT_CANDIDATES         0x140u
#define MFRB_CNT_TRIGGERS           0x144u
#define MFRB_CNT_CAND_DROP_RATE     0x148u
#define MFRB_CNT_CAND_DROP_FULL     0x14Cu
#define MFRB_CNT_TRIG_DROP_RATE     0x150u
#define MFRB_CNT_TRIG_DROP_FULL     0x154u
#define MFRB_CNT_CLUSTER_EVICT      0x158u
#define MFRB_CNT_LATE_DROP          0x15Cu
#define MFRB_CNT_CUTOUT_DONE        0x160u
#define MFRB_CNT_CUTOUT_REFUSED     0x164u
#define MFRB_CNT_CUTOUT_INCOMPLETE  0x168u
#define MFRB_CNT_BLOCKS             0x16Cu
#define MFRB_CNT_CUTOUT_TIMEOUT     0x170u

/* Shadow configuration set */
#define MFRB_SH_RFI_CLIP        0x200u
#define MFRB_SH_RFI_SCALE       0x204u
#define MFRB_SH_NORM_GAIN       0x208u
#define MFRB_SH_PASS_EN         0x20Cu
#define MFRB_SH_TRIAL_THRESH    0x210u
#define MFRB_SH_TRIG_THRESH     0x214u
#define MFRB_SH_CLUS_LINK       0x218u
#define MFRB_SH_CLUS_WINDOW     0x21Cu
#define MFRB_SH_RATE            0x220u
#define MFRB_SH_RATE_WINDOW     0x224u
#define MFRB_SH_INJ_CTRL(p)     (0x240u + 16u * (uint32_t)(p))
#define MFRB_SH_INJ_START_LO(p) (0x244u + 16u * (uint32_t)(p))
#define MFRB_SH_INJ_START_HI(p) (0x248u + 16u * (uint32_t)(p))
#define MFRB_SH_INJ_SHAPE(p)    (0x24Cu + 16u * (uint32_t)(p))
#define MFRB_SH_MASK(w)         (0x400u + 4u * (uint32_t)(w))

#define MFRB_RFI_CLIP_K(v)          ((uint32_t)(v) & 0xFFu)
#define MFRB_RFI_CLIP_MEAN_SHIFT(v) (((uint32_t)(v) & 0xFu) << 8)
#define MFRB_RFI_CLIP_SCALE_SHIFT(v) (((uint32_t)(v) & 0xFu) << 12)
#define MFRB_RFI_CLIP_EN            (1u << 16)
#define MFRB_RFI_AUTOMASK_EN        (1u << 17)
#define MFRB_RFI_ZDM_EN             (1u << 18)

#define MFRB_INJ_ENABLE             (1u << 0)
#define MFRB_INJ_BEAM(b)            (((uint32_t)(b) & 0x1Fu) << 8)
#define MFRB_INJ_TRIAL(u)           ((uint32_t)(u) & 0xFFFu)
#define MFRB_INJ_WIDTH(w)           (((uint32_t)(w) & 0x7Fu) << 12)
#define MFRB_INJ_AMPLITUDE(a)       (((uint32_t)(a) & 0xFFu) << 24)

/* Output record kinds */
#define MFRB_REC_CANDIDATE      0x01u
#define MFRB_REC_TRIGGER        0x02u
#define MFRB_REC_RESYNC         0x03u
#define MFRB_REC_CUTOUT         0x04u

/* Cut-out completion status */
#define MFRB_CUTOUT_COMPLETE    0u
#define MFRB_CUTOUT_INCOMPLETE  1u
#define MFRB_CUTOUT_TIMED_OUT   2u

/* Input packet header */
#define MFRB_HDR_MAGIC          0xFB5Cu
#define MFRB_HDR_VERSION        0x01u
#define MFRB_UFLAG_BAD          (1u << 0)

#endif
