#pragma once

#include <cstdint>

#include "../../include/dorl_regs.h"

namespace tb {

constexpr uint16_t kRegId = DORL_REG_ID;
constexpr uint16_t kRegPartCount = DORL_REG_PART_COUNT;
constexpr uint16_t kRegTrkLimit = DORL_REG_TRK_LIMIT;
constexpr uint16_t kRegRsvTimeout = DORL_REG_RSV_TIMEOUT;
constexpr uint16_t kRegScrubInterval = DORL_REG_SCRUB_INTERVAL;
constexpr uint16_t kRegRetireThreshold = DORL_REG_RETIRE_THRESHOLD;
constexpr uint16_t kRegIrqStatus = DORL_REG_IRQ_STATUS;
constexpr uint16_t kRegIrqEnable = DORL_REG_IRQ_ENABLE;
constexpr uint16_t kRegInitStatus = DORL_REG_INIT_STATUS;
constexpr uint16_t kRegLinkErrCount = DORL_REG_LINK_ERR_COUNT;
constexpr uint16_t kRegLinkErrLog = DORL_REG_LINK_ERR_LOG;
constexpr uint16_t kRegWayMaskBase = DORL_REG_WAY_MASK_BASE;
constexpr uint16_t kRegCapLimitBase = DORL_REG_CAP_LIMIT_BASE;
constexpr uint16_t kRegSliceBase = DORL_REG_SLICE_BASE;
constexpr uint16_t kRegSliceStride = DORL_REG_SLICE_STRIDE;

constexpr uint16_t kSregDataCeCount = DORL_SREG_DATA_CE_COUNT;
constexpr uint16_t kSregDataUeCount = DORL_SREG_DATA_UE_COUNT;
constexpr uint16_t kSregTagCeCount = DORL_SREG_TAG_CE_COUNT;
constexpr uint16_t kSregTagUeCount = DORL_SREG_TAG_UE_COUNT;
constexpr uint16_t kSregErrLogInfo = DORL_SREG_ERR_LOG_INFO;
constexpr uint16_t kSregErrLogSyn = DORL_SREG_ERR_LOG_SYN;
constexpr uint16_t kSregUeAddrLo = DORL_SREG_UE_ADDR_LO;
constexpr uint16_t kSregUeAddrHi = DORL_SREG_UE_ADDR_HI;
constexpr uint16_t kSregStashDrop = DORL_SREG_STASH_DROP;
constexpr uint16_t kSregNoticeDrop = DORL_SREG_NOTICE_DROP;
constexpr uint16_t kSregRsvTimeoutCount = DORL_SREG_RSV_TIMEOUT_COUNT;
constexpr uint16_t kSregMarkerCount = DORL_SREG_MARKER_COUNT;
constexpr uint16_t kSregOccBase = DORL_SREG_OCC_BASE;

constexpr int kIrqCe = 0;
constexpr int kIrqUe = 1;
constexpr int kIrqLink = 2;
constexpr int kIrqMaint = 3;
static_assert(DORL_IRQ_CE == 1u << kIrqCe && DORL_IRQ_UE == 1u << kIrqUe && DORL_IRQ_LINK == 1u << kIrqLink &&
                  DORL_IRQ_MAINT == 1u << kIrqMaint,
              "interrupt bits");

}  // namespace tb
