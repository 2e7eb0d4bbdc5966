#include <array>
#include <cstdio>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 31;
constexpr uint64_t kWriteLba = 1ULL << 41;
constexpr unsigned kDrives = 8;
constexpr unsigned kRequestsPerDrive = 24;
constexpr uint64_t kRequestBytes = 16 * 1024;
constexpr unsigned kHostDrive = 7;
constexpr unsigned kHostPieces = 4;
constexpr uint64_t kPiece = 128;
constexpr uint64_t kWindow = 2000;
constexpr uint64_t kSettle = 500;

Descriptor source_descriptor(unsigned drive, uint64_t slba, uint64_t bytes, uint64_t src, uint64_t cpl, uint16_t tag) {
  Descriptor d = read_descriptor(drive, 1, slba, static_cast<uint16_t>(bytes / 512 - 1), src, cpl, tag, kPasid);
  d.opcode = kOpcodeWrite;
  return d;
}

// beats of data-window reads accepted on s_axi, per drive
class ApertureReads : public ClockedModel {
 public:
  ApertureReads(const uint64_t& cycle, Env& env) : ClockedModel(cycle), env_(env) {}
  std::array<uint64_t, kDrives> beats{};

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (!dut.s_axi_arvalid || !dut.s_axi_arready) return;
    const uint64_t offset = dut.s_axi_araddr - aperture;
    // the control tags carry data in the lower half of their window
    if (offset >= (1ULL << 27)) return;
    if ((offset >> 17) >= kControlTagFirst && (offset & (kWindowBytes - 1)) >= kWindowBytes / 2) return;
    for (unsigned d = 0; d < kDrives; ++d)
      if (env_.drive(d).config().requester == dut.s_axi_aruser) beats[d] += dut.s_axi_arlen + 1u;
  }

  uint64_t aperture = 0;

 private:
  Env& env_;
};

uint64_t drive_bytes(Env& env) {
  uint64_t total = 0;
  for (unsigned d = 0; d < kDrives; ++d) total += env.drive(d).source_bytes;
  return total;
}

}  // namespace

// WRITE requests of seven drives sourced from HBM, and one of the eighth whose
// four pieces come from host memory while m_up takes no reads; every HBM piece
// of the reads accepted on s_axi must still be read
VGD_TEST(write_hbm_reads_m_up_stalled) {
  env.check(Env::write_path_build, "this test is for the read-write build");
  env.reset();
  follow_invalidations(env);
  ApertureReads& reads = env.own<ApertureReads>(env);
  Driver driver(env);
  driver.bring_up();
  reads.aperture = driver.config().aperture;
  for (unsigned ring = 0; ring < kDrives; ++ring) {
    RingConfig config;
    config.pasid = kPasid;
    config.size_log2 = 8;
    config.credit = 64;
    driver.setup_ring(ring, config);
  }
  Buffers buffers(driver, kPasid, 3);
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

  // a 2 MiB HBM source page for each of drives 0 to 6, a host page for drive 7,
  // each warmed by a one-block WRITE
  std::vector<uint64_t> sources;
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

  std::vector<unsigned> ids;
  for (unsigned d = 0; d < kDrives; ++d) {
    if (d == kHostDrive) continue;
    for (unsigned r = 0; r < kRequestsPerDrive; ++r)
      ids.push_back(driver.post(d, source_descriptor(d, kWriteLba + (1ULL << 30) + 0x10000 * d + r * kRequestBytes / 512,
                                                     kRequestBytes, sources[d] + r * kRequestBytes,
                                                     buffers.completion(), static_cast<uint16_t>(100 + r))));
    driver.doorbell(d);
  }
  const uint64_t start = drive_bytes(env);
  env.run_until([&] { return drive_bytes(env) > start + 64 * 1024; }, 200'000, "source data to flow");

  // m_up stops taking reads, then the host WRITE puts its four pieces in front of it
  env.host().config().ar_stall = 1.0;
  const uint64_t host_beats = reads.beats[kHostDrive];
  ids.push_back(driver.submit(kHostDrive, source_descriptor(kHostDrive, kWriteLba + (2ULL << 30), kHostPieces * kPiece,
                                                            sources[kHostDrive] + 0x400, buffers.completion(), 7)));
  env.run_until([&] { return reads.beats[kHostDrive] >= host_beats + kHostPieces; }, 20'000,
                "the host WRITE's reads on s_axi");
  const uint64_t stalled_from = env.cycle();
  const uint64_t mem_from = env.source_reads().mem;

  // reads accepted before the settle point must have every HBM piece read by the end
  env.step(kWindow - kSettle);
  uint64_t accepted = 0;
  for (unsigned d = 0; d < kDrives; ++d)
    if (d != kHostDrive) accepted += reads.beats[d];
  env.step(kSettle);
  const uint64_t issued = env.source_reads().mem;
  const uint64_t in_window = issued - mem_from;
  const uint64_t waiting = accepted > issued ? accepted - issued : 0;
  std::printf("FIGURE hbm_reads_m_up_stalled: %llu HBM pieces read in %llu cycles with four pieces waiting on a "
              "stalled m_up (%.1f bytes per cycle), %llu of %llu accepted left unread\n",
              static_cast<unsigned long long>(in_window), static_cast<unsigned long long>(kWindow),
              static_cast<double>(in_window * kPiece) / kWindow, static_cast<unsigned long long>(waiting),
              static_cast<unsigned long long>(accepted));
  env.check(in_window > 0, "no HBM piece read after m_up stalled (from cycle " + std::to_string(stalled_from) + ")");
  env.check(waiting == 0, std::to_string(waiting) + " HBM pieces of reads accepted on s_axi not read " +
                              std::to_string(kSettle) + " cycles later, with m_up stalled");

  env.host().config().ar_stall = 0.0;
  driver.wait(ids, 1'000'000);
  check_all(env, driver, ids);
}

}  // namespace vgd
