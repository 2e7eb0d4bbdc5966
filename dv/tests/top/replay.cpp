#include "recovery.h"

namespace vgd {

namespace {

uint64_t physical(Env& env, uint64_t va) { return env.agent().translate(kRecoveryPasid, va).physical(va); }

}  // namespace

// a data write answered with an error B marks the command; its replay lands every byte
VGD_TEST(replay_data_write_error) {
  Bench b(env);
  Descriptor marked = b.read(2, 0x1000, 32);
  env.hbm().inject_write_error(physical(env, marked.dst_va + 4096), 4096, 1);
  unsigned id = b.submit(0, marked);
  unsigned clean = b.submit(1, b.read(3, 0x2000, 32));
  b.outcomes.wait({id, clean}, 200'000);

  env.check(b.outcomes.attempts(id, 1) == 2, "marked command not submitted twice; " + b.outcomes.summary(id));
  for (size_t c : {0, 2, 3}) env.check(b.outcomes.attempts(id, c) == 1, "unmarked command replayed");
  env.check(b.outcomes.attempts(clean, 0) == 1, "command of another request replayed");
  env.check(env.reg_read(kRegReplayCount) == 1, "REPLAY_COUNT is not 1");
  env.check(env.reg_read(kRegEventStatus) & kEventReplay, "EVENT_STATUS[3] not set");
  b.outcomes.finish();
}

// a status with DNR clear is replayed, one with DNR set ends the request at once
VGD_TEST(replay_retryable_status) {
  Bench b(env);
  unsigned retried = b.submit(0, b.read(1, 0x100, 64));
  unsigned retried_no_data = b.submit(0, b.read(1, 0x300, 8));
  unsigned final_error = b.submit(1, b.read(4, 0x500, 16));
  b.faults(1, [&](unsigned id, size_t command, unsigned attempt, Fault& fault) {
    if (attempt != 0) return false;
    if (id == retried && command == 3) fault.status = kStatusInternal;
    if (id == retried_no_data) {
      fault.status = kStatusTransferError;
      fault.write_data = false;
    }
    return fault.status != 0;
  });
  b.faults(4, [&](unsigned id, size_t command, unsigned, Fault& fault) {
    if (id != final_error || command != 1) return false;
    fault.status = kStatusInvalidField;
    return true;
  });
  b.outcomes.expect(final_error, kDriveError, kStatusInvalidField);
  b.outcomes.wait_all(200'000);

  env.check(b.outcomes.attempts(retried, 3) == 2,
            "command with a retryable status not replayed once; " + b.outcomes.summary(retried));
  env.check(b.outcomes.attempts(retried, 2) == 1, "clean command replayed");
  env.check(b.outcomes.attempts(retried_no_data, 0) == 2,
            "command without data not replayed once; " + b.outcomes.summary(retried_no_data));
  env.check(b.outcomes.attempts(final_error, 1) == 1, "command with DNR set replayed");
  b.outcomes.finish();
}

// an aborted command is replayed whether it completes with 0x07 or cleanly
VGD_TEST(replay_aborted_command) {
  DriverConfig config;
  config.timeout = 4'000;
  Bench b(env, config);
  unsigned hung = b.submit(0, b.read(5, 0x40, 24));
  unsigned other = b.submit(1, b.read(5, 0x80, 24));
  b.faults(5, [&](unsigned id, size_t command, unsigned attempt, Fault& fault) {
    fault.hang = id == hung && command == 1 && attempt == 0;
    return fault.hang;
  });

  // drive 6 refuses the Abort's effect and completes the command cleanly after it
  env.drive(6).config().abort_victim = false;
  unsigned slow = b.submit(2, b.read(6, 0xc0, 8));
  b.faults(6, [&](unsigned id, size_t, unsigned attempt, Fault& fault) {
    fault.cqe_delay = 5'500;
    return id == slow && attempt == 0;
  });
  b.outcomes.wait_all(200'000);
  env.check(b.outcomes.aborts_of(6) == 1, "drive 6 got " + std::to_string(b.outcomes.aborts_of(6)) + " Aborts");
  env.check(b.outcomes.attempts(slow) == 2,
            "aborted command that completed with status 0 not replayed; " + b.outcomes.summary(slow));

  env.check(b.outcomes.attempts(hung, 1) == 2, "aborted command not replayed once; " + b.outcomes.summary(hung));
  env.check(b.outcomes.aborts_of(5) == 1, "Aborts sent: " + std::to_string(b.outcomes.aborts_of(5)) + ", want 1");
  for (const Outcomes::Abort& abort : b.outcomes.aborts())
    env.check(abort.request == (abort.drive == 5 ? hung : slow), "Abort names another request's command");
  env.check(env.reg_read(kRegTimeoutCount) == 2, "TIMEOUT_COUNT is not 2");
  env.check(env.reg_read(kRegEventStatus) & kEventTimedOut, "EVENT_STATUS[6] not set");
  env.check(env.reg_read(kContainedRegister) == 0, "a drive was contained");
  (void)other;
  b.outcomes.finish();
}

// REPLAY_LIMIT 2: the third failure of each cause ends the request with its status
VGD_TEST(replay_limit_exhausted) {
  DriverConfig config;
  config.timeout = 3'000;
  Bench b(env, config);
  b.replay_limit(2);
  env.check(env.reg_read(kRegReplayLimit) == 2, "REPLAY_LIMIT does not read back 2");

  unsigned status = b.submit(0, b.read(1, 0x100, 8));
  Descriptor marked = b.read(2, 0x200, 8);
  // more errors than one submission's bursts can use, so every submission is marked
  env.hbm().inject_write_error(physical(env, marked.dst_va), 4096, 1'000);
  unsigned mark = b.submit(1, marked);
  unsigned timeout = b.submit(2, b.read(3, 0x300, 8));
  unsigned healthy = b.submit(3, b.read(4, 0x400, 64));

  b.faults(1, [&](unsigned id, size_t, unsigned, Fault& fault) {
    fault.status = kStatusTransferError;
    return id == status;
  });
  b.faults(3, [&](unsigned id, size_t, unsigned, Fault& fault) {
    fault.hang = true;
    return id == timeout;
  });
  // the record's nvme_status for TIMEOUT is not fixed; the 0x07 of the Abort is accepted
  b.outcomes.expect(status, kDriveError, kStatusTransferError);
  b.outcomes.expect(mark, kReplayExhausted);
  b.outcomes.expect(timeout, kTimeout);
  b.outcomes.allow(timeout, kTimeout, kStatusAbortRequested);
  b.outcomes.wait_all(300'000);

  env.check(b.outcomes.attempts(status) == 3, "retryable status not submitted three times; " + b.outcomes.summary(status));
  env.check(b.outcomes.attempts(mark) == 3, "marked command not submitted three times; " + b.outcomes.summary(mark));
  env.check(b.outcomes.attempts(timeout) == 3,
            "timed-out command not submitted three times; " + b.outcomes.summary(timeout));
  env.check(b.outcomes.attempts(healthy) == 1, "healthy command replayed");
  env.check(env.reg_read(kRegTimeoutCount) == 3, "TIMEOUT_COUNT is not 3");
  env.check(env.reg_read(kContainedRegister) == 0, "a drive was contained");
  b.outcomes.finish();
}

// REPLAY_LIMIT 0: no cause replays, each ends the request with its own status
VGD_TEST(replay_limit_zero) {
  DriverConfig config;
  config.timeout = 3'000;
  Bench b(env, config);
  b.replay_limit(0);
  env.check(env.reg_read(kRegReplayLimit) == 0, "REPLAY_LIMIT does not read back 0");

  unsigned status = b.submit(0, b.read(1, 0x100, 8));
  Descriptor marked = b.read(2, 0x200, 8);
  env.hbm().inject_write_error(physical(env, marked.dst_va), 4096, 1);
  unsigned mark = b.submit(1, marked);
  unsigned timeout = b.submit(2, b.read(3, 0x300, 8));
  unsigned healthy = b.submit(3, b.read(4, 0x400, 64));
  b.faults(1, [&](unsigned id, size_t, unsigned, Fault& fault) {
    fault.status = kStatusInternal;
    return id == status;
  });
  b.faults(3, [&](unsigned id, size_t, unsigned, Fault& fault) {
    fault.hang = true;
    return id == timeout;
  });
  b.outcomes.expect(status, kDriveError, kStatusInternal);
  b.outcomes.expect(mark, kReplayExhausted);
  b.outcomes.expect(timeout, kTimeout);
  b.outcomes.allow(timeout, kTimeout, kStatusAbortRequested);
  b.outcomes.wait_all(200'000);
  for (unsigned id : {status, mark, timeout, healthy})
    env.check(b.outcomes.attempts(id) == 1, "request " + std::to_string(id) + " replayed with REPLAY_LIMIT 0");
  env.check(env.reg_read(kRegReplayCount) == 1, "REPLAY_COUNT is not 1 for the one marked command");
  b.outcomes.finish();
}

// an invalidation just before the data arrives, with 1,000-cycle translations: the
// burst waits in staging past 256 cycles and marks its command
VGD_TEST(replay_staging_timeout) {
  Bench b(env);
  env.drive(1).config().latency = 4'000;
  env.drive(1).config().latency_jitter = 0;
  Descriptor d = b.read(1, 0x100, 8);
  unsigned id = b.submit(0, d);
  env.run_until([&] { return b.outcomes.attempts(id) == 1; }, 20'000, "the command to be fetched");
  uint64_t fetch = b.outcomes.request(id).commands[0][0].fetch_cycle;

  // cleared about 450 cycles before the data, refilled about 550 cycles after it
  env.agent().options().latency = 1'000;
  env.run_until([&] { return env.cycle() >= fetch + 3'500; }, 10'000, "the invalidation point");
  env.check(env.agent().invalidate_range(kRecoveryPasid, d.dst_va, 12), "invalidation not queued");
  b.outcomes.wait({id}, 100'000);

  env.check(b.outcomes.attempts(id) == 2, "command not replayed once after a staging timeout; " + b.outcomes.summary(id));
  env.check(env.reg_read(kRegReplayCount) == 1, "REPLAY_COUNT is not 1");
  env.check(env.reg_read(kRegEventStatus) & kEventReplay, "EVENT_STATUS[3] not set");
  b.outcomes.finish();
}

// a page unmapped and invalidated after pre-translation: the inbound write finds it
// not present, and the replay's pre-translation makes the page request that maps it again
VGD_TEST(replay_not_present_inbound) {
  Bench b(env);
  env.drive(1).config().latency = 4'000;
  env.drive(1).config().latency_jitter = 0;
  Descriptor d = b.read(1, 0x100, 16);
  uint64_t pa = physical(env, d.dst_va);
  unsigned id = b.submit(0, d);
  unsigned other = b.submit(1, b.read(2, 0x200, 16));

  unsigned page_requests = 0;
  env.agent().set_page_fault_handler([&](uint32_t pasid, const std::vector<uint64_t>& vpns) {
    for (uint64_t vpn : vpns) {
      env.check(pasid == kRecoveryPasid && (vpn << 12) == d.dst_va, "page request for another page");
      env.agent().map(pasid, vpn << 12, pa, PageSize::k4K);
    }
    ++page_requests;
    return 0u;
  });
  env.run_until([&] { return b.outcomes.attempts(id, 0) == 1; }, 20'000, "the first command to be fetched");
  env.check(env.agent().unmap(kRecoveryPasid, d.dst_va), "page was not mapped");
  env.check(env.agent().invalidate_range(kRecoveryPasid, d.dst_va, 12), "invalidation not queued");
  b.outcomes.wait({id, other}, 200'000);

  env.check(b.outcomes.attempts(id, 0) == 2, "command of the unmapped page not replayed once; " + b.outcomes.summary(id));
  env.check(b.outcomes.attempts(id, 1) == 1, "command of the mapped page replayed");
  env.check(page_requests == 1, std::to_string(page_requests) + " page requests, want 1");
  env.check(env.reg_read(kRegReplayCount) == 1, "REPLAY_COUNT is not 1");
  b.outcomes.finish();
}

// every command of drive 2 fails once at the same moment while rings and drives keep running
VGD_TEST(replay_whole_drive) {
  Bench b(env);
  // the limit counts a request's replays, and these requests have up to ten commands
  b.replay_limit(15);
  std::vector<unsigned> drive2;
  std::vector<unsigned> others;
  uint64_t slba = 0x10000;
  for (unsigned i = 0; i < 48; ++i) {
    unsigned ring = i % 4;
    PageSize size = static_cast<PageSize>(i % 3);
    unsigned blocks = 8 + 8 * (i % 9);
    drive2.push_back(b.submit(ring, b.read(2, slba, blocks, size, i % 5 == 0)));
    slba += 0x100;
    const unsigned healthy[] = {0, 1, 3, 4};
    others.push_back(b.submit((ring + 1) % 4, b.read(healthy[i % 4], slba, blocks, size, i % 4 == 1)));
    slba += 0x100;
  }
  b.faults(2, [&](unsigned, size_t, unsigned attempt, Fault& fault) {
    fault.status = kStatusInternal;
    return attempt == 0;
  });

  // completion entries held until the drive has the queue full, then released together
  env.drive(2).hold_cqes(true);
  env.run_until([&] { return env.drive(2).in_flight() >= 100 || env.cycle() > 60'000; }, 100'000,
                "drive 2 to fetch its commands");
  env.drive(2).hold_cqes(false);
  b.outcomes.wait_all(600'000);

  unsigned replayed = 0;
  for (unsigned id : drive2)
    for (size_t c = 0; c < b.outcomes.request(id).commands.size(); ++c) {
      env.check(b.outcomes.attempts(id, c) == 2, "drive 2 command not replayed exactly once; " + b.outcomes.summary(id));
      ++replayed;
    }
  for (unsigned id : others)
    for (size_t c = 0; c < b.outcomes.request(id).commands.size(); ++c)
      env.check(b.outcomes.attempts(id, c) == 1, "healthy drive's command replayed");
  env.note("replayed " + std::to_string(replayed) + " commands of drive 2");
  b.outcomes.finish();
}

}  // namespace vgd
