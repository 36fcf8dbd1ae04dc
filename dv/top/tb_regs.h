#pragma once
#include <cstdint>

namespace tb {

// REGISTER MAP
constexpr uint16_t kRegId = 0x0000;
constexpr uint16_t kRegCtrl = 0x0004;
constexpr uint16_t kRegHddIter = 0x0008;
constexpr uint16_t kRegEmsIter = 0x000C;
constexpr uint16_t kRegCycleLimit = 0x0010;
constexpr uint16_t kRegErasedThr = 0x0014;
constexpr uint16_t kRegAbort = 0x0018;
constexpr uint16_t kRegStatus = 0x001C;
constexpr uint16_t kRegIrqStatus = 0x0020;
constexpr uint16_t kRegIrqEnable = 0x0024;
constexpr uint16_t kRegVersion = 0x0028;
constexpr uint16_t kRegStatBase = 0x0100;
constexpr uint16_t kRegCodeBase = 0x1000;
constexpr uint16_t kRegCodeStride = 0x0400;
constexpr uint16_t kRegCodeCtrl = 0x000;
constexpr uint16_t kRegCodeGeom = 0x004;
constexpr uint16_t kRegCodeEntry = 0x100;
constexpr uint16_t kRegLlrBase = 0x4000;

constexpr uint32_t kIdValue = 0x42474E31;
constexpr uint32_t kVersionValue = 0x00010000;  // release 1.0, major in [31:16], minor in [15:0]
constexpr uint32_t kCtrlEsd = 1u << 0;
constexpr uint32_t kCtrlFallback = 1u << 1;
constexpr uint32_t kCtrlReset = kCtrlFallback;

constexpr int kIrqCpl = 0;
constexpr int kIrqDup = 1;
constexpr int kIrqAbort = 2;
constexpr int kIrqLoad = 3;

constexpr int kStatCpl = 0;
constexpr int kStatFastIter = 16;
constexpr int kStatSoftIter = 17;
constexpr int kStatSoftCycles = 18;
constexpr int kStatFlip01 = 19;
constexpr int kStatFlip10 = 20;
constexpr int kStatDupTag = 21;
constexpr int kStatAbortIgn = 22;
constexpr int kStats = 23;

inline uint16_t code_reg(int code, uint16_t offset) { return kRegCodeBase + kRegCodeStride * code + offset; }
inline uint16_t entry_reg(int code, int layer, int column) {
  return code_reg(code, kRegCodeEntry + 0x100 * layer + 4 * column);
}

// Wait states of an access by the register specification, or -1 for a CODE_CTRL write, whose
// wait states depend on the code's state
inline int apb_wait_states(bool write, uint16_t address) {
  const uint16_t code_end = kRegCodeBase + 8 * kRegCodeStride;
  if (address < kRegCodeBase || address >= code_end || (address & 3) != 0) return 0;
  const uint16_t offset = (address - kRegCodeBase) % kRegCodeStride;
  if (offset == kRegCodeCtrl) return write ? -1 : 0;
  const int columns = 36;
  const bool entry = offset >= kRegCodeEntry && offset < kRegCodeEntry + 0x200 && (offset & 0xFF) / 4 < columns;
  return entry && !write ? 1 : 0;
}
inline uint16_t llr_reg(int die, int entry) { return kRegLlrBase + 0x40 * die + 4 * entry; }
inline uint16_t stat_reg(int index) { return kRegStatBase + 4 * index; }

// COMMAND HEADER
constexpr int kOpDecodeHard = 1;
constexpr int kOpDecodeSoft = 2;
constexpr int kOpEncode = 3;
constexpr int kOpAbort = 4;

// AXI4
constexpr int kAxiReadId = 0;
constexpr int kAxiWriteId = 1;
constexpr int kAxiMaxBeats = 16;
constexpr int kAxiOutstanding = 16;
constexpr int kAxiBoundary = 512;
constexpr int kBeatBytes = 32;

// LIMITS
constexpr int kTags = 32;
constexpr int kPages = 8;
constexpr int kCodes = 8;
constexpr int kLoadWaitMax = 512;
constexpr int kSweepCycles = 32;
constexpr int kIdleEnableCycles = 16;

}  // namespace tb
