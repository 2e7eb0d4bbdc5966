#include <array>
#include <limits>
#include <map>
#include <set>

#include "Vvgd_top___024root.h"
#include "recovery.h"

namespace vgd {

namespace {

void mailbox_submit(Env& env, unsigned drive, uint32_t dword0) {
  for (unsigned n = 0; n < 16; ++n) env.reg_write(mailbox_reg(drive, 4 * n), n == 0 ? dword0 : 0);
  env.reg_write(mailbox_reg(drive, 0x40), 1);
}

// outside models without random timing, so that a phase run again after a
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

// cycles in which the completion checker sees an abort meet its command's fence completion
struct AbortAtDone : ClockedModel {
  using ClockedModel::ClockedModel;
  uint64_t cycles = 0;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (dut.rootp->vgd_top__DOT__u_cpl__DOT__u_checker__DOT__abort_at_done) ++cycles;
  }
};

// cycles in which the recovery checker sees two or more drives meet a containment condition
struct ContainMeet : ClockedModel {
  using ClockedModel::ClockedModel;
  std::vector<std::pair<uint64_t, uint32_t>> meets;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    const uint32_t met = dut.rootp->vgd_top__DOT__u_rcv__DOT__u_checker__DOT__contain_met;
    if (dut.rst_n && (met & (met - 1))) meets.push_back({cycle, met});
  }
};

// holds every inbound W beat of the link until a given cycle
struct WHold : ClockedModel {
  WHold(const uint64_t& cycle, Link& link) : ClockedModel(cycle), link(link) {}
  Link& link;
  uint64_t until = 0;

  void hold_until(uint64_t cycle_to_release) {
    until = cycle_to_release;
    link.w_gap = 1.0;
  }
  void drive(Vvgd_top&) override {
    if (until && cycle >= until) {
      link.w_gap = 0.0;
      until = 0;
    }
  }
  void sample(Vvgd_top&) override {}
};

}  // namespace

// an Abort for a drive disabled before it reaches the admin SQ is dropped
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
  env.run_until([&] { return env.reg_read(kRegTimeoutCount) >= 2; }, kDriveTimeout + 4'000,
                "the first two commands of drive 3 to time out");
  env.run_until([&] { return b.outcomes.aborts_of(3) == 2; }, 5'000, "drive 3 to fetch two Aborts");
  env.check(env.reg_read(kRegTimeoutCount) == 2, "more than two commands timed out before the disable");
  env.drive(3).stop();
  b.driver.disable_drive(3);
  const uint64_t disabled = env.cycle();

  // the last two commands are found with drive 3 disabled, so their Aborts are dropped
  env.run_until([&] { return env.reg_read(kRegTimeoutCount) == 4; }, kDriveTimeout,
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

  // the dropped Aborts are never answered, so drive 3 is contained and its
  // commands end. Its bit may clear again at once, as the drive is disabled
  // and has no write to drain, so EVENT_STATUS[7] tells of the containment.
  b.outcomes.wait(doomed, 3 * kDriveTimeout);
  env.check(env.reg_read(kRegEventStatus) & kEventDriveContained, "EVENT_STATUS[7] not set");
  env.run_until([&] { return !b.contained(3); }, 1'200, "CONTAINED[3] to clear with the drive disabled");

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

// the detection bound holds with the consumers of the recovery unit's events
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

  // a command is placed no later than the AW of the first SQ doorbell whose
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
    const uint32_t count_before = env.reg_read(kRegTimeoutCount);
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
      const Sample s = sample(env, kRegTimeoutCount);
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
      while (env.cycle() < deadlines.back() + 200) samples.push_back(sample(env, kRegTimeoutCount));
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

// drive 2 answers its Abort without ending the command, and drives 1 and 3
// to 7 never answer theirs, so all seven are contained. Their TIMEOUTs are set
// from calibration phases so that they meet their conditions within a few
// dozen cycles of each other. Filler commands held on drive 0 move the tags of
// the later commands by one per phase over 32 phases, which moves the silent
// drives' containments by a cycle each against drive 2's, so that two drives
// can meet their conditions in the same cycle in some phase. Every containment
// must show in CONTAINED and CTRL, set EVENT_STATUS[7] and end its drive's
// requests. The outside models have no random timing, so a phase repeats
// exactly when run again, which the test checks.
VGD_TEST(containment_same_cycle_sweep) {
  constexpr uint32_t kDriveTimeout = 1'500;
  constexpr unsigned kScanned = 2;
  constexpr unsigned kPhases = 32;
  const std::vector<unsigned> silent = {1, 3, 4, 5, 6, 7};
  const uint32_t all = 0xfe;
  std::array<uint32_t, kNumDrives> timeouts{};
  timeouts.fill(kDriveTimeout);
  std::array<uint64_t, kNumDrives> calibrated{};

  // the address cycle into the phase of the read that first saw each drive's
  // bit set and of the last read that saw it clear. With probe set, one read
  // of CONTAINED is made at that cycle before the others.
  struct Reads {
    std::array<uint64_t, kNumDrives> set{};
    int64_t probe_cycle = -1;
    uint32_t probe_value = 0;
    std::vector<std::pair<uint64_t, uint32_t>> meets;  // cycle into the phase, drives
  };
  ContainMeet& meet = env.own<ContainMeet>();
  auto phase_reads = [&](unsigned fillers, const std::string& name, int64_t probe) {
    Reads reads;
    std::array<uint64_t, kNumDrives>& contained = reads.set;
    Bench b(env);
    steady(env);
    set_drive_latency(env, 300, 0);
    const uint64_t start = env.cycle();
    meet.meets.clear();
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

    if (probe >= 0) {
      while (static_cast<int64_t>(env.cycle() - start) < probe - 1) env.step();
      reads.probe_value = env.reg_read(kContainedRegister);
      reads.probe_cycle = static_cast<int64_t>(env.lite().address_cycle - start);
    }

    // a bit that rises after EVENT_STATUS[7] was cleared must set it again.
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
      env.check(env.reg_read(drive_reg(d, 0x00)) == 3, name + "drive " + std::to_string(d) +
                                                           " CTRL does not read enabled and contained");
    std::string list;
    for (unsigned d = 1; d < kNumDrives; ++d) list += " " + std::to_string(contained[d]);
    env.note(name + "CONTAINED bits of drives 1 to 7 first read at" + list);
    for (unsigned d = 0; d < kNumDrives; ++d) env.drive(d).stop();
    b.outcomes.wait(ids, 20'000);
    b.outcomes.finish(50'000);
    for (const auto& [cycle, drives] : meet.meets) reads.meets.push_back({cycle - start, drives});
    return reads;
  };
  auto phase = [&](unsigned fillers, const std::string& name) { return phase_reads(fillers, name, -1).set; };

  // drive 2's containment moves with its TIMEOUT until its command is first
  // found a scan lap later; the silent drives' move in whole laps. The lap is
  // measured from that jump.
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
  unsigned met = 0;
  for (unsigned fillers = 1; fillers < kPhases; ++fillers) {
    const std::string name = std::to_string(fillers) + " fillers: ";
    const Reads first = phase_reads(fillers, name, -1);
    for (unsigned d : silent)
      if (first.set[d] == first.set[kScanned]) ++close;
    if (first.meets.empty()) continue;

    // Drives that meet their conditions in one cycle, as the recovery checker
    // sees it, must show in CONTAINED in cycles of their own, lowest drive
    // first. A repeat of the phase with one CONTAINED read placed at each cycle
    // around the meeting finds the cycle in which each bit rose.
    const auto [cycle, drives] = first.meets.front();
    ++met;
    std::array<int64_t, kNumDrives> rose;
    rose.fill(-1);
    int64_t last_clear = -1;
    std::set<int64_t> read_at;
    for (int64_t at = static_cast<int64_t>(cycle) - 4; at <= static_cast<int64_t>(cycle) + 12; ++at) {
      const Reads probe = phase_reads(fillers, name + "read at " + std::to_string(at) + ": ", at);
      env.check(!probe.meets.empty() && probe.meets.front() == first.meets.front(),
                name + "a phase with a read at " + std::to_string(at) + " moved the containment conditions");
      read_at.insert(probe.probe_cycle);
      for (unsigned d = 1; d < kNumDrives; ++d) {
        if (!(drives >> d & 1)) continue;
        if (probe.probe_value >> d & 1) {
          if (rose[d] < 0) rose[d] = probe.probe_cycle;
        } else {
          env.check(rose[d] < 0, name + "CONTAINED[" + std::to_string(d) + "] read clear after it was read set");
          last_clear = std::max(last_clear, probe.probe_cycle);
        }
      }
    }
    std::string list;
    int64_t previous = -1;
    for (unsigned d = 1; d < kNumDrives; ++d) {
      if (!(drives >> d & 1)) continue;
      env.check(rose[d] >= 0 && read_at.count(rose[d] - 1),
                name + "the probes did not read CONTAINED[" + std::to_string(d) + "] in the cycle before it rose");
      list += " " + std::to_string(d) + "@" + std::to_string(rose[d]);
      env.check(rose[d] > previous, name + "drives" + list + " met their containment conditions in cycle " +
                                        std::to_string(cycle) + ", want their CONTAINED bits to rise one per cycle, " +
                                        "lowest drive first");
      previous = rose[d];
    }
    env.check(last_clear >= 0, name + "the probes did not start before the first CONTAINED bit rose");
    env.note(name + "drives met their containment conditions in cycle " + std::to_string(cycle) +
             "; CONTAINED bits first read set (drive@cycle):" + list);
  }
  env.note(std::to_string(close) + " containments of a silent drive read first in the same read as drive 2's; " +
           std::to_string(met) + " phases with two drives meeting their conditions in one cycle");
  env.check(met > 0, "no phase made two drives meet their containment conditions in one cycle");
}
// a completion entry for a command that containment ended is stale, even
// while the command still waits for its writes. Drive 4 is contained through
// an Abort it never answers. A second command has written its data, with
// every B on m_mem held, and its entry is the last of 32 entries that the
// drive writes in one four-beat burst. The 31 before it name a tag with no
// command and are stale in any case, and the second command's entry is the
// last the bridge takes. The burst is sent at each cycle from 12 before
// the containment to 4 after it, because the calibrated cycle is the address
// cycle of the first read that shows the bit, and that read samples the bit
// a few cycles later. Each phase must count the entry
// as the completion or as stale, or refuse the whole burst, and none may count
// a duplicate. The outside models have no random timing, and a calibration
// phase gives the containment cycle.
VGD_TEST(stale_cqe_after_containment) {
  constexpr uint32_t kDriveTimeout = 1'500;
  constexpr unsigned kDrive = 4;
  constexpr unsigned kEntries = 32;
  constexpr unsigned kStaleTag = 1000;

  struct Result {
    uint64_t contained = 0;  // first read of CONTAINED[4] set, cycles into the phase
    uint64_t sent = 0;
    uint64_t answered = 0;
    uint8_t resp = 0xff;
    uint32_t stale = 0;
    uint32_t duplicate = 0;
    uint32_t events = 0;
  };
  // the burst goes lead cycles before the calibrated containment (after it for
  // a negative lead), or never for kNoBurst. With hold set its W beats wait until
  // that many cycles after it.
  constexpr int64_t kNoBurst = std::numeric_limits<int64_t>::min();
  WHold& w_hold = env.own<WHold>(env.link());
  auto phase = [&](int64_t lead, uint64_t containment, const std::string& name, int64_t hold = -1) {
    Result result;
    Bench b(env);
    steady(env);
    set_drive_latency(env, 300, 0);
    const uint64_t start = env.cycle();
    const uint64_t fetched_before = env.drive(kDrive).commands_fetched;
    b.tune(kDrive, {128, 3, kDriveTimeout});
    DriveConfig& config = env.drive(kDrive).config();
    config.answer_aborts = false;
    config.refusals_expected = true;

    const unsigned hung = b.submit(0, b.read(kDrive, 0x100, 8));
    b.outcomes.expect(hung, kDriveContained);
    unsigned late = ~0u;
    b.faults(kDrive, [&](unsigned id, size_t, unsigned, Fault& fault) {
      fault.hang = id == hung;
      fault.drop_cqe = id == late;
      return true;
    });

    // the second command is placed late enough that it does not time out first
    env.run_until([&] { return b.outcomes.aborts_of(kDrive) == 1; }, 2 * kDriveTimeout + 2'000,
                  name + "the Abort to be fetched");
    late = b.submit(1, b.read(kDrive, 0x200, 8));
    b.outcomes.expect(late, kDriveContained);
    b.outcomes.allow(late, kSuccess);
    env.run_until([&] { return b.outcomes.attempts(late) == 1; }, 5'000, name + "the second command to be fetched");
    env.hbm().config().b_stall = 1.0;
    const Outcomes::Attempt& attempt = b.outcomes.request(late).commands[0][0];
    const uint16_t cid = static_cast<uint16_t>(attempt.generation * kNumTags + attempt.tag);

    if (lead != kNoBurst) {
      env.run_until([&] { return static_cast<int64_t>(env.cycle() - start) + lead >= static_cast<int64_t>(containment); },
                    4 * kDriveTimeout,
                    name + "the cycle to send the entries");
      std::vector<uint8_t> entries;
      Cqe last;
      for (unsigned n = 0; n < kEntries; ++n) {
        Cqe cqe;
        cqe.sq_head = static_cast<uint16_t>((env.drive(kDrive).commands_fetched - fetched_before) % 128);
        cqe.sq_id = config.io_queue_id;
        cqe.cid = n + 1 == kEntries ? cid : static_cast<uint16_t>(kStaleTag);
        cqe.phase = true;
        const auto bytes = cqe.bytes();
        entries.insert(entries.end(), bytes.begin(), bytes.end());
        last = cqe;
      }
      LinkWrite write = Link::make_write(config.cq_base, kEntries * 16, config.requester,
                                         [&entries](unsigned offset) { return entries[offset]; });
      write.payload = false;
      // reported as the drive model reports its own entries
      write.done = [&, last](uint8_t resp) {
        result.resp = resp;
        result.answered = env.cycle() - start;
        if (env.drive(kDrive).on_cqe) env.drive(kDrive).on_cqe(last);
      };
      result.sent = env.cycle() - start;
      if (hold >= 0) w_hold.hold_until(start + containment + static_cast<uint64_t>(hold));
      env.link().post_write(kDrive, std::move(write));
    }

    uint32_t value = 0;
    while (((value = env.reg_read(kContainedRegister)) >> kDrive & 1) == 0)
      if (env.cycle() - start > 4 * kDriveTimeout + 10'000) env.fail(name + "drive 4 never contained");
    result.contained = env.lite().address_cycle - start;
    env.check(value == 1u << kDrive, name + "CONTAINED reads " + std::to_string(value));
    if (lead != kNoBurst) env.run_until([&] { return result.resp != 0xff; }, 5'000, name + "the entries to be answered");
    env.step(500);
    result.stale = env.reg_read(kRegStaleCount);
    result.duplicate = env.reg_read(kRegDupCount);
    result.events = env.reg_read(kRegEventStatus);
    env.hbm().config().b_stall = 0;
    env.drive(kDrive).stop();
    b.outcomes.wait({hung, late}, 20'000);
    b.outcomes.finish(50'000);
    env.note(name + "entries sent " + std::to_string(result.sent) + ", answered " + std::to_string(result.answered) +
             ", contained " + std::to_string(result.contained) + ", STALE_CQE_COUNT " + std::to_string(result.stale) +
             ", DUP_CQE_COUNT " + std::to_string(result.duplicate));
    return result;
  };

  const Result calibration = phase(kNoBurst, 0, "calibration: ");
  unsigned refused = 0;
  unsigned before = 0;
  unsigned stale = 0;
  for (int64_t lead = 12; lead >= -4; --lead) {
    const std::string name = lead >= 0
                                 ? "entries sent " + std::to_string(lead) + " cycles before the containment: "
                                 : "entries sent " + std::to_string(-lead) + " cycles after the containment: ";
    const Result r = phase(lead, calibration.contained, name);
    // the read that first shows the bit depends on where the polling loop starts
    env.check(r.contained + 4 >= calibration.contained && r.contained <= calibration.contained + 4,
              name + "the phase did not repeat the calibration's timing");
    env.check(r.duplicate == 0 && !(r.events & 2),
              name + "DUP_CQE_COUNT " + std::to_string(r.duplicate) + ", EVENT_STATUS " + std::to_string(r.events) +
                  ", want no duplicate");
    if (r.resp != kRespOkay) {
      env.check(r.stale == 0, name + "refused entries counted in STALE_CQE_COUNT");
      ++refused;
    } else if (r.stale == kEntries - 1) {
      ++before;
    } else {
      env.check(r.stale == kEntries && (r.events & 1), name + "STALE_CQE_COUNT " + std::to_string(r.stale) +
                                                           ", EVENT_STATUS " + std::to_string(r.events) + ", want " +
                                                           std::to_string(kEntries - 1) + " or " +
                                                           std::to_string(kEntries) + " stale");
      ++stale;
    }
  }
  env.note(std::to_string(before) + " phases took the entry as the completion, " + std::to_string(stale) +
           " counted it stale, " + std::to_string(refused) + " refused the burst");
  env.check(before > 0 && refused > 0, "the sweep did not cross the containment");

  // the same bursts with their W beats held until 100 cycles after the
  // containment, so that the entries reach the bridge after it. A burst whose
  // AW was taken before the containment is handled wholly as before it, so the
  // last entry is still the second command's completion, and a later one is
  // refused. The entry of a command already ended by containment is thereby
  // never seen at the ports.
  unsigned after = 0;
  for (int64_t lead = 12; lead >= 0; --lead) {
    const std::string name = "W held, AW sent " + std::to_string(lead) + " cycles before the containment: ";
    const Result r = phase(lead, calibration.contained, name, 100);
    env.check(r.duplicate == 0 && !(r.events & 2),
              name + "DUP_CQE_COUNT " + std::to_string(r.duplicate) + ", EVENT_STATUS " + std::to_string(r.events) +
                  ", want no duplicate");
    if (r.resp != kRespOkay) {
      env.check(r.stale == 0, name + "refused entries counted in STALE_CQE_COUNT");
      continue;
    }
    env.check(r.answered > r.contained, name + "the burst was answered before the containment was read");
    env.check(r.stale == kEntries - 1, name + "STALE_CQE_COUNT " + std::to_string(r.stale) + ", EVENT_STATUS " +
                                           std::to_string(r.events) + ", want " + std::to_string(kEntries - 1) +
                                           " stale, as the burst was taken before the containment");
    ++after;
  }
  env.note(std::to_string(after) + " bursts taken before the containment delivered their entries after it");
  env.check(after > 0, "no burst with held W beats was taken before the containment");
}

// an abort that reaches the completion engine in the cycle in which its
// command becomes done counts. A one-burst command on drive 3 times out with
// its data written and its B held on m_mem, and the test sends its completion
// entry itself. First the entry is sent at each cycle from 24 before the
// finding, with the B released 100 cycles later: until the finding the command
// is not timed out and ends SUCCESS, and from the first cycle at which it is
// found its entry meets the abort. Then, with the entry at that cycle, the B
// is released at each cycle from 4 before it to 40 after, so the command
// becomes done with its entry or with its last B, in or after the abort's
// cycle. With REPLAY_LIMIT 0 and a clean entry an abort that counts ends the
// request TIMEOUT and an ignored one SUCCESS, as no write was discarded, and
// a SUCCESS may not follow a TIMEOUT at a later release. The outside models
// have no random timing.
VGD_TEST(abort_at_fence_completion_sweep) {
  constexpr uint32_t kDriveTimeout = 1'500;
  constexpr unsigned kDrive = 3;
  constexpr int64_t kNever = -1;

  struct Result {
    uint32_t found = 0;
    uint8_t status = 0xff;
    uint8_t resp = 0xff;
    uint64_t fetched = 0;
    std::vector<Sample> counts;  // TIMEOUT_COUNT while polled
    uint64_t meets = 0;          // cycles of the completion checker's abort_at_done
  };
  AbortAtDone& at_done = env.own<AbortAtDone>();
  // entry and release are cycles into the phase; poll reads TIMEOUT_COUNT until the entry is sent
  auto phase = [&](int64_t entry, int64_t release, bool poll, const std::string& name) {
    Result result;
    Bench b(env);
    steady(env);
    set_drive_latency(env, 300, 0);
    b.replay_limit(0);
    const uint64_t start = env.cycle();
    const uint64_t fetched_before = env.drive(kDrive).commands_fetched;
    b.tune(kDrive, {128, 3, kDriveTimeout});
    DriveConfig& config = env.drive(kDrive).config();
    config.max_burst = 512;
    config.random_split = false;

    at_done.cycles = 0;
    const unsigned id = b.submit(0, b.read(kDrive, 0x300, 1));
    b.outcomes.expect(id, kSuccess);
    b.outcomes.allow(id, kTimeout);
    b.faults(kDrive, [&](unsigned request, size_t, unsigned, Fault& fault) {
      fault.drop_cqe = request == id;
      return fault.drop_cqe;
    });
    env.run_until([&] { return b.outcomes.attempts(id) == 1; }, 5'000, name + "the command to be fetched");
    result.fetched = b.outcomes.request(id).commands[0][0].fetch_cycle - start;
    env.hbm().config().b_stall = 1.0;

    const Outcomes::Attempt attempt = b.outcomes.request(id).commands[0][0];
    auto send_entry = [&] {
      Cqe cqe;
      cqe.sq_head = static_cast<uint16_t>(env.drive(kDrive).commands_fetched - fetched_before);
      cqe.sq_id = config.io_queue_id;
      cqe.cid = static_cast<uint16_t>(attempt.generation * kNumTags + attempt.tag);
      cqe.phase = true;
      const auto bytes = cqe.bytes();
      LinkWrite write = Link::make_write(config.cq_base, 16, config.requester,
                                         [bytes](unsigned offset) { return bytes[offset]; });
      write.payload = false;
      write.done = [&, cqe](uint8_t resp) {
        result.resp = resp;
        if (env.drive(kDrive).on_cqe) env.drive(kDrive).on_cqe(cqe);
      };
      env.link().post_write(kDrive, std::move(write));
    };

    bool sent = false;
    bool released = release == kNever;
    while (!sent || !released) {
      const int64_t now = static_cast<int64_t>(env.cycle() - start);
      if (!sent && now >= entry) {
        send_entry();
        sent = true;
      }
      if (!released && now >= release) {
        env.hbm().config().b_stall = 0;
        released = true;
      }
      if (poll && !sent) {
        Sample read = sample(env, kRegTimeoutCount);
        read.start -= start;
        read.end -= start;
        result.counts.push_back(read);
        continue;
      }
      env.step();
      if (now > 4 * static_cast<int64_t>(kDriveTimeout) + 10'000) env.fail(name + "watchdog");
    }
    env.hbm().config().b_stall = 0;
    b.outcomes.wait({id}, 20'000);
    result.found = env.reg_read(kRegTimeoutCount);
    b.outcomes.finish(50'000);
    result.status = b.outcomes.request(id).record.status;
    result.meets = at_done.cycles;
    env.check(result.resp == kRespOkay, name + "the completion entry was refused");
    return result;
  };

  // calibration: the finding, read from TIMEOUT_COUNT, with the entry well after it
  const uint64_t late = 3 * kDriveTimeout;
  const Result calibration = phase(static_cast<int64_t>(late), static_cast<int64_t>(late) + 100, true, "calibration: ");
  env.check(calibration.found == 1 && calibration.status == kTimeout, "calibration: the command was not timed out");
  uint64_t first_read = 0;
  for (const Sample& read : calibration.counts)
    if (read.value != 0) {
      first_read = read.end;
      break;
    }
  env.check(first_read != 0, "calibration: TIMEOUT_COUNT never read 1 while polled");

  // the first cycle to send the entry at which the command is still found
  int64_t first = kNever;
  unsigned unseen = 0;
  for (int64_t offset = -24; offset <= 8 && first == kNever; ++offset) {
    const int64_t entry = static_cast<int64_t>(first_read) + offset;
    const Result r = phase(entry, entry + 100, false, "entry at " + std::to_string(entry) + ": ");
    env.check(r.fetched == calibration.fetched, "the phases do not repeat the calibration's fetch");
    if (r.found == 0) {
      env.check(r.status == kSuccess, "entry at " + std::to_string(entry) + ": not timed out, yet not SUCCESS");
      ++unseen;
      continue;
    }
    env.check(r.status == kTimeout, "entry at " + std::to_string(entry) + ": timed out with its writes acknowledged "
                                    "before the entry, yet not TIMEOUT");
    first = entry;
  }
  env.check(unseen > 0 && first != kNever, "the entry times did not cross the finding");

  // the B released around the abort's arrival. The release whose fence
  // completion meets the abort is not visible at the ports, so the completion
  // checker's abort_at_done names it, and such a release must end TIMEOUT.
  std::vector<uint8_t> statuses;
  unsigned met = 0;
  for (int64_t release = first - 4; release <= first + 40; ++release) {
    const std::string name = "B released at " + std::to_string(release) + ", entry at " + std::to_string(first) + ": ";
    const Result r = phase(first, release, false, name);
    env.check(r.found == 1, name + "TIMEOUT_COUNT " + std::to_string(r.found));
    env.check(r.status == kSuccess || r.status == kTimeout,
              name + "record status " + std::to_string(r.status) + ", want TIMEOUT or SUCCESS");
    if (!statuses.empty() && statuses.back() == kTimeout)
      env.check(r.status == kTimeout, name + "SUCCESS after an earlier release ended TIMEOUT");
    if (r.meets) {
      ++met;
      env.check(r.status == kTimeout, name + "the command became done in its abort's cycle, yet ended SUCCESS");
    }
    statuses.push_back(r.status);
  }
  const auto successes = std::count(statuses.begin(), statuses.end(), kSuccess);
  env.note("entry first found at " + std::to_string(first) + "; " + std::to_string(successes) +
           " releases ended SUCCESS, " + std::to_string(statuses.size() - successes) + " TIMEOUT; " +
           std::to_string(met) + " met the abort in its cycle");
}

}  // namespace vgd
