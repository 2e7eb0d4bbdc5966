#include <cmath>
#include <map>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;

}  // namespace

// Four backlogged rings of invalid descriptors (no drive traffic) with weights
// 40, 80, 120 and 160. Over the first six rounds (2,400 records, before any
// ring runs dry) each ring's share of records must be its weight over the sum,
// within one batch (8) per round.
VGD_TEST(ring_weights) {
  env.reset();
  Driver driver(env);
  driver.bring_up();
  Buffers buffers(driver, kPasid);
  const unsigned rings[] = {3, 17, 40, 62};
  const unsigned weights[] = {40, 80, 120, 160};
  const unsigned backlog = 1000;
  for (unsigned i = 0; i < 4; ++i) {
    RingConfig config;
    config.pasid = kPasid;
    config.size_log2 = 10;
    config.weight = weights[i];
    config.credit = 2047;
    config.irq = false;
    driver.setup_ring(rings[i], config);
  }

  // records are told apart by cpl_tag: ring index in [15:12]
  std::vector<unsigned> ids;
  for (unsigned n = 0; n < backlog; ++n)
    for (unsigned i = 0; i < 4; ++i) {
      Descriptor d = read_descriptor(i, 1, 0, 0, 0x1000, buffers.completion(), static_cast<uint16_t>(i << 12 | n),
                                     kPasid);
      d.opcode = 0x7f;
      ids.push_back(driver.post(rings[i], d));
    }

  std::map<unsigned, unsigned> counts;
  unsigned total = 0;
  bool window_open = true;
  env.hbm().on_write_ack = [&, previous = env.hbm().on_write_ack](const MemWrite& write) {
    previous(write);
    if (!window_open || write.strobed_bytes() != 16) return;
    std::vector<uint8_t> data;
    std::vector<uint8_t> enables;
    write.flatten(data, enables);
    uint64_t first = write.first_byte() - write.address;
    unsigned ring_index = data[first + 1] >> 4;
    ++counts[ring_index];
    if (++total == 6 * 400) window_open = false;
  };
  for (unsigned ring : rings) driver.doorbell(ring);
  driver.wait(ids, 400'000);
  check_all(env, driver, ids);

  double sum = 0;
  for (unsigned w : weights) sum += w;
  double rounds = total / sum;
  std::string report;
  for (unsigned i = 0; i < 4; ++i)
    report += " ring " + std::to_string(rings[i]) + " " + std::to_string(counts[i]) + " (want " +
              std::to_string(static_cast<unsigned>(total * weights[i] / sum)) + ")";
  env.note("arbitration window of " + std::to_string(total) + " records:" + report);
  for (unsigned i = 0; i < 4; ++i) {
    double error = std::fabs(counts[i] - total * weights[i] / sum);
    env.check(error <= 8 * std::ceil(rounds), "ring shares outside one batch per round:" + report);
  }
}

// Rings with small credits and slow drives: a ring never has more requests
// started at the drives and not completed than its CREDIT, and reaches it.
VGD_TEST(ring_credit_limits) {
  env.reset();
  set_drive_latency(env, 3000, 500);
  Driver driver(env);
  driver.bring_up();
  Buffers buffers(driver, kPasid);
  const unsigned rings[] = {4, 12, 50};
  const unsigned credits[] = {1, 3, 9};
  for (unsigned i = 0; i < 3; ++i) {
    RingConfig config;
    config.pasid = kPasid;
    config.size_log2 = 6;
    config.credit = credits[i];
    driver.setup_ring(rings[i], config);
  }

  // requests are told apart at the drive by their slba
  std::map<uint64_t, std::pair<unsigned, unsigned>> by_slba;  // slba -> ring index, id
  std::vector<unsigned> ids;
  for (unsigned n = 0; n < 24; ++n)
    for (unsigned i = 0; i < 3; ++i) {
      uint64_t slba = 0x10000 * (n * 3 + i);
      uint64_t dst = buffers.destination(8 * 512, PageSize::k4K, false);
      unsigned id = driver.post(rings[i], read_descriptor((n + i) % 8, 1, slba, 7, dst, buffers.completion(),
                                                         static_cast<uint16_t>(n * 3 + i), kPasid));
      by_slba[slba] = {i, id};
      ids.push_back(id);
    }
  std::map<unsigned, bool> started;
  for (unsigned d = 0; d < 8; ++d) {
    Drive& drive = env.drive(d);
    drive.on_fetch = [&, previous = drive.on_fetch](const Sqe& sqe, uint64_t when) {
      previous(sqe, when);
      auto it = by_slba.find(sqe.slba());
      if (it != by_slba.end()) started[it->second.second] = true;
    };
  }
  for (unsigned ring : rings) driver.doorbell(ring);

  unsigned peak[3] = {0, 0, 0};
  env.run_until(
      [&] {
        unsigned open[3] = {0, 0, 0};
        bool all = true;
        for (auto& entry : by_slba) {
          unsigned id = entry.second.second;
          bool done = env.scoreboard().done(id);
          all = all && done;
          if (started[id] && !done) ++open[entry.second.first];
        }
        for (unsigned i = 0; i < 3; ++i) {
          peak[i] = std::max(peak[i], open[i]);
          env.check(open[i] <= credits[i], "ring " + std::to_string(rings[i]) + " has " + std::to_string(open[i]) +
                                               " requests at the drives, CREDIT " + std::to_string(credits[i]));
        }
        return all;
      },
      600'000, "credit-limited requests");
  for (unsigned i = 0; i < 3; ++i)
    env.check(peak[i] == credits[i], "ring " + std::to_string(rings[i]) + " peaked at " + std::to_string(peak[i]) +
                                         " requests, CREDIT " + std::to_string(credits[i]));
  check_all(env, driver, ids);
}

}  // namespace vgd
