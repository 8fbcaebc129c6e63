#pragma once

#include <cstdint>

// Register map of the AXI4-Lite port, as the interface specification gives it
namespace ctg::harness::reg {

// CONTROL AND STATUS
constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kGeneration = 0x010;
constexpr uint32_t kIrqStatus = 0x014;
constexpr uint32_t kIrqEnable = 0x018;
constexpr uint32_t kErrStatus = 0x01C;
constexpr uint32_t kErrCount = 0x020;  // + 4 e
constexpr uint32_t kAxiErrInfo = 0x048;
constexpr uint32_t kSkippedChirps = 0x04C;
constexpr uint32_t kFrameStatus = 0x050;
constexpr uint32_t kFrameNumber = 0x054;
constexpr uint32_t kFrameTimeLo = 0x058;
constexpr uint32_t kFrameTimeHi = 0x05C;
constexpr uint32_t kStartNumber = 0x060;
constexpr uint32_t kStartGen = 0x064;
constexpr uint32_t kAcqCycles = 0x068;
constexpr uint32_t kFrameChirps = 0x06C;  // [15:0] NO_BUFFER, [31:16] SAMPLES_LOST
constexpr uint32_t kTableAddr = 0x070;
constexpr uint32_t kTableData = 0x074;
constexpr uint32_t kIfmHits = 0x080;  // + 4 r
constexpr uint32_t kCubeRelease = 0x0C0;
constexpr uint32_t kCubeStatus = 0x0C4;
constexpr uint32_t kBeStatus = 0x0C8;
constexpr uint32_t kDopplerCycles = 0x0CC;
constexpr uint32_t kAoaCycles = 0x0D0;
constexpr uint32_t kListCycles = 0x0D4;
constexpr uint32_t kLatencyCycles = 0x0D8;
constexpr uint32_t kListFrame = 0x0DC;
constexpr uint32_t kListCount = 0x0E0;
constexpr uint32_t kListOverwrites = 0x0E4;

// SHADOWED CONFIGURATION
constexpr uint32_t kFrameSize = 0x100;
constexpr uint32_t kFramePeriod = 0x104;
constexpr uint32_t kFrameLimit = 0x108;
constexpr uint32_t kTimingCtrl = 0x10C;
constexpr uint32_t kSyncTimeout = 0x110;
constexpr uint32_t kProfile = 0x120;  // + 16 p
constexpr uint32_t kSlot = 0x160;     // + 16 t
constexpr uint32_t kAdcCtrl = 0x220;
constexpr uint32_t kRangeCtrl = 0x290;
constexpr uint32_t kRangeSel = 0x294;
constexpr uint32_t kOutPairs = 0x2B4;
constexpr uint32_t kCubeAMant = 0x2C0;  // low word, then [7:0] of the high word
constexpr uint32_t kCubeAExp = 0x2C8;
constexpr uint32_t kCubeBMant = 0x2D0;
constexpr uint32_t kCubeBExp = 0x2D8;
constexpr uint32_t kBackend = 0x300;
constexpr uint32_t kDopplerCtrl = 0x304;
constexpr uint32_t kCfarCtrl = 0x310;
constexpr uint32_t kCfarRange = 0x314;
constexpr uint32_t kCfarDoppler = 0x318;
constexpr uint32_t kCfarScale = 0x31C;
constexpr uint32_t kListDepth = 0x320;
constexpr uint32_t kListABase = 0x328;  // low word, then [7:0] of the high word
constexpr uint32_t kListBBase = 0x330;
constexpr uint32_t kAoaCtrl = 0x340;
constexpr uint32_t kAoaGrid = 0x344;

// Tables of TABLE_ADDR[23:16]
constexpr unsigned kTableRangeWindow = 0;
constexpr unsigned kTableTaper = 1;
constexpr unsigned kTableDopplerWindow = 2;
constexpr unsigned kTableCfarWeights = 3;
constexpr unsigned kTableCalibration = 4;
constexpr unsigned kTableTdmStep = 7;

constexpr uint32_t profile(unsigned p, unsigned field) { return kProfile + 16 * p + 4 * field; }
constexpr uint32_t slot(unsigned t, unsigned word) { return kSlot + 16 * t + 4 * word; }
constexpr uint32_t err_count(unsigned e) { return kErrCount + 4 * e; }

// CTRL
constexpr uint32_t kRun = 1u << 0;
constexpr uint32_t kApply = 1u << 1;
constexpr uint32_t kAbort = 1u << 2;
constexpr uint32_t kCubeHold = 1u << 3;
constexpr uint32_t kBackendPause = 1u << 4;

// STATUS
constexpr uint32_t kRunning = 1u << 0;
constexpr uint32_t kCommitPending = 1u << 1;
constexpr uint32_t kApplyQueued = 1u << 2;
constexpr uint32_t kAbortBusy = 1u << 3;
constexpr uint32_t kConfigured = 1u << 4;
constexpr uint32_t kFrameActive = 1u << 5;

// IRQ_STATUS
constexpr uint32_t kIrqFrameStart = 1u << 0;
constexpr uint32_t kIrqFrameDone = 1u << 1;
constexpr uint32_t kIrqDetections = 1u << 2;
constexpr uint32_t kIrqConfigApplied = 1u << 3;
constexpr uint32_t kIrqError = 1u << 4;

// ERR_STATUS bits, also ERR_COUNT indices
namespace err {
enum Error : unsigned {
  kChirpOverrun = 0,
  kFifoOverflow = 1,
  kFrameOverrun = 2,
  kFrameDropped = 3,
  kFrameAborted = 4,
  kAxiError = 5,
  kListOverflow = 6,
  kConfigRefused = 7,
  kSyncTimeout = 8,
};
}  // namespace err
constexpr unsigned kErrors = 9;

// FRAME_STATUS
constexpr uint32_t kFrameGenMask = 0xff;
constexpr uint32_t kFrameBufferB = 1u << 8;
constexpr uint32_t kFrameChirpOverrun = 1u << 9;
constexpr uint32_t kFrameFrameOverrun = 1u << 10;
constexpr uint32_t kFrameBad = 1u << 11;
constexpr uint32_t kFrameDropped = 1u << 12;
constexpr uint32_t kFrameAborted = 1u << 13;
constexpr uint32_t kFrameIfmHit = 1u << 14;
constexpr uint32_t kFrameValid = 1u << 15;

// BE_STATUS
constexpr uint32_t kBePhaseMask = 0x3;
constexpr uint32_t kBePhaseIdle = 0;
constexpr uint32_t kBePhaseDoppler = 1;
constexpr uint32_t kBePhaseAoa = 2;
constexpr uint32_t kBePhaseList = 3;
constexpr uint32_t kBeBufferB = 1u << 4;
constexpr uint32_t kBeQueuedA = 1u << 8;
constexpr uint32_t kBeQueuedB = 1u << 9;

// AXI write IDs (AXI_ERR_INFO clients)
constexpr unsigned kClientFrontEnd = 0;
constexpr unsigned kClientDoppler = 1;
constexpr unsigned kClientList = 2;
constexpr unsigned kClientAngle = 3;  // read errors only

// IDENTIFICATION
constexpr uint32_t kIdValue = 0x43544731;
constexpr uint32_t kBuildHead = 0x00000100;
constexpr uint32_t kBuildFull = 0x00000101;

// AXI responses
constexpr unsigned kOkay = 0;
constexpr unsigned kSlverr = 2;
constexpr unsigned kDecerr = 3;

}  // namespace ctg::harness::reg
