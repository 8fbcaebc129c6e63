#include "common.h"

namespace ctg::tests {

namespace {

namespace reg = harness::reg;

struct ResetValue {
  uint32_t address;
  uint32_t value;
  const char* name;
};

}  // namespace

// Identification, reset values of the shadow set, read-back with byte
// strobes, and DECERR on addresses outside the map of the build
CTG_TEST(registers_reset_and_map) {
  Bench bench(ctx.seed);
  bench.power_on();
  Device& dut = bench.dut();
  dut.host.set_delays(6, 40);

  ctx.check(dut.host.read(reg::kId) == reg::kIdValue, "ID reads wrong");
  const uint32_t build = dut.host.read(reg::kBuild);
  ctx.check(build == (harness::kFullBuild ? reg::kBuildFull : reg::kBuildHead),
            format("BUILD reads 0x%08x", build));

  // Reset values
  const ResetValue resets[] = {
      {reg::kCtrl, 0, "CTRL"},
      {reg::kStatus, 0, "STATUS"},
      {reg::kGeneration, 0, "GENERATION"},
      {reg::kIrqStatus, 0, "IRQ_STATUS"},
      {reg::kIrqEnable, 0, "IRQ_ENABLE"},
      {reg::kErrStatus, 0, "ERR_STATUS"},
      {reg::kSkippedChirps, 0, "SKIPPED_CHIRPS"},
      {reg::kFrameChirps, 0, "FRAME_CHIRPS"},
      {reg::kFrameStatus, 0, "FRAME_STATUS"},
      {reg::kFrameNumber, 0, "FRAME_NUMBER"},
      {reg::kStartGen, 0, "START_GEN"},
      {reg::kFrameSize, 0x0109060C, "FRAME_SIZE"},
      {reg::kFramePeriod, 2500000, "FRAME_PERIOD"},
      {reg::kFrameLimit, 0, "FRAME_LIMIT"},
      {reg::kTimingCtrl, 0xACE10004, "TIMING_CTRL"},
      {reg::kSyncTimeout, 5000000, "SYNC_TIMEOUT"},
      {reg::profile(0, 0), 200, "PROFILE[0].IDLE"},
      {reg::profile(3, 1), 1025, "PROFILE[3].RAMP_LEN"},
      {reg::profile(2, 2), 1, "PROFILE[2].ADC_START"},
      {reg::profile(1, 3), 10, "PROFILE[1].TX_LEAD"},
      {reg::slot(0, 0), 1u << 0, "SLOT[0].CTRL"},
      {reg::slot(11, 0), 1u << 11, "SLOT[11].CTRL"},
      {reg::slot(5, 1), 0, "SLOT[5].PHASE_A"},
      {reg::kAdcCtrl, 0x00000A00, "ADC_CTRL"},
      {0x280, 0x08024060, "IFM_CTRL"},
      {0x284, 256, "IFM_MIN"},
      {reg::kRangeCtrl, 0x00000090, "RANGE_CTRL"},
      {reg::kRangeSel, 0x02000000, "RANGE_SEL"},
  };
  // Registers of the end unit each build contains
  const ResetValue head_resets[] = {
      {0x2A0, 0, "OUT_DST_LO"},         {0x2A4, 0, "OUT_DST_HI"},  {0x2A8, 0, "OUT_SRC_LO"},
      {0x2AC, 0, "OUT_SRC_HI"},         {0x2B0, 0x88B5, "OUT_ETHERTYPE"}, {0x2B4, 16, "OUT_PAIRS"},
  };
  const ResetValue full_resets[] = {
      {0x2C0, 0x00000000, "CUBE_A_MANT low"}, {0x2C4, 0x00, "CUBE_A_MANT high"},
      {0x2C8, 0x08000000, "CUBE_A_EXP low"},  {0x2CC, 0x00, "CUBE_A_EXP high"},
      {0x2D0, 0x10000000, "CUBE_B_MANT low"}, {0x2D4, 0x00, "CUBE_B_MANT high"},
      {0x2D8, 0x18000000, "CUBE_B_EXP low"},  {0x2DC, 0x00, "CUBE_B_EXP high"},
      {0x0C4, 0, "CUBE_STATUS"},              {0x048, 0, "AXI_ERR_INFO"},
  };
  std::vector<ResetValue> all(std::begin(resets), std::end(resets));
  if (harness::kFullBuild) {
    all.insert(all.end(), std::begin(full_resets), std::end(full_resets));
  } else {
    all.insert(all.end(), std::begin(head_resets), std::end(head_resets));
  }
  for (const ResetValue& entry : all) {
    const uint32_t value = dut.host.read(entry.address);
    ctx.check(value == entry.value,
              format("%s reads 0x%08x after reset, 0x%08x expected", entry.name, value, entry.value));
  }
  for (unsigned e = 0; e < reg::kErrors; ++e)
    ctx.check(read_err_count(dut, e) == 0, format("ERR_COUNT[%u] not zero after reset", e));

  // Read-back, byte strobes and reserved bits
  dut.host.write(reg::kFramePeriod, 0x12345678);
  ctx.check(dut.host.read(reg::kFramePeriod) == 0x12345678, "FRAME_PERIOD read-back");
  dut.host.write(reg::kFramePeriod, 0xAABBCCDD, 0x5);
  ctx.check(dut.host.read(reg::kFramePeriod) == 0x12BB56DD,
            format("FRAME_PERIOD after strobes 0101 reads 0x%08x, 0x12BB56DD expected", dut.host.read(reg::kFramePeriod)));
  dut.host.write(reg::profile(1, 0), 0xFFFFFFFF);
  ctx.check(dut.host.read(reg::profile(1, 0)) == 0xFFFF, "PROFILE[1].IDLE reserved bits do not read zero");
  dut.host.write(reg::slot(3, 0), 0xFFFFFFFF);
  ctx.check(dut.host.read(reg::slot(3, 0)) == 0x00030FFF, "SLOT[3].CTRL reserved bits do not read zero");
  dut.host.write(reg::kIrqEnable, 0xFFFFFFFF);
  const uint32_t enable = dut.host.read(reg::kIrqEnable);
  const uint32_t enable_bits = harness::kFullBuild ? 0x1F : 0x1B;  // DETECTIONS is a full-build bit
  ctx.check(enable == enable_bits || enable == 0x1F,
            format("IRQ_ENABLE reads 0x%08x after writing all ones", enable));
  if (enable != enable_bits) ctx.note(format("IRQ_ENABLE.DETECTIONS is writable in the %s build", harness::kBuildName));

  // Addresses outside the map of this build
  std::vector<uint32_t> absent = {0x078, 0x0FC, 0x114, 0x224, 0x2E0, 0xFFC};
  if (harness::kFullBuild) {
    for (uint32_t address = 0x2A0; address <= 0x2B4; address += 4) absent.push_back(address);
  } else {
    absent.push_back(reg::kAxiErrInfo);
    absent.push_back(reg::kCubeRelease);
    absent.push_back(reg::kCubeStatus);
    for (uint32_t address = 0x2C0; address <= 0x2DC; address += 4) absent.push_back(address);
  }
  for (uint32_t address : absent) {
    const unsigned read = dut.host.read_response(address);
    const unsigned write = dut.host.write_response(address, 0);
    ctx.check(read == reg::kDecerr && write == reg::kDecerr,
              format("0x%03x: read response %u, write response %u, DECERR (3) expected", address, read, write));
  }

  // An invalid shadow set is refused
  dut.host.write(reg::kFrameSize, 0x0109060D);  // 13 slots
  dut.host.write(reg::kCtrl, reg::kApply);
  dut.host.poll(reg::kCtrl, reg::kApply, 0, 20000, "refused APPLY to clear");
  ctx.check((dut.host.read(reg::kErrStatus) >> reg::err::kConfigRefused) & 1, "CONFIG_REFUSED not raised");
  ctx.check(read_err_count(dut, reg::err::kConfigRefused) == 1, "ERR_COUNT[CONFIG_REFUSED] not 1");
  ctx.check((dut.host.read(reg::kGeneration) & 0xff) == 0, "a refused APPLY made a generation");
}

}  // namespace ctg::tests
