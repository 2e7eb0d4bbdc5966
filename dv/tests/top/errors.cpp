#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;

struct Setup {
  Driver driver;
  Buffers buffers;
  explicit Setup(Env& env, uint8_t drive_mask = 0xff, bool irq = true)
      : driver(env), buffers(driver, kPasid) {
    env.reset();
    follow_invalidations(env);
    set_drive_latency(env, 300, 200);
    DriverConfig config;
    config.drive_mask = drive_mask;
    driver.bring_up(config);
    RingConfig ring;
    ring.pasid = kPasid;
    ring.irq = irq;
    driver.setup_ring(2, ring);
  }
};

Descriptor valid(Setup& s, unsigned drive, uint64_t slba, uint16_t nlb, uint16_t tag) {
  uint64_t dst = s.buffers.destination((nlb + 1u) * 512, PageSize::k4K, false);
  return read_descriptor(drive, 1, slba, nlb, dst, s.buffers.completion(), tag, kPasid, true);
}

}  // namespace

// one descriptor per validation failure, between valid ones, on one ring
VGD_TEST(descriptor_validation) {
  Setup s(env, 0x7f);
  std::vector<unsigned> ids;
  uint16_t tag = 100;
  auto add = [&](Descriptor d) { ids.push_back(s.driver.post(2, d)); };

  add(valid(s, 0, 0x100, 7, tag++));
  Descriptor d = valid(s, 1, 0x200, 7, tag++);
  d.reserved_drive = 1;
  add(d);
  d = valid(s, 1, 0x200, 7, tag++);
  d.flags = 0x80 | 1;
  add(d);
  d = valid(s, 1, 0x200, 7, tag++);
  d.pasid = kPasid | (1u << 24);
  add(d);
  d = valid(s, 1, 0x200, 7, tag++);
  d.reserved_tail[5] = 0x40;
  add(d);
  d = valid(s, 1, 0x200, 7, tag++);
  d.sgl_count = 1;
  add(d);
  d = valid(s, 2, 0x300, 7, tag++);
  d.opcode = kOpcodeWrite;
  add(d);
  d = valid(s, 2, 0x300, 7, tag++);
  d.opcode = 0x7f;
  add(d);
  d = valid(s, 7, 0x400, 7, tag++);  // drive 7 is disabled
  add(d);
  d = valid(s, 3, 0x400, 7, tag++);
  d.drive = 8;
  add(d);
  d = valid(s, 3, 0x500, 7, tag++);
  d.nsid = 0;
  add(d);
  d = valid(s, 3, 0x500, 7, tag++);
  d.nsid = 5;
  add(d);
  add(valid(s, 4, 0x600, 3, tag++));
  d = valid(s, 4, 0x600, 7, tag++);
  d.pasid = kPasid + 1;
  add(d);
  d = valid(s, 5, 0x700, 7, tag++);
  d.dst_va += 0x100;
  add(d);
  d = valid(s, 5, 0x700, 7, tag++);
  d.slba = ~uint64_t{0} - 3;
  add(d);
  d = valid(s, 5, 0x700, 7, tag++);
  d.dst_va = ~uint64_t{0} - 511;
  add(d);

  // several faults at once: the first in check order decides
  d = valid(s, 6, 0x800, 7, tag++);
  d.opcode = 0x33;
  d.nsid = 0;
  d.dst_va += 8;
  add(d);
  d = valid(s, 6, 0x800, 7, tag++);
  d.nsid = 9;
  d.pasid = 3;
  add(d);
  add(valid(s, 6, 0x900, 15, tag++));

  s.driver.doorbell(2);
  s.driver.wait(ids, 200'000);
  check_all(env, s.driver, ids);
  for (unsigned id : ids) {
    const Prediction& p = env.scoreboard().prediction(id);
    env.check(p.record, "prediction without a record");
  }
  uint32_t status = 0;
  env.run_until([&] { return (status = env.reg_read(ring_status_reg(2))) == 0; }, 2'000,
                "ring 2 STATUS to read zero after the last record");
  s.driver.clear_interrupt(2);
}

// misaligned cpl_va halts the ring at that descriptor; software fixes it and clears the halt
VGD_TEST(halt_cpl_align) {
  Setup s(env, 0xff, false);
  std::vector<unsigned> ids;
  ids.push_back(s.driver.post(2, valid(s, 0, 0x10, 7, 1)));
  Descriptor bad = valid(s, 1, 0x20, 7, 2);
  bad.cpl_va += 8;
  uint16_t bad_index = s.driver.tail(2);
  unsigned bad_id = s.driver.post(2, bad);
  Descriptor after = valid(s, 2, 0x30, 7, 3);
  unsigned after_id = s.driver.post(2, after);
  s.driver.doorbell(2);

  s.driver.wait({ids[0]}, 100'000);
  env.check(s.driver.wait_halt(2, 100'000) == kHaltCplAlign, "halt cause is not CPL_ALIGN");
  env.check((env.reg_read(ring_head_reg(2)) & 0xffff) == bad_index, "HEAD moved past the misaligned descriptor");
  env.check(env.reg_read(kRegIrqStatusLo) & (1u << 2), "halt did not set IRQ_STATUS with interrupts disabled");
  env.step(2000);
  env.check(!env.scoreboard().done(after_id), "descriptor after the halt completed");
  (void)bad_id;

  // the scoreboard already expects the descriptor after it; fix the bad one in place
  Descriptor fixed = bad;
  fixed.cpl_va -= 8;
  unsigned fixed_id = s.driver.replace(2, bad_index, fixed);
  s.driver.clear_interrupt(2);
  s.driver.clear_halt(2);
  s.driver.wait({fixed_id, after_id}, 100'000);
  check_all(env, s.driver, {ids[0], fixed_id, after_id});
}

// cpl_va with no translation: no record, HEAD past it, ring halts CPL_FAULT
VGD_TEST(halt_cpl_fault) {
  Setup s(env);
  unsigned first = s.driver.post(2, valid(s, 0, 0x10, 7, 1));
  Descriptor bad = valid(s, 1, 0x20, 7, 2);
  bad.cpl_va = 0x7e00'0000'0000ULL;
  s.driver.post(2, bad);
  uint16_t next_index = s.driver.tail(2);
  unsigned after = s.driver.post(2, valid(s, 2, 0x30, 7, 3));
  s.driver.doorbell(2);
  env.check(s.driver.wait_halt(2, 100'000) == kHaltCplFault, "halt cause is not CPL_FAULT");
  env.check((env.reg_read(ring_head_reg(2)) & 0xffff) >= next_index, "HEAD did not pass the faulting descriptor");
  s.driver.clear_interrupt(2);
  s.driver.clear_halt(2);
  s.driver.wait({first, after}, 100'000);
  check_all(env, s.driver, {first, after});
}

// descriptor read answered SLVERR: FETCH_ERROR, HEAD stays, refetched after the clear
VGD_TEST(halt_fetch_error) {
  Setup s(env);
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 4; ++i) ids.push_back(s.driver.post(2, valid(s, i, 0x40 * i, 7, i)));
  env.hbm().inject_read_error(s.driver.ring_base(2), 64 * 4, 1);
  s.driver.doorbell(2);
  s.driver.wait_halt(2, 50'000);
  s.driver.read_irq_status();
  env.check((env.reg_read(ring_head_reg(2)) & 0xffff) == 0, "HEAD moved after a failed descriptor read");
  env.step(500);
  for (unsigned id : ids) env.check(!env.scoreboard().done(id), "request completed from a failed read");
  s.driver.clear_interrupt(2);
  env.run_until([&] { return !ring_interrupt(env, 2); }, 64, "irq_group[0] to clear");
  s.driver.clear_halt(2);
  s.driver.wait(ids, 100'000);
  check_all(env, s.driver, ids);
  s.driver.read_irq_status();
}

// record write answered SLVERR: ring halts RECORD_ERROR, no interrupt for the record
VGD_TEST(halt_record_error) {
  Setup s(env, 0xff, false);
  unsigned first = s.driver.post(2, valid(s, 0, 0x10, 7, 1));
  s.driver.doorbell(2);
  s.driver.wait({first}, 100'000);
  check_all(env, s.driver, {first});
  env.step(64);
  env.check(!ring_interrupt(env, 2), "interrupt raised with the ring's interrupt enable clear");

  Descriptor d = valid(s, 1, 0x20, 7, 2);
  unsigned refused = s.driver.post(2, d);
  Translation t = env.agent().translate(kPasid, d.cpl_va);
  env.hbm().inject_write_error(t.physical(d.cpl_va), 16, 1);
  s.driver.doorbell(2);
  s.driver.wait({refused}, 100'000);
  s.driver.wait_halt(2, 2'000);
  s.driver.read_irq_status();
  env.run_until([&] { return ((env.reg_read(ring_status_reg(2)) >> 16) & 0x7ff) == 0; }, 2'000,
                "request slot freed after RECORD_ERROR");
  s.driver.clear_interrupt(2);
  s.driver.clear_halt(2);
  env.run_until([&] { return !ring_interrupt(env, 2); }, 64, "irq_group[0] to clear");

  // the ring fetches again once the halt is cleared
  unsigned after = s.driver.submit(2, valid(s, 2, 0x30, 7, 3));
  s.driver.wait({after}, 100'000);
  check_all(env, s.driver, {after});
  s.driver.read_irq_status();
}

// A CPL_FAULT halt sets the ring's IRQ_STATUS bit once with the interrupt
// enable clear. Cleared while the ring stays halted, the bit stays clear, and
// the request accepted behind the halt completes without setting it.
VGD_TEST(halt_irq_set_once) {
  Setup s(env, 0xff, false);
  Descriptor bad = valid(s, 1, 0x20, 7, 2);
  bad.cpl_va = 0x7e00'0000'0000ULL;
  s.driver.post(2, bad);
  const unsigned after = s.driver.post(2, valid(s, 2, 0x30, 7, 3));
  s.driver.doorbell(2);
  env.check(s.driver.wait_halt(2, 100'000) == kHaltCplFault, "halt cause is not CPL_FAULT");
  env.check(env.reg_read(kRegIrqStatusLo) & (1u << 2), "CPL_FAULT halt did not set IRQ_STATUS with interrupts disabled");
  env.check(ring_interrupt(env, 2), "irq_group[0] low with the halt's IRQ_STATUS bit set");

  s.driver.clear_interrupt(2);
  env.run_until([&] { return !ring_interrupt(env, 2); }, 64, "irq_group[0] to clear");
  const uint64_t cleared = env.cycle();
  while (env.cycle() < cleared + 4'000) {
    env.check(!ring_interrupt(env, 2), "irq_group[0] rose again " + std::to_string(env.cycle() - cleared) +
                                           " cycles after IRQ_STATUS was cleared, with ring 2 still halted");
    env.step();
  }
  env.check((env.reg_read(kRegIrqStatusLo) & (1u << 2)) == 0, "IRQ_STATUS bit of halted ring 2 set again");
  const uint32_t status = env.reg_read(ring_status_reg(2));
  env.check((status & 0xffff) == 0x0301, "ring 2 STATUS " + hex(status) + ", want 0x0301 (halted, CPL_FAULT)");

  s.driver.clear_halt(2);
  s.driver.wait({after}, 100'000);
  check_all(env, s.driver, {after});
  env.step(64);
  env.check((env.reg_read(kRegIrqStatusLo) & (1u << 2)) == 0, "IRQ_STATUS bit set by a record with interrupts disabled");
}

// a retryable NVMe status is replayed up to REPLAY_LIMIT times, one with DNR set ends the request at once
VGD_TEST(drive_error_status) {
  Setup s(env);
  std::vector<unsigned> ids;
  const unsigned limit = env.reg_read(kRegReplayLimit) & 0xf;
  const uint16_t retryable = nvme_status(0, 0x81, false);
  const uint16_t final_status[] = {nvme_status(2, 0x81, true), nvme_status(0, 0x04, true), kStatusInternal};
  env.drive(3).inject_status(retryable, 1);
  env.drive(4).inject_status(final_status[0], 1, false);
  env.drive(5).inject_status(final_status[1], 2);
  env.drive(7).inject_status(final_status[2], limit + 1);
  ids.push_back(s.driver.post(2, valid(s, 3, 0x1000, 7, 1)));
  ids.push_back(s.driver.post(2, valid(s, 4, 0x1000, 7, 2)));
  ids.push_back(s.driver.post(2, valid(s, 5, 0x1000, 63, 3)));  // eight commands, two fail
  ids.push_back(s.driver.post(2, valid(s, 7, 0x1000, 7, 4)));
  ids.push_back(s.driver.post(2, valid(s, 6, 0x1000, 63, 5)));
  s.driver.doorbell(2);
  s.driver.wait(ids, 400'000);

  // retried once, then clean; the replay writes its bytes again
  s.driver.check_record(ids[0]);
  s.driver.check_data(ids[0], false);
  env.check(env.drive(3).commands_fetched == 2,
            "drive 3 fetched " + std::to_string(env.drive(3).commands_fetched) + " commands, want 2");

  // DNR set ends the request at once, a retryable failure after the limit
  for (unsigned i = 0; i < 3; ++i) {
    Record want = env.scoreboard().prediction(ids[i + 1]).expected;
    want.status = kDriveError;
    want.nvme_status = final_status[i];
    s.driver.check_record(ids[i + 1], want);
  }
  env.check(env.drive(4).commands_fetched == 1, "drive 4 fetched its command again after a status with DNR set");
  env.check(env.drive(5).commands_fetched == 8, "drive 5 fetched " + std::to_string(env.drive(5).commands_fetched) +
                                                    " commands, want 8 with no replay");
  env.check(env.drive(7).commands_fetched == limit + 1, "drive 7 fetched " +
                                                            std::to_string(env.drive(7).commands_fetched) +
                                                            " commands, want " + std::to_string(limit + 1));
  env.check(env.scoreboard().replays_seen() == 1 + limit,
            std::to_string(env.scoreboard().replays_seen()) + " replays, want " + std::to_string(1 + limit));
  s.driver.check_record(ids[4]);
  s.driver.check_data(ids[4]);
}

// destination pages not present or answered with an error: TRANSLATION_FAULT
VGD_TEST(translation_fault) {
  Setup s(env);
  std::vector<unsigned> ids;
  Descriptor absent = valid(s, 0, 0x10, 63, 1);  // 32 KiB, page 3 unmapped
  env.agent().unmap(kPasid, absent.dst_va + 3 * 4096);
  ids.push_back(s.driver.post(2, absent));
  Descriptor failed = valid(s, 1, 0x10, 63, 2);
  env.agent().fail(kPasid, failed.dst_va, TcplStatus::kUnsupported);
  ids.push_back(s.driver.post(2, failed));
  Descriptor aborted = valid(s, 2, 0x10, 63, 3);
  env.agent().fail(kPasid, aborted.dst_va + 5 * 4096, TcplStatus::kAbort);
  ids.push_back(s.driver.post(2, aborted));
  Descriptor readonly = valid(s, 3, 0x10, 63, 4);
  env.agent().protect(kPasid, readonly.dst_va + 7 * 4096, true, false);
  ids.push_back(s.driver.post(2, readonly));
  ids.push_back(s.driver.post(2, valid(s, 4, 0x10, 63, 5)));
  s.driver.doorbell(2);
  s.driver.wait(ids, 200'000);
  for (unsigned id : ids) s.driver.check_record(id);
  s.driver.check_data(ids.back());
}

// a data write answered SLVERR marks its command, which is replayed and lands
VGD_TEST(data_write_error) {
  Setup s(env);
  Descriptor d = valid(s, 2, 0x10, 31, 1);
  Translation t = env.agent().translate(kPasid, d.dst_va + 4096);
  env.hbm().inject_write_error(t.physical(d.dst_va + 4096), 4096, 1);
  unsigned id = s.driver.post(2, d);
  unsigned other = s.driver.post(2, valid(s, 3, 0x10, 31, 2));
  s.driver.doorbell(2);
  s.driver.wait({id, other}, 200'000);
  env.check(env.reg_read(kRegReplayCount) >= 1, "REPLAY_COUNT did not count the marked command");
  env.check(env.reg_read(kRegEventStatus) & 8, "EVENT_STATUS[3] not set");
  env.check(env.scoreboard().replays_seen() == 1,
            std::to_string(env.scoreboard().replays_seen()) + " replays, want 1");
  s.driver.check_record(id);
  s.driver.check_data(id, false);
  s.driver.check_record(other);
  s.driver.check_data(other);
}

}  // namespace vgd
