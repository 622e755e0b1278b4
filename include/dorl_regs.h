#ifndef DORL_REGS_H
#define DORL_REGS_H

// configuration, DORL_PNR selects the reduced build
#ifdef DORL_PNR
#define DORL_NUM_SLICES 1u
#define DORL_NUM_SETS 512u
#define DORL_SET_W 9u
#define DORL_NUM_WAYS 8u
#define DORL_CAP_W 13u
#else
#define DORL_NUM_SLICES 8u
#define DORL_NUM_SETS 1024u
#define DORL_SET_W 10u
#define DORL_NUM_WAYS 16u
#define DORL_CAP_W 15u
#endif
#define DORL_NUM_PARTS 64u
#define DORL_NUM_TRK 48u
#define DORL_NUM_PORTS 4u

#define DORL_FIELD(value, lsb, width) (((value) >> (lsb)) & ((1u << (width)) - 1u))

// global registers
#define DORL_REG_ID 0x0000u
#define DORL_REG_PART_COUNT 0x0008u
#define DORL_REG_TRK_LIMIT 0x000Cu
#define DORL_REG_RSV_TIMEOUT 0x0010u
#define DORL_REG_SCRUB_INTERVAL 0x0014u
#define DORL_REG_RETIRE_THRESHOLD 0x0018u
#define DORL_REG_IRQ_STATUS 0x0020u
#define DORL_REG_IRQ_ENABLE 0x0024u
#define DORL_REG_INIT_STATUS 0x0028u
#define DORL_REG_LINK_ERR_COUNT 0x0040u
#define DORL_REG_LINK_ERR_LOG 0x0044u
#define DORL_REG_MAINT_CMD 0x0080u
#define DORL_REG_MAINT_STATUS 0x0084u
#define DORL_REG_MAINT_ADDR_LO 0x0088u
#define DORL_REG_MAINT_ADDR_HI 0x008Cu
#define DORL_REG_MAINT_LIMIT_LO 0x0090u
#define DORL_REG_MAINT_LIMIT_HI 0x0094u
#define DORL_REG_MAINT_PART 0x0098u
#define DORL_REG_MAINT_SET_WAY 0x009Cu
#define DORL_REG_SCRUB_CTRL 0x00A0u
#define DORL_REG_WAY_MASK_BASE 0x0100u
#define DORL_REG_CAP_LIMIT_BASE 0x0200u
#define DORL_REG_SLICE_BASE 0x1000u
#define DORL_REG_SLICE_STRIDE 0x0200u

#define DORL_REG_WAY_MASK(p) (DORL_REG_WAY_MASK_BASE + 4u * (p))
#define DORL_REG_CAP_LIMIT(p) (DORL_REG_CAP_LIMIT_BASE + 4u * (p))
#define DORL_REG_SLICE(s, offset) (DORL_REG_SLICE_BASE + DORL_REG_SLICE_STRIDE * (s) + (offset))

// reset values
#define DORL_ID_VALUE 0x444F0100u
#define DORL_PART_COUNT_RESET 64u
#define DORL_TRK_LIMIT_RESET 32u
#define DORL_RSV_TIMEOUT_RESET 1024u
#define DORL_SCRUB_INTERVAL_RESET 0u
#define DORL_RETIRE_THRESHOLD_RESET 0u
#define DORL_IRQ_STATUS_RESET 0u
#define DORL_IRQ_ENABLE_RESET 0u
#define DORL_INIT_STATUS_RESET 0u
#define DORL_LINK_ERR_COUNT_RESET 0u
#define DORL_LINK_ERR_LOG_RESET 0u
#define DORL_MAINT_RESET 0u
#define DORL_SCRUB_CTRL_RESET 0u
#define DORL_WAY_MASK_RESET ((1u << DORL_NUM_WAYS) - 1u)
#define DORL_CAP_LIMIT_RESET (DORL_NUM_SETS * DORL_NUM_WAYS)

// writable ranges
#define DORL_PART_COUNT_MIN 1u
#define DORL_PART_COUNT_MAX 64u
#define DORL_TRK_LIMIT_MIN 1u
#define DORL_TRK_LIMIT_MAX 48u
#define DORL_RSV_TIMEOUT_MIN 128u
#define DORL_RSV_TIMEOUT_MAX 65535u

// RegId fields
#define DORL_ID_CODE_LSB 16u
#define DORL_ID_CODE_W 16u
#define DORL_ID_MAJOR_LSB 8u
#define DORL_ID_MAJOR_W 8u
#define DORL_ID_MINOR_LSB 0u
#define DORL_ID_MINOR_W 8u

// field widths of the configuration registers
#define DORL_PART_COUNT_W 7u
#define DORL_TRK_LIMIT_W 7u
#define DORL_RSV_TIMEOUT_W 16u
#define DORL_RETIRE_THRESHOLD_W 8u

// RegIrqStatus and RegIrqEnable bits
#define DORL_IRQ_CE (1u << 0)
#define DORL_IRQ_UE (1u << 1)
#define DORL_IRQ_LINK (1u << 2)
#define DORL_IRQ_MAINT (1u << 3)

// RegInitStatus fields
#define DORL_INIT_ALL (1u << 0)
#define DORL_INIT_SLICE(s) (1u << (8u + (s)))

// RegLinkErrLog fields
#define DORL_LINK_LOG_VALID (1u << 0)
#define DORL_LINK_LOG_OVERFLOW (1u << 1)
#define DORL_LINK_LOG_CAUSE_LSB 4u
#define DORL_LINK_LOG_CAUSE_W 3u
#define DORL_LINK_LOG_PORT_LSB 8u
#define DORL_LINK_LOG_PORT_W 2u
#define DORL_LINK_LOG_SLICE_LSB 12u
#define DORL_LINK_LOG_SLICE_W 3u

// link error causes
#define DORL_LINK_NO_CREDIT 0u
#define DORL_LINK_HDR_PARITY 1u
#define DORL_LINK_DATA_PARITY 2u
#define DORL_LINK_RSP_CREDIT 3u
#define DORL_LINK_SLICE 4u

// RegMaintCmd fields
#define DORL_MAINT_OP_LSB 0u
#define DORL_MAINT_OP_W 2u
#define DORL_MAINT_SCOPE_LSB 4u
#define DORL_MAINT_SCOPE_W 2u
#define DORL_MAINT_CMD(op, scope) (((op) << DORL_MAINT_OP_LSB) | ((scope) << DORL_MAINT_SCOPE_LSB))

// maintenance operations, as ax_op_e
#define DORL_MAINT_CLEAN 1u
#define DORL_MAINT_CLEAN_INV 2u
#define DORL_MAINT_INV 3u

// maintenance scopes
#define DORL_MAINT_SET_WAY 0u
#define DORL_MAINT_RANGE 1u
#define DORL_MAINT_PART 2u

// RegMaintStatus fields
#define DORL_MAINT_BUSY (1u << 0)
#define DORL_MAINT_DONE (1u << 1)
#define DORL_MAINT_ERROR (1u << 2)

// RegMaintAddrLo, RegMaintLimitLo, RegMaintAddrHi and RegMaintLimitHi fields
#define DORL_MAINT_ADDR_LO_LSB 6u
#define DORL_MAINT_ADDR_LO_W 26u
#define DORL_MAINT_ADDR_HI_LSB 0u
#define DORL_MAINT_ADDR_HI_W 16u

// RegMaintPart field
#define DORL_MAINT_PART_W 6u

// RegMaintSetWay fields
#define DORL_SET_WAY_WAY_LSB 0u
#define DORL_SET_WAY_WAY_W 4u
#define DORL_SET_WAY_SET_LSB 16u
#define DORL_SET_WAY_SET_W 10u
#define DORL_SET_WAY_SLICE_LSB 28u
#define DORL_SET_WAY_SLICE_W 3u
#define DORL_SET_WAY(slice, set, way) \
  (((slice) << DORL_SET_WAY_SLICE_LSB) | ((set) << DORL_SET_WAY_SET_LSB) | ((way) << DORL_SET_WAY_WAY_LSB))

// RegScrubCtrl field
#define DORL_SCRUB_ENABLE (1u << 0)

// slice registers, offsets from the slice base
#define DORL_SREG_DATA_CE_COUNT 0x000u
#define DORL_SREG_DATA_UE_COUNT 0x004u
#define DORL_SREG_TAG_CE_COUNT 0x008u
#define DORL_SREG_TAG_UE_COUNT 0x00Cu
#define DORL_SREG_ERR_LOG_INFO 0x010u
#define DORL_SREG_ERR_LOG_SYN 0x014u
#define DORL_SREG_UE_ADDR_LO 0x018u
#define DORL_SREG_UE_ADDR_HI 0x01Cu
#define DORL_SREG_STASH_DROP 0x020u
#define DORL_SREG_NOTICE_DROP 0x024u
#define DORL_SREG_RSV_TIMEOUT_COUNT 0x028u
#define DORL_SREG_MARKER_COUNT 0x02Cu
#define DORL_SREG_SCRUB_POS 0x030u
#define DORL_SREG_SCRUB_PASSES 0x034u
#define DORL_SREG_RETIRE_COUNT 0x038u
#define DORL_SREG_CE_TABLE_INFO 0x03Cu
#define DORL_SREG_CE_ENTRY_BASE 0x040u
#define DORL_SREG_OCC_BASE 0x100u

#define DORL_SREG_OCC(p) (DORL_SREG_OCC_BASE + 4u * (p))
#define DORL_SREG_CE_ENTRY(i) (DORL_SREG_CE_ENTRY_BASE + 4u * (i))
#define DORL_CE_ENTRIES 8u

// every slice register resets to zero
#define DORL_SREG_RESET 0u

// SregErrLogInfo fields
#define DORL_ERR_LOG_VALID (1u << 0)
#define DORL_ERR_LOG_OVERFLOW (1u << 1)
#define DORL_ERR_LOG_CLASS_LSB 2u
#define DORL_ERR_LOG_CLASS_W 2u
#define DORL_ERR_LOG_WORD (1u << 4)
#define DORL_ERR_LOG_SOURCE_LSB 5u
#define DORL_ERR_LOG_SOURCE_W 2u
#define DORL_ERR_LOG_WAY_LSB 8u
#define DORL_ERR_LOG_WAY_W 4u
#define DORL_ERR_LOG_SET_LSB 16u
#define DORL_ERR_LOG_SET_W 10u

// error classes in SregErrLogInfo
#define DORL_ERR_DATA_CE 0u
#define DORL_ERR_DATA_UE 1u
#define DORL_ERR_TAG_CE 2u
#define DORL_ERR_TAG_UE 3u

// sources in SregErrLogInfo
#define DORL_ERR_SRC_REQUEST 0u
#define DORL_ERR_SRC_SCRUB 1u
#define DORL_ERR_SRC_MAINT 2u

// SregErrLogSyn fields
#define DORL_ERR_SYN_S1_LSB 10u
#define DORL_ERR_SYN_S1_W 9u
#define DORL_ERR_SYN_S3_LSB 1u
#define DORL_ERR_SYN_S3_W 9u
#define DORL_ERR_SYN_PARITY (1u << 0)
#define DORL_ERR_SYN_TAG_LSB 0u
#define DORL_ERR_SYN_TAG_W 7u

// SregUeAddrLo and SregUeAddrHi fields
#define DORL_UE_ADDR_LO_LSB 6u
#define DORL_UE_ADDR_LO_W 26u
#define DORL_UE_ADDR_HI_LSB 0u
#define DORL_UE_ADDR_HI_W 16u
#define DORL_UE_ADDR_VALID (1u << 31)

// SregMarkerCount fields, the overflow bit is write-1-to-clear
#define DORL_MARKER_COUNT_LSB 0u
#define DORL_MARKER_COUNT_W 5u
#define DORL_MARKER_OVERFLOW (1u << 8)

// SregScrubPos field
#define DORL_SCRUB_POS_W DORL_SET_W

// SregCeTableInfo fields
#define DORL_CE_INFO_VALID_LSB 0u
#define DORL_CE_INFO_VALID_W 4u
#define DORL_CE_INFO_RETIRED_LSB 8u
#define DORL_CE_INFO_RETIRED_W 4u
#define DORL_CE_INFO_OVERFLOW (1u << 16)

// SregCeEntry fields
#define DORL_CE_COUNT_LSB 0u
#define DORL_CE_COUNT_W 8u
#define DORL_CE_WAY_LSB 8u
#define DORL_CE_WAY_W 4u
#define DORL_CE_SET_LSB 12u
#define DORL_CE_SET_W 10u
#define DORL_CE_RETIRED (1u << 30)
#define DORL_CE_VALID (1u << 31)

#endif
