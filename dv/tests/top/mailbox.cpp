#include "common.h"

namespace vgd {

namespace {

uint32_t mailbox(unsigned drive, uint32_t offset) { return 0x4000 + 0x80 * drive + offset; }

struct AdminSeen {
  std::vector<Sqe> sqes;
  std::vector<Cqe> cqes;
};

// writes the entry into the mailbox, submits it and waits for done; returns CQE0..3
std::array<uint32_t, 4> send(Env& env, unsigned drive, const Sqe& sqe) {
  for (unsigned n = 0; n < 16; ++n) env.reg_write(mailbox(drive, 4 * n), sqe.dword(n));
  env.reg_write(mailbox(drive, 0x40), 1);
  uint32_t status = 0;
  env.run_until([&] { return ((status = env.reg_read(mailbox(drive, 0x44))) & 3) == 2; }, 20'000,
                "mailbox of drive " + std::to_string(drive) + " to finish");
  std::array<uint32_t, 4> cqe{};
  for (unsigned n = 0; n < 4; ++n) cqe[n] = env.reg_read(mailbox(drive, 0x50 + 4 * n));
  return cqe;
}

}  // namespace

// admin commands through the mailbox: the entry reaches the admin SQ with CID
// 0x8000, the drive's completion comes back in CQE0..CQE3, busy and done follow
VGD_TEST(admin_mailbox) {
  env.reset();
  Driver driver(env);
  driver.bring_up();
  for (unsigned d = 0; d < 8; ++d) env.drive(d).config().abort_latency = 400;
  AdminSeen seen;
  env.drive(2).on_admin = [&, previous = env.drive(2).on_admin](const Sqe& sqe, const Cqe& cqe) {
    if (previous) previous(sqe, cqe);
    seen.sqes.push_back(sqe);
    seen.cqes.push_back(cqe);
  };

  // Abort of a command the drive does not hold: completes, not aborted
  Sqe abort;
  abort.set_dword(0, kAdminAbort | (0x1234u << 16));
  abort.set_dword(10, 1u | (0x0042u << 16));
  abort.set_dword(15, 0xa5a5a5a5);
  auto cqe = send(env, 2, abort);
  env.check(seen.sqes.size() == 1, "drive 2 saw " + std::to_string(seen.sqes.size()) + " admin entries, want 1");
  Sqe expected = abort;
  expected.set_dword(0, kAdminAbort | (0x8000u << 16));
  env.check(seen.sqes[0].raw == expected.raw, "admin SQE differs from the mailbox entry with CID 0x8000");
  auto want = seen.cqes[0].bytes();
  for (unsigned n = 0; n < 4; ++n) {
    uint32_t dword = want[4 * n] | (want[4 * n + 1] << 8) | (want[4 * n + 2] << 16) | (uint32_t{want[4 * n + 3]} << 24);
    env.check(cqe[n] == dword, "CQE" + std::to_string(n) + " " + std::to_string(cqe[n]) + ", drive wrote " +
                                   std::to_string(dword));
  }
  env.check((cqe[0] & 1) == 1, "Abort of an unknown command reported as aborted");
  env.check((cqe[3] & 0xffff) == 0x8000 && ((cqe[3] >> 16) & 1) == 1, "first admin CQE: CID or phase wrong");

  // a second command; SUBMIT while busy is refused
  Sqe identify;
  identify.set_dword(0, 0x06 | (0x0001u << 16));
  identify.set_dword(10, 1);
  for (unsigned n = 0; n < 16; ++n) env.reg_write(mailbox(2, 4 * n), identify.dword(n));
  env.reg_write(mailbox(2, 0x40), 1);
  env.check((env.reg_read(mailbox(2, 0x44)) & 3) == 1, "mailbox not busy with done clear after SUBMIT");
  uint32_t resp = 0;
  bool answered = false;
  env.lite().post_write(mailbox(2, 0x40), 1, [&](uint32_t, uint8_t r) {
    answered = true;
    resp = r;
  });
  env.run_until([&] { return answered; }, 1'000, "second SUBMIT to be answered");
  env.check(resp == kRespSlverr, "SUBMIT while busy answered " + std::to_string(resp) + ", want SLVERR");
  env.run_until([&] { return (env.reg_read(mailbox(2, 0x44)) & 3) == 2; }, 20'000, "identify to finish");
  env.check(seen.sqes.size() == 2, "drive 2 saw " + std::to_string(seen.sqes.size()) + " admin entries, want 2");
  env.check(env.reg_read(mailbox(2, 0x5c)) >> 17 == 0, "identify completed with an error status");
  env.check((env.reg_read(mailbox(2, 0x58)) & 0xffff) == 2, "SQHD of the second admin completion is not 2");
  env.reg_write(mailbox(2, 0x44), 2);
  env.check((env.reg_read(mailbox(2, 0x44)) & 3) == 0, "done did not clear");

  // the admin queue wraps: eight more commands on drive 5
  for (unsigned n = 0; n < 9; ++n) {
    Sqe next;
    next.set_dword(0, 0x0a | (n << 16));
    auto result = send(env, 5, next);
    unsigned phase = (result[3] >> 16) & 1;
    env.check(phase == (n < 8 ? 1u : 0u), "admin CQE " + std::to_string(n) + " phase " + std::to_string(phase));
  }
  env.step(2'000);
  env.check(env.drive(5).admin_sq_tail() == 1, "admin SQ doorbell of drive 5 is not 1 after nine commands");
  env.check(env.drive(5).admin_cq_head() == 1, "admin CQ doorbell of drive 5 is not 1 after nine commands");
}

// Abort of a live command through the mailbox: the drive ends the command with
// Command Abort Requested and no data, and the replay lands it
VGD_TEST(mailbox_abort_live_command) {
  env.reset();
  set_drive_latency(env, 300, 0);
  env.drive(6).config().latency = 40'000;
  Driver driver(env);
  driver.bring_up();
  RingConfig ring;
  ring.pasid = 17;
  driver.setup_ring(11, ring);
  Buffers buffers(driver, 17);
  uint64_t slow_dst = buffers.destination(8192, PageSize::k4K, false);
  unsigned slow = driver.post(11, read_descriptor(6, 1, 0x4000, 15, slow_dst, buffers.completion(), 1, 17, true));
  uint64_t other_dst = buffers.destination(8192, PageSize::k4K, true);
  unsigned other = driver.post(11, read_descriptor(5, 1, 0x4000, 15, other_dst, buffers.completion(), 2, 17, true));
  driver.doorbell(11);
  env.run_until([&] { return env.drive(6).open_cids().size() == 2; }, 20'000, "drive 6 to hold both commands");

  uint16_t victim = env.drive(6).open_cids().front();
  Sqe abort;
  abort.set_dword(0, kAdminAbort);
  abort.set_dword(10, 1u | (uint32_t{victim} << 16));
  auto cqe = send(env, 6, abort);
  env.check((cqe[0] & 1) == 0, "Abort of a live command reported as not aborted");
  env.check(cqe[3] >> 17 == 0, "Abort itself completed with an error status");

  driver.wait({other}, 50'000);
  driver.check_data(other);
  driver.check_record(other);

  // the aborted command ends 0x0007 with DNR clear, so it is replayed
  driver.wait({slow}, 150'000);
  driver.check_record(slow);
  driver.check_data(slow);
  env.check(env.scoreboard().replays_seen() == 1,
            std::to_string(env.scoreboard().replays_seen()) + " replays, want 1");
}

}  // namespace vgd
