#include <functional>

#include "containment.h"

namespace vgd {

namespace {

constexpr unsigned kDrive = 2;
constexpr uint32_t kDriveTimeout = 1'500;
constexpr uint64_t kWatch = 10'000;

struct Case {
  bool answer_aborts = false;
};

// each drive with TIMEOUT 1,500 fetches its requests and never completes them;
// rings 1 and 2 keep drives 0 and 1 busy meanwhile
void contain(Bench& b, const Case& test_case, const std::vector<unsigned>& drives, std::vector<unsigned>& others) {
  Env& env = b.env;
  std::vector<unsigned> doomed;
  uint32_t mask = 0;
  for (unsigned drive : drives) {
    b.tune(drive, {128, 3, kDriveTimeout});
    DriveConfig& config = env.drive(drive).config();
    config.answer_aborts = test_case.answer_aborts;
    config.abort_victim = false;
    for (unsigned i = 0; i < 6; ++i) {
      doomed.push_back(b.outcomes.post(0, b.read(drive, 0x200 + 0x40 * i, 8 + 8 * i)));
      b.outcomes.expect(doomed.back(), kDriveContained);
    }
    b.faults(drive, [](unsigned, size_t, unsigned, Fault& fault) {
      fault.hang = true;
      return true;
    });
    mask |= 1u << drive;
  }
  b.driver.doorbell(0);
  for (unsigned i = 0; i < 16; ++i) others.push_back(b.outcomes.post(1 + i % 2, b.read(i % 2, 0x4000 + 0x80 * i, 16)));
  b.driver.doorbell(1);
  b.driver.doorbell(2);

  env.run_until([&] { return env.reg_read(kContainedRegister) == mask; }, 20'000, "the hung drives to be contained");
  env.check(env.reg_read(kRegEventStatus) & kEventDriveContained, "EVENT_STATUS[7] not set");
  b.outcomes.wait(doomed, 40'000);
  for (unsigned drive : drives)
    env.check(b.outcomes.aborts_of(drive) >= 1, "no Abort reached drive " + std::to_string(drive));
}

void release_case(Env& env, const Case& test_case) {
  Bench b(env);
  std::vector<unsigned> others;
  contain(b, test_case, {kDrive}, others);
  const uint64_t t = disable(b, kDrive);
  env.note("drive 2 disabled, t = " + std::to_string(t));

  const Release release = poll_release(env, kDrive, t + kWatch);
  env.check(release.cleared, "CONTAINED[2] still set at " + after(release.last_set, t));
  env.note("CONTAINED[2] last read set at " + after(release.last_set, t) + ", first read clear at " +
           after(release.first_clear, t));
  env.check(release.last_set < t + kReleaseBound, "CONTAINED[2] still set in the read at " +
                                                      after(release.last_set, t) + ", clear from the read at " +
                                                      after(release.first_clear, t));
  env.check(env.reg_read(drive_reg(kDrive, 0x00)) == 0, "drive 2 CTRL not zero once the contained bit cleared");

  b.driver.enable_drive(kDrive);
  use_again(b, {kDrive});
  b.outcomes.wait(others, 40'000);
  b.outcomes.finish();
}

// the enable is set again at t + delay, before the bit has been seen clear.
// The release goes on and keeps its bound, and a descriptor taken while the bit
// is still set ends DRIVE_CONTAINED without reaching the drive.
void reenable_case(Env& env, uint64_t delay) {
  Bench b(env);
  std::vector<unsigned> others;
  contain(b, Case{}, {kDrive}, others);
  const uint64_t t = disable(b, kDrive);
  env.note("drive 2 disabled, t = " + std::to_string(t));
  env.step(t + delay - env.cycle());
  b.driver.enable_drive(kDrive);
  env.note("drive 2 enabled again at " + after(env.cycle(), t));

  // a probe request while the bit may still be set; its record must be
  // DRIVE_CONTAINED when a read after the record still sees the bit
  const unsigned probe = b.outcomes.submit(3, b.read(kDrive, 0x7000, 8));
  b.outcomes.allow(probe, kSuccess);
  b.outcomes.allow(probe, kDriveContained);
  bool recorded_while_set = false;
  Release release;
  while (env.cycle() < t + kWatch) {
    const bool recorded = b.outcomes.done(probe);
    const ContainedRead read = read_contained(env, kDrive);
    if (!read.set) {
      release.cleared = true;
      release.first_clear = read.address_cycle;
      break;
    }
    release.last_set = read.address_cycle;
    recorded_while_set = recorded_while_set || recorded;
  }
  env.check(release.cleared, "CONTAINED[2] still set at " + after(release.last_set, t) +
                                 " with the drive enabled again at " + after(t + delay, t));
  env.note("CONTAINED[2] first read clear at " + after(release.first_clear, t) +
           (release.last_set ? ", last read set at " + after(release.last_set, t) : std::string(", never read set")));
  env.check(release.last_set < t + kReleaseBound, "CONTAINED[2] read set at " + after(release.last_set, t) +
                                                      " with the drive enabled again at " + after(t + delay, t) +
                                                      ", clear from the read at " + after(release.first_clear, t));
  b.outcomes.wait({probe}, 20'000);
  env.note("request posted at the re-enable ended " + b.outcomes.request(probe).record.text() +
           (recorded_while_set ? ", recorded while the bit was set" : ", bit clear by its record"));
  if (recorded_while_set) {
    const Outcomes::Tracked& tracked = b.outcomes.request(probe);
    env.check(tracked.record.status == kDriveContained,
              "request taken while CONTAINED[2] was set ended " + tracked.record.text());
    env.check(tracked.commands[0].empty(), "request taken while CONTAINED[2] was set reached the drive");
  }
  env.check(env.reg_read(drive_reg(kDrive, 0x00)) == 1, "drive 2 CTRL does not read enabled and not contained");
  use_again(b, {kDrive});
  b.outcomes.wait(others, 40'000);
  b.outcomes.finish();
}

// four drives contained together and left idle, then disabled 256 cycles
// apart. The bridge visits one tag per cycle, so the disables meet that visit
// at different tags. Each drive is read once at its own t + 1,100.
void idle_case(Env& env) {
  Bench b(env);
  std::vector<unsigned> others;
  const std::vector<unsigned> drives = {2, 3, 4, 5};
  contain(b, Case{}, drives, others);
  env.step(5'000);
  env.check(env.reg_read(kContainedRegister) == 0x3c, "a CONTAINED bit cleared with its drive still enabled");

  const uint64_t start = env.cycle();
  std::vector<uint64_t> t;
  for (size_t n = 0; n < drives.size(); ++n) {
    env.step(start + 256 * n - env.cycle());
    t.push_back(disable(b, drives[n]));
  }
  std::vector<ContainedRead> reads;
  for (size_t n = 0; n < drives.size(); ++n) {
    env.step(t[n] + kReleaseBound - env.cycle());
    reads.push_back(read_contained(env, drives[n]));
  }

  // late bits are followed to their clear for the failure line
  std::vector<uint64_t> clear(drives.size(), 0);
  while (env.cycle() < t[0] + kWatch) {
    const uint32_t contained = env.reg_read(kContainedRegister);
    bool all = true;
    for (size_t n = 0; n < drives.size(); ++n) {
      if (clear[n] == 0 && !((contained >> drives[n]) & 1)) clear[n] = env.lite().address_cycle;
      all = all && clear[n] != 0;
    }
    if (all) break;
  }
  std::string late;
  for (size_t n = 0; n < drives.size(); ++n) {
    if (!reads[n].set) continue;
    late += (late.empty() ? "" : "; ") + std::string("CONTAINED[") + std::to_string(drives[n]) +
            "] still set in the read at " + after(reads[n].address_cycle, t[n]) + ", " +
            (clear[n] ? "clear from the read at " + after(clear[n], t[n]) : "never clear");
  }
  env.check(late.empty(), late);
  for (unsigned drive : drives) b.driver.enable_drive(drive);
  use_again(b, drives);
  b.outcomes.wait(others, 40'000);
  b.outcomes.finish();
}

// descriptors for drive 2 while it is contained and still enabled; the model
// is told of the bit, so it predicts DRIVE_CONTAINED past the DRIVE check
void contained_checks_case(Env& env) {
  Bench b(env);
  std::vector<unsigned> others;
  contain(b, Case{}, {kDrive}, others);
  env.ref().setup().drives[kDrive].contained = true;
  const uint64_t fetched = env.drive(kDrive).commands_fetched;

  struct Probe {
    const char* name;
    std::function<void(Descriptor&)> edit;
    uint8_t status;
    uint8_t detail;
  };
  const std::vector<Probe> probes = {
      {"valid", [](Descriptor&) {}, kDriveContained, kDetailNone},
      {"nsid 0", [](Descriptor& d) { d.nsid = 0; }, kDriveContained, kDetailNone},
      {"nsid above NS_COUNT", [](Descriptor& d) { d.nsid = 9; }, kDriveContained, kDetailNone},
      {"pasid of another ring", [](Descriptor& d) { d.pasid = kRecoveryPasid + 1; }, kDriveContained, kDetailNone},
      {"dst_va off the LBA size", [](Descriptor& d) { d.dst_va += 0x100; }, kDriveContained, kDetailNone},
      {"slba + nlb overflows", [](Descriptor& d) { d.slba = ~0ULL - 3; }, kDriveContained, kDetailNone},
      {"reserved flag bit", [](Descriptor& d) { d.flags |= 0x80; }, kInvalid, kDetailReserved},
      {"opcode 0x07", [](Descriptor& d) { d.opcode = 0x07; }, kInvalid, kDetailOpcode},
  };
  std::vector<unsigned> ids;
  for (size_t i = 0; i < probes.size(); ++i) {
    Descriptor d = b.read(kDrive, 0x6000 + 0x40 * i, 8);
    probes[i].edit(d);
    ids.push_back(b.outcomes.post(3, d));
    const Record& want = env.scoreboard().prediction(ids.back()).expected;
    env.check(want.status == probes[i].status && want.detail == probes[i].detail,
              std::string("reference model predicts ") + want.text() + " for the " + probes[i].name + " descriptor");
  }
  b.driver.doorbell(3);
  b.outcomes.wait(ids, 40'000);
  env.check(b.contained(kDrive), "CONTAINED[2] cleared with the drive still enabled");
  for (size_t i = 0; i < probes.size(); ++i)
    env.note(std::string(probes[i].name) + " descriptor ended " + b.outcomes.request(ids[i]).record.text());
  env.check(env.drive(kDrive).commands_fetched == fetched, "drive 2 fetched a command while contained");

  disable(b, kDrive);
  env.run_until([&] { return !b.contained(kDrive); }, kReleaseBound + 200, "CONTAINED[2] to clear after the disable");
  env.ref().setup().drives[kDrive].contained = false;
  b.driver.enable_drive(kDrive);
  use_again(b, {kDrive});
  b.outcomes.wait(others, 40'000);
  b.outcomes.finish();
}

// the testbench side of the Q-channel
struct StopController : ClockedModel {
  using ClockedModel::ClockedModel;
  bool qreqn = true;
  uint64_t accepted = kNever;
  uint64_t denied = kNever;
  unsigned valids = 0;  // cycles with an input valid while qreqn was low

  void drive(Vvgd_top& dut) override { dut.qreqn = qreqn; }
  void sample(Vvgd_top& dut) override {
    if (qreqn) return;
    if (dut.s_axil_awvalid || dut.s_axil_wvalid || dut.s_axil_arvalid || dut.s_axi_awvalid || dut.s_axi_wvalid ||
        dut.s_axi_arvalid || dut.ats_inv_valid || dut.ats_tcpl_valid || dut.ats_prgrsp_valid)
      ++valids;
    if (!dut.qacceptn && accepted == kNever) accepted = cycle;
    if (dut.qdeny && denied == kNever) denied = cycle;
  }
  void reset() override { qreqn = true; }
};

// asks for a stop, returns true when accepted, and leaves the bridge running again
bool ask_stop(Env& env, StopController& stop) {
  stop.accepted = stop.denied = kNever;
  stop.valids = 0;
  stop.qreqn = false;
  env.run_until([&] { return stop.accepted != kNever || stop.denied != kNever; }, 200, "an answer to qreqn");
  const bool accepted = stop.accepted != kNever;
  env.check(stop.valids == 0, "an input valid was offered while qreqn was low, so the answer tells nothing");
  stop.qreqn = true;
  env.run_until([&] { return env.dut().qacceptn && !env.dut().qdeny; }, 8, "the run state after qreqn rose");
  return accepted;
}

// drive 2 leaves its Aborts unanswered and is contained. Its Aborts keep a
// stop from being accepted until the bit clears after the disable.
void contained_stop_case(Env& env) {
  StopController& stop = env.own<StopController>();
  Bench b(env);
  std::vector<unsigned> others;
  contain(b, Case{}, {kDrive}, others);
  b.outcomes.wait(others, 40'000);
  env.run_until([&] { return env.link().idle() && env.hbm().idle() && env.host().idle() && env.agent().idle(); },
                20'000, "the other drives' traffic to drain");
  env.step(500);

  env.check(b.contained(kDrive), "CONTAINED[2] cleared with the drive still enabled");
  env.check(!ask_stop(env, stop), "stop accepted while contained drive 2 holds unanswered Aborts");
  env.step(2'000);
  env.check(!ask_stop(env, stop), "stop accepted 2,000 cycles later with the Aborts still unanswered");

  const uint64_t t = disable(b, kDrive);
  const Release release = poll_release(env, kDrive, t + kWatch);
  env.check(release.cleared, "CONTAINED[2] still set at " + after(release.last_set, t));
  env.step(64);
  env.check(ask_stop(env, stop), "stop denied once CONTAINED[2] cleared with the drive disabled and idle, clear from " +
                                     after(release.first_clear, t));

  b.driver.enable_drive(kDrive);
  use_again(b, {kDrive});
  b.outcomes.finish();
}

}  // namespace

// a contained drive's descriptors skip the checks after DRIVE
VGD_TEST(contained_drive_skips_checks) { contained_checks_case(env); }

// unanswered Aborts of a contained drive are in flight until its bit clears
VGD_TEST(contained_aborts_hold_stop) { contained_stop_case(env); }

// disabled in the cycles after the last record of the drive
VGD_TEST(containment_release_at_last_end) { release_case(env, Case{}); }

// disabled 5,000 cycles after the last record, one read at t + 1,100
VGD_TEST(containment_release_after_idle) { idle_case(env); }

// the drive answers its Aborts and leaves the aborted commands hung
VGD_TEST(containment_release_aborts_answered) {
  Case test_case;
  test_case.answer_aborts = true;
  release_case(env, test_case);
}

// enabled again at t + 1,104, just past the bound, without reading CONTAINED first
VGD_TEST(containment_reenable_past_bound) { reenable_case(env, 1'104); }

// enabled again at t + 300, well inside the bound
VGD_TEST(containment_reenable_early) { reenable_case(env, 300); }

}  // namespace vgd
