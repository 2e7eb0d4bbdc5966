#pragma once

#include <map>
#include <memory>
#include <set>

#include "common.h"
#include "outcome.h"

namespace vgd {

constexpr uint32_t kContainedRegister = 0x0064;
constexpr uint32_t kEventTimedOut = 1u << 6;
constexpr uint32_t kEventDriveContained = 1u << 7;
constexpr uint32_t kRecoveryPasid = 23;

inline bool retryable(uint16_t status) { return (status & (1u << 14)) == 0; }

// a register sampled by one read, somewhere between start and end
struct Sample {
  uint64_t start = 0;
  uint64_t end = 0;
  uint32_t value = 0;
};

inline Sample sample(Env& env, uint32_t address) {
  Sample s;
  s.start = env.cycle();
  s.value = env.reg_read(address);
  s.end = env.cycle();
  return s;
}

// a bridge brought up with every drive enabled, rings 0 to 3 set up and the
// scoreboard replaced by an outcome tracker
struct Bench {
  Env& env;
  Driver driver;
  Buffers buffers;
  Outcomes outcomes;

  explicit Bench(Env& env, const DriverConfig& config = {}, unsigned region = 0)
      : env(env), driver(env), buffers(driver, kRecoveryPasid, region), outcomes(env, driver) {
    env.reset();
    set_drive_latency(env, 300, 200);
    driver.bring_up(config);
    RingConfig ring;
    ring.pasid = kRecoveryPasid;
    ring.credit = 256;
    for (unsigned r = 0; r < 4; ++r) driver.setup_ring(r, ring);
  }

  void replay_limit(unsigned limit) {
    env.reg_write(kRegReplayLimit, limit);
    outcomes.set_replay_limit(limit);
  }

  // blocks of 512 bytes from slba, into fresh local 4 KiB pages unless told
  Descriptor read(unsigned drive, uint64_t slba, unsigned blocks, PageSize size = PageSize::k4K, bool host = false) {
    uint64_t dst = buffers.destination(uint64_t{blocks} * 512, size, host);
    return read_descriptor(drive, 1, slba, static_cast<uint16_t>(blocks - 1), dst, buffers.completion(),
                           static_cast<uint16_t>(slba), kRecoveryPasid, false);
  }

  unsigned submit(unsigned ring, const Descriptor& descriptor) { return outcomes.submit(ring, descriptor); }

  // a drive's requests fault on the submissions the rule picks
  void faults(unsigned drive, std::function<bool(unsigned id, size_t command, unsigned attempt, Fault&)> rule) {
    env.drive(drive).fault_hook = [this, drive, rule](const Sqe& sqe, Fault& fault) {
      unsigned id = 0;
      size_t command = 0;
      unsigned attempt = 0;
      if (!outcomes.locate(drive, sqe, id, command, attempt)) return false;
      return rule(id, command, attempt, fault);
    };
  }

  void tune(unsigned drive, const DriveTuning& tuning) {
    driver.disable_drive(drive);
    driver.tune_drive(drive, tuning);
    driver.enable_drive(drive);
  }

  bool contained(unsigned drive) { return (env.reg_read(kContainedRegister) >> drive) & 1; }

  // the rules capture this bench, which ends before the environment's last drain
  ~Bench() {
    for (unsigned d = 0; d < 8; ++d) env.drive(d).fault_hook = nullptr;
  }
};

}  // namespace vgd
