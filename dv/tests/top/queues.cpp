#include <map>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;

void one_ring(Env& env, Driver& driver) {
  driver.bring_up();
  RingConfig config;
  config.pasid = kPasid;
  config.size_log2 = 9;
  config.credit = 512;
  driver.setup_ring(7, config);
}

}  // namespace

// Slow doorbell B responses on m_up: at most one doorbell per queue in flight,
// fewer doorbells than entries, indices moving forward, the last one current.
VGD_TEST(doorbell_coalescing) {
  env.reset();
  set_drive_latency(env, 100, 100);
  env.host().config().write_latency = 600;
  env.host().config().latency_jitter = 0;
  Driver driver(env);
  one_ring(env, driver);
  Buffers buffers(driver, kPasid);

  struct Queue {
    unsigned outstanding = 0;
    unsigned writes = 0;
    uint32_t last = 0;
  };
  std::map<uint64_t, Queue> queues;
  env.host().on_write_address = [&, previous = env.host().on_write_address](const MemWrite& write) {
    previous(write);
    if (write.user != 0) return;
    Queue& queue = queues[write.address & ~uint64_t{3}];
    ++queue.outstanding;
    ++queue.writes;
    env.check(queue.outstanding == 1, "two doorbells in flight to " + std::to_string(write.address));
  };
  env.host().on_write_ack = [&, previous = env.host().on_write_ack](const MemWrite& write) {
    previous(write);
    if (write.user != 0) return;
    Queue& queue = queues[write.address & ~uint64_t{3}];
    --queue.outstanding;
  };
  env.host().on_doorbell = [&, previous = env.host().on_doorbell](uint64_t address, uint32_t value) {
    Queue& queue = queues[address & ~uint64_t{3}];
    uint32_t step = (value - queue.last) & 127;
    env.check(queue.writes == 1 || step != 0, "doorbell repeated an unchanged index");
    queue.last = value;
    previous(address, value);
  };

  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 300; ++i) {
    uint64_t dst = buffers.destination(4096, PageSize::k4K, false);
    ids.push_back(driver.post(7, read_descriptor(i % 2, 1, 8 * i, 7, dst, buffers.completion(), i, kPasid)));
  }
  driver.doorbell(7);
  driver.wait(ids, 600'000);
  check_all(env, driver, ids);

  unsigned entries = 0;
  unsigned doorbells = 0;
  for (unsigned d = 0; d < 2; ++d) entries += env.drive(d).commands_completed;
  for (auto& entry : queues) doorbells += entry.second.writes;
  env.note(std::to_string(doorbells) + " doorbell writes for " + std::to_string(entries) + " SQ and CQ entries each");
  env.check(doorbells < entries, "no coalescing: " + std::to_string(doorbells) + " doorbells for " +
                                     std::to_string(entries) + " commands");
}

// stale and duplicate completion entries are dropped, counted and change nothing
VGD_TEST(stale_and_duplicate_cqes) {
  env.reset();
  set_drive_latency(env, 200, 200);
  // slow data acknowledgments keep a command open when its duplicate arrives
  env.hbm().config().write_latency = 1500;
  Driver driver(env);
  one_ring(env, driver);
  Buffers buffers(driver, kPasid);
  env.drive(1).duplicate_next_cqe(3);
  env.drive(2).stale_next_cqe(4);
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 24; ++i) {
    uint64_t dst = buffers.destination(4096, PageSize::k4K, false);
    ids.push_back(driver.post(7, read_descriptor(i % 3, 1, 8 * i, 7, dst, buffers.completion(), i, kPasid)));
  }
  driver.doorbell(7);
  driver.wait(ids, 400'000);
  check_all(env, driver, ids);
  env.check(env.reg_read(kRegDupCount) == 3, "DUP_CQE_COUNT " + std::to_string(env.reg_read(kRegDupCount)) + ", want 3");
  env.check(env.reg_read(kRegStaleCount) == 4,
            "STALE_CQE_COUNT " + std::to_string(env.reg_read(kRegStaleCount)) + ", want 4");
  env.check((env.reg_read(kRegEventStatus) & 3) == 3, "EVENT_STATUS[1:0] not both set");
  env.reg_write(kRegEventStatus, 3);
  env.check((env.reg_read(kRegEventStatus) & 3) == 0, "EVENT_STATUS[1:0] did not clear");
}

// The completion entries arrive while m_mem is slow to answer B (2,000 cycles),
// so the commands' data is not yet acknowledged; the record must wait for it. (Writes
// wait in staging only for a translation, which pre-translation and pins keep
// cached in this release, so the port cannot hold data there on purpose.)
VGD_TEST(cqe_before_data_acknowledged) {
  env.reset();
  set_drive_latency(env, 100, 0);
  env.hbm().config().max_writes = 256;
  env.hbm().config().write_latency = 2000;
  env.hbm().config().latency_jitter = 0;
  Driver driver(env);
  one_ring(env, driver);
  Buffers buffers(driver, kPasid);
  uint64_t dst = buffers.destination(16 * 1024, PageSize::k4K, false);
  uint64_t cpl = buffers.completion(true);
  unsigned cqes = 0;
  env.drive(4).on_cqe = [&, previous = env.drive(4).on_cqe](const Cqe& cqe) {
    previous(cqe);
    ++cqes;
  };
  unsigned id = driver.submit(7, read_descriptor(4, 1, 0x777, 31, dst, cpl, 5, kPasid, true));
  uint64_t acknowledged = 0;
  env.hbm().on_write_ack = [&, previous = env.hbm().on_write_ack](const MemWrite& write) {
    previous(write);
    acknowledged += write.strobed_bytes();
  };
  env.run_until([&] { return cqes == 4; }, 50'000, "four completion entries");
  env.check(acknowledged < 16 * 1024, "the data was acknowledged before the last completion entry");
  uint64_t record_pa = env.agent().translate(kPasid, cpl).physical(cpl);
  env.run_until([&] { return acknowledged == 16 * 1024; }, 10'000, "data acknowledged");
  env.check(env.host().store().write_count(record_pa) == 0, "record written before the data was acknowledged");
  driver.wait({id}, 50'000);
  check_all(env, driver, {id});
}

// m_mem refuses writes for 1,000 cycles under traffic; every translation is
// cached, so nothing may be discarded by the staging timeout
VGD_TEST(master_stall_no_discard) {
  env.reset();
  set_drive_latency(env, 200, 200);
  Driver driver(env);
  one_ring(env, driver);
  Buffers buffers(driver, kPasid);
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 16; ++i) {
    uint64_t dst = buffers.destination(32 * 1024, PageSize::k4K, false);
    ids.push_back(driver.post(7, read_descriptor(i % 8, 1, 0x100 * i, 63, dst, buffers.completion(true), i, kPasid)));
  }
  driver.doorbell(7);
  env.run_until([&] { return env.hbm().write_bursts > 20; }, 50'000, "data flowing to m_mem");
  env.hbm().config().aw_stall = 1.0;
  env.step(1000);
  env.hbm().config().aw_stall = 0.0;
  driver.wait(ids, 200'000);
  check_all(env, driver, ids);
  env.check(env.reg_read(kRegReplayCount) == 0, "commands marked for replay while translations were cached");
}

}  // namespace vgd
