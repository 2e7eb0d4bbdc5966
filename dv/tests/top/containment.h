#pragma once

#include <string>
#include <vector>

#include "recovery.h"

namespace vgd {

constexpr uint64_t kReleaseBound = 1'100;

// one CONTAINED read, with the cycle of its AR handshake
struct ContainedRead {
  uint64_t address_cycle = 0;
  bool set = false;
};

inline ContainedRead read_contained(Env& env, unsigned drive) {
  ContainedRead read;
  read.set = (env.reg_read(kContainedRegister) >> drive) & 1;
  read.address_cycle = env.lite().address_cycle;
  return read;
}

// first read that saw the bit clear, polling back to back from now on
struct Release {
  bool cleared = false;
  uint64_t last_set = 0;     // AR cycle of the last read that saw the bit set
  uint64_t first_clear = 0;  // AR cycle of the first read that saw it clear
};

inline Release poll_release(Env& env, unsigned drive, uint64_t until) {
  Release release;
  while (env.cycle() < until) {
    const ContainedRead read = read_contained(env, drive);
    if (!read.set) {
      release.cleared = true;
      release.first_clear = read.address_cycle;
      return release;
    }
    release.last_set = read.address_cycle;
  }
  return release;
}

inline std::string after(uint64_t cycle, uint64_t t) { return "t + " + std::to_string(cycle - t); }

// the driver resets the drive and clears CTRL[0]; returns t, the cycle in
// which the write's B response was taken
inline uint64_t disable(Bench& b, unsigned drive) {
  Env& env = b.env;
  env.drive(drive).controller_reset();
  b.faults(drive, [](unsigned, size_t, unsigned, Fault&) { return false; });
  env.drive(drive).config().answer_aborts = true;
  env.drive(drive).config().abort_victim = true;
  b.driver.disable_drive(drive);
  return env.cycle();
}

// new requests on the drives complete SUCCESS through them, with their data
inline void use_again(Bench& b, const std::vector<unsigned>& drives) {
  Env& env = b.env;
  std::vector<uint64_t> fetched;
  std::vector<unsigned> again;
  for (unsigned drive : drives) {
    fetched.push_back(env.drive(drive).commands_fetched);
    for (unsigned i = 0; i < 4; ++i) {
      again.push_back(b.outcomes.post(3, b.read(drive, 0x8000 + 0x40 * i, 24)));
      b.outcomes.expect(again.back(), kSuccess);
    }
  }
  b.driver.doorbell(3);
  b.outcomes.wait(again, 40'000);
  for (unsigned id : again) b.driver.check_data(id, false);
  for (size_t n = 0; n < drives.size(); ++n) {
    const uint64_t count = env.drive(drives[n]).commands_fetched - fetched[n];
    env.check(count >= 4, "drive " + std::to_string(drives[n]) + " fetched " + std::to_string(count) +
                              " commands after it was enabled again, want at least 4");
  }
  env.check(env.reg_read(kContainedRegister) == 0, "CONTAINED not zero after the requests on the enabled drives");
}

}  // namespace vgd
