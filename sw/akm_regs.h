/* Akimiski-TMC control registers, as seen on the APB port (byte offsets) */
#ifndef AKM_REGS_H
#define AKM_REGS_H

#include <stdint.h>

/* Block registers */
#define AKM_ID                       0x0000u
#define AKM_STATUS                   0x0004u
#define AKM_REMAP_BASE               0x0010u
#define AKM_FRAME_TABLE_BASE         0x0014u
#define AKM_BITMAP_BASE              0x0018u
#define AKM_FRAME_FIRST              0x001Cu
#define AKM_FRAME_COUNT              0x0020u
#define AKM_INT_STATUS               0x0030u
#define AKM_INT_ENABLE               0x0034u
#define AKM_FAULT_COUNT              0x0040u
#define AKM_FAULT_INFO               0x0044u
#define AKM_FAULT_LINE               0x0048u
#define AKM_FAULT_POP                0x004Cu
#define AKM_FLUSH_LO                 0x0060u
#define AKM_FLUSH_HI                 0x0064u
#define AKM_FLUSH_CMD                0x0068u
#define AKM_FLIP_PAGE                0x0080u
#define AKM_FLIP_CMD                 0x0084u
#define AKM_FLIP_STATUS              0x0088u
#define AKM_TIER_CTRL                0x00A0u
#define AKM_EPOCH_CYCLES             0x00A4u
#define AKM_FREE_WATERMARK           0x00A8u
#define AKM_ALLOC_STATUS             0x00ACu
#define AKM_DROPPED_CANDIDATES       0x00B0u
#define AKM_UNTRACKED                0x00B4u

#define AKM_ID_VALUE                 0x414B4D01u

/* STATUS */
#define AKM_STATUS_INIT_DONE         (1u << 0)
#define AKM_STATUS_HOST_READY_SHIFT  1
#define AKM_STATUS_HOST_READY_MASK   (3u << 1)
#define AKM_STATUS_TRAFFIC_ENABLE    (1u << 3)
#define AKM_STATUS_FLUSH_BUSY        (1u << 4)

/* Region registers */
#define AKM_FRAME_MASK               0x003FFFFFu
#define AKM_FRAME_COUNT_MASK         0x007FFFFFu

/* INT_STATUS and INT_ENABLE */
#define AKM_INT_FAULT                (1u << 0)
#define AKM_INT_FLUSH_DONE           (1u << 1)
#define AKM_INT_FAULT_OVERFLOW       (1u << 2)

/* Fault queue */
#define AKM_FAULT_DEPTH              16u
#define AKM_FAULT_COUNT_MASK         0x1Fu
#define AKM_FAULT_INFO_TYPE(v)       ((v) & 0xFu)
#define AKM_FAULT_INFO_SOURCE(v)     (((v) >> 8) & 0x1Fu)
#define AKM_FAULT_INFO_TENANT(v)     (((v) >> 16) & 0xFu)
#define AKM_FAULT_INFO_VALID         (1u << 31)

enum akm_fault_type {
  AKM_FLT_NONE = 0,
  AKM_FLT_DECERR = 1,
  AKM_FLT_FILL_ERR = 2,
  AKM_FLT_WB_ERR = 3,
  AKM_FLT_WALK_ERR = 4,
  AKM_FLT_BAD_FRAME = 5,
  AKM_FLT_HOST_UNEXPECTED = 6,
  AKM_FLT_COPY_ERR = 7,
  AKM_FLT_HOST_BIAS = 8,
  AKM_FLT_FRAME_ERR = 9,
  AKM_FLT_FLIP_ERR = 10,
  AKM_FLT_CFG_REFUSED = 11
};

/* Fault sources: ingress port p, bank b, host agent, lane b, remap unit,
   migration engine, frame allocator, and control for refused writes */
#define AKM_FSRC_INGRESS(p)          (0u + (p))
#define AKM_FSRC_BANK(b)             (4u + (b))
#define AKM_FSRC_HOST                8u
#define AKM_FSRC_LANE(b)             (9u + (b))
#define AKM_FSRC_REMAP               13u
#define AKM_FSRC_MIG                 14u
#define AKM_FSRC_FRAME               15u
#define AKM_FSRC_CTRL                16u
#define AKM_NUM_FAULT_SOURCES        16u

/* FLUSH_CMD */
#define AKM_FLUSH_CMD_START          (1u << 0)
#define AKM_FLUSH_CMD_INVALIDATE     (1u << 1)

/* Tiering */
#define AKM_FLIP_CMD_START           (1u << 0)
#define AKM_FLIP_CMD_TO_DEVICE       (1u << 1)
#define AKM_FLIP_STATUS_BUSY         (1u << 0)
#define AKM_FLIP_STATUS_DONE         (1u << 1)
#define AKM_TIER_PROMOTE_ENABLE      (1u << 0)
#define AKM_TIER_DEMOTE_ENABLE       (1u << 1)
#define AKM_FLIP_PAGE_MASK           0x03FFFFFFu
#define AKM_EPOCH_CYCLES_MASK        0x00FFFFFFu
#define AKM_EPOCH_CYCLES_RESET       65536u
#define AKM_FREE_WATERMARK_MASK      0x007FFFFFu
#define AKM_FREE_WATERMARK_RESET     16u
#define AKM_ALLOC_FREE_FRAMES(v)     ((v) & 0x007FFFFFu)
#define AKM_ALLOC_REBUILD_DONE       (1u << 31)

/* Per-tenant registers */
#define AKM_NUM_TENANTS              16u
#define AKM_TENANT_BASE              0x1000u
#define AKM_TENANT_STRIDE            0x40u
#define AKM_TENANT(t, reg)           (AKM_TENANT_BASE + (t) * AKM_TENANT_STRIDE + (reg))
#define AKM_TENANT_WAY_MASK          0x00u
#define AKM_TENANT_MSHR_MIN          0x04u
#define AKM_TENANT_MSHR_MAX          0x08u
#define AKM_TENANT_HITS              0x10u
#define AKM_TENANT_MISSES            0x14u
#define AKM_TENANT_PROMOTIONS        0x18u
#define AKM_TENANT_DEMOTIONS         0x1Cu
#define AKM_TENANT_HOT_THRESHOLD     0x20u
#define AKM_TENANT_HOT_QUOTA         0x24u
#define AKM_TENANT_FRAME_QUOTA       0x28u
#define AKM_TENANT_FRAME_MIN         0x2Cu
#define AKM_TENANT_INGRESS_RATE      0x30u
#define AKM_TENANT_INGRESS_DEPTH     0x34u
#define AKM_TENANT_MIG_RATE          0x38u
#define AKM_TENANT_MIG_DEPTH         0x3Cu

#define AKM_WAY_MASK_ALL             0xFFFFu
#define AKM_MSHR_MASK                0xFFu
#define AKM_MSHR_MAX_RESET           128u
#define AKM_HOT_THRESHOLD_MASK       0xFFu
#define AKM_HOT_THRESHOLD_RESET      64u
#define AKM_HOT_QUOTA_MASK           0x7FFFu
#define AKM_HOT_QUOTA_RESET          1024u
#define AKM_FRAME_QUOTA_MASK         0x007FFFFFu
#define AKM_TOKEN_MASK               0xFFFFu

#endif /* AKM_REGS_H */
