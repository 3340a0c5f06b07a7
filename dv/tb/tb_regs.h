#pragma once

#include <cstdint>

#include "fc_cdu_regs.h"

// the header of an older register map has no cancel register
#ifndef FC_CDU_SWITCH_CANCEL
#define FC_CDU_SWITCH_CANCEL 0x03cu
#endif

namespace regs {

constexpr uint16_t kId = FC_CDU_ID;
constexpr uint16_t kBuild = FC_CDU_BUILD;
constexpr uint16_t kLinkEnable = FC_CDU_LINK_ENABLE;
constexpr uint16_t kSkew = FC_CDU_SKEW;
constexpr uint16_t kFlush = FC_CDU_FLUSH;
constexpr uint16_t kHistAge = FC_CDU_HIST_AGE;
constexpr uint16_t kStatus = FC_CDU_STATUS;
constexpr uint16_t kSwitchTimeLo = FC_CDU_SWITCH_TIME_LO;
constexpr uint16_t kSwitchTimeHi = FC_CDU_SWITCH_TIME_HI;
constexpr uint16_t kSwitchNumber = FC_CDU_SWITCH_NUMBER;
constexpr uint16_t kSwitchArm = FC_CDU_SWITCH_ARM;
constexpr uint16_t kCutTimeLo = FC_CDU_CUT_TIME_LO;
constexpr uint16_t kCutTimeHi = FC_CDU_CUT_TIME_HI;
constexpr uint16_t kSwitchCancel = FC_CDU_SWITCH_CANCEL;
constexpr uint16_t kRingBaseLo = FC_CDU_RING_BASE_LO;
constexpr uint16_t kRingBaseHi = FC_CDU_RING_BASE_HI;
constexpr uint16_t kRingSize = FC_CDU_RING_SIZE;
constexpr uint16_t kRingWrite = FC_CDU_RING_WRITE;
constexpr uint16_t kRingRead = FC_CDU_RING_READ;
constexpr uint16_t kRingLevel = FC_CDU_RING_LEVEL;
constexpr uint16_t kTableAddr = FC_CDU_TABLE_ADDR;
constexpr uint16_t kTableDataLo = FC_CDU_TABLE_DATA_LO;
constexpr uint16_t kTableDataHi = FC_CDU_TABLE_DATA_HI;
constexpr uint16_t kIrqStatus = FC_CDU_IRQ_STATUS;
constexpr uint16_t kIrqEnable = FC_CDU_IRQ_ENABLE;
constexpr uint16_t kIrqRaw = FC_CDU_IRQ_RAW;
constexpr uint16_t kErrorAddrLo = FC_CDU_ERROR_ADDR_LO;
constexpr uint16_t kErrorAddrHi = FC_CDU_ERROR_ADDR_HI;
constexpr uint16_t kErrorInfo = FC_CDU_ERROR_INFO;
constexpr uint16_t kSnapshot = FC_CDU_SNAPSHOT;
constexpr uint16_t kCount = FC_CDU_COUNT(0);
constexpr uint16_t kLinkSingles = FC_CDU_LINK_SINGLES(0);
constexpr uint16_t kLinkLoss = FC_CDU_LINK_LOSS(0);

constexpr uint16_t kShadowBank = FC_CDU_SHADOW_BANK;
constexpr uint16_t kActiveBank = FC_CDU_ACTIVE_BANK;

constexpr uint16_t kBankWindow = FC_CDU_BANK_WINDOW;
constexpr uint16_t kBankDelay = FC_CDU_BANK_DELAY;
constexpr uint16_t kBankControl = FC_CDU_BANK_CONTROL;
constexpr uint16_t kBankRadial = FC_CDU_BANK_RADIAL;
constexpr uint16_t kBankTofHalf = FC_CDU_BANK_TOF_HALF;
constexpr uint16_t kBankTofRecip = FC_CDU_BANK_TOF_RECIP;
constexpr uint16_t kBankTofBins = FC_CDU_BANK_TOF_BINS;
constexpr uint16_t kBankHistPromptLo = FC_CDU_BANK_HIST_PROMPT_BASE_LO;
constexpr uint16_t kBankHistPromptHi = FC_CDU_BANK_HIST_PROMPT_BASE_HI;
constexpr uint16_t kBankHistDelayedLo = FC_CDU_BANK_HIST_DELAYED_BASE_LO;
constexpr uint16_t kBankHistDelayedHi = FC_CDU_BANK_HIST_DELAYED_BASE_HI;
constexpr uint16_t kBankStridePlane = FC_CDU_BANK_STRIDE_PLANE;
constexpr uint16_t kBankStrideView = FC_CDU_BANK_STRIDE_VIEW;
constexpr uint16_t kBankStrideRadial = FC_CDU_BANK_STRIDE_RADIAL;
constexpr uint16_t kBankFov = FC_CDU_BANK_FOV(0);
constexpr uint16_t kBankSpan = FC_CDU_BANK_SPAN(0);

constexpr uint32_t kIdValue = FC_CDU_ID_VALUE;
constexpr uint32_t kTableActiveBank = FC_CDU_TABLE_ADDR_ACTIVE_MASK;

constexpr uint32_t kStatusEpoch = FC_CDU_STATUS_ACTIVE_EPOCH_MASK;
constexpr uint32_t kStatusTableBank = FC_CDU_STATUS_ACTIVE_TABLE_MASK;
constexpr uint32_t kStatusArmed = FC_CDU_STATUS_ARMED_MASK;
constexpr uint32_t kStatusBusy = FC_CDU_STATUS_BUSY_MASK;
constexpr uint32_t kStatusLate = FC_CDU_STATUS_LATE_MASK;

constexpr uint32_t kArmTableSwap = FC_CDU_SWITCH_ARM_TABLE_SWAP_MASK;
constexpr uint32_t kArmNewFrame = FC_CDU_SWITCH_ARM_NEW_FRAME_MASK;
constexpr uint32_t kArmGate = FC_CDU_SWITCH_ARM_GATE_MASK;

constexpr uint32_t kControlPileupReject = FC_CDU_BANK_CONTROL_PILEUP_MASK;

// interrupt bit numbers
enum Irq : unsigned {
  kIrqSwitchDone = 0,
  kIrqFrameDone = 1,
  kIrqLateArm = 2,
  kIrqRingLevel = 3,
  kIrqRingFull = 4,
  kIrqMarkerLost = 5,
  kIrqAxiError = 6,
  kIrqLinkError = 7,
};
static_assert(FC_CDU_IRQ_LINK_ERROR == 1u << kIrqLinkError, "interrupt bits");

enum Counter : unsigned {
  kCntFormat = FC_CDU_CNT_FORMAT,
  kCntNoReference = FC_CDU_CNT_NO_REFERENCE,
  kCntBadCrystal = FC_CDU_CNT_BAD_CRYSTAL,
  kCntLate = FC_CDU_CNT_LATE,
  kCntOutOfOrder = FC_CDU_CNT_OUT_OF_ORDER,
  kCntReorderDrop = FC_CDU_CNT_REORDER_DROP,
  kCntHistoryLost = FC_CDU_CNT_HISTORY_LOST,
  kCntRecords = FC_CDU_CNT_RECORDS,
  kCntRecordsDropped = FC_CDU_CNT_RECORDS_DROP,
  kCntRecordsLost = FC_CDU_CNT_RECORDS_LOST,
  kCntHistSaturations = FC_CDU_CNT_HIST_SAT,
  kCntAxiErrors = FC_CDU_CNT_AXI_ERROR,
  kNumCounters = FC_CDU_NUM_COUNTERS,
};

}  // namespace regs
