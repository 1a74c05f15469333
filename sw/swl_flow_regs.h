/* Swellendam flow table register map: APB byte addresses, strides and fields */
#ifndef SWL_FLOW_REGS_H
#define SWL_FLOW_REGS_H

/* Build limits; ID gives the figures of the build at hand */
#define SWL_FLOW_MAX_TENANTS 16u
#define SWL_FLOW_WAYS 4u
#define SWL_FLOW_KEY_BITS 320u
#define SWL_FLOW_ACTION_BITS 48u

/* Global registers */
#define SWL_FLOW_ID 0x0000u
#define SWL_FLOW_CTRL 0x0004u
#define SWL_FLOW_STATUS 0x0008u
#define SWL_FLOW_ERR_STATUS 0x000Cu
#define SWL_FLOW_IRQ_MASK 0x0010u
#define SWL_FLOW_ERR_TENANT 0x0014u
#define SWL_FLOW_SWEEP_INTERVAL 0x0018u
#define SWL_FLOW_WEIGHTS 0x001Cu
#define SWL_FLOW_SHARED_IN_USE 0x0020u
#define SWL_FLOW_ENTRIES 0x0024u
#define SWL_FLOW_GLOBAL_STAT_CLEAR 0x00C0u

#define SWL_FLOW_ID_TENANTS_SHIFT 0
#define SWL_FLOW_ID_TENANTS_MASK 0xFFu
#define SWL_FLOW_ID_LOG2_DEPTH_SHIFT 8
#define SWL_FLOW_ID_LOG2_DEPTH_MASK 0xFFu
#define SWL_FLOW_ID_BUILD_SHIFT 16
#define SWL_FLOW_ID_BUILD_MASK 0x3u
#define SWL_FLOW_ID_BUILD_LARGE 0u
#define SWL_FLOW_ID_BUILD_SMALL 1u
#define SWL_FLOW_ID_BUILD_REDUCED 2u
#define SWL_FLOW_ID_MINOR_SHIFT 24
#define SWL_FLOW_ID_MINOR_MASK 0xFu
#define SWL_FLOW_ID_MAJOR_SHIFT 28
#define SWL_FLOW_ID_MAJOR_MASK 0xFu
#define SWL_FLOW_ID_RELEASE 0x10u

#define SWL_FLOW_CTRL_SWEEP_ENABLE (1u << 0)

#define SWL_FLOW_STATUS_READY (1u << 0)
#define SWL_FLOW_STATUS_CMD_IDLE (1u << 1)
#define SWL_FLOW_STATUS_EMPTY (1u << 2)

/* Error causes, for ERR_STATUS (write 1 to clear) and IRQ_MASK */
#define SWL_FLOW_ERR_CREDIT_OVERFLOW (1u << 0)
#define SWL_FLOW_ERR_BAD_TENANT (1u << 1)
#define SWL_FLOW_ERR_FULL (1u << 2)
#define SWL_FLOW_ERR_ALL 0x7u

#define SWL_FLOW_ERR_TENANT_MASK 0xFu
#define SWL_FLOW_SWEEP_INTERVAL_MASK 0xFFFFu
#define SWL_FLOW_SWEEP_INTERVAL_MIN 4u
#define SWL_FLOW_SWEEP_INTERVAL_RESET 64u
#define SWL_FLOW_WEIGHTS_LOOKUP_SHIFT 0
#define SWL_FLOW_WEIGHTS_LOOKUP_MASK 0xFFu
#define SWL_FLOW_WEIGHTS_CMD_SHIFT 8
#define SWL_FLOW_WEIGHTS_CMD_MASK 0xFFu
#define SWL_FLOW_SHARED_IN_USE_MASK 0x3FFu
#define SWL_FLOW_ENTRIES_MASK 0xFFFFu
#define SWL_FLOW_STAT_CLEAR_ALL (1u << 0)

/* Global 48-bit counters, LO then HI as for the tenant counters */
#define SWL_FLOW_COUNTERS_BASE 0x0040u
#define SWL_FLOW_COUNTER_STRIDE 8u
#define SWL_FLOW_COUNTER_MOVES 0u
#define SWL_FLOW_COUNTER_PASSES 1u
#define SWL_FLOW_COUNTER_DEPTH(m) (2u + (m))
#define SWL_FLOW_COUNTER_DEPTH_FULL 8u
#define SWL_FLOW_MAX_MOVES 5u
#define SWL_FLOW_COUNTER_LO(k) \
  (SWL_FLOW_COUNTERS_BASE + (k) * SWL_FLOW_COUNTER_STRIDE)
#define SWL_FLOW_COUNTER_HI(k) (SWL_FLOW_COUNTER_LO(k) + 4u)

/* Tenant registers */
#define SWL_FLOW_TENANT_BASE 0x0400u
#define SWL_FLOW_TENANT_STRIDE 0x20u
#define SWL_FLOW_TENANT_REG(t, offset) \
  (SWL_FLOW_TENANT_BASE + (t) * SWL_FLOW_TENANT_STRIDE + (offset))

#define SWL_FLOW_TENANT_CTRL 0x00u
#define SWL_FLOW_TENANT_ENTRY_LIMIT 0x04u
#define SWL_FLOW_TENANT_AGE_LIMIT 0x08u
#define SWL_FLOW_TENANT_QUOTA 0x0Cu
#define SWL_FLOW_TENANT_ENTRIES 0x10u
#define SWL_FLOW_TENANT_CREDITS 0x14u

#define SWL_FLOW_TENANT_CTRL_ENABLE (1u << 0)
#define SWL_FLOW_ENTRY_LIMIT_MASK 0xFFFFu
#define SWL_FLOW_AGE_LIMIT_MASK 0xFu
#define SWL_FLOW_QUOTA_GUARANTEED_SHIFT 0
#define SWL_FLOW_QUOTA_GUARANTEED_MASK 0x1FFu
#define SWL_FLOW_QUOTA_SHARED_SHIFT 16
#define SWL_FLOW_QUOTA_SHARED_MASK 0x1FFu
#define SWL_FLOW_TENANT_ENTRIES_MASK 0xFFFFu
#define SWL_FLOW_CREDITS_MASK 0xFFFFu

/* Hash matrices, one per way, 324 rows of log2(D) bits. Row i belongs to bit
 * i of {tenant, key}: rows 0 to 319 to the key, 320 to 323 to the tenant.
 * Writes are refused unless every tenant is disabled and STATUS shows EMPTY
 * and CMD_IDLE. */
#define SWL_FLOW_MATRIX_BASE 0x1000u
#define SWL_FLOW_MATRIX_WAY_STRIDE 0x800u
#define SWL_FLOW_MATRIX_ROW_STRIDE 4u
#define SWL_FLOW_MATRIX_ROWS 324u
#define SWL_FLOW_MATRIX_ROW(w, i)                                \
  (SWL_FLOW_MATRIX_BASE + (w) * SWL_FLOW_MATRIX_WAY_STRIDE +     \
   (i) * SWL_FLOW_MATRIX_ROW_STRIDE)

/* Per-tenant statistics: 48-bit counters that wrap. Read LO, then HI, which
 * returns bits 47:32 as they were at that LO read. */
#define SWL_FLOW_STATS_BASE 0x8000u
#define SWL_FLOW_STATS_STRIDE 0x80u
#define SWL_FLOW_STATS_REG(t, offset) \
  (SWL_FLOW_STATS_BASE + (t) * SWL_FLOW_STATS_STRIDE + (offset))

#define SWL_FLOW_STAT_LOOKUPS 0x00u
#define SWL_FLOW_STAT_HITS 0x08u
#define SWL_FLOW_STAT_MISSES 0x10u
#define SWL_FLOW_STAT_INSERTS 0x18u
#define SWL_FLOW_STAT_INSERT_FAILS 0x20u
#define SWL_FLOW_STAT_DELETES 0x28u
#define SWL_FLOW_STAT_AGED 0x30u
#define SWL_FLOW_STAT_CREDIT_STALL 0x38u
#define SWL_FLOW_STAT_CLEAR 0x40u
#define SWL_FLOW_STAT_LO(counter) (counter)
#define SWL_FLOW_STAT_HI(counter) ((counter) + 4u)

#define SWL_FLOW_STAT_WIDTH 48u
#define SWL_FLOW_STAT_HI_MASK 0xFFFFu

#endif /* SWL_FLOW_REGS_H */
