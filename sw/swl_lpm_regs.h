/* Swellendam-LPM register map: APB byte addresses, strides and fields */
#ifndef SWL_LPM_REGS_H
#define SWL_LPM_REGS_H

/* Build limits; ID gives the figures of the build at hand */
#define SWL_LPM_MAX_TENANTS 16u
#define SWL_LPM_MAX_SLOTS 32u
#define SWL_LPM_LENGTH_UNUSED 255u
#define SWL_LPM_FAMILY_IPV4 0u
#define SWL_LPM_FAMILY_IPV6 1u

/* Global registers */
#define SWL_LPM_ID 0x0000u
#define SWL_LPM_CTRL 0x0004u
#define SWL_LPM_STATUS 0x0008u
#define SWL_LPM_ERR_STATUS 0x000Cu
#define SWL_LPM_IRQ_MASK 0x0010u
#define SWL_LPM_ERR_TENANT 0x0014u
#define SWL_LPM_UPDATE_WEIGHT 0x0018u
#define SWL_LPM_DRAIN_BUSY 0x001Cu
#define SWL_LPM_SHARED_IN_USE 0x0020u
#define SWL_LPM_CHECK_STATUS 0x0024u

#define SWL_LPM_ID_TENANTS_SHIFT 0
#define SWL_LPM_ID_TENANTS_MASK 0xFFu
#define SWL_LPM_ID_BANKS_SHIFT 8
#define SWL_LPM_ID_BANKS_MASK 0xFFu
#define SWL_LPM_ID_SMALL_SHIFT 16
#define SWL_LPM_ID_SMALL_MASK 0x1u
#define SWL_LPM_ID_MINOR_SHIFT 24
#define SWL_LPM_ID_MINOR_MASK 0xFu
#define SWL_LPM_ID_MAJOR_SHIFT 28
#define SWL_LPM_ID_MAJOR_MASK 0xFu
#define SWL_LPM_ID_RELEASE 0x10u

#define SWL_LPM_CTRL_ENABLE (1u << 0)

#define SWL_LPM_STATUS_IDLE (1u << 0)
#define SWL_LPM_STATUS_ENABLE (1u << 1)

/* Error causes, for ERR_STATUS (write 1 to clear) and IRQ_MASK */
#define SWL_LPM_ERR_CREDIT_OVERFLOW (1u << 0)
#define SWL_LPM_ERR_READ_RESP (1u << 1)
#define SWL_LPM_ERR_OVERFLOW_WINDOW (1u << 2)
#define SWL_LPM_ERR_DRAIN_DONE (1u << 3)
#define SWL_LPM_ERR_UPDATE (1u << 4)
#define SWL_LPM_ERR_BAD_TENANT (1u << 5)
#define SWL_LPM_ERR_ALL 0x3Fu

#define SWL_LPM_ERR_TENANT_MASK 0xFu
#define SWL_LPM_UPDATE_WEIGHT_MASK 0xFFu
#define SWL_LPM_SHARED_IN_USE_MASK 0x3FFu

/* CHECK_STATUS: the last TENANT_CTRL write or EPOCH_SWITCH refused by a
 * configuration or isolation check, one bit per failing check */
#define SWL_LPM_CHECK_WINDOW (1u << 0)
#define SWL_LPM_CHECK_LENGTHS (1u << 1)
#define SWL_LPM_CHECK_REGION (1u << 2)
#define SWL_LPM_CHECK_TABLE (1u << 3)
#define SWL_LPM_CHECK_FAMILY_OVERLAP (1u << 4)
#define SWL_LPM_CHECK_BUDGET (1u << 5)
#define SWL_LPM_CHECK_SHADOW_LENGTHS (1u << 6)
#define SWL_LPM_CHECK_CROSS_FAMILY (1u << 7)
#define SWL_LPM_CHECK_TENANT_REGION (1u << 8)
#define SWL_LPM_CHECK_TENANT_WINDOW (1u << 9)
#define SWL_LPM_CHECK_ALL 0x3FFu
#define SWL_LPM_CHECK_TENANT_SHIFT 16
#define SWL_LPM_CHECK_TENANT_MASK 0xFu
#define SWL_LPM_CHECK_OTHER_SHIFT 24
#define SWL_LPM_CHECK_OTHER_MASK 0xFu
#define SWL_LPM_CHECK_SWITCH (1u << 31)

/* Hash matrix, 137 rows of 64 bits */
#define SWL_LPM_MATRIX_BASE 0x0400u
#define SWL_LPM_MATRIX_STRIDE 8u
#define SWL_LPM_MATRIX_ROWS 137u
#define SWL_LPM_MATRIX_LO(i) (SWL_LPM_MATRIX_BASE + (i) * SWL_LPM_MATRIX_STRIDE)
#define SWL_LPM_MATRIX_HI(i) (SWL_LPM_MATRIX_LO(i) + 4u)

/* Live tenant registers */
#define SWL_LPM_TENANT_BASE 0x1000u
#define SWL_LPM_TENANT_STRIDE 0x40u
#define SWL_LPM_TENANT_REG(t, offset) \
  (SWL_LPM_TENANT_BASE + (t) * SWL_LPM_TENANT_STRIDE + (offset))

#define SWL_LPM_TENANT_CTRL 0x00u
#define SWL_LPM_TENANT_WEIGHT 0x04u
#define SWL_LPM_TENANT_GUARANTEE 0x08u
#define SWL_LPM_TENANT_SHARED_MAX 0x0Cu
#define SWL_LPM_TENANT_WINDOW_LO 0x10u
#define SWL_LPM_TENANT_WINDOW_HI 0x14u
#define SWL_LPM_TENANT_WINDOW_LOG2 0x18u
#define SWL_LPM_TENANT_CHARGED 0x1Cu
#define SWL_LPM_TENANT_STATUS 0x20u

#define SWL_LPM_TENANT_CTRL_ENABLE (1u << 0)
#define SWL_LPM_TENANT_CTRL_ACTIVE_BANK (1u << 1)
#define SWL_LPM_TENANT_WEIGHT_MASK 0xFFu
#define SWL_LPM_TENANT_QUOTA_MASK 0x3FFu
#define SWL_LPM_TENANT_WINDOW_LO_SHIFT 6
#define SWL_LPM_TENANT_WINDOW_LO_MASK 0xFFFFFFC0u
#define SWL_LPM_TENANT_WINDOW_HI_MASK 0xFFu
#define SWL_LPM_TENANT_WINDOW_LOG2_MASK 0x3Fu
#define SWL_LPM_TENANT_WINDOW_LOG2_MIN 6u
#define SWL_LPM_TENANT_WINDOW_LOG2_MAX 40u
#define SWL_LPM_TENANT_STATUS_BANK0_BUSY (1u << 0)
#define SWL_LPM_TENANT_STATUS_BANK1_BUSY (1u << 1)
#define SWL_LPM_TENANT_STATUS_DRAIN_BUSY (1u << 2)

/* Configuration banks, two per tenant, one block per family in each */
#define SWL_LPM_BANK_BASE 0x4000u
#define SWL_LPM_BANK_TENANT_STRIDE 0x400u
#define SWL_LPM_BANK_STRIDE 0x200u
#define SWL_LPM_FAMILY_STRIDE 0x80u
#define SWL_LPM_BANK_REG(t, b, offset)                                      \
  (SWL_LPM_BANK_BASE + (t) * SWL_LPM_BANK_TENANT_STRIDE +                   \
   (b) * SWL_LPM_BANK_STRIDE + (offset))
#define SWL_LPM_FAMILY_REG(t, b, f, offset) \
  SWL_LPM_BANK_REG(t, b, (f) * SWL_LPM_FAMILY_STRIDE + (offset))

#define SWL_LPM_FAM_LENGTHS(w) (0x00u + 4u * (w))
#define SWL_LPM_FAM_REGION 0x20u
#define SWL_LPM_FAM_TABLE_LO 0x24u
#define SWL_LPM_FAM_TABLE_HI 0x28u
#define SWL_LPM_FAM_TABLE_LOG2 0x2Cu
#define SWL_LPM_FAM_SALT_LO 0x30u
#define SWL_LPM_FAM_SALT_HI 0x34u
#define SWL_LPM_FAM_DEFAULT 0x38u
#define SWL_LPM_BANK_BUDGET 0x100u

/* LENGTHS[w] holds slot 4w + s in byte s */
#define SWL_LPM_LENGTHS_SLOTS_PER_WORD 4u
#define SWL_LPM_LENGTHS_SHIFT(s) (8u * (s))
#define SWL_LPM_LENGTHS_MASK 0xFFu
#define SWL_LPM_REGION_BASE_SHIFT 0
#define SWL_LPM_REGION_BASE_MASK 0xFFFu
#define SWL_LPM_REGION_LOG2_SHIFT 16
#define SWL_LPM_REGION_LOG2_MASK 0xFu
#define SWL_LPM_TABLE_LO_SHIFT 6
#define SWL_LPM_TABLE_LO_MASK 0xFFFFFFC0u
#define SWL_LPM_TABLE_HI_MASK 0xFFu
#define SWL_LPM_TABLE_LOG2_MASK 0x3Fu
#define SWL_LPM_TABLE_LOG2_MAX 34u
#define SWL_LPM_DEFAULT_VALID (1u << 31)
#define SWL_LPM_DEFAULT_NEXTHOP_MASK 0xFFFFFFu
#define SWL_LPM_BUDGET_MASK 0x3Fu

/* Per-tenant statistics: 48-bit counters that wrap. Read LO, then HI, which
 * returns bits 47:32 as they were at that LO read. */
#define SWL_LPM_STATS_BASE 0x8000u
#define SWL_LPM_STATS_STRIDE 0x40u
#define SWL_LPM_STATS_REG(t, offset) \
  (SWL_LPM_STATS_BASE + (t) * SWL_LPM_STATS_STRIDE + (offset))

#define SWL_LPM_STAT_LOOKUPS 0x00u
#define SWL_LPM_STAT_READS 0x08u
#define SWL_LPM_STAT_FP_READS 0x10u
#define SWL_LPM_STAT_ADM_STALL 0x18u
#define SWL_LPM_STAT_CREDIT_STALL 0x20u
#define SWL_LPM_STAT_CLEAR 0x28u
#define SWL_LPM_STAT_LO(counter) (counter)
#define SWL_LPM_STAT_HI(counter) ((counter) + 4u)

#define SWL_LPM_STAT_WIDTH 48u
#define SWL_LPM_STAT_HI_MASK 0xFFFFu
#define SWL_LPM_STAT_CLEAR_ALL (1u << 0)

#endif /* SWL_LPM_REGS_H */
