// Register map of the interface specification, as the testbench expects it
#pragma once

#include <cstdint>
#include <vector>

#include "tg_regs.h"

enum class Access { rw, ro, w1c, wp, rp };

struct RegisterSpec {
  const char* name;
  uint16_t offset;
  Access access;
  uint32_t reset;
  uint32_t mask;
};

// Addresses and fields that the testbench uses come from the software header
constexpr uint16_t kRegId = TG_ID;
constexpr uint16_t kRegCtrl = TG_CTRL;
constexpr uint16_t kRegStatus = TG_STATUS;
constexpr uint16_t kRegCommit = TG_COMMIT;
constexpr uint16_t kRegSticky = TG_STICKY;
constexpr uint16_t kRegMode = TG_MODE;
constexpr uint16_t kRegCdSwap = TG_CD_SWAP;
constexpr uint16_t kRegCntDrop = TG_CNT_DROP;
constexpr uint16_t kRegTrLock = TG_TR_LOCK;
constexpr uint16_t kRegCoef = TG_COEF(0);

constexpr uint32_t kCtrlEnable = TG_CTRL_ENABLE;
constexpr uint32_t kCtrlSoftReset = TG_CTRL_SOFT_RST;
constexpr uint32_t kStatusStateMask = TG_STATUS_SEQ_STATE_MASK;
constexpr uint32_t kStatusSwapPending = TG_STATUS_SWAP_PENDING;
constexpr uint32_t kStatusLockDown = TG_STATUS_LOCK_DOWN;
constexpr uint32_t kStatusSrcOk = TG_STATUS_SRC_OK;
constexpr uint32_t kStickyDrop = TG_STICKY_DROP;
constexpr uint32_t kSwapPending = TG_CD_SWAP_PENDING;
constexpr uint32_t kSwapActiveBank = TG_CD_SWAP_ACTIVE_BANK;

// Monitor fields are two's complement dB x 256
inline double monitor_db(uint32_t word, int shift) {
  return static_cast<int16_t>(static_cast<uint16_t>(word >> shift)) / 256.0;
}

inline int log2_int(int value) {
  int result = 0;
  while ((1 << result) < value) result++;
  return result;
}

inline std::vector<RegisterSpec> register_map(int ns) {
  int nsym = ns / 2;
  uint32_t bin_mask = (1u << log2_int(8 * ns)) - 1;
  uint32_t ki = static_cast<uint32_t>(3 + log2_int(ns / 8) / 2);
  uint32_t step = static_cast<uint32_t>(log2_int(nsym / 4));
  uint32_t hunt = static_cast<uint32_t>(nsym - nsym / 8);
  return {
      {"ID", 0x000, Access::ro, 0x54470100u | static_cast<uint32_t>(ns & 0xFF), 0},
      {"CTRL", 0x004, Access::rw, 0, 0x3},
      {"STATUS", 0x008, Access::ro, kStatusLockDown, 0},
      {"COMMIT", 0x00C, Access::wp, 0, 0x1},
      {"STICKY", 0x010, Access::w1c, 0, 0xFFFF},
      {"IRQ_EN", 0x014, Access::rw, 0, 0xFFFF},
      {"IRQ_PEND", 0x018, Access::ro, 0, 0},
      {"CNT_CLEAR", 0x01C, Access::wp, 0, 0x1FF},
      {"MODE", 0x020, Access::rw, 0, 0x7},
      {"SEQ_CFG", 0x024, Access::rw, 3, 0xF},
      {"SEQ_TIMEOUT0", 0x040, Access::rw, (1u << 16) | 1u, 0xFFFFFFFF},
      {"SEQ_TIMEOUT1", 0x044, Access::rw, (256u << 16) | 256u, 0xFFFFFFFF},
      {"SEQ_TIMEOUT2", 0x048, Access::rw, (32u << 16) | 512u, 0xFFFFFFFF},
      {"SEQ_TIMEOUT3", 0x04C, Access::rw, (256u << 16) | 64u, 0xFFFFFFFF},
      {"SEQ_TIMEOUT4", 0x050, Access::rw, (64u << 16) | 64u, 0xFFFFFFFF},
      {"SEQ_TIMEOUT5", 0x054, Access::rw, (32u << 16) | 256u, 0xFFFFFFFF},
      {"SEQ_TIMEOUT6", 0x058, Access::rw, (256u << 16) | 1024u, 0xFFFFFFFF},
      {"SEQ_TIMEOUT7", 0x05C, Access::rw, 64u, 0xFFFF},
      {"ING_DESKEW", 0x100, Access::rw, 0, 0xFFFF},
      {"ING_CFG", 0x104, Access::rw, 10u | (1u << 4) | (4u << 8), 0xF1F},
      {"ING_LOS", 0x108, Access::rw, 0x1000u | (16u << 16), 0x1FFFFF},
      {"CD_SPEC", 0x110, Access::rw, static_cast<uint32_t>(ns / 2) | (static_cast<uint32_t>(3 * ns) << 16),
       bin_mask | (bin_mask << 16)},
      {"CD_SWAP", 0x114, Access::wp, 0, 0x1},
      {"TR_LOOP", 0x120, Access::rw, 6u | (ki << 8) | (16u << 16), 0xFF1F1F},
      {"TR_LOCK", 0x124, Access::rw, 0x8000u | (0x4000u << 16), 0xFFFFFFFF},
      {"MIMO_STEP", 0x130, Access::rw, (12u + step) | ((2u + step) << 8) | ((12u + step) << 16), 0x1F1F1F},
      {"MIMO_CMA", 0x134, Access::rw, 0x8000, 0xFFFF},
      {"MIMO_RDE01", 0x138, Access::rw, 0x8008199Bu, 0xFFFFFFFF},
      {"MIMO_RDE2", 0x13C, Access::rw, 0xE674, 0xFFFF},
      {"MIMO_CTRL", 0x140, Access::rw, 24u | (64u << 8) | (0x0C00u << 16), 0xFFFFFFFF},
      {"SRC_CFG", 0x150, Access::rw, 8u | (128u << 8) | (4u << 16), 0xFFF0F},
      {"FOE_KAPPA", 0x160, Access::rw, 16763, 0xFFFF},
      {"FOE_CFG", 0x164, Access::rw, 6u | (8u << 8), 0x1F0F},
      {"FOE_DISAGREE", 0x168, Access::rw, 4096, 0xFFFF},
      {"CPR_CFG", 0x170, Access::rw, 8u | (13491u << 16), 0xFFFF000F},
      {"FRM_CFG", 0x180, Access::rw, hunt | (3u << 8) | (4u << 12), 0xFFFF},
      {"DEMAP_CFG", 0x190, Access::rw, 32u | (8u << 8), 0x1FFF},
      {"CNT_CLIP", 0x200, Access::ro, 0, 0},
      {"CNT_DROP", 0x204, Access::ro, 0, 0},
      {"CNT_SLIP", 0x208, Access::ro, 0, 0},
      {"CNT_PILOT_ERR", 0x20C, Access::ro, 0, 0},
      {"CNT_HEADER_ERR", 0x210, Access::ro, 0, 0},
      {"CNT_PARITY", 0x214, Access::ro, 0, 0},
      {"CNT_COLD", 0x218, Access::ro, 0, 0},
      {"CNT_TIMEOUT", 0x21C, Access::ro, 0, 0},
      {"CNT_EV_LOST", 0x220, Access::ro, 0, 0},
      {"MON_SNR_Q", 0x280, Access::ro, 0, 0},
      {"MON_EVM", 0x284, Access::ro, 0, 0},
      {"MON_TR_FREQ", 0x288, Access::ro, 0, 0},
      {"MON_FOE_FREQ", 0x28C, Access::ro, 0, 0},
      {"MON_TR", 0x290, Access::ro, 0, 0},
      {"MON_PARITY", 0x294, Access::ro, 0, 0},
      {"EV_STATUS", 0x300, Access::ro, 0, 0},
      {"EV_HEAD", 0x304, Access::rp, 0, 0},
      {"EV_STAMP_LO", 0x308, Access::ro, 0, 0},
      {"EV_STAMP_HI", 0x30C, Access::ro, 0, 0},
      {"CYCLE_LO", 0x310, Access::rp, 0, 0},
      {"CYCLE_HI", 0x314, Access::ro, 0, 0},
  };
}

// One address in each gap of the map, and the first word past the coefficient window
inline std::vector<uint16_t> unmapped_addresses(int ns) {
  return {0x028, 0x03C, 0x060, 0x0FC, 0x10C, 0x118, 0x128, 0x144, 0x14C, 0x154, 0x16C, 0x174, 0x184, 0x194,
          0x1FC, 0x224, 0x27C, 0x298, 0x2FC, 0x318, 0x800, 0xFFC, static_cast<uint16_t>(kRegCoef + 32 * ns),
          0xFFFC};
}
