#include <cstdio>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;
constexpr double kClockHz = 333e6;
constexpr unsigned kLatency = 33'300;  // 100 us
constexpr unsigned kWindow = 30'000;
constexpr unsigned kRequestsPerDrive = 6;
constexpr uint64_t kRequestBytes = 128 * 1024;

// Eight drives at 100 us latency stream 4 KiB commands of 256-byte bursts into
// HBM, offered slightly above 28 GB/s. The ATC is warmed first by one-block
// reads of every page, except one page in cold_every when cold_every is set.
// The rate is measured over a fixed window once data is flowing.
void throughput(Env& env, const char* name, unsigned cold_every, double target_gbps) {
  env.reset();
  Driver driver(env);
  driver.bring_up();
  for (unsigned d = 0; d < 8; ++d) {
    RingConfig config;
    config.pasid = kPasid;
    config.size_log2 = 9;
    config.credit = 512;
    config.irq = false;
    driver.setup_ring(d, config);
    DriveConfig& drive = env.drive(d).config();
    drive.random_split = false;
    drive.reorder = false;
    drive.fetch_batch = 8;
  }
  env.agent().options().latency = 267;
  env.agent().options().latency_jitter = 0;

  Buffers buffers(driver, kPasid);
  std::vector<uint64_t> buffer(8 * kRequestsPerDrive);
  for (auto& va : buffer) va = buffers.destination(kRequestBytes, PageSize::k4K, false);
  Translation first = env.agent().translate(kPasid, buffer.front());
  Translation last = env.agent().translate(kPasid, buffer.back());
  env.hbm().allow_rewrite(first.page_pa, last.page_pa + kRequestBytes - first.page_pa);

  // warm-up: one block at the start of every page that is to be warm
  set_drive_latency(env, 50, 50);
  std::vector<unsigned> warm;
  unsigned page_index = 0;
  for (unsigned b = 0; b < buffer.size(); ++b)
    for (uint64_t offset = 0; offset < kRequestBytes; offset += 4096, ++page_index) {
      if (cold_every && page_index % cold_every == cold_every - 1) continue;
      unsigned ring = page_index % 8;
      warm.push_back(driver.post(ring, read_descriptor(ring, 2, page_index, 0, buffer[b] + offset,
                                                       buffers.completion(), static_cast<uint16_t>(page_index),
                                                       kPasid)));
      if (warm.size() % 256 == 0) {
        for (unsigned r = 0; r < 8; ++r) driver.doorbell(r);
        driver.wait(warm, 200'000);
      }
    }
  // the fresh scoreboard of the measured pass counts queue indices from zero,
  // so every drive's queues are brought back to index zero first
  unsigned per_drive[8] = {};
  for (unsigned id : warm) ++per_drive[env.scoreboard().prediction(id).descriptor.drive];
  for (unsigned d = 0; d < 8; ++d)
    for (unsigned n = per_drive[d]; n % 128 != 0; ++n)
      warm.push_back(driver.post(d, read_descriptor(d, 2, 0x10000 + n, 0, buffers.destination(512, PageSize::k4K, true),
                                                    buffers.completion(),
                                                    static_cast<uint16_t>(n), kPasid)));
  for (unsigned r = 0; r < 8; ++r) driver.doorbell(r);
  driver.wait(warm, 200'000);
  env.run_while_busy(100'000, "warm-up traffic to drain");
  env.restart_scoreboard();

  // measured pass over the same pages
  set_drive_latency(env, kLatency, 0);
  env.link().bytes_per_cycle = 84.5;
  std::vector<unsigned> ids;
  for (unsigned b = 0; b < buffer.size(); ++b) {
    unsigned drive = b % 8;
    ids.push_back(driver.post(drive, read_descriptor(drive, 1, 0x100000 * b, kRequestBytes / 512 - 1, buffer[b],
                                                     buffers.completion(), static_cast<uint16_t>(b), kPasid)));
  }
  for (unsigned r = 0; r < 8; ++r) driver.doorbell(r);

  Link& link = env.link();
  uint64_t before = link.payload_bytes;
  env.run_until([&] { return link.payload_bytes > before; }, kLatency + 20'000, "first data");
  env.step(4'000);
  uint64_t start = env.cycle();
  uint64_t bytes0 = link.payload_bytes;
  uint64_t blocked0 = link.w_blocked_cycles;
  uint64_t low0 = link.wready_low_cycles;
  uint64_t aw_blocked0 = link.aw_blocked_cycles;
  uint64_t mem_aw0 = env.hbm().aw_stall_cycles, mem_w0 = env.hbm().w_stall_cycles, mem_bursts0 = env.hbm().write_bursts;
  uint64_t beats0 = link.w_beats, wvalid0 = link.w_valid_cycles;
  env.step(kWindow);
  env.note("debug: link AW blocked " + std::to_string(link.aw_blocked_cycles - aw_blocked0) + ", W beats " +
           std::to_string(link.w_beats - beats0) + ", W valid cycles " + std::to_string(link.w_valid_cycles - wvalid0) +
           ", m_mem AW stalls " + std::to_string(env.hbm().aw_stall_cycles - mem_aw0) + ", m_mem W stalls " +
           std::to_string(env.hbm().w_stall_cycles - mem_w0) + ", m_mem bursts " +
           std::to_string(env.hbm().write_bursts - mem_bursts0));
  double bytes = static_cast<double>(link.payload_bytes - bytes0);
  double blocked = static_cast<double>(link.w_blocked_cycles - blocked0) / kWindow;
  double low = static_cast<double>(link.wready_low_cycles - low0) / kWindow;
  double gbps = bytes / kWindow * kClockHz / 1e9;
  env.check(bytes < static_cast<double>(buffer.size()) * kRequestBytes * 0.95,
            "the requests ran out before the window closed");

  char line[400];
  std::snprintf(line, sizeof line,
                "FIGURE %s: %.2f GB/s of 256-byte inbound writes (target %.0f GB/s), WREADY low while WVALID high on "
                "%.2f%% of cycles (target under 1%%), WREADY low on %.2f%% of all cycles; window %u cycles from "
                "cycle %llu, drive latency %u cycles, translation latency 267 cycles%s",
                name, gbps, target_gbps, 100 * blocked, 100 * low, kWindow, static_cast<unsigned long long>(start),
                kLatency, cold_every ? ", one page in 16 cold" : ", warm ATC");
  std::printf("%s\n", line);
  env.check(gbps >= target_gbps, std::string(name) + " below target: " + line);
  if (!cold_every) env.check(blocked < 0.01, std::string(name) + " WREADY target missed: " + line);

  driver.wait(ids, 400'000);
  for (unsigned id : ids) {
    driver.check_data(id, false);
    driver.check_record(id);
  }
}

}  // namespace

VGD_TEST(throughput_warm) { throughput(env, "throughput_warm", 0, 28.0); }
VGD_TEST(throughput_cold) { throughput(env, "throughput_cold", 16, 24.0); }

}  // namespace vgd
