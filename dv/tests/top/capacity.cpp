#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;

unsigned outstanding(Env& env) {
  unsigned total = 0;
  for (unsigned d = 0; d < 8; ++d) total += env.drive(d).outstanding();
  return total;
}

}  // namespace

// more commands than tags, all in the lower half of their 128 KiB window so
// that the eight control tags can take any of them. Commands are cut to 8 KiB
// by MDTS inside 2 MiB pages: with 4 KiB pages a thousand pinned translations
// fill some ATC sets and the next command legally waits for a pin to drop. Drives 1 to 7 hold their
// completion entries; drive 0 completes 16 commands and then holds too, so the
// bridge refills drive 0 until every tag is taken. The drives' count of
// commands placed and not completed must reach 1,024 and never pass it. With
// exact_fill, drives 1 to 7 get exactly the 127 commands their queues take, so
// no command ever waits for SQ space.
void in_flight_1024(Env& env, bool exact_fill) {
  env.reset();
  set_drive_latency(env, 300, 300);
  Driver driver(env);
  DriverConfig setup;
  setup.mdts = 1;
  driver.bring_up(setup);
  Buffers buffers(driver, kPasid);
  std::vector<unsigned> rings = {0, 8, 16, 24, 32, 40, 48, 56};
  for (unsigned ring : rings) {
    RingConfig config;
    config.pasid = kPasid;
    config.size_log2 = 6;
    config.credit = 64;
    driver.setup_ring(ring, config);
  }
  for (unsigned d = 1; d < 8; ++d) env.drive(d).hold_cqes(true);

  std::vector<unsigned> ids;
  unsigned tag = 0;
  auto request = [&](unsigned drive, unsigned blocks) {
    unsigned ring = rings[drive];
    uint64_t cpl = buffers.completion();
    buffers.align(128 * 1024);
    uint64_t dst = buffers.destination(blocks * 512, PageSize::k2M, tag % 4 == 0);
    ids.push_back(driver.post(ring, read_descriptor(drive, 1, 1000 * tag, static_cast<uint16_t>(blocks - 1), dst, cpl,
                                                    static_cast<uint16_t>(tag), kPasid)));
    ++tag;
  };
  for (unsigned i = 0; i < 20; ++i)
    for (unsigned d = 0; d < 8; ++d) {
      if (exact_fill && d != 0 && i >= 15) continue;
      request(d, 128);
    }
  if (exact_fill)
    for (unsigned d = 1; d < 8; ++d)
      for (unsigned i = 0; i < 7; ++i) request(d, 16);
  for (unsigned ring : rings) driver.doorbell(ring);

  unsigned peak = 0;
  auto track = [&] {
    unsigned now = outstanding(env);
    peak = std::max(peak, now);
    env.check(now <= 1024, "drives hold " + std::to_string(now) + " commands, more than 1,024 tags");
  };
  env.run_until(
      [&] {
        track();
        return env.drive(0).commands_completed >= 16;
      },
      200'000, "drive 0 to complete 16 commands");
  env.drive(0).hold_cqes(true);
  uint64_t start = env.cycle();
  while (peak < 1024 && env.cycle() - start < 50'000) {
    track();
    env.step();
  }
  std::string per_drive;
  for (unsigned d = 0; d < 8; ++d) per_drive += " " + std::to_string(env.drive(d).outstanding());
  env.note("peak commands in flight " + std::to_string(peak) + ", now by drive" + per_drive);
  if (peak < 1024) {
    std::vector<bool> used(1024);
    for (unsigned d = 0; d < 8; ++d)
      for (uint16_t cid : env.drive(d).open_cids()) used[cid & 1023] = true;
    std::string unused;
    for (unsigned t = 0; t < 1024; ++t)
      if (!used[t]) unused += " " + std::to_string(t);
    env.note("tags held by no drive:" + unused);
    env.note("drive 0 completed " + std::to_string(env.drive(0).commands_completed) + ", CQ head doorbell " +
             std::to_string(env.drive(0).cq_head()));
  }
  env.check(peak == 1024, "peak commands in flight " + std::to_string(peak) + ", want 1,024");
  for (unsigned d = 0; d < 8; ++d) env.drive(d).hold_cqes(false);
  env.run_until(
      [&] {
        track();
        for (unsigned id : ids)
          if (!env.scoreboard().done(id)) return false;
        return true;
      },
      600'000, "every request to complete");
  check_all(env, driver, ids);
}

VGD_TEST(commands_in_flight_1024) { in_flight_1024(env, false); }

// one request of 1,025 commands on one drive (4 KiB LBAs, 4 KiB pages)
VGD_TEST(request_over_1024_commands) {
  env.reset();
  set_drive_latency(env, 400, 400);
  Driver driver(env);
  DriverConfig config;
  config.lba_shift = 12;
  driver.bring_up(config);
  RingConfig ring;
  ring.pasid = kPasid;
  driver.setup_ring(3, ring);
  Buffers buffers(driver, kPasid);
  uint64_t bytes = 1025ull * 4096;
  uint64_t dst = buffers.destination(bytes, PageSize::k4K, false);
  unsigned id = driver.submit(3, read_descriptor(2, 1, 0x123400, 1024, dst, buffers.completion(), 77, kPasid, true));
  driver.wait({id}, 1'500'000);
  env.check(env.scoreboard().prediction(id).commands.size() == 1025, "reference model did not cut 1,025 commands");
  env.check(env.drive(2).commands_completed == 1025,
            "drive 2 completed " + std::to_string(env.drive(2).commands_completed) + " commands, want 1025");
  check_all(env, driver, {id});
}

// 32 requests of 256 KiB at 4 KiB pages, 2,048 commands against 1,024 tags
VGD_TEST(concurrent_large_requests) {
  env.reset();
  set_drive_latency(env, 2000, 2000);
  Driver driver(env);
  driver.bring_up();
  Buffers buffers(driver, kPasid);
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 32; ++i) {
    RingConfig config;
    config.pasid = kPasid;
    config.size_log2 = 3;
    config.credit = 1;
    driver.setup_ring(2 * i, config);
    uint64_t dst = buffers.destination(256 * 1024, PageSize::k4K, i % 3 == 0);
    ids.push_back(driver.submit(2 * i, read_descriptor(i % 8, 1 + i % 4, 0x8000 * i, 511, dst, buffers.completion(),
                                                       i, kPasid, true)));
  }
  driver.wait(ids, 2'000'000);
  check_all(env, driver, ids);
}

}  // namespace vgd
