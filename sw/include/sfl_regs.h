#ifndef SFL_REGS_H
#define SFL_REGS_H

#include <stdint.h>

/* OFFSETS */
#define SFL_ID_OFFSET               0x000u
#define SFL_PARAMS_OFFSET           0x004u
#define SFL_STATUS_OFFSET           0x008u
#define SFL_COMMIT_OFFSET           0x00Cu
#define SFL_POLICY_OFFSET           0x010u
#define SFL_PART_GROUP_OFFSET       0x014u
#define SFL_PRED_RESET_VALUE_OFFSET 0x018u
#define SFL_SAMPLER_INTERVAL_OFFSET 0x01Cu
#define SFL_SCRUB_INTERVAL_OFFSET   0x020u
#define SFL_SAMPLER_KEY_OFFSET      0x024u
#define SFL_WAY_STATUS_OFFSET       0x028u
#define SFL_MAINT_CMD_OFFSET        0x030u
#define SFL_MAINT_ADDR_LO_OFFSET    0x034u
#define SFL_MAINT_ADDR_HI_OFFSET    0x038u
#define SFL_MAINT_ARG_OFFSET        0x03Cu
#define SFL_MAINT_STATUS_OFFSET     0x040u
#define SFL_ERR_STATUS_OFFSET       0x050u
#define SFL_IRQ_ENABLE_OFFSET       0x054u
#define SFL_ERR_INFO_OFFSET         0x058u
#define SFL_ERR_ADDR_LO_OFFSET      0x05Cu
#define SFL_ERR_ADDR_HI_OFFSET      0x060u
#define SFL_ERR_SET_OFFSET          0x064u
#define SFL_ERR_ID_OFFSET           0x068u
#define SFL_CE_TAG_COUNT_OFFSET     0x070u
#define SFL_CE_DATA_COUNT_OFFSET    0x074u
#define SFL_SAMPLER_DROPS_OFFSET    0x078u

#define SFL_PARTITIONS              16u
#define SFL_WAYS                    16u
#define SFL_WAY_MASK_OFFSET(p)      (0x100u + 4u * (uint32_t)(p))
#define SFL_QUOTA_OFFSET(p)         (0x140u + 4u * (uint32_t)(p))
#define SFL_OCCUPANCY_OFFSET(p)     (0x200u + 4u * (uint32_t)(p))
#define SFL_MISS_COUNT_OFFSET(p)    (0x240u + 4u * (uint32_t)(p))
#define SFL_DUEL_SEL_OFFSET(p)      (0x280u + 4u * (uint32_t)(p))

/* RESET VALUES */
#define SFL_ID_RESET                0x5F1C0100u
#define SFL_PARAMS_RESET_2048       0x0640100Bu
#define SFL_PARAMS_RESET_256        0x06401008u
#define SFL_POLICY_RESET            0x000000F4u
#define SFL_PART_GROUP_RESET        0xE4E4E4E4u
#define SFL_PRED_RESET_VALUE_RESET  0x00000040u
#define SFL_IRQ_ENABLE_RESET        0x00003FF4u
#define SFL_WAY_MASK_RESET          0x0000FFFFu
#define SFL_QUOTA_RESET             0xFFFF0000u
#define SFL_DUEL_SEL_RESET          0x00000200u

/* ID */
#define SFL_ID_MINOR_SHIFT          0u
#define SFL_ID_MINOR_MASK           0x000000FFu
#define SFL_ID_MAJOR_SHIFT          8u
#define SFL_ID_MAJOR_MASK           0x0000FF00u
#define SFL_ID_BLOCK_SHIFT          16u
#define SFL_ID_BLOCK_MASK           0xFFFF0000u
#define SFL_ID_BLOCK_VALUE          0x5F1Cu

/* PARAMS */
#define SFL_PARAMS_SET_BITS_SHIFT   0u
#define SFL_PARAMS_SET_BITS_MASK    0x000000FFu
#define SFL_PARAMS_WAYS_SHIFT       8u
#define SFL_PARAMS_WAYS_MASK        0x0000FF00u
#define SFL_PARAMS_MSHRS_SHIFT      16u
#define SFL_PARAMS_MSHRS_MASK       0x00FF0000u
#define SFL_PARAMS_AXI_ID_W_SHIFT   24u
#define SFL_PARAMS_AXI_ID_W_MASK    0x0F000000u

/* STATUS */
#define SFL_STATUS_INIT_DONE        (1u << 0)
#define SFL_STATUS_COMMIT_PENDING   (1u << 1)
#define SFL_STATUS_SRRIP_FORCE      (1u << 2) /* write 1 to clear */

/* COMMIT */
#define SFL_COMMIT_GO               (1u << 0)

/* POLICY */
#define SFL_POLICY_MODE_SHIFT            0u
#define SFL_POLICY_MODE_MASK             0x00000003u
#define SFL_POLICY_BYPASS_ENABLE         (1u << 2)
#define SFL_POLICY_STASH_PARTITION_SHIFT 4u
#define SFL_POLICY_STASH_PARTITION_MASK  0x000000F0u
#define SFL_POLICY_STASH_OVERRIDE        (1u << 8)

#define SFL_POLICY_MODE_DUELING     0u
#define SFL_POLICY_MODE_SRRIP       1u
#define SFL_POLICY_MODE_LEARNED     2u

/* PART_GROUP */
#define SFL_PART_GROUP_SHIFT(p)     (2u * (uint32_t)(p))
#define SFL_PART_GROUP_MASK(p)      (0x3u << SFL_PART_GROUP_SHIFT(p))

/* PRED_RESET_VALUE */
#define SFL_PRED_RESET_VALUE_MASK   0x0000007Fu

/* SAMPLER_KEY */
#define SFL_SAMPLER_KEY_MASK        0x0000001Fu /* S - 6 bits used */

/* WAY_STATUS */
#define SFL_WAY_STATUS_DISABLED_SHIFT      0u
#define SFL_WAY_STATUS_DISABLED_MASK       0x0000FFFFu
#define SFL_WAY_STATUS_DISABLING_WAY_SHIFT 16u
#define SFL_WAY_STATUS_DISABLING_WAY_MASK  0x000F0000u
#define SFL_WAY_STATUS_DISABLING           (1u << 20)

/* MAINT_CMD */
#define SFL_MAINT_CMD_OPCODE_MASK   0x0000000Fu

#define SFL_MAINT_CLEAN_ADDR          0x1u
#define SFL_MAINT_INVAL_ADDR          0x2u
#define SFL_MAINT_CLEAN_INVAL_ADDR    0x3u
#define SFL_MAINT_CLEAN_SETWAY        0x4u
#define SFL_MAINT_INVAL_SETWAY        0x5u
#define SFL_MAINT_CLEAN_INVAL_SETWAY  0x6u
#define SFL_MAINT_CLEAN_ALL           0x7u
#define SFL_MAINT_INVAL_ALL           0x8u
#define SFL_MAINT_CLEAN_INVAL_ALL     0x9u
#define SFL_MAINT_WAY_DISABLE         0xAu
#define SFL_MAINT_WAY_ENABLE          0xBu
#define SFL_MAINT_PRED_FLUSH          0xCu
#define SFL_MAINT_SAMPLER_ROTATE      0xDu

/* MAINT_ADDR */
#define SFL_MAINT_ADDR_HI_MASK      0x000003FFu

/* MAINT_ARG */
#define SFL_MAINT_ARG_SET_SHIFT     0u
#define SFL_MAINT_ARG_SET_MASK      0x000007FFu
#define SFL_MAINT_ARG_WAY_SHIFT     16u
#define SFL_MAINT_ARG_WAY_MASK      0x000F0000u
#define SFL_MAINT_ARG_GROUP_SHIFT   24u
#define SFL_MAINT_ARG_GROUP_MASK    0x03000000u

/* MAINT_STATUS */
#define SFL_MAINT_STATUS_CACHE_BUSY (1u << 0)
#define SFL_MAINT_STATUS_CACHE_DONE (1u << 1) /* write 1 to clear */
#define SFL_MAINT_STATUS_PRED_BUSY  (1u << 2)
#define SFL_MAINT_STATUS_PRED_DONE  (1u << 3) /* write 1 to clear */
#define SFL_MAINT_STATUS_REFUSED    (1u << 4) /* write 1 to clear */
#define SFL_MAINT_STATUS_WB_ERROR   (1u << 5) /* write 1 to clear */

/* ERROR TYPES */
#define SFL_ERR_TAG_CE              1u
#define SFL_ERR_TAG_UE              2u
#define SFL_ERR_DATA_CE             3u
#define SFL_ERR_DATA_UE             4u
#define SFL_ERR_AXI_RD_ERR          5u
#define SFL_ERR_AXI_WR_ERR          6u
#define SFL_ERR_AXI_STRAY           7u
#define SFL_ERR_PRED_ECC            8u
#define SFL_ERR_MESH_OPCODE         9u
#define SFL_ERR_MESH_REQ_CREDIT     10u
#define SFL_ERR_MESH_WDATA_ORPHAN   11u
#define SFL_ERR_MESH_WDATA_ID       12u
#define SFL_ERR_MESH_RSP_CREDIT     13u

/* ERR_STATUS and IRQ_ENABLE */
#define SFL_ERR_BIT(type)           (1u << (uint32_t)(type))
#define SFL_ERR_STATUS_MASK         0x00003FFEu

/* ERR_INFO */
#define SFL_ERR_INFO_VALID          (1u << 0) /* write 1 to clear the record */
#define SFL_ERR_INFO_OVERFLOW       (1u << 1)
#define SFL_ERR_INFO_MULTIPLE       (1u << 2)
#define SFL_ERR_INFO_TYPE_SHIFT     4u
#define SFL_ERR_INFO_TYPE_MASK      0x000000F0u
#define SFL_ERR_INFO_WAY_SHIFT      8u
#define SFL_ERR_INFO_WAY_MASK       0x00000F00u
#define SFL_ERR_INFO_GRANULES_SHIFT 12u
#define SFL_ERR_INFO_GRANULES_MASK  0x000FF000u
#define SFL_ERR_INFO_RESP_SHIFT     20u
#define SFL_ERR_INFO_RESP_MASK      0x00300000u
#define SFL_ERR_INFO_CHANNEL_B      (1u << 22)
#define SFL_ERR_INFO_DIRTY_LOSS     (1u << 23)
#define SFL_ERR_INFO_OCC_SUSPECT    (1u << 24)
#define SFL_ERR_INFO_OPCODE_SHIFT   25u
#define SFL_ERR_INFO_OPCODE_MASK    0x0E000000u

#define SFL_ERR_ADDR_HI_MASK        0x000003FFu
#define SFL_ERR_SET_MASK            0x000007FFu
#define SFL_ERR_ID_MASK             0x00000FFFu

/* WAY_MASK and QUOTA */
#define SFL_WAY_MASK_MASK           0x0000FFFFu
#define SFL_QUOTA_MIN_SHIFT         0u
#define SFL_QUOTA_MIN_MASK          0x0000FFFFu
#define SFL_QUOTA_MAX_SHIFT         16u
#define SFL_QUOTA_MAX_MASK          0xFFFF0000u

/* COUNTERS */
#define SFL_OCCUPANCY_MASK          0x0000FFFFu
#define SFL_CE_COUNT_MASK           0x0000FFFFu
#define SFL_DUEL_SEL_MASK           0x000003FFu
#define SFL_DUEL_SEL_MIDPOINT       512u

/* SAMPLER_DROPS */
#define SFL_SAMPLER_DROPS_ACCESS_SHIFT 0u
#define SFL_SAMPLER_DROPS_ACCESS_MASK  0x0000FFFFu
#define SFL_SAMPLER_DROPS_TRAIN_SHIFT  16u
#define SFL_SAMPLER_DROPS_TRAIN_MASK   0xFFFF0000u

/* FIELD HELPERS */
#define SFL_FIELD_GET(value, name) \
  (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)
#define SFL_FIELD_PUT(value, name) \
  (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

#endif
