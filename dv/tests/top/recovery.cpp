#include "recovery.h"

namespace vgd {

namespace {

struct Access {
  bool done = false;
  uint8_t resp = 0;
  std::vector<Beat> beats;
};

bool zero(const std::vector<Beat>& beats) {
  for (const Beat& beat : beats)
    for (uint8_t byte : beat.data)
      if (byte) return false;
  return true;
}

uint64_t little(const std::vector<Beat>& beats, unsigned offset) {
  uint64_t value = 0;
  for (unsigned i = 0; i < 8; ++i)
    value |= uint64_t{beats[(offset + i) / kBeatBytes].data[(offset + i) % kBeatBytes]} << (8 * i);
  return value;
}

void read(Env& env, unsigned drive, uint64_t address, unsigned beats, Access& access) {
  env.drive(drive).read_aperture(address, beats, [&access](const std::vector<Beat>& data, uint8_t resp) {
    access.done = true;
    access.resp = resp;
    access.beats = data;
  });
  env.run_until([&] { return access.done; }, 5'000, "aperture read by drive " + std::to_string(drive));
}

uint8_t write(Env& env, unsigned drive, uint64_t address, unsigned bytes) {
  bool done = false;
  uint8_t resp = 0;
  env.drive(drive).write_aperture(address, bytes, 0xa5, [&](uint8_t r) {
    done = true;
    resp = r;
  });
  env.run_until([&] { return done; }, 5'000, "aperture write by drive " + std::to_string(drive));
  return resp;
}

uint64_t prp1_of(Env& env, Outcomes& outcomes, unsigned id, size_t command) {
  const Prediction& p = env.scoreboard().prediction(id);
  const Outcomes::Attempt& attempt = outcomes.request(id).commands.at(command).back();
  return p.commands.at(command).prp1(env.ref().setup(), attempt.tag);
}

}  // namespace

// detection lies between TIMEOUT and TIMEOUT + 1,100 cycles after the command handshake
VGD_TEST(timeout_window) {
  constexpr uint32_t kDriveTimeout = 6'000;
  Bench b(env);
  b.tune(1, {128, 3, kDriveTimeout});
  uint64_t descriptor_read = 0;
  env.hbm().on_read = [&](const MemRead& r) {
    if (!descriptor_read && r.address >= b.driver.ring_base(0) && r.address < b.driver.ring_base(0) + 0x20'0000)
      descriptor_read = r.ar_cycle;
  };
  unsigned hung = b.submit(0, b.read(1, 0x40, 8));
  b.faults(1, [&](unsigned id, size_t, unsigned attempt, Fault& fault) {
    fault.hang = id == hung && attempt == 0;
    return fault.hang;
  });
  env.run_until([&] { return b.outcomes.attempts(hung) == 1; }, 20'000, "the command to be fetched");
  uint64_t fetch = b.outcomes.request(hung).commands[0][0].fetch_cycle;

  // a late completion entry inside TIMEOUT, and no timeout at all with TIMEOUT 0
  unsigned late = b.submit(1, b.read(1, 0x80, 8));
  unsigned untimed = b.submit(2, b.read(2, 0xc0, 8));
  b.faults(2, [&](unsigned id, size_t, unsigned, Fault& fault) {
    fault.cqe_delay = 3 * kDriveTimeout;
    return id == untimed;
  });
  env.drive(1).fault_hook = [&, previous = env.drive(1).fault_hook](const Sqe& sqe, Fault& fault) {
    unsigned id = 0;
    size_t command = 0;
    unsigned attempt = 0;
    if (b.outcomes.locate(1, sqe, id, command, attempt) && id == late) {
      fault.cqe_delay = kDriveTimeout / 2;
      return true;
    }
    return previous(sqe, fault);
  };

  uint64_t last_zero_start = 0;
  uint64_t first_count_end = 0;
  while (!first_count_end) {
    uint64_t start = env.cycle();
    uint32_t count = env.reg_read(kRegTimeoutCount);
    if (count == 0) last_zero_start = start;
    if (count != 0) first_count_end = env.cycle();
    if (env.cycle() > fetch + kDriveTimeout + 3'000) env.fail("no timeout counted by TIMEOUT + 3,000 cycles after the fetch");
  }
  env.note("descriptor read " + std::to_string(descriptor_read) + ", SQE fetched " + std::to_string(fetch) +
           ", TIMEOUT_COUNT rose between " + std::to_string(last_zero_start) + " and " +
           std::to_string(first_count_end));
  env.check(descriptor_read != 0, "descriptor read not seen on m_mem");
  env.check(first_count_end >= descriptor_read + kDriveTimeout, "timeout counted before TIMEOUT cycles had passed");
  env.check(last_zero_start <= fetch + kDriveTimeout + 1'100 + 8, "timeout not counted by TIMEOUT + 1,100 cycles");
  env.check(env.reg_read(kRegEventStatus) & kEventTimedOut, "EVENT_STATUS[6] not set");
  env.reg_write(kRegEventStatus, kEventTimedOut);
  env.check(!(env.reg_read(kRegEventStatus) & kEventTimedOut), "EVENT_STATUS[6] not cleared by writing one");

  b.outcomes.wait_all(200'000);
  env.check(b.outcomes.aborts_of(1) == 1, "drive 1 got " + std::to_string(b.outcomes.aborts_of(1)) + " Aborts");
  env.check(b.outcomes.aborts_of(2) == 0, "Abort sent to drive 2, whose TIMEOUT is 0");
  env.check(b.outcomes.aborts().front().cycle >= first_count_end - 64, "Abort fetched before the timeout");
  env.check(env.reg_read(kRegTimeoutCount) == 1, "TIMEOUT_COUNT is not 1");
  env.check(b.outcomes.attempts(late) == 1 && b.outcomes.attempts(untimed) == 1, "slow command replayed");

  // a second answer to the same Abort finds none outstanding: stale
  env.run_while_busy(20'000, "drives to go idle");
  uint32_t stale = env.reg_read(kRegStaleCount);
  env.reg_write(kRegEventStatus, 1);
  env.drive(1).unsolicited_admin_cqe(static_cast<uint16_t>(0x4000 | (b.outcomes.aborts().front().target % 1024)));
  env.run_until([&] { return env.reg_read(kRegStaleCount) != stale; }, 5'000, "STALE_CQE_COUNT to count the answer");
  env.check(env.reg_read(kRegStaleCount) == stale + 1, "STALE_CQE_COUNT did not grow by one");
  env.check(env.reg_read(kRegEventStatus) & 1, "EVENT_STATUS[0] not set by the stale Abort completion");
  b.outcomes.finish();
}

// at most min(ACL + 1, 4) Aborts outstanding per drive; late answers contain nothing
VGD_TEST(abort_limit) {
  constexpr uint32_t kDriveTimeout = 5'000;
  Bench b(env);
  b.tune(3, {128, 1, kDriveTimeout});
  b.tune(4, {128, 7, kDriveTimeout});
  env.drive(3).config().abort_latency = 2'500;
  env.drive(4).config().abort_latency = 2'500;
  std::vector<unsigned> hung;
  for (unsigned i = 0; i < 6; ++i) hung.push_back(b.outcomes.post(0, b.read(3, 0x100 + 0x10 * i, 8)));
  for (unsigned i = 0; i < 8; ++i) hung.push_back(b.outcomes.post(1, b.read(4, 0x200 + 0x10 * i, 8)));
  b.driver.doorbell(0);
  b.driver.doorbell(1);
  for (unsigned d : {3u, 4u})
    b.faults(d, [](unsigned, size_t, unsigned attempt, Fault& fault) {
      fault.hang = attempt == 0;
      return fault.hang;
    });
  b.outcomes.wait_all(300'000);

  env.note("most Aborts outstanding: drive 3 " + std::to_string(env.drive(3).max_aborts_outstanding) + ", drive 4 " +
           std::to_string(env.drive(4).max_aborts_outstanding));
  env.check(env.drive(3).max_aborts_outstanding <= 2, "drive 3 (ACL 1) had more than two Aborts outstanding");
  env.check(env.drive(4).max_aborts_outstanding <= 4, "drive 4 (ACL 7) had more than four Aborts outstanding");
  env.check(b.outcomes.aborts_of(3) == 6 && b.outcomes.aborts_of(4) == 8,
            "Aborts for drive 3: " + std::to_string(b.outcomes.aborts_of(3)) + " of 6, drive 4: " +
                std::to_string(b.outcomes.aborts_of(4)) + " of 8");
  env.check(env.reg_read(kRegTimeoutCount) == 14, "TIMEOUT_COUNT is not 14");
  env.check(env.reg_read(kContainedRegister) == 0, "a drive was contained");
  for (unsigned id : hung)
    env.check(b.outcomes.attempts(id) == 2, "timed-out command not replayed once; " + b.outcomes.summary(id));
  b.outcomes.finish();
}

// a hung drive with 100 commands in flight: Aborts capped, then containment
VGD_TEST(hung_drive_100_commands) {
  constexpr uint32_t kDriveTimeout = 8'000;
  Bench b(env);
  b.tune(5, {128, 3, kDriveTimeout});
  std::vector<unsigned> hung;
  std::vector<unsigned> healthy;
  for (unsigned i = 0; i < 100; ++i) {
    hung.push_back(b.outcomes.post(0, b.read(5, 0x1000 + 0x10 * i, 8)));
    b.outcomes.expect(hung.back(), kDriveContained);
  }
  b.faults(5, [](unsigned, size_t, unsigned, Fault& fault) {
    fault.hang = true;
    return true;
  });
  b.driver.doorbell(0);
  for (unsigned i = 0; i < 40; ++i) healthy.push_back(b.outcomes.post(1 + i % 2, b.read(i % 2, 0x8000 + 0x80 * i, 32)));
  b.driver.doorbell(1);
  b.driver.doorbell(2);

  env.run_until([&] { return env.drive(5).commands_fetched >= 100; }, 60'000, "drive 5 to fetch 100 commands");
  env.drive(5).stop();
  env.run_until([&] { return b.contained(5); }, 4 * kDriveTimeout, "drive 5 to be contained");
  env.note("drive 5 contained; Aborts placed " + std::to_string(env.drive(5).admin_sq_tail()));
  env.check(env.drive(5).admin_sq_tail() >= 1 && env.drive(5).admin_sq_tail() <= 4,
            "Aborts placed for drive 5: " + std::to_string(env.drive(5).admin_sq_tail()) + ", want 1 to 4");
  env.check(env.reg_read(kContainedRegister) == 1u << 5, "CONTAINED is not drive 5 alone");
  env.check(env.reg_read(drive_reg(5, 0x00)) == 3, "drive 5 CTRL does not read enabled and contained");
  env.check(env.reg_read(kRegEventStatus) & kEventDriveContained, "EVENT_STATUS[7] not set");

  b.outcomes.wait(hung, 100'000);
  b.outcomes.wait(healthy, 200'000);
  env.check(env.reg_read(kRegTimeoutCount) == 100, "TIMEOUT_COUNT is not 100");

  // a new descriptor for the contained drive completes without touching it
  unsigned sq_tail = env.drive(5).sq_tail();
  unsigned late = b.submit(3, b.read(5, 0x9000, 8));
  b.outcomes.expect(late, kDriveContained);
  b.outcomes.wait({late}, 20'000);
  env.check(env.drive(5).sq_tail() == sq_tail, "SQ doorbell of the contained drive moved");
  b.outcomes.finish();
}

// containment with Aborts answered and commands never completed; refused traffic,
// SQ-space waiters, writes into reused tags, then reset and re-enable
VGD_TEST(contained_drive_refused_and_reenabled) {
  constexpr uint32_t kDriveTimeout = 3'000;
  Bench b(env);
  b.tune(6, {8, 3, kDriveTimeout});
  DriveConfig& drive6 = env.drive(6).config();
  drive6.abort_victim = false;
  drive6.refusals_expected = true;
  std::vector<unsigned> doomed;
  for (unsigned i = 0; i < 12; ++i) doomed.push_back(b.outcomes.post(0, b.read(6, 0x100 + 0x10 * i, 8)));
  // 40 commands, most of them waiting for SQ space at containment
  doomed.push_back(b.outcomes.post(1, b.read(6, 0x1000, 320)));
  for (unsigned id : doomed) b.outcomes.expect(id, kDriveContained);
  std::set<unsigned> first_phase(doomed.begin(), doomed.end());
  b.faults(6, [&](unsigned id, size_t, unsigned, Fault& fault) {
    fault.hang = first_phase.count(id) != 0;
    return fault.hang;
  });
  b.driver.doorbell(0);
  b.driver.doorbell(1);

  env.run_until([&] { return b.contained(6); }, 40'000, "drive 6 to be contained");
  // silence the drive so that only the accesses made below reach the bridge
  env.drive(6).stop();
  env.step(500);
  env.check(env.reg_read(drive_reg(6, 0x00)) == 3, "drive 6 CTRL does not read enabled and contained");
  env.check(env.reg_read(kRegEventStatus) & kEventDriveContained, "EVENT_STATUS[7] not set");
  b.outcomes.wait(doomed, 50'000);
  env.check(b.outcomes.aborts_of(6) >= 1, "no Abort reached drive 6");

  // a SUBMIT to the contained drive ends at once and sends nothing to it
  const uint32_t mailbox = 0x4000 + 0x80 * 6;
  const uint64_t admin_doorbells = env.drive(6).admin_sq_doorbells;
  env.reg_write(mailbox + 0x00, 0x06);
  env.reg_write(mailbox + 0x40, 1);
  env.check((env.reg_read(mailbox + 0x44) & 3) == 0, "mailbox busy or done after a SUBMIT to the contained drive");

  // every access from the contained drive is refused and counted
  uint32_t rejects = env.reg_read(kRegRejectCount);
  unsigned refused = 0;
  for (unsigned id : doomed) {
    if (b.outcomes.request(id).commands[0].empty()) continue;
    env.check(write(env, 6, prp1_of(env, b.outcomes, id, 0), 512) == kRespSlverr,
              "data write from the contained drive not refused");
    ++refused;
  }
  env.check(write(env, 6, b.driver.chunk(6) + 0x2000, 16) == kRespSlverr, "CQ write from the contained drive not refused");
  Access sq;
  read(env, 6, b.driver.chunk(6), 1, sq);
  env.check(sq.resp == kRespSlverr && zero(sq.beats), "SQ read from the contained drive not refused with zero data");
  refused += 2;

  // writes from the contained drive into tags now used by drive 0
  std::vector<unsigned> reused;
  unsigned stray = 0;
  unsigned stray_refused = 0;
  b.outcomes.on_submission = [&](unsigned drive, const Sqe& sqe, unsigned, size_t, unsigned) {
    if (drive != 0) return;
    ++stray;
    env.drive(6).write_aperture(sqe.prp1(), 512, 0x5a, [&](uint8_t resp) { stray_refused += resp == kRespSlverr; });
  };
  for (unsigned i = 0; i < 24; ++i) reused.push_back(b.outcomes.post(2, b.read(0, 0x4000 + 0x40 * i, 16)));
  b.driver.doorbell(2);
  b.outcomes.wait(reused, 100'000);
  env.run_until([&] { return stray_refused == stray || env.link().idle(); }, 10'000, "stray writes to be answered");
  b.outcomes.on_submission = nullptr;
  env.check(stray_refused == stray, std::to_string(stray - stray_refused) + " of " + std::to_string(stray) +
                                        " writes into reused tags not refused");
  refused += stray;
  uint32_t counted = env.reg_read(kRegRejectCount) - rejects;
  env.check(counted == refused, "REJECT_COUNT grew by " + std::to_string(counted) + ", want " + std::to_string(refused));
  env.check((env.reg_read(mailbox + 0x44) & 3) == 0, "mailbox to the contained drive busy or done");
  env.check(env.drive(6).admin_sq_doorbells == admin_doorbells, "admin SQ doorbell written to the contained drive");

  // the driver resets the drive, disables it, waits for the contained bit, re-enables
  env.drive(6).controller_reset();
  env.drive(6).set_silent(false);
  drive6.refusals_expected = false;
  b.driver.disable_drive(6);
  env.run_until([&] { return !b.contained(6); }, 20'000, "CONTAINED[6] to clear with the drive disabled");
  env.check(env.reg_read(drive_reg(6, 0x00)) == 0, "drive 6 CTRL not zero after the contained bit cleared");
  env.check((env.reg_read(mailbox + 0x44) & 3) == 0, "mailbox busy or done after the contained drive was disabled");
  b.driver.enable_drive(6);
  std::vector<unsigned> again;
  for (unsigned i = 0; i < 4; ++i) again.push_back(b.outcomes.post(3, b.read(6, 0x6000 + 0x40 * i, 24)));
  b.driver.doorbell(3);
  b.outcomes.wait(again, 100'000);
  env.check(env.reg_read(kContainedRegister) == 0, "CONTAINED not zero after the re-enable");
  b.outcomes.finish();
}

// PRP list and SQ reads for an aborted command's tag and for the freed tag
VGD_TEST(prp_list_of_aborted_and_freed_tag) {
  constexpr uint32_t kDriveTimeout = 3'000;
  Bench b(env);
  b.replay_limit(0);
  b.tune(2, {128, 3, kDriveTimeout});
  env.drive(2).config().abort_latency = 1'500;
  Descriptor d = b.read(2, 0x700, 64, PageSize::k64K);
  unsigned id = b.submit(0, d);
  b.outcomes.expect(id, kTimeout);
  b.outcomes.allow(id, kTimeout, kStatusAbortRequested);
  b.faults(2, [&](unsigned request, size_t, unsigned, Fault& fault) {
    fault.hang = request == id;
    return fault.hang;
  });
  env.run_until([&] { return b.outcomes.aborts_of(2) == 1; }, 20'000, "the Abort to reach drive 2");

  const Outcomes::Attempt& attempt = b.outcomes.request(id).commands[0][0];
  const Command& command = env.scoreboard().prediction(id).commands[0];
  const BridgeSetup& setup = env.ref().setup();
  uint64_t list = RefModel::prp_list_address(setup.aperture, attempt.tag);
  std::vector<uint64_t> entries = command.prp_list(setup, attempt.tag);
  uint32_t rejects = env.reg_read(kRegRejectCount);

  // aborted but live: the list is still served, data is dropped with OKAY
  Access live;
  read(env, 2, list, 2, live);
  env.check(!b.outcomes.done(id), "request ended before the Abort was answered");
  env.check(live.resp == kRespOkay, "PRP list of an aborted live tag refused");
  for (unsigned e = 0; e < 32; ++e)
    env.check(little(live.beats, 8 * e) == entries[e], "PRP list entry " + std::to_string(e) + " of the aborted tag");
  env.check(write(env, 2, command.prp1(setup, attempt.tag), 256) == kRespOkay,
            "data write for an aborted command not answered OKAY");
  Access sq_live;
  read(env, 2, b.driver.chunk(2), 1, sq_live);
  env.check(sq_live.resp == kRespOkay, "SQ read refused while the command is aborted");

  // freed: the list read and a data write are refused
  b.outcomes.wait({id}, 20'000);
  env.step(200);
  Access freed;
  read(env, 2, list, 2, freed);
  env.check(freed.resp == kRespSlverr && zero(freed.beats), "PRP list of a freed tag not refused with zero data");
  env.check(write(env, 2, command.prp1(setup, attempt.tag), 256) == kRespSlverr, "data write to a freed tag not refused");
  Access sq_freed;
  read(env, 2, b.driver.chunk(2), 1, sq_freed);
  env.check(sq_freed.resp == kRespOkay, "SQ read refused after the tag was freed");
  env.check(env.reg_read(kRegRejectCount) - rejects == 2, "REJECT_COUNT did not grow by exactly the two refusals");
  b.outcomes.finish();
}

// reset with Aborts outstanding, a drive contained and replays under way; a
// doorbell in the first cycle after reset is kept
VGD_TEST(reset_mid_recovery) {
  constexpr uint32_t kDriveTimeout = 3'000;
  constexpr unsigned kRing = 5;
  constexpr unsigned kCount = 12;
  {
    Bench b(env);
    // drive 2 is contained well before drive 1's unanswered Aborts would contain it,
    // and drive 3's commands keep failing until then
    b.replay_limit(15);
    b.tune(1, {128, 3, 3 * kDriveTimeout});
    b.tune(2, {128, 3, kDriveTimeout});
    env.drive(1).config().answer_aborts = false;
    env.drive(2).config().refusals_expected = true;
    for (unsigned i = 0; i < 6; ++i) {
      b.outcomes.post(0, b.read(1, 0x1000 + 0x100 * i, 8));
      b.outcomes.post(1, b.read(2, 0x2000 + 0x100 * i, 8));
      b.outcomes.post(2, b.read(3, 0x3000 + 0x100 * i, 8));
    }
    for (unsigned r = 0; r < 3; ++r) b.driver.doorbell(r);
    b.faults(1, [](unsigned, size_t, unsigned, Fault& fault) {
      fault.hang = true;
      return true;
    });
    b.faults(2, [](unsigned, size_t, unsigned, Fault& fault) {
      fault.drop_cqe = true;
      return true;
    });
    b.faults(3, [](unsigned, size_t, unsigned, Fault& fault) {
      fault.status = kStatusInternal;
      fault.cqe_delay = 1'500;
      return true;
    });
    env.run_until([&] { return env.drive(2).commands_fetched >= 6; }, 20'000, "drive 2 to fetch its commands");
    env.drive(2).stop();
    env.run_until([&] { return b.contained(2) && env.drive(1).aborts_outstanding() >= 1; }, 40'000,
                  "drive 2 contained and an Abort outstanding at drive 1");
    env.check(!b.contained(1), "drive 1 contained before the reset");
    bool replaying = false;
    for (unsigned id : b.outcomes.ids())
      if (b.outcomes.request(id).drive == 3 && !b.outcomes.done(id))
        for (const auto& attempts : b.outcomes.request(id).commands) replaying |= attempts.size() >= 2;
    env.check(replaying, "no replay under way on drive 3 at the reset");
    env.note("reset with " + std::to_string(env.drive(1).aborts_outstanding()) + " Aborts outstanding at drive 1");

    env.assert_reset();
    env.step(16);
    env.release_reset();
    uint64_t first = env.cycle();
    bool done = false;
    uint8_t resp = 0xff;
    env.lite().post_write(0x2000 + 4 * kRing, kCount, [&](uint32_t, uint8_t r) {
      done = true;
      resp = r;
    });
    env.run_until([&] { return done; }, 100, "doorbell write after reset");
    env.check(env.lite().address_cycle == first && env.lite().data_cycle == first,
              "doorbell not accepted in the first cycle after reset");
    env.check(resp == kRespOkay, "doorbell after reset answered " + std::to_string(resp));
    for (unsigned d = 0; d < 8; ++d) {
      env.drive(d).fault_hook = nullptr;
      env.drive(d).set_silent(false);
      env.drive(d).config() = DriveConfig{};
      env.drive(d).config().index = d;
    }
  }

  // everything the bridge knew is gone
  env.restart_scoreboard();
  Driver driver(env);
  Buffers buffers(driver, kRecoveryPasid, 1);
  Outcomes outcomes(env, driver);
  env.check(env.reg_read(kContainedRegister) == 0, "CONTAINED not zero after reset");
  env.check(env.reg_read(kRegTimeoutCount) == 0, "TIMEOUT_COUNT not zero after reset");
  env.check(env.reg_read(kRegReplayCount) == 0, "REPLAY_COUNT not zero after reset");
  env.check(env.reg_read(kRegEventStatus) == 0, "EVENT_STATUS not zero after reset");
  env.check(env.reg_read(kRegReplayLimit) == 4, "REPLAY_LIMIT not at its reset value");
  env.check(env.reg_read(drive_reg(2, 0x00)) == 0, "drive 2 CTRL not zero after reset");
  env.check((env.reg_read(0x2000 + 4 * kRing) & 0xffff) == kCount, "doorbell written after reset not kept");

  set_drive_latency(env, 300, 200);
  driver.bring_up();
  // the ring's registers are written after its descriptors are in memory
  RingConfig ring;
  ring.pasid = kRecoveryPasid;
  ring.write_head = false;
  driver.prepare_ring(kRing, ring);
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < kCount; ++i) {
    uint64_t dst = buffers.destination(4096, PageSize::k4K, false);
    ids.push_back(outcomes.post(kRing, read_descriptor(i % 4 + 1, 1, 0x800 + 0x10 * i, 7, dst, buffers.completion(),
                                                       static_cast<uint16_t>(i), kRecoveryPasid, false)));
  }
  driver.setup_ring(kRing, ring);
  outcomes.wait(ids, 100'000);
  outcomes.finish();
}

// random traffic over six drives with retryable and final statuses, lost and
// late completion entries, hangs and refused data writes
VGD_TEST(random_recovery) {
  // The drives share one link that carries a beat per cycle, about 76 bytes with their
  // random split, and each drive's completion entries queue behind its own earlier data.
  // With about 4 MB of requests in flight, entries arrived up to 54,000 cycles after their
  // fetch on seeds 52 and 152. TIMEOUT is set above that, because with 12,000 healthy
  // commands timed out and their entries came later than TIMEOUT after the Abort, which
  // contains the drive as specified.
  constexpr uint32_t kDriveTimeout = 100'000;
  DriverConfig config;
  config.timeout = kDriveTimeout;
  Bench b(env, config);
  b.replay_limit(3);
  std::mt19937_64& rng = env.rng();
  std::map<unsigned, std::set<uint16_t>> statuses;
  std::set<unsigned> faulted;
  std::set<unsigned> aborted;
  std::set<unsigned> marked;

  for (unsigned d = 0; d < 6; ++d) {
    b.faults(d, [&](unsigned id, size_t, unsigned, Fault& fault) {
      unsigned roll = static_cast<unsigned>(rng() % 100);
      if (roll < 4) {
        fault.status = kStatusInternal;
      } else if (roll < 6) {
        fault.status = kStatusInvalidField;
      } else if (roll < 8) {
        fault.status = kStatusTransferError;
        fault.write_data = false;
      } else if (roll < 9) {
        fault.hang = true;
        aborted.insert(id);
      } else if (roll < 12) {
        fault.cqe_delay = 2'000;
        return true;
      } else {
        return false;
      }
      faulted.insert(id);
      if (fault.status) statuses[id].insert(fault.status);
      return true;
    });
  }

  std::vector<unsigned> ids;
  uint64_t slba = 0x40000;
  for (unsigned i = 0; i < 160; ++i) {
    unsigned drive = static_cast<unsigned>(rng() % 6);
    unsigned blocks = 1 + static_cast<unsigned>(rng() % 96);
    PageSize size = static_cast<PageSize>(rng() % 3);
    bool host = rng() % 100 < 30;
    Descriptor d = b.read(drive, slba, blocks, size, host);
    slba += 0x100;
    if (!host && rng() % 100 < 5) {
      uint64_t va = d.dst_va;
      env.hbm().inject_write_error(env.agent().translate(kRecoveryPasid, va).physical(va), 512, 1);
      marked.insert(static_cast<unsigned>(ids.size()));
    }
    ids.push_back(b.outcomes.post(i % 4, d));
  }
  for (unsigned r = 0; r < 4; ++r) b.driver.doorbell(r);
  b.outcomes.wait_all(600'000);

  // only hung commands may reach TIMEOUT, else no containment is called for
  uint64_t slowest = 0;
  for (unsigned id : ids)
    for (const auto& attempts : b.outcomes.request(id).commands)
      for (const auto& attempt : attempts) {
        if (!attempt.cqe || attempt.aborted) continue;
        uint64_t latency = attempt.cqe_cycle - attempt.fetch_cycle;
        slowest = std::max(slowest, latency);
        env.check(latency < kDriveTimeout, "completion entry " + std::to_string(latency) +
                                               " cycles after its fetch, beyond TIMEOUT; " + b.outcomes.summary(id));
      }

  // allowed outcomes from what the drives and memories did to each request
  for (size_t n = 0; n < ids.size(); ++n) {
    unsigned id = ids[n];
    const auto& t = b.outcomes.request(id);
    bool clean = !faulted.count(id) && !marked.count(static_cast<unsigned>(n));
    b.outcomes.expect(id, kSuccess);
    if (clean) continue;
    for (uint16_t status : statuses[id]) b.outcomes.allow(id, kDriveError, status & 0x7fff);
    if (aborted.count(id)) {
      b.outcomes.allow(id, kTimeout);
      b.outcomes.allow(id, kTimeout, kStatusAbortRequested);
    }
    if (marked.count(static_cast<unsigned>(n))) b.outcomes.allow(id, kReplayExhausted);
    // a command the inbound router marked, or one that timed out, may be replayed whatever its status
    if (marked.count(static_cast<unsigned>(n))) continue;
    for (const auto& attempts : t.commands)
      for (const auto& attempt : attempts)
        if (attempt.status != 0 && !retryable(attempt.status) && !attempt.aborted &&
            attempt.cqe_cycle - attempt.fetch_cycle < kDriveTimeout)
          env.check(&attempt == &attempts.back(), "command replayed after a DNR status; " + b.outcomes.summary(id));
  }
  env.check(env.reg_read(kContainedRegister) == 0, "a drive was contained");
  env.note(std::to_string(faulted.size()) + " requests faulted by drives, " + std::to_string(marked.size()) +
           " given a refused data write, " + std::to_string(b.outcomes.aborts().size()) +
           " Aborts, slowest completion entry " + std::to_string(slowest) + " cycles after its fetch");
  b.outcomes.finish(400'000);
}

}  // namespace vgd
