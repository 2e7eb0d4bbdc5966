#include <array>
#include <cstdio>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 31;
constexpr uint64_t kWriteLba = 1ULL << 41;
constexpr unsigned kDrives = 8;
constexpr unsigned kRequestsPerDrive = 8;
constexpr uint64_t kRequestBytes = 16 * 1024;
constexpr unsigned kHostDrive = 7;
constexpr uint64_t kHostBytes = 2048;
constexpr uint64_t kPiece = 128;
constexpr uint64_t kWindow = 2000;
constexpr uint64_t kSettle = 500;
constexpr unsigned kHbmLatency = 4000;

// host pieces that wait for a stalled m_up without holding the pieces behind them
constexpr unsigned kQueueFull = 7;

Descriptor source_descriptor(unsigned drive, uint64_t slba, uint64_t bytes, uint64_t src, uint64_t cpl, uint16_t tag) {
  Descriptor d = read_descriptor(drive, 1, slba, static_cast<uint16_t>(bytes / 512 - 1), src, cpl, tag, kPasid);
  d.opcode = kOpcodeWrite;
  return d;
}

// beats of data-window reads accepted on s_axi, per drive, and what m_up AR shows
class PortWatch : public ClockedModel {
 public:
  PortWatch(const uint64_t& cycle, Env& env) : ClockedModel(cycle), env_(env) {}
  std::array<uint64_t, kDrives> beats{};
  uint64_t up_offered = 0;
  uint64_t up_taken = 0;
  uint64_t aperture = 0;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (dut.m_up_arvalid) ++up_offered;
    if (dut.m_up_arvalid && dut.m_up_arready) ++up_taken;
    if (!dut.s_axi_arvalid || !dut.s_axi_arready) return;
    const uint64_t offset = dut.s_axi_araddr - aperture;
    // the control tags carry data in the lower half of their window
    if (offset >= (1ULL << 27)) return;
    if ((offset >> 17) >= kControlTagFirst && (offset & (kWindowBytes - 1)) >= kWindowBytes / 2) return;
    for (unsigned d = 0; d < kDrives; ++d)
      if (env_.drive(d).config().requester == dut.s_axi_aruser) beats[d] += dut.s_axi_arlen + 1u;
  }

  uint64_t hbm_beats() const {
    uint64_t total = 0;
    for (unsigned d = 0; d < kDrives; ++d)
      if (d != kHostDrive) total += beats[d];
    return total;
  }

 private:
  Env& env_;
};

uint64_t drive_bytes(Env& env) {
  uint64_t total = 0;
  for (unsigned d = 0; d < kDrives; ++d) total += env.drive(d).source_bytes;
  return total;
}

// The eighth drive reads a host source one piece per read, host_pieces reads
// at a time, while m_up takes no reads. Beats return to the drives in AR
// order, so the seven HBM drives fetch their commands first and start their
// source reads only once the host pieces wait. Returns with the HBM reads
// about to start.
struct PortWaitBench {
  Env& env;
  PortWatch& watch;
  Driver driver;
  Buffers buffers;
  std::vector<uint64_t> sources;
  std::vector<unsigned> ids;

  explicit PortWaitBench(Env& e) : env(e), watch(e.own<PortWatch>(e)), driver(e), buffers(driver, kPasid, 3) {}

  void start(unsigned host_pieces) {
    env.check(Env::write_path_build, "this test is for the read-write build");
    env.reset();
    follow_invalidations(env);
    driver.bring_up();
    watch.aperture = driver.config().aperture;
    for (unsigned ring = 0; ring < kDrives; ++ring) {
      RingConfig config;
      config.pasid = kPasid;
      config.size_log2 = 8;
      config.credit = 64;
      driver.setup_ring(ring, config);
    }
    for (unsigned d = 0; d < kDrives; ++d) {
      DriveConfig& config = env.drive(d).config();
      config.reorder = false;
      config.fetch_batch = 8;
      config.read_bytes = 256;
      config.max_reads = 32;
    }
    env.agent().options().latency = 100;
    env.agent().options().latency_jitter = 0;
    set_drive_latency(env, 200, 0);

    // a 2 MiB HBM source page for each of drives 0 to 6 and a host page for
    // drive 7, each warmed by a one-block WRITE
    std::vector<unsigned> warm;
    for (unsigned d = 0; d < kDrives; ++d) {
      const bool host = d == kHostDrive;
      const uint64_t bytes = host ? 4096 : kRequestsPerDrive * kRequestBytes;
      const uint64_t src = buffers.destination(bytes, host ? PageSize::k4K : PageSize::k2M, host);
      driver.fill_source(kPasid, src, bytes, 40 + d);
      sources.push_back(src);
      warm.push_back(driver.post(d, source_descriptor(d, kWriteLba + 0x1000 * d, 512, src, buffers.completion(),
                                                      static_cast<uint16_t>(d))));
    }
    for (unsigned ring = 0; ring < kDrives; ++ring) driver.doorbell(ring);
    driver.wait(warm, 200'000);
    check_all(env, driver, warm);

    // HBM commands fetched, with their source reads held back by the drive latency
    std::array<uint64_t, kDrives> fetched{};
    for (unsigned d = 0; d < kDrives; ++d) {
      fetched[d] = env.drive(d).commands_fetched;
      if (d == kHostDrive) continue;
      env.drive(d).config().latency = kHbmLatency;
      for (unsigned r = 0; r < kRequestsPerDrive; ++r)
        ids.push_back(driver.post(d, source_descriptor(d, kWriteLba + (1ULL << 30) + 0x10000 * d + r * kRequestBytes / 512,
                                                       kRequestBytes, sources[d] + r * kRequestBytes,
                                                       buffers.completion(), static_cast<uint16_t>(100 + r))));
      driver.doorbell(d);
    }
    const uint64_t hbm_before = watch.hbm_beats();
    env.run_until(
        [&] {
          for (unsigned d = 0; d < kDrives; ++d)
            if (d != kHostDrive && env.drive(d).commands_fetched < fetched[d] + kRequestsPerDrive) return false;
          return true;
        },
        20'000, "the HBM commands to be fetched");

    // m_up stops taking reads before the host WRITE is submitted
    env.host().config().ar_stall = 1.0;
    DriveConfig& host = env.drive(kHostDrive).config();
    host.read_bytes = kPiece;
    host.max_reads = host_pieces;
    const uint64_t host_beats = watch.beats[kHostDrive];
    const uint64_t taken = watch.up_taken;
    ids.push_back(driver.submit(kHostDrive, source_descriptor(kHostDrive, kWriteLba + (2ULL << 30), kHostBytes,
                                                              sources[kHostDrive] + 0x400, buffers.completion(), 7)));
    env.run_until([&] { return watch.beats[kHostDrive] >= host_beats + host_pieces; }, 20'000,
                  "the host WRITE's reads on s_axi");
    env.step(kSettle / 10);
    env.check(watch.beats[kHostDrive] == host_beats + host_pieces,
              "host drive has " + std::to_string(watch.beats[kHostDrive] - host_beats) + " pieces accepted, want " +
                  std::to_string(host_pieces));
    env.check(watch.hbm_beats() == hbm_before, "HBM source reads started before the host pieces were waiting");
    env.check(watch.up_taken == taken, "m_up took a read while its AR ready was held low");
    env.check(env.dut().m_up_arvalid, "no host piece offered on m_up");
  }
};

}  // namespace

// seven drives read HBM sources while m_up refuses every read and the eighth
// drive has seven pieces waiting for it; every HBM piece of the reads accepted
// on s_axi must still be read on m_mem
VGD_TEST(write_hbm_reads_m_up_stalled) {
  PortWaitBench bench(env);
  bench.start(kQueueFull);
  PortWatch& watch = bench.watch;
  const uint64_t hbm_from = watch.hbm_beats();
  const uint64_t mem_from = env.source_reads().mem;
  env.run_until([&] { return watch.hbm_beats() > hbm_from; }, 2 * kHbmLatency, "HBM source reads on s_axi");
  const uint64_t window_from = env.cycle();

  // reads accepted before the settle point must have every HBM piece read by the end
  env.step(kWindow - kSettle);
  const uint64_t accepted = watch.hbm_beats() - hbm_from;
  const uint64_t offered_from = watch.up_offered;
  env.step(kSettle);
  const uint64_t issued = env.source_reads().mem - mem_from;
  const uint64_t waiting = accepted > issued ? accepted - issued : 0;
  std::printf("FIGURE hbm_reads_m_up_stalled: %llu HBM pieces read in %llu cycles with %u host pieces held by a "
              "stalled m_up, %llu of %llu accepted on s_axi left unread\n",
              static_cast<unsigned long long>(issued), static_cast<unsigned long long>(kWindow), kQueueFull,
              static_cast<unsigned long long>(waiting), static_cast<unsigned long long>(accepted));
  env.check(watch.up_offered - offered_from == kSettle, "m_up ARVALID not held to the end of the window");
  env.check(issued > 0, "no HBM piece read with m_up stalled (window from cycle " + std::to_string(window_from) + ")");
  env.check(waiting == 0, std::to_string(waiting) + " HBM pieces of reads accepted on s_axi not read " +
                              std::to_string(kSettle) + " cycles later, with m_up stalled");

  env.host().config().ar_stall = 0.0;
  bench.driver.wait(bench.ids, 1'000'000);
  check_all(env, bench.driver, bench.ids);
}

// one host piece more than can wait for a stalled m_up holds the pieces
// translated after it. Once m_up takes reads again, every HBM piece accepted
// on s_axi must be read within the settle time and every request must end as
// predicted.
VGD_TEST(write_hbm_reads_m_up_stalled_limit) {
  PortWaitBench bench(env);
  bench.start(kQueueFull + 1);
  PortWatch& watch = bench.watch;
  const uint64_t hbm_from = watch.hbm_beats();
  const uint64_t mem_from = env.source_reads().mem;
  env.step(kHbmLatency + kWindow);
  const uint64_t held = env.source_reads().mem - mem_from;
  const uint64_t accepted = watch.hbm_beats() - hbm_from;
  env.check(env.dut().m_up_arvalid, "no host piece offered on m_up at the end of the stall");

  const uint64_t taken = watch.up_taken;
  env.host().config().ar_stall = 0.0;
  env.run_until([&] { return watch.up_taken > taken; }, 1'000, "m_up to take a read once its ready returns");
  const uint64_t released_at = env.cycle();
  env.run_until([&] { return env.source_reads().mem - mem_from >= accepted; }, kSettle,
                "every HBM piece accepted on s_axi to be read once m_up took reads");
  std::printf("FIGURE hbm_reads_m_up_stalled_limit: %llu of %llu HBM pieces accepted on s_axi read in the %llu-cycle "
              "stall with %u host pieces waiting, the rest within %llu cycles of the release\n",
              static_cast<unsigned long long>(held), static_cast<unsigned long long>(accepted),
              static_cast<unsigned long long>(kHbmLatency + kWindow), kQueueFull + 1,
              static_cast<unsigned long long>(env.cycle() - released_at));
  bench.driver.wait(bench.ids, 1'000'000);
  check_all(env, bench.driver, bench.ids);
}

}  // namespace vgd
