#include <array>
#include <map>

#include "recovery.h"

namespace vgd {

namespace {

uint32_t mailbox_reg(unsigned drive, uint32_t offset) { return 0x4000 + 0x80 * drive + offset; }

void mailbox_submit(Env& env, unsigned drive, uint32_t dword0) {
  for (unsigned n = 0; n < 16; ++n) env.reg_write(mailbox_reg(drive, 4 * n), n == 0 ? dword0 : 0);
  env.reg_write(mailbox_reg(drive, 0x40), 1);
}

// a register sampled by one read, somewhere between start and end
struct Sample {
  uint64_t start = 0;
  uint64_t end = 0;
  uint32_t value = 0;
};

Sample sample(Env& env, uint32_t address) {
  Sample s;
  s.start = env.cycle();
  s.value = env.reg_read(address);
  s.end = env.cycle();
  return s;
}

// Outside models without random timing, so that a phase run again after a
// reset repeats every handshake in the same cycle. Memory is cleared because
// each phase maps the same buffers again.
void steady(Env& env) {
  env.hbm().store().clear();
  env.host().store().clear();
  for (unsigned d = 0; d < kNumDrives; ++d) {
    env.drive(d).set_silent(false);
    DriveConfig& config = env.drive(d).config();
    config.latency_jitter = 0;
    config.random_split = false;
    config.reorder = false;
  }
  for (MemModel* memory : {&env.hbm(), &env.host()}) {
    memory->config().latency_jitter = 0;
    memory->config().reorder = false;
  }
  env.agent().options().latency_jitter = 0;
  env.agent().options().in_order = true;
}

}  // namespace

// An Abort for a drive disabled before it reaches the admin SQ is dropped
// without holding back the mailbox entries or Aborts of other drives, and the
// drive is contained because the Abort is never answered
VGD_TEST(disabled_drive_abort_and_mailbox) {
  constexpr uint32_t kDriveTimeout = 6'000;
  Bench b(env);
  b.tune(3, {128, 3, kDriveTimeout});
  b.tune(6, {128, 3, kDriveTimeout});
  DriveConfig& drive3 = env.drive(3).config();
  drive3.answer_aborts = false;
  drive3.abort_latency = 1'000'000;

  // two commands found while drive 3 is enabled, two after it is disabled
  std::vector<unsigned> doomed;
  for (unsigned i = 0; i < 2; ++i) doomed.push_back(b.outcomes.post(0, b.read(3, 0x100 + 0x10 * i, 8)));
  b.driver.doorbell(0);
  b.faults(3, [](unsigned, size_t, unsigned, Fault& fault) {
    fault.hang = true;
    return true;
  });
  env.step(2'500);
  for (unsigned i = 2; i < 4; ++i) doomed.push_back(b.outcomes.post(0, b.read(3, 0x100 + 0x10 * i, 8)));
  b.driver.doorbell(0);
  for (unsigned id : doomed) b.outcomes.expect(id, kDriveContained);
  env.run_until([&] { return env.drive(3).commands_fetched == 4; }, 20'000, "drive 3 to fetch four commands");

  // a mailbox command that drive 3 holds unanswered
  mailbox_submit(env, 3, 0x06);
  env.run_until([&] { return env.reg_read(kTimeoutCountRegister) >= 2; }, kDriveTimeout + 4'000,
                "the first two commands of drive 3 to time out");
  env.run_until([&] { return b.outcomes.aborts_of(3) == 2; }, 5'000, "drive 3 to fetch two Aborts");
  env.check(env.reg_read(kTimeoutCountRegister) == 2, "more than two commands timed out before the disable");
  env.drive(3).stop();
  b.driver.disable_drive(3);
  const uint64_t disabled = env.cycle();

  // the last two commands are found with drive 3 disabled, so their Aborts are dropped
  env.run_until([&] { return env.reg_read(kTimeoutCountRegister) == 4; }, kDriveTimeout,
                "the last two commands of drive 3 to time out");
  env.step(200);

  // mailbox entries of other drives go through at once
  for (unsigned drive : {1u, 5u}) {
    mailbox_submit(env, drive, 0x06);
    env.run_until([&] { return (env.reg_read(mailbox_reg(drive, 0x44)) & 3) == 2; }, 3'000,
                  "mailbox command of drive " + std::to_string(drive) + " behind the dropped Aborts");
    env.reg_write(mailbox_reg(drive, 0x44), 2);
  }

  // disabling drive 3 ended its own mailbox command
  env.run_until([&] { return (env.reg_read(mailbox_reg(3, 0x44)) & 1) == 0; }, 2'000,
                "busy of drive 3's mailbox to clear, " + std::to_string(env.cycle() - disabled) +
                    " cycles after the disable");
  env.check((env.reg_read(mailbox_reg(3, 0x44)) & 2) == 0, "done set for the mailbox command of a disabled drive");

  // and so do Aborts of other drives, within the detection bound
  unsigned other = b.submit(1, b.read(6, 0x200, 8));
  b.faults(6, [&](unsigned id, size_t, unsigned attempt, Fault& fault) {
    fault.hang = id == other && attempt == 0;
    return fault.hang;
  });
  env.run_until([&] { return b.outcomes.attempts(other) == 1; }, 10'000, "drive 6 to fetch its command");
  const uint64_t fetched = b.outcomes.request(other).commands[0][0].fetch_cycle;
  env.run_until([&] { return b.outcomes.aborts_of(6) == 1; }, kDriveTimeout + 3'000,
                "the Abort of drive 6 behind the dropped Aborts of drive 3");
  env.check(b.outcomes.aborts().back().cycle <= fetched + kDriveTimeout + 1'100 + 500,
            "Abort of drive 6 fetched " + std::to_string(b.outcomes.aborts().back().cycle - fetched) +
                " cycles after its command, beyond TIMEOUT + 1,100 and the admin fetch");

  // the dropped Aborts are never answered, so drive 3 is contained and its commands end
  env.run_until([&] { return b.contained(3); }, 3 * kDriveTimeout, "drive 3 to be contained");
  env.check(env.reg_read(kRegEventStatus) & kEventDriveContained, "EVENT_STATUS[7] not set");
  b.outcomes.wait(doomed, 50'000);
  env.run_until([&] { return !b.contained(3); }, 5'000, "CONTAINED[3] to clear with the drive disabled");

  // enabled again, drive 3 never sees the dropped Aborts and serves a new request
  env.drive(3).controller_reset();
  env.drive(3).set_silent(false);
  drive3.answer_aborts = true;
  drive3.abort_latency = 50;
  env.drive(3).fault_hook = nullptr;
  b.driver.enable_drive(3);
  unsigned again = b.submit(2, b.read(3, 0x400, 8));
  b.outcomes.wait({again}, 50'000);
  env.check(b.outcomes.aborts_of(3) == 2, "drive 3 fetched " + std::to_string(b.outcomes.aborts_of(3)) +
                                             " Aborts, want the two placed before the disable");
  b.outcomes.finish();
}

// The detection bound holds with the consumers of the recovery unit's events
// held up: with every write on m_mem and m_up refused while inbound data fills
// staging, with the drives holding s_axi B and R, and with a register read
// response held on s_axil
VGD_TEST(timeout_bound_events_stalled) {
  constexpr uint32_t kDriveTimeout = 6'000;
  constexpr uint32_t kBound = 1'100;
  Bench b(env);
  b.replay_limit(2);
  for (unsigned d : {1u, 2u, 3u}) b.tune(d, {128, 3, kDriveTimeout});
  for (unsigned d = 4; d < 8; ++d) {
    DriveConfig& config = env.drive(d).config();
    config.latency = kDriveTimeout - 1'500;
    config.max_burst = 128;
    config.random_split = false;
  }

  // A command is placed no later than the AW of the first SQ doorbell whose
  // tail passes its entry, which is tighter than its fetch.
  std::array<std::vector<std::pair<uint64_t, uint64_t>>, kNumDrives> doorbells;  // AW cycle, entries placed
  std::array<uint64_t, kNumDrives> fetched{};
  std::map<unsigned, uint64_t> entry_of;  // request id of a first submission: its SQ entry on the drive
  env.on_memory_ack = [&, previous = env.on_memory_ack](Port port, const MemWrite& write) {
    if (previous) previous(port, write);
    if (port != Port::kUp || write.user != 0) return;
    for (unsigned d = 1; d <= 3; ++d) {
      if (write.first_byte() != b.driver.drive_bar(d) + 0x1008) continue;
      std::vector<uint8_t> data;
      std::vector<uint8_t> enables;
      write.flatten(data, enables);
      const uint64_t offset = write.first_byte() - write.address;
      const unsigned tail = data[offset] | (data[offset + 1] << 8);
      auto& list = doorbells[d];
      const uint64_t placed = list.empty() ? 0 : list.back().second;
      list.push_back({write.aw_cycle, placed + (tail + 128 - placed % 128) % 128});
    }
  };
  b.outcomes.on_submission = [&](unsigned drive, const Sqe&, unsigned id, size_t, unsigned attempt) {
    if (attempt == 0 && drive >= 1 && drive <= 3) entry_of[id] = fetched[drive];
    ++fetched[drive];
  };
  auto placed_by = [&](unsigned id) {
    const unsigned drive = b.outcomes.request(id).drive;
    for (const auto& [cycle, placed] : doorbells[drive])
      if (placed > entry_of.at(id)) return cycle;
    return b.outcomes.request(id).commands[0][0].fetch_cycle;
  };

  enum class Stall { memory_writes, inbound_responses, register_response };
  auto run = [&](unsigned first_slba, unsigned ring, Stall stall) {
    std::vector<unsigned> hung;
    std::vector<unsigned> healthy;
    for (unsigned i = 0; i < 60; ++i) hung.push_back(b.outcomes.post(ring, b.read(1 + i % 3, first_slba + 0x10 * i, 8)));
    for (unsigned i = 0; i < 32; ++i)
      healthy.push_back(b.outcomes.post(ring, b.read(4 + i % 4, first_slba + 0x8000 + 0x100 * i, 64)));
    std::set<unsigned> hung_ids(hung.begin(), hung.end());
    for (unsigned d : {1u, 2u, 3u})
      b.faults(d, [hung_ids](unsigned id, size_t, unsigned attempt, Fault& fault) {
        fault.hang = hung_ids.count(id) && attempt == 0;
        return fault.hang;
      });
    const uint32_t count_before = env.reg_read(kTimeoutCountRegister);
    const uint64_t posted = env.cycle();
    b.driver.doorbell(ring);
    env.run_until([&] { return std::all_of(hung.begin(), hung.end(), [&](unsigned id) { return b.outcomes.attempts(id) == 1; }); },
                  20'000, "drives 1 to 3 to fetch the hung commands");

    std::vector<uint64_t> deadlines;
    for (unsigned id : hung) deadlines.push_back(placed_by(id) + kDriveTimeout + kBound);
    std::sort(deadlines.begin(), deadlines.end());
    const uint64_t earliest = posted + kDriveTimeout;
    env.run_until([&] { return env.cycle() >= earliest - 1'000; }, kDriveTimeout, "the stall");

    if (stall == Stall::register_response) {
      // the read is taken and its response held until every deadline has passed
      env.lite().ready_stall = 1.0;
      bool answered = false;
      env.lite().post_read(kRegEventStatus, [&](uint32_t, uint8_t) { answered = true; });
      env.run_until([&] { return env.cycle() >= deadlines.back() + 8; }, 2 * kDriveTimeout, "the deadlines");
      env.check(!answered, "register read answered with RREADY low");
      env.lite().ready_stall = 0;
      env.run_until([&] { return answered; }, 100, "the held register read");
      const Sample s = sample(env, kTimeoutCountRegister);
      env.check(s.value - count_before == hung.size(),
                "TIMEOUT_COUNT read " + std::to_string(s.value - count_before) + " commands found " +
                    std::to_string(s.start - deadlines.back()) + " cycles after the last deadline, want " +
                    std::to_string(hung.size()) + ", with a register response held on s_axil");
    } else {
      const bool memory = stall == Stall::memory_writes;
      const std::string what = memory ? "m_mem and m_up refusing writes" : "the drives holding s_axi B and R";
      const uint64_t held_before = memory ? env.hbm().aw_stall_cycles : env.link().r_stalled_cycles;
      if (memory) {
        env.hbm().config().aw_stall = 1.0;
        env.host().config().aw_stall = 1.0;
      } else {
        env.link().b_stall = 1.0;
        env.link().r_stall = 1.0;
      }
      std::vector<Sample> samples;
      while (env.cycle() < deadlines.back() + 200) samples.push_back(sample(env, kTimeoutCountRegister));
      const uint64_t held = (memory ? env.hbm().aw_stall_cycles : env.link().r_stalled_cycles) - held_before;
      env.hbm().config().aw_stall = 0;
      env.host().config().aw_stall = 0;
      env.link().b_stall = 0;
      env.link().r_stall = 0;
      env.check(held > 1'000, "only " + std::to_string(held) + " cycles with a transfer held, with " + what);
      for (const Sample& s : samples) {
        const uint32_t found = s.value - count_before;
        const auto due = std::upper_bound(deadlines.begin(), deadlines.end(), s.start) - deadlines.begin();
        if (found < static_cast<uint32_t>(due))
          env.fail("with " + what + ", TIMEOUT_COUNT read " + std::to_string(found) + " commands found in cycle " +
                   std::to_string(s.start) + ", but " + std::to_string(due) +
                   " were placed more than TIMEOUT + 1,100 cycles before");
        if (s.end < earliest) env.check(found == 0, "a command counted as timed out before TIMEOUT had passed");
      }
    }
    std::vector<unsigned> ids = hung;
    ids.insert(ids.end(), healthy.begin(), healthy.end());
    b.outcomes.wait(ids, 300'000);
    env.check(env.reg_read(kContainedRegister) == 0, "a drive was contained");
  };

  run(0x1000, 0, Stall::memory_writes);
  run(0x4000, 1, Stall::inbound_responses);
  run(0x7000, 2, Stall::register_response);
  env.note(std::to_string(doorbells[1].size() + doorbells[2].size() + doorbells[3].size()) +
           " SQ doorbells of drives 1 to 3 bound the placements");
  b.outcomes.finish();
}

// Drive 2's Abort is answered but its command never completes, so it is
// contained when the tag scan next visits the command. Drives 1 and 3 to 7
// never answer their Aborts. Their TIMEOUTs are set from a calibration phase
// so that they meet their condition within a few dozen cycles of drive 2, and
// filler commands held on drive 0 shift drive 2's tag by one per phase over 32
// phases, so that in some phase two drives meet their conditions in the same
// cycle. Every containment must show in CONTAINED and CTRL, set EVENT_STATUS[7]
// and end its drive's requests. The outside models have no random timing, so
// a phase repeats exactly when run again, which the test checks.
VGD_TEST(containment_same_cycle_sweep) {
  constexpr uint32_t kDriveTimeout = 1'500;
  constexpr unsigned kScanned = 2;
  constexpr unsigned kPhases = 32;
  const std::vector<unsigned> silent = {1, 3, 4, 5, 6, 7};
  const uint32_t all = 0xfe;
  std::array<uint32_t, kNumDrives> timeouts{};
  timeouts.fill(kDriveTimeout);
  std::array<uint64_t, kNumDrives> calibrated{};

  // returns the cycle into the phase at which each drive's bit was first read set
  auto phase = [&](unsigned fillers, const std::string& name) {
    std::array<uint64_t, kNumDrives> contained{};
    Bench b(env);
    steady(env);
    set_drive_latency(env, 300, 0);
    const uint64_t start = env.cycle();
    for (unsigned d = 1; d < kNumDrives; ++d) {
      b.tune(d, {128, 3, timeouts[d]});
      env.drive(d).config().answer_aborts = d != kScanned;
      env.drive(d).config().abort_victim = false;
      env.drive(d).config().refusals_expected = true;
      b.faults(d, [](unsigned, size_t, unsigned, Fault& fault) {
        fault.hang = true;
        return true;
      });
    }
    env.drive(0).on_fetch = nullptr;
    env.drive(0).fault_hook = [](const Sqe&, Fault& fault) {
      fault.hang = true;
      return true;
    };

    // fillers hold the first tags; drive 0 has no TIMEOUT
    const uint64_t fetched_before = env.drive(0).commands_fetched;
    for (unsigned n = 0; n < fillers; ++n) {
      uint64_t dst = b.buffers.destination(4096, PageSize::k4K, false);
      b.driver.post(3, read_descriptor(0, 1, 0x8000 + 8 * n, 7, dst, b.buffers.completion(), static_cast<uint16_t>(n),
                                       kRecoveryPasid));
    }
    if (fillers) {
      b.driver.doorbell(3);
      env.run_until([&] { return env.drive(0).commands_fetched == fetched_before + fillers; }, 10'000, name + "fillers to be fetched");
    }
    std::vector<unsigned> ids;
    ids.push_back(b.outcomes.post(0, b.read(kScanned, 0x100, 8)));
    for (unsigned d : silent)
      for (unsigned i = 0; i < 4; ++i) ids.push_back(b.outcomes.post(0, b.read(d, 0x100 + 0x10 * i, 8)));
    for (unsigned id : ids) b.outcomes.expect(id, kDriveContained);
    b.driver.doorbell(0);

    // A bit that rises after EVENT_STATUS[7] was cleared must set it again.
    // Bits read after the clear's own read are checked, as one that rose while
    // the clear was written may have had its event cleared with it.
    uint32_t seen = 0;
    uint32_t before_clear = 0;
    while (seen != all) {
      const uint32_t value = env.reg_read(kContainedRegister);
      const uint64_t at = env.lite().address_cycle - start;
      env.check((value & ~all) == 0 && (value & seen) == seen, name + "CONTAINED read " + std::to_string(value) +
                                                                   " after " + std::to_string(seen));
      for (unsigned d = 1; d < kNumDrives; ++d)
        if ((value & ~seen) >> d & 1) contained[d] = at;
      seen = value;
      if (value != before_clear) {
        env.check(env.reg_read(kRegEventStatus) & kEventDriveContained,
                  name + "EVENT_STATUS[7] not set for CONTAINED " + std::to_string(value & ~before_clear));
        env.reg_write(kRegEventStatus, kEventDriveContained);
        before_clear = env.reg_read(kContainedRegister);
      }
      if (env.cycle() - start > 4 * kDriveTimeout + 20'000)
        env.fail(name + "CONTAINED reads " + std::to_string(seen) + ", want " + std::to_string(all));
    }
    for (unsigned d = 1; d < kNumDrives; ++d)
      env.check(env.reg_read(drive_ctrl_reg(d)) == 3, name + "drive " + std::to_string(d) +
                                                          " CTRL does not read enabled and contained");
    std::string list;
    for (unsigned d = 1; d < kNumDrives; ++d) list += " " + std::to_string(contained[d]);
    env.note(name + "CONTAINED bits of drives 1 to 7 first read at" + list);
    for (unsigned d = 0; d < kNumDrives; ++d) env.drive(d).stop();
    b.outcomes.wait(ids, 20'000);
    b.outcomes.finish(50'000);
    return contained;
  };

  // calibration: all drives at the same TIMEOUT, then each silent drive's
  // TIMEOUT moved by the gap between its containment and drive 2's
  // Drive 2's containment moves with its TIMEOUT until its first detection
  // moves to the tag scan's next lap; the silent drives' move in whole laps.
  // The lap is measured from that jump.
  auto earliest = [&](const std::array<uint64_t, kNumDrives>& cycles) {
    uint64_t first = ~uint64_t{0};
    for (unsigned d : silent) first = std::min(first, cycles[d]);
    return static_cast<int64_t>(first);
  };
  calibrated = phase(0, "calibration: ");
  const int64_t shift = earliest(calibrated) + 16 - static_cast<int64_t>(calibrated[kScanned]);
  timeouts[kScanned] = static_cast<uint32_t>(kDriveTimeout + shift);
  const auto moved = phase(0, "second calibration: ");
  const int64_t lap = static_cast<int64_t>(moved[kScanned]) - static_cast<int64_t>(calibrated[kScanned]) - shift;
  if (lap > 256) {
    timeouts[kScanned] = static_cast<uint32_t>(kDriveTimeout + shift - lap);
    for (unsigned d : silent) timeouts[d] = static_cast<uint32_t>(kDriveTimeout - lap / 2);
  }
  const auto reference = phase(0, "reference: ");
  const int64_t gap = static_cast<int64_t>(reference[kScanned]) - earliest(reference);
  env.note("tag scan lap about " + std::to_string(lap) + " cycles; drive 2 contained " + std::to_string(gap) +
           " cycles after the first silent drive");
  env.check(gap > -32 && gap < 64, "calibration left drive 2 " + std::to_string(gap) +
                                      " cycles from the silent drives, too far for the sweep to meet them");
  const auto repeat = phase(0, "repeat: ");
  env.check(reference == repeat, "a phase run twice gave different containment cycles, so the sweep is not exact");

  unsigned close = 0;
  for (unsigned fillers = 1; fillers < kPhases; ++fillers) {
    const auto cycles = phase(fillers, std::to_string(fillers) + " fillers: ");
    for (unsigned d : silent)
      if (cycles[d] == cycles[kScanned]) ++close;
  }
  env.note(std::to_string(close) + " containments of a silent drive read first in the same read as drive 2's");
}

}  // namespace vgd
