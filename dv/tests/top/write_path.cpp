#include <array>
#include <cstdio>
#include <map>
#include <set>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;
constexpr double kClockHz = 333e6;

// WRITE requests store blocks from here up, apart from the blocks READs fetch
constexpr uint64_t kWriteLba = 1ULL << 40;

Descriptor write_descriptor(unsigned drive, uint32_t nsid, uint64_t slba, uint16_t nlb, uint64_t src, uint64_t cpl,
                            uint16_t tag, uint32_t pasid, bool irq = false) {
  Descriptor d = read_descriptor(drive, nsid, slba, nlb, src, cpl, tag, pasid, irq);
  d.opcode = kOpcodeWrite;
  return d;
}

// A page moved under a source keeps its contents, as an operating system
// copies a page it migrates, so either frame gives the same data.
void follow_sources(Env& env) {
  follow_invalidations(env);
  env.agent().set_remap_observer([&env](uint32_t pasid, uint64_t va, uint64_t old_pa, uint64_t bytes) {
    if (env.scoreboard().source_page(pasid, va, bytes)) {
      const Translation now = env.agent().translate(pasid, va);
      auto memory = [&env](uint64_t pa) -> MemModel& {
        return env.ref().route(pa) == Port::kMem ? env.hbm() : env.host();
      };
      for (uint64_t o = 0; o < bytes; ++o) {
        MemModel& from = memory(old_pa + o);
        MemModel& to = memory(now.physical(va + o));
        const uint8_t value = from.store().read(old_pa + o);
        to.store().fill(now.physical(va + o), &value, 1);
      }
    }
    env.lists().moved(pasid, va, old_pa, bytes);
    env.scoreboard().remapped(pasid, va, old_pa, bytes);
  });
}

struct Bench {
  Env& env;
  Driver driver;
  Buffers buffers;
  std::vector<unsigned> rings;
  uint32_t seed = 1;

  Bench(Env& e, std::vector<unsigned> ring_list = {0}, unsigned credit = 64, unsigned region = 0)
      : env(e), driver(e), buffers(driver, kPasid, region), rings(std::move(ring_list)) {
    env.reset();
    follow_sources(env);
    driver.bring_up();
    for (unsigned ring : rings) {
      RingConfig config;
      config.pasid = kPasid;
      config.size_log2 = 8;
      config.credit = credit;
      driver.setup_ring(ring, config);
    }
  }

  // a mapped and filled source, read-only pages when asked
  uint64_t source(uint64_t bytes, PageSize size, bool host, uint64_t offset = 0, bool read_only = false) {
    const uint64_t va = buffers.destination(bytes, size, host, offset);
    driver.fill_source(kPasid, va, bytes, seed++);
    if (read_only) {
      const uint64_t page = page_bytes(size);
      for (uint64_t p = va & ~(page - 1); p < va + bytes; p += page) env.agent().protect(kPasid, p, true, false);
    }
    return va;
  }

  void doorbells() {
    for (unsigned ring : rings) driver.doorbell(ring);
  }
};

unsigned random_write(Env& env, Bench& bench, unsigned ring, unsigned drive, unsigned max_blocks, uint16_t tag,
                      unsigned host_percent = 30) {
  const unsigned blocks = 1 + random_below(env, max_blocks);
  const PageSize size = static_cast<PageSize>(random_below(env, 3));
  const bool host = random_below(env, 100) < host_percent;
  const uint64_t offset = 512 * random_below(env, 16);
  const uint64_t src = bench.source(uint64_t{blocks} * 512, size, host, offset);
  const uint64_t slba = kWriteLba + (env.rng()() % (1ULL << 32));
  return bench.driver.post(ring, write_descriptor(drive, 1 + random_below(env, 4), slba,
                                                  static_cast<uint16_t>(blocks - 1), src,
                                                  bench.buffers.completion(random_below(env, 100) < 20), tag, kPasid,
                                                  true));
}

unsigned random_read(Env& env, Bench& bench, unsigned ring, unsigned drive, unsigned max_blocks, uint16_t tag) {
  const unsigned blocks = 1 + random_below(env, max_blocks);
  const PageSize size = static_cast<PageSize>(random_below(env, 3));
  const bool host = random_below(env, 100) < 30;
  const uint64_t dst = bench.buffers.destination(uint64_t{blocks} * 512, size, host, 512 * random_below(env, 16));
  return bench.driver.post(ring, read_descriptor(drive, 1 + random_below(env, 4), env.rng()() % (1ULL << 32),
                                                 static_cast<uint16_t>(blocks - 1), dst, bench.buffers.completion(),
                                                 tag, kPasid, true));
}

// the SQEs a drive fetched, kept for tests that aim accesses at a live command
struct Fetched {
  std::vector<Sqe> sqes;
  void watch(Env& env, unsigned drive) {
    Drive& d = env.drive(drive);
    auto previous = d.on_fetch;
    d.on_fetch = [this, previous](const Sqe& sqe, uint64_t cycle) {
      if (previous) previous(sqe, cycle);
      sqes.push_back(sqe);
    };
  }
  const Sqe* find(uint8_t opcode) const {
    for (const Sqe& sqe : sqes)
      if (sqe.opcode() == opcode) return &sqe;
    return nullptr;
  }
};

struct ReadOutcome {
  bool done = false;
  uint8_t resp = 0xff;
  bool every_beat_error = true;
  bool zero = true;
  std::vector<Beat> beats;
};

void post_aperture_read(Env& env, unsigned source, uint16_t requester, uint64_t address, unsigned beats,
                        ReadOutcome& outcome) {
  LinkRead read;
  read.address = address;
  read.len = static_cast<uint8_t>(beats - 1);
  read.size = 7;
  read.user = requester;
  read.done = [&outcome](const std::vector<Beat>& data, uint8_t resp) {
    outcome.done = true;
    outcome.resp = resp;
    outcome.beats = data;
    for (const Beat& beat : data) {
      outcome.every_beat_error = outcome.every_beat_error && beat.resp != kRespOkay;
      for (uint8_t byte : beat.data) outcome.zero = outcome.zero && byte == 0;
    }
  };
  env.link().post_read(source, std::move(read));
}

// the example descriptor of the interface specification, as a WRITE
void run_write_example(Env& env, PageSize size, bool host) {
  constexpr uint64_t kSrc = 0x7f20'0000'0000ULL;
  constexpr uint64_t kCpl = 0x7f20'00ff'f000ULL;
  Bench bench(env, {5});
  Driver& driver = bench.driver;

  const uint64_t frames = host ? 0x0000'0040'0000'0000ULL : driver.config().hbm_base + 0x0400'0000;
  driver.map(kPasid, kSrc, frames, 128 * 1024, size);
  driver.fill_source(kPasid, kSrc, 128 * 1024, 77);
  driver.map(kPasid, kCpl, frames + 0x0100'0000, 4096, PageSize::k4K);

  Descriptor d = write_descriptor(3, 1, 0x40000, 255, kSrc, kCpl, 9, kPasid, true);
  const unsigned id = driver.submit(5, d);
  driver.wait({id}, 400'000);
  driver.check_data(id);
  driver.check_record(id);

  env.run_until([&] { return env.dut().irq_group & 1; }, 64, "irq_group[0] after the record");
  env.check(env.reg_read(kRegIrqStatusLo) == (1u << 5), "IRQ_STATUS_LO is not ring 5 alone");
  driver.clear_interrupt(5);

  // every piece read once from the source's port, as one 128-byte beat
  const Env::SourceReadStats& reads = env.source_reads();
  const uint64_t on_port = host ? reads.up : reads.mem;
  const uint64_t other = host ? reads.mem : reads.up;
  env.check(on_port == 1024 && other == 0, "source reads m_mem " + std::to_string(reads.mem) + " m_up " +
                                               std::to_string(reads.up) + ", want 1,024 on " +
                                               (host ? "m_up" : "m_mem") + " alone");
  env.check(reads.returned == on_port, "source reads still outstanding after the record");
  const Drive& drive = env.drive(3);
  env.check(drive.source_reads == 512 && drive.source_read_errors == 0,
            "drive 3 made " + std::to_string(drive.source_reads) + " source reads with " +
                std::to_string(drive.source_read_errors) + " errors, want 512 without");
  env.check(drive.blocks_written == 256, "drive 3 wrote " + std::to_string(drive.blocks_written) + " blocks");
  env.check(env.reg_read(kRegReplayCount) == 0, "REPLAY_COUNT not zero");
  env.check(env.reg_read(kRegRejectCount) == 0, "REJECT_COUNT not zero");
}

// a WRITE request's translation requests ask for read permission only (no_write
// set), both at pre-translation and for source reads
void run_read_only_requests(Env& env) {
  Bench bench(env, {5});
  set_drive_latency(env, 300, 100);
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 8; ++i) {
    const uint64_t src = bench.source(16 * 1024, static_cast<PageSize>(i % 3), i % 2, 0, i % 4 != 0);
    ids.push_back(bench.driver.post(5, write_descriptor(i, 1, kWriteLba + 0x100 * i, 31, src, bench.buffers.completion(),
                                                        static_cast<uint16_t>(i), kPasid)));
  }
  bench.doorbells();
  bench.driver.wait(ids, 400'000);
  check_all(env, bench.driver, ids);
  const AgentStats& stats = env.agent().stats();
  env.check(stats.source_write_requests == 0 && stats.source_write_page_requests == 0,
            std::to_string(stats.source_write_requests) + " translation requests for source pages with no_write clear and " +
                std::to_string(stats.source_write_page_requests) + " page requests with write set, the first: " +
                env.agent().first_source_write_request());
  env.check(stats.read_only_requests > 0, "no translation request had no_write set");
}

// traffic of count requests; write_percent of them WRITEs
std::vector<unsigned> mixed_traffic(Env& env, Bench& bench, unsigned count, unsigned write_percent, uint8_t drives,
                                    unsigned max_blocks, unsigned host_percent = 30, bool read_replays = false) {
  std::vector<unsigned> pool;
  for (unsigned d = 0; d < 8; ++d)
    if (drives & (1u << d)) pool.push_back(d);
  std::vector<unsigned> ids;
  while (ids.size() < count) {
    const unsigned batch = std::min<unsigned>(count - static_cast<unsigned>(ids.size()), 1 + random_below(env, 12));
    for (unsigned i = 0; i < batch; ++i) {
      const unsigned ring = bench.rings[random_below(env, bench.rings.size())];
      const unsigned drive = pool[random_below(env, pool.size())];
      const uint16_t tag = static_cast<uint16_t>(ids.size());
      if (random_below(env, 100) < write_percent)
        ids.push_back(random_write(env, bench, ring, drive, max_blocks, tag, host_percent));
      else
        ids.push_back(random_read(env, bench, ring, drive, max_blocks, tag));
      if (read_replays && !env.scoreboard().prediction(ids.back()).write) env.scoreboard().allow_replay(ids.back());
    }
    bench.doorbells();
    env.run_until([&] { return env.scoreboard().open_requests() < 48; }, 600'000, "open requests below 48");
  }
  return ids;
}

void check_writes_seen(Env& env, const std::vector<unsigned>& ids) {
  unsigned writes = 0;
  for (unsigned id : ids) writes += env.scoreboard().prediction(id).write ? 1 : 0;
  env.check(writes == 0 || env.scoreboard().source_beats_checked() > 0, "WRITE requests ran with no source beat checked");
  env.note(std::to_string(writes) + " WRITE requests of " + std::to_string(ids.size()) + ", " +
           std::to_string(env.scoreboard().source_beats_checked()) + " source beats checked, " +
           std::to_string(env.scoreboard().source_beats_discarded()) + " discarded");
}

void run_backpressure(Env& env, double link_r, double mem_r, double up_r, unsigned host_percent) {
  Bench bench(env, {0, 7});
  set_drive_latency(env, 200, 400);
  env.agent().options().latency = 30;
  env.agent().options().latency_jitter = 40;
  env.link().r_stall = link_r;
  env.link().ar_gap = link_r / 4;
  MemConfig& mem = env.hbm().config();
  mem.r_stall = mem_r;
  if (mem_r > 0) mem.read_latency = 150;
  MemConfig& up = env.host().config();
  up.r_stall = up_r;
  if (up_r > 0) up.read_latency = 300;
  for (unsigned d = 0; d < 8; ++d) env.drive(d).config().max_reads = 16;

  auto ids = mixed_traffic(env, bench, 40, 100, 0xff, 96, host_percent);
  bench.driver.wait(ids, 2'000'000);
  check_all(env, bench.driver, ids);
  check_writes_seen(env, ids);
  if (link_r > 0)
    env.check(env.link().r_stalled_cycles > 100, "RREADY on s_axi was low with RVALID high on only " +
                                                    std::to_string(env.link().r_stalled_cycles) + " cycles");
  if (mem_r > 0) env.check(env.source_reads().mem > 500, "too few source reads on m_mem to load its R channel");
  if (up_r > 0) env.check(env.source_reads().up > 500, "too few source reads on m_up to load its R channel");
}

// a request's source pages, as physical frames
uint64_t source_pa(Env& env, uint64_t va) { return env.agent().translate(kPasid, va).physical(va); }

}  // namespace

VGD_TEST(write_example) { run_write_example(env, PageSize::k4K, false); }
VGD_TEST(write_read_only_requests) { run_read_only_requests(env); }
VGD_TEST(write_example_host) { run_write_example(env, PageSize::k4K, true); }
VGD_TEST(write_example_2m) { run_write_example(env, PageSize::k2M, false); }

// reads and writes interleaved on one drive, then across every drive
VGD_TEST(write_read_mixed) {
  Bench bench(env, {0, 3, 40});
  set_drive_latency(env, 300, 900);
  env.agent().options().latency = 30;
  env.agent().options().latency_jitter = 60;

  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 16; ++i) {
    const unsigned ring = bench.rings[i % 3];
    if (i % 2)
      ids.push_back(random_write(env, bench, ring, 2, 64, static_cast<uint16_t>(i)));
    else
      ids.push_back(random_read(env, bench, ring, 2, 64, static_cast<uint16_t>(i)));
  }
  bench.doorbells();
  bench.driver.wait(ids, 1'000'000);
  auto more = mixed_traffic(env, bench, 60, 50, 0xff, 128);
  ids.insert(ids.end(), more.begin(), more.end());
  bench.driver.wait(ids, 2'000'000);
  check_all(env, bench.driver, ids);
  check_writes_seen(env, ids);
}

// source reads of 128, 256 and 512 bytes, with distinct IDs and with one ID for all
VGD_TEST(write_read_sizes_and_ids) {
  Bench bench(env, {1});
  set_drive_latency(env, 200, 300);
  const unsigned sizes[] = {128, 256, 512};
  for (unsigned d = 0; d < 8; ++d) {
    DriveConfig& config = env.drive(d).config();
    config.read_bytes = sizes[d % 3];
    config.mixed_reads = d >= 6;
    config.max_reads = 4 + 4 * (d % 4);
  }
  env.link().read_ids = 1;
  auto ids = mixed_traffic(env, bench, 30, 100, 0xff, 128);
  bench.driver.wait(ids, 2'000'000);
  env.link().read_ids = 4;
  auto more = mixed_traffic(env, bench, 30, 100, 0xff, 128);
  ids.insert(ids.end(), more.begin(), more.end());
  bench.driver.wait(ids, 2'000'000);
  check_all(env, bench.driver, ids);
  check_writes_seen(env, ids);
  unsigned deepest = 0;
  for (unsigned d = 0; d < 8; ++d) deepest = std::max(deepest, env.drive(d).max_reads_outstanding);
  env.check(deepest >= 8, "no drive had more than " + std::to_string(deepest) + " source reads outstanding");
}

VGD_TEST(write_backpressure_s_axi_r) { run_backpressure(env, 0.6, 0, 0, 30); }
VGD_TEST(write_backpressure_m_mem_r) { run_backpressure(env, 0, 0.7, 0, 0); }
VGD_TEST(write_backpressure_m_up_r) { run_backpressure(env, 0, 0, 0.7, 100); }

// one SLVERR and one DECERR source beat; each command is replayed once and succeeds
VGD_TEST(write_read_error) {
  Bench bench(env, {2});
  set_drive_latency(env, 200, 200);
  const uint32_t replays_before = env.reg_read(kRegReplayCount);
  const uint64_t first = bench.source(16 * 1024, PageSize::k4K, false);
  const uint64_t second = bench.source(16 * 1024, PageSize::k4K, true);
  env.hbm().inject_read_error(source_pa(env, first + 0x1080), 128, 1, kRespSlverr);
  env.host().inject_read_error(source_pa(env, second + 0x2100), 128, 1, kRespDecerr);
  std::vector<unsigned> ids;
  ids.push_back(bench.driver.post(2, write_descriptor(1, 1, kWriteLba, 31, first, bench.buffers.completion(), 1, kPasid)));
  ids.push_back(bench.driver.post(2, write_descriptor(4, 2, kWriteLba, 31, second, bench.buffers.completion(), 2, kPasid)));
  bench.doorbells();
  bench.driver.wait(ids, 400'000);
  check_all(env, bench.driver, ids);

  env.check(env.source_reads().errors == 2, "memory answered " + std::to_string(env.source_reads().errors) +
                                                " source reads with an error, want 2");
  env.check(env.drive(1).source_read_errors == 1 && env.drive(4).source_read_errors == 1,
            "each drive should see one source read with an SLVERR beat");
  // four 4 KiB commands per request, one of them issued twice
  env.check(env.drive(1).commands_fetched == 5 && env.drive(4).commands_fetched == 5,
            "commands fetched " + std::to_string(env.drive(1).commands_fetched) + " and " +
                std::to_string(env.drive(4).commands_fetched) + ", want 5 each (one replay)");
  const uint32_t replays = env.reg_read(kRegReplayCount) - replays_before;
  env.check(replays == 2, "REPLAY_COUNT rose by " + std::to_string(replays) + ", want 2 (one mark per command)");
  env.check(env.reg_read(kRegEventStatus) & kEventReplay, "EVENT_STATUS[3] not set by the marks");
}

// every issue of a command meets an error: the request fails once the replays are used up
VGD_TEST(write_read_error_limit) {
  Bench bench(env, {2});
  set_drive_latency(env, 200, 200);
  env.reg_write(kRegReplayLimit, 2);
  const uint64_t src = bench.source(4096, PageSize::k4K, false);
  env.hbm().inject_read_error(source_pa(env, src + 0x400), 128, 100);
  const unsigned id =
      bench.driver.submit(2, write_descriptor(6, 1, kWriteLba + 0x100, 7, src, bench.buffers.completion(), 3, kPasid));
  bench.driver.wait({id}, 400'000);

  // Replay: past the limit a retryable status ends the command DRIVE_ERROR with that status
  Record want = env.scoreboard().prediction(id).expected;
  want.status = kDriveError;
  want.nvme_status = kStatusTransferError & 0x7fff;
  bench.driver.check_record(id, want);
  env.check(env.drive(6).commands_fetched == 3, "command issued " + std::to_string(env.drive(6).commands_fetched) +
                                                    " times, want 3 (REPLAY_LIMIT 2)");
}

// a source page moved while its reads are in flight: the invalidation completes
// only after those reads return, and no read reaches the old frame afterwards
VGD_TEST(write_inv_in_flight) {
  Bench bench(env, {3});
  set_drive_latency(env, 100, 100);
  env.hbm().config().read_latency = 1500;
  env.host().config().read_latency = 1500;
  const uint64_t local = bench.source(64 * 1024, PageSize::k4K, false);
  const uint64_t remote = bench.source(64 * 1024, PageSize::k4K, true);

  struct Access {
    uint64_t issued = 0;
    uint64_t returned = 0;
  };
  std::map<uint64_t, std::vector<Access>> reads;  // by address
  for (MemModel* memory : {&env.hbm(), &env.host()}) {
    auto issue = memory->on_read;
    auto done = memory->on_read_done;
    memory->on_read = [&, issue](const MemRead& r) {
      if (issue) issue(r);
      reads[r.address].push_back({env.cycle(), 0});
    };
    memory->on_read_done = [&, done](const MemRead& r, uint8_t resp) {
      if (done) done(r, resp);
      for (Access& a : reads[r.address])
        if (a.returned == 0) {
          a.returned = env.cycle();
          break;
        }
    };
  }

  std::vector<unsigned> ids;
  ids.push_back(bench.driver.post(3, write_descriptor(0, 1, kWriteLba, 127, local, bench.buffers.completion(), 1, kPasid)));
  ids.push_back(bench.driver.post(3, write_descriptor(5, 1, kWriteLba, 127, remote, bench.buffers.completion(), 2, kPasid)));
  bench.doorbells();

  // move the page of the first source read on each port while it is outstanding
  std::vector<uint64_t> old_frames;
  for (uint64_t va : {local, remote}) {
    uint64_t frame = 0;
    uint64_t page_va = 0;
    env.run_until(
        [&] {
          for (uint64_t p = 0; p < 64 * 1024; p += 4096) {
            const uint64_t pa = source_pa(env, va + p);
            for (auto it = reads.lower_bound(pa); it != reads.end() && it->first < pa + 4096; ++it)
              for (const Access& a : it->second)
                if (a.returned == 0) {
                  frame = pa;
                  page_va = va + p;
                  return true;
                }
          }
          return false;
        },
        100'000, "a source read in flight");
    env.check(env.agent().remap(kPasid, page_va, env.agent().fresh_frame(4096, va == local)),
              "the agent could not queue the move");
    old_frames.push_back(frame);
  }
  bench.driver.wait(ids, 1'000'000);
  env.run_until([&] { return env.agent().invalidations_open() == 0; }, 50'000, "invalidations to complete");
  check_all(env, bench.driver, ids);

  const auto& done = env.agent().invalidations_done();
  env.check(done.size() == 2, std::to_string(done.size()) + " invalidations completed, want 2");
  for (size_t i = 0; i < done.size() && i < old_frames.size(); ++i) {
    const InvalidationRecord& record = done[i];
    unsigned held = 0;
    std::vector<Access> frame_reads;
    for (auto it = reads.lower_bound(old_frames[i]); it != reads.end() && it->first < old_frames[i] + 4096; ++it)
      frame_reads.insert(frame_reads.end(), it->second.begin(), it->second.end());
    for (const Access& a : frame_reads) {
      if (a.issued < record.accepted_at) {
        env.check(a.returned != 0 && a.returned <= record.completed,
                  "a read of old frame " + std::to_string(i) + " issued before the invalidation returned in cycle " +
                      std::to_string(a.returned) + ", after its completion in cycle " + std::to_string(record.completed));
        if (a.returned > record.accepted_at) ++held;
      }
      env.check(a.issued <= record.completed, "a read of old frame " + std::to_string(i) + " issued in cycle " +
                                                  std::to_string(a.issued) + ", after the completion in cycle " +
                                                  std::to_string(record.completed));
    }
    env.check(held > 0, "no read of old frame " + std::to_string(i) + " was in flight across the invalidation");
  }
}

// a source page removed after pre-translation: the reads of its command fail,
// the command replays, and the replay's page request maps it again
VGD_TEST(write_source_not_present) {
  Bench bench(env, {4});
  set_drive_latency(env, 4000, 0);
  env.agent().options().prgrsp_latency = 300;
  const uint64_t src = bench.source(16 * 1024, PageSize::k4K, false);
  const uint32_t replays_before = env.reg_read(kRegReplayCount);
  const unsigned id =
      bench.driver.submit(4, write_descriptor(2, 1, kWriteLba + 0x800, 31, src, bench.buffers.completion(), 5, kPasid));
  env.run_until([&] { return env.drive(2).commands_fetched >= 4; }, 100'000, "the commands to be fetched");

  // the page goes away and comes back on request, read-only, at a new frame with the same bytes
  const uint64_t page = src + 0x2000;
  const uint64_t old_pa = source_pa(env, page);
  const uint64_t new_pa = env.agent().fresh_frame(4096, true);
  for (unsigned o = 0; o < 4096; ++o) {
    const uint8_t value = env.hbm().store().read(old_pa + o);
    env.hbm().store().fill(new_pa + o, &value, 1);
  }
  env.agent().unmap(kPasid, page);
  env.agent().pages().plan_fault(kPasid, page, FaultPlan{0, true, new_pa, true, true});
  env.check(env.agent().invalidate_range(kPasid, page, 12), "the agent could not queue the invalidation");
  env.run_until([&] { return env.agent().invalidations_open() == 0; }, 20'000, "the invalidation to complete");

  bench.driver.wait({id}, 400'000);
  check_all(env, bench.driver, {id});
  env.check(env.drive(2).commands_fetched == 5, "commands fetched " + std::to_string(env.drive(2).commands_fetched) +
                                                    ", want 5 (one replay)");
  env.check(env.reg_read(kRegReplayCount) - replays_before >= 1, "REPLAY_COUNT did not count the mark");
  env.check(env.drive(2).source_read_errors >= 1, "the drive saw no SLVERR beat");
}

// a source that is not present at pre-translation: a read-only page request maps it;
// a page request that fails ends the request TRANSLATION_FAULT
VGD_TEST(write_prq_source) {
  Bench bench(env, {4});
  set_drive_latency(env, 300, 200);
  env.agent().options().prgrsp_latency = 500;
  const uint64_t missing = bench.buffers.destination(4096, PageSize::k4K, false);
  const uint64_t refused = bench.buffers.destination(4096, PageSize::k4K, false);
  for (uint64_t va : {missing, refused}) env.agent().unmap(kPasid, va);
  const uint64_t frame = env.agent().fresh_frame(4096, true);
  for (unsigned o = 0; o < 4096; ++o) {
    const uint8_t value = static_cast<uint8_t>(1 + o % 251);
    env.hbm().store().fill(frame + o, &value, 1);
  }
  env.agent().pages().plan_fault(kPasid, missing, FaultPlan{0, true, frame, true, false});
  env.agent().pages().plan_fault(kPasid, refused, FaultPlan{1, true, 0, true, false});

  std::vector<unsigned> ids;
  ids.push_back(bench.driver.post(4, write_descriptor(3, 1, kWriteLba, 7, missing, bench.buffers.completion(), 1, kPasid)));
  ids.push_back(bench.driver.post(4, write_descriptor(3, 1, kWriteLba + 8, 7, refused, bench.buffers.completion(), 2, kPasid)));
  env.check(env.scoreboard().prediction(ids[0]).expected.status == kSuccess &&
                env.scoreboard().prediction(ids[1]).expected.status == kTranslationFault,
            "the reference model does not predict SUCCESS and TRANSLATION_FAULT");
  bench.doorbells();
  bench.driver.wait(ids, 400'000);
  check_all(env, bench.driver, ids);
  const AgentStats& stats = env.agent().stats();
  env.check(stats.read_only_page_requests >= 2 && stats.source_write_page_requests == 0,
            std::to_string(stats.read_only_page_requests) + " page requests with write clear and " +
                std::to_string(stats.source_write_page_requests) + " with write set, want 2 and 0: " +
                env.agent().first_source_write_request());
}

// reads of data windows that the Source reads table refuses, each answered SLVERR
// with zero data and counted once in REJECT_COUNT, next to an allowed one
VGD_TEST(write_refused_reads) {
  Bench bench(env, {6});
  set_drive_latency(env, 30'000, 0);
  Fetched fetched;
  fetched.watch(env, 1);
  // the WRITE command covers 3 KiB of its window
  const uint64_t src = bench.source(3072, PageSize::k4K, false);
  const uint64_t dst = bench.buffers.destination(4096, PageSize::k4K, false);
  std::vector<unsigned> ids;
  ids.push_back(bench.driver.post(6, write_descriptor(1, 1, kWriteLba, 5, src, bench.buffers.completion(), 1, kPasid)));
  ids.push_back(bench.driver.post(6, read_descriptor(1, 1, 0x500, 7, dst, bench.buffers.completion(), 2, kPasid)));
  bench.doorbells();
  env.run_until([&] { return fetched.sqes.size() == 2; }, 100'000, "both commands to be fetched");
  const Sqe* write = fetched.find(kNvmeWrite);
  const Sqe* read = fetched.find(kNvmeRead);
  env.check(write && read, "the drive did not fetch one Write and one Read");

  const uint16_t drive1 = env.drive(1).config().requester;
  const uint16_t drive2 = env.drive(2).config().requester;
  std::set<unsigned> live = {write->cid() & 1023u, read->cid() & 1023u};
  unsigned idle_tag = 3;
  while (live.count(idle_tag)) ++idle_tag;
  const uint64_t aperture = bench.driver.config().aperture;

  const uint32_t rejects_before = env.reg_read(kRegRejectCount);
  env.reg_write(kRegEventStatus, 0xff);
  struct Case {
    const char* what;
    unsigned source;
    uint16_t requester;
    uint64_t address;
    unsigned beats;
    ReadOutcome outcome;
  };
  std::vector<Case> cases = {
      {"misaligned", 1, drive1, write->prp1() + 64, 1, {}},
      {"READ command's window", 1, drive1, read->prp1(), 2, {}},
      {"outside the command's range", 1, drive1, write->prp1() + 3072, 1, {}},
      {"burst running past the command's range", 1, drive1, write->prp1() + 2816, 4, {}},
      {"tag not live", 1, drive1, aperture + (uint64_t{idle_tag} << 17), 2, {}},
      {"command of another drive", 2, drive2, write->prp1(), 2, {}},
  };
  for (Case& c : cases) post_aperture_read(env, c.source, c.requester, c.address, c.beats, c.outcome);
  ReadOutcome allowed;
  post_aperture_read(env, 1, drive1, write->prp1() + 256, 2, allowed);
  env.run_until(
      [&] {
        for (const Case& c : cases)
          if (!c.outcome.done) return false;
        return allowed.done;
      },
      20'000, "the reads to be answered");

  for (const Case& c : cases)
    env.check(c.outcome.every_beat_error && c.outcome.resp == kRespSlverr && c.outcome.zero,
              std::string("read refused for ") + c.what + ": resp " + std::to_string(c.outcome.resp) +
                  (c.outcome.every_beat_error ? "" : ", a beat answered OKAY") + (c.outcome.zero ? "" : ", data not zero") +
                  ", want SLVERR with zero data on every beat");
  // the allowed read returns the source bytes at window offset 256
  bool matches = allowed.resp == kRespOkay && allowed.beats.size() == 2;
  for (unsigned i = 0; matches && i < 256; ++i) {
    const uint64_t pa = source_pa(env, src + 256 + i);
    matches = allowed.beats[i / 128].data[i % 128] == env.hbm().store().read(pa);
  }
  env.check(matches, "the allowed read of the WRITE command's window did not return the source bytes");
  const uint32_t rejects = env.reg_read(kRegRejectCount) - rejects_before;
  env.check(rejects == cases.size(), "REJECT_COUNT rose by " + std::to_string(rejects) + ", want " +
                                         std::to_string(cases.size()) + " (one per refused read)");
  env.check(env.reg_read(kRegEventStatus) & 4, "EVENT_STATUS[2] not set by the refused reads");

  bench.driver.wait(ids, 200'000);
  check_all(env, bench.driver, ids);
}

// an inbound write to a WRITE command's window is refused and its data never lands
VGD_TEST(write_window_write_refused) {
  Bench bench(env, {6});
  set_drive_latency(env, 20'000, 0);
  Fetched fetched;
  fetched.watch(env, 1);
  const uint64_t src = bench.source(8192, PageSize::k4K, false, 0, false);
  std::vector<uint8_t> before(8192);
  for (unsigned o = 0; o < 8192; ++o) before[o] = env.hbm().store().read(source_pa(env, src + o));
  const unsigned id =
      bench.driver.submit(6, write_descriptor(1, 1, kWriteLba, 15, src, bench.buffers.completion(), 1, kPasid));
  env.run_until([&] { return !fetched.sqes.empty(); }, 100'000, "the command to be fetched");
  const Sqe& write = fetched.sqes.front();

  const uint32_t rejects_before = env.reg_read(kRegRejectCount);
  uint8_t resp = 0xff;
  LinkWrite w = Link::make_write(write.prp1() + 128, 256, env.drive(1).config().requester,
                                 [](unsigned offset) { return static_cast<uint8_t>(0xa5 ^ offset); });
  w.done = [&](uint8_t r) { resp = r; };
  env.link().post_write(1, std::move(w));
  env.run_until([&] { return resp != 0xff; }, 20'000, "the write to be answered");
  env.check(resp == kRespSlverr, "write to a WRITE command's window answered " + std::to_string(resp) + ", want SLVERR");
  env.check(env.reg_read(kRegRejectCount) - rejects_before == 1, "REJECT_COUNT did not count the refused write");

  bench.driver.wait({id}, 200'000);
  check_all(env, bench.driver, {id});
  unsigned changed = 0;
  for (unsigned o = 0; o < 8192; ++o) changed += env.hbm().store().read(source_pa(env, src + o)) != before[o];
  env.check(changed == 0, std::to_string(changed) + " source bytes changed after the refused write");
}

// reset while source reads are in flight, a read in the first cycle after it,
// then a clean second phase of WRITE and READ requests
VGD_TEST(write_reset_mid_transfer) {
  Bench bench(env, {1, 20});
  set_drive_latency(env, 200, 600);
  env.hbm().config().read_latency = 300;
  auto abandoned = mixed_traffic(env, bench, 24, 80, 0xff, 128);
  env.run_until([&] { return env.source_reads().mem + env.source_reads().up > env.source_reads().returned + 8; },
                200'000, "source reads in flight");
  env.note("reset with " + std::to_string(env.scoreboard().open_requests()) + " requests open and " +
           std::to_string(env.source_reads().mem + env.source_reads().up - env.source_reads().returned) +
           " source reads in flight");

  env.assert_reset();
  env.step(16 + random_below(env, 8));
  env.release_reset();

  // the inbound port answers by the register values at reset: no drive is enabled
  ReadOutcome first;
  post_aperture_read(env, 1, env.drive(1).config().requester, 0x0000'4000, 2, first);
  const uint64_t release = env.cycle();
  const uint64_t handshakes = env.link().ar_handshakes;
  env.run_until([&] { return first.done; }, 200, "the read after reset to be answered");
  const uint64_t taken = env.link().ar_handshakes > handshakes ? env.link().last_ar_cycle : 0;
  env.check(taken == release, "the read offered in the first cycle after reset was taken in cycle " +
                                  std::to_string(taken) + ", released in " + std::to_string(release));
  env.check((first.resp == kRespSlverr || first.resp == kRespDecerr) && first.every_beat_error && first.zero,
            "the read after reset answered " + std::to_string(first.resp) + ", want SLVERR or DECERR with zero data");

  env.restart_scoreboard();
  Driver again(env);
  again.bring_up();
  for (unsigned ring : bench.rings) {
    RingConfig config;
    config.pasid = kPasid;
    config.size_log2 = 8;
    again.setup_ring(ring, config);
  }
  Buffers fresh(again, kPasid, 1);
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 30; ++i) {
    const unsigned ring = bench.rings[i % 2];
    const unsigned drive = random_below(env, 8);
    const unsigned blocks = 1 + random_below(env, 64);
    if (i % 3 != 2) {
      const uint64_t src = fresh.destination(uint64_t{blocks} * 512, PageSize::k4K, i % 4 == 0);
      again.fill_source(kPasid, src, uint64_t{blocks} * 512, 1000 + i);
      ids.push_back(again.post(ring, write_descriptor(drive, 1, kWriteLba + (uint64_t{1} << 36) + 0x1000 * i,
                                                      static_cast<uint16_t>(blocks - 1), src, fresh.completion(),
                                                      static_cast<uint16_t>(i), kPasid)));
    } else {
      const uint64_t dst = fresh.destination(uint64_t{blocks} * 512, PageSize::k64K, false);
      ids.push_back(again.post(ring, read_descriptor(drive, 1, 0x9000 + 0x100 * i, static_cast<uint16_t>(blocks - 1),
                                                     dst, fresh.completion(), static_cast<uint16_t>(i), kPasid)));
    }
  }
  for (unsigned ring : bench.rings) again.doorbell(ring);
  again.wait(ids, 1'000'000);
  check_all(env, again, ids);
  (void)abandoned;
}

// mixed traffic while the agent invalidates, moves and clears pages at random
VGD_TEST(write_random) {
  Bench bench(env, {0, 9, 33});
  set_drive_latency(env, 300, 1500);
  for (unsigned d = 0; d < 8; ++d) {
    DriveConfig& config = env.drive(d).config();
    config.read_bytes = 128u << random_below(env, 3);
    config.mixed_reads = random_below(env, 2);
    config.fetch_batch = 1 + random_below(env, 8);
  }
  env.link().read_ids = 1 + random_below(env, 4);
  AgentOptions& agent = env.agent().options();
  agent.latency = 30;
  agent.latency_jitter = 60;
  agent.invalidations_per_100k_cycles = 300;
  agent.global_percent = 3;
  agent.pasid_percent = 10;
  agent.any_pasid_percent = 15;
  agent.remap_percent = 45;
  env.hbm().config().read_latency = 40 + random_below(env, 200);
  env.hbm().config().r_stall = 0.2;
  env.host().config().r_stall = 0.2;
  env.link().r_stall = 0.2;

  // every request, READ or WRITE, must end exactly as predicted
  auto ids = mixed_traffic(env, bench, 90, 60, 0xff, 160, 30);
  bench.driver.wait(ids, 3'000'000);
  agent.invalidations_per_100k_cycles = 0;
  env.run_until([&] { return env.agent().invalidations_open() == 0; }, 50'000, "invalidations to complete");
  // data and records are checked by the scoreboard, at either frame of a moved
  // page, so the direct checks through the page table are left out here
  check_writes_seen(env, ids);
  invalidation_figure(env, 5);
}

// Eight drives read 4 KiB WRITE commands as 256-byte reads from warm HBM
// sources; the rate is taken over a fixed window once data flows. No target is set.
VGD_TEST(write_throughput) {
  constexpr unsigned kRequestsPerDrive = 4;
  constexpr uint64_t kRequestBytes = 128 * 1024;
  constexpr unsigned kWindow = 30'000;
  Bench bench(env, {0, 1, 2, 3, 4, 5, 6, 7}, 256);
  for (unsigned d = 0; d < 8; ++d) {
    DriveConfig& config = env.drive(d).config();
    config.reorder = false;
    config.fetch_batch = 8;
    config.read_bytes = 256;
    config.max_reads = 32;
  }
  env.agent().options().latency = 267;
  env.agent().options().latency_jitter = 0;
  set_drive_latency(env, 100, 50);

  std::vector<uint64_t> sources;
  for (unsigned i = 0; i < 8 * kRequestsPerDrive; ++i)
    sources.push_back(bench.source(kRequestBytes, PageSize::k4K, false));

  // warm-up: one block of every page, so the ATC and the micro-TLBs hold them
  std::vector<unsigned> warm;
  unsigned page = 0;
  for (uint64_t src : sources)
    for (uint64_t offset = 0; offset < kRequestBytes; offset += 4096, ++page) {
      const unsigned drive = (page / 32) % 8;
      warm.push_back(bench.driver.post(drive, write_descriptor(drive, 2, kWriteLba + page, 0, src + offset,
                                                               bench.buffers.completion(), static_cast<uint16_t>(page),
                                                               kPasid)));
      if (warm.size() % 128 == 0) {
        bench.doorbells();
        bench.driver.wait(warm, 400'000);
      }
    }
  bench.doorbells();
  bench.driver.wait(warm, 400'000);

  // measured pass: each drive streams its own sources as 4 KiB commands
  set_drive_latency(env, 3'330, 0);
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < sources.size(); ++i) {
    const unsigned drive = i % 8;
    for (uint64_t offset = 0; offset < kRequestBytes; offset += 4096)
      ids.push_back(bench.driver.post(drive, write_descriptor(drive, 3, kWriteLba + (1ULL << 30) + (i << 8) + offset / 512,
                                                              7, sources[i] + offset, bench.buffers.completion(),
                                                              static_cast<uint16_t>(i), kPasid)));
  }
  const uint64_t bytes_before = [&] {
    uint64_t total = 0;
    for (unsigned d = 0; d < 8; ++d) total += env.drive(d).source_bytes;
    return total;
  }();
  bench.doorbells();
  auto bytes_now = [&] {
    uint64_t total = 0;
    for (unsigned d = 0; d < 8; ++d) total += env.drive(d).source_bytes;
    return total;
  };
  env.run_until([&] { return bytes_now() > bytes_before + 64 * 1024; }, 200'000, "source data to flow");
  const uint64_t start_bytes = bytes_now();
  const uint64_t start_cycle = env.cycle();
  const uint64_t start_stall = env.link().ar_blocked_cycles;
  env.step(kWindow);
  const uint64_t moved = bytes_now() - start_bytes;
  const double gbps = static_cast<double>(moved) / kWindow * kClockHz / 1e9;
  std::printf("FIGURE write_throughput: %.2f GB/s over %u cycles from cycle %llu, 256-byte reads, warm ATC, "
              "AR held back on %.1f%% of cycles\n",
              gbps, kWindow, static_cast<unsigned long long>(start_cycle),
              100.0 * static_cast<double>(env.link().ar_blocked_cycles - start_stall) / kWindow);
  env.check(moved > 0, "no source data moved in the window");
  env.note("at most " + std::to_string(env.link().max_reads_outstanding) +
           " aperture reads were outstanding at once (limit 64)");
  bench.driver.wait(ids, 2'000'000);
  for (unsigned id : ids) bench.driver.check_record(id);
}

// the read-only build refuses a WRITE descriptor at validation and never reads for it
VGD_TEST(write_refused_read_only) {
  env.check(!Env::write_path_build, "this test is for the read-only build");
  Bench bench(env, {2});
  const uint64_t src = bench.source(8192, PageSize::k4K, false);
  const unsigned id =
      bench.driver.submit(2, write_descriptor(3, 1, kWriteLba, 15, src, bench.buffers.completion(), 4, kPasid, true));
  bench.driver.wait({id}, 100'000);
  const Prediction& p = env.scoreboard().prediction(id);
  env.check(p.expected.status == kInvalid && p.expected.detail == kDetailOpcode,
            "the reference model does not predict INVALID with detail OPCODE");
  bench.driver.check_record(id);
  env.check(env.drive(3).commands_fetched == 0, "drive 3 fetched a command for the refused WRITE");
  env.check(env.source_reads().mem + env.source_reads().up == 0, "a source read was issued");
}

// reads of a WRITE command whose two pieces memory failed: one mark, then OKAY
// and zero data without a memory read, with the refusing rows still first; the
// drive stores zeros, so the command replays once and ends as predicted
VGD_TEST(write_marked_command_reads) {
  constexpr unsigned kCountSettle = 32;
  Bench bench(env, {6});
  set_drive_latency(env, 4000, 0);
  Fetched fetched;
  fetched.watch(env, 1);
  const uint64_t src = bench.source(4096, PageSize::k4K, false);
  env.hbm().inject_read_error(source_pa(env, src), 128, 1, kRespSlverr);
  env.hbm().inject_read_error(source_pa(env, src + 128), 128, 1, kRespDecerr);
  const uint32_t replays_before = env.reg_read(kRegReplayCount);
  const unsigned id =
      bench.driver.submit(6, write_descriptor(1, 1, kWriteLba + 0x40, 7, src, bench.buffers.completion(), 1, kPasid));
  env.run_until([&] { return !fetched.sqes.empty(); }, 20'000, "the command to be fetched");
  const uint64_t prp1 = fetched.sqes.front().prp1();
  const uint16_t requester = env.drive(1).config().requester;
  env.reg_write(kRegEventStatus, 0xff);

  // refused read before the mark
  const uint32_t rejects_unmarked = env.reg_read(kRegRejectCount);
  ReadOutcome early;
  post_aperture_read(env, 1, requester, prp1 + 64, 1, early);
  env.run_until([&] { return early.done; }, 5000, "the misaligned read before the mark");
  env.check(early.resp == kRespSlverr && early.zero,
            "misaligned read of a live command answered " + std::to_string(early.resp) + ", want SLVERR");
  // REJECT_COUNT moves a few cycles after the refused answer
  env.step(kCountSettle);
  env.check(env.reg_read(kRegRejectCount) - rejects_unmarked == 1, "REJECT_COUNT did not count the misaligned read");
  const uint32_t rejects_before = env.reg_read(kRegRejectCount);
  env.reg_write(kRegEventStatus, kEventRefused);

  // both pieces of one burst are issued before either error returns
  const uint64_t issued_before = env.source_reads().mem;
  ReadOutcome failing;
  post_aperture_read(env, 1, requester, prp1, 2, failing);
  env.run_until([&] { return failing.done; }, 5000, "the read of the failing pieces");
  env.check(env.source_reads().mem - issued_before == 2,
            std::to_string(env.source_reads().mem - issued_before) + " memory reads for two pieces, want 2");
  env.check(failing.resp == kRespSlverr && failing.every_beat_error && failing.zero,
            "pieces answered with an error by memory: resp " + std::to_string(failing.resp) +
                ", want SLVERR with zero data on both beats");
  env.step(kCountSettle);
  const uint32_t marks = env.reg_read(kRegReplayCount) - replays_before;
  env.check(marks == 1, "REPLAY_COUNT rose by " + std::to_string(marks) + " for two failing pieces of one command, want 1");
  env.check(env.reg_read(kRegEventStatus) & kEventReplay, "EVENT_STATUS[3] not set by the mark");
  env.check((env.reg_read(kRegEventStatus) & kEventRefused) == 0,
            "EVENT_STATUS[2] set by the pieces that memory answered with an error");

  // marked command
  const uint64_t issued_marked = env.source_reads().mem;
  ReadOutcome marked;
  post_aperture_read(env, 1, requester, prp1 + 512, 2, marked);
  env.run_until([&] { return marked.done; }, 5000, "the read of the marked command");
  env.check(marked.resp == kRespOkay && marked.beats.size() == 2 && marked.zero,
            "read of a marked command answered " + std::to_string(marked.resp) + (marked.zero ? "" : " with data") +
                ", want OKAY with zero data");
  for (const Beat& beat : marked.beats)
    env.check(beat.resp == kRespOkay, "a beat of the marked command answered " + std::to_string(beat.resp));
  env.check(env.source_reads().mem == issued_marked,
            std::to_string(env.source_reads().mem - issued_marked) + " memory reads for a marked command, want none");

  // refusing rows come first
  ReadOutcome misaligned;
  ReadOutcome outside;
  post_aperture_read(env, 1, requester, prp1 + 64, 1, misaligned);
  post_aperture_read(env, 1, requester, prp1 + 4096, 1, outside);
  env.run_until([&] { return misaligned.done && outside.done; }, 5000, "the refused reads of the marked command");
  env.check(misaligned.resp == kRespSlverr && misaligned.zero,
            "misaligned read of a marked command answered " + std::to_string(misaligned.resp) + ", want SLVERR");
  env.check(outside.resp == kRespSlverr && outside.zero,
            "read past a marked command's range answered " + std::to_string(outside.resp) + ", want SLVERR");
  env.step(kCountSettle);
  const uint32_t rejects = env.reg_read(kRegRejectCount) - rejects_before;
  env.check(rejects == 2, "REJECT_COUNT rose by " + std::to_string(rejects) + ", want 2 (the two refused reads)");

  // Source reads refuse a write to a WRITE window, while Inbound access rules
  // answer OKAY for a marked command. Both discard the data, so only that is
  // checked and the answer is printed.
  std::vector<uint8_t> before(256);
  for (unsigned o = 0; o < 256; ++o) before[o] = env.hbm().store().read(source_pa(env, src + 1024 + o));
  uint8_t write_resp = 0xff;
  LinkWrite w = Link::make_write(prp1 + 1024, 256, requester, [](unsigned offset) { return static_cast<uint8_t>(~offset); });
  w.done = [&](uint8_t r) { write_resp = r; };
  env.link().post_write(1, std::move(w));
  env.run_until([&] { return write_resp != 0xff; }, 5000, "the write to the marked command's window");
  env.step(kCountSettle);
  env.note("write to the window of the marked WRITE command answered " + std::to_string(write_resp) +
           ", REJECT_COUNT rose by " + std::to_string(env.reg_read(kRegRejectCount) - rejects_before - rejects));
  unsigned changed = 0;
  for (unsigned o = 0; o < 256; ++o) changed += env.hbm().store().read(source_pa(env, src + 1024 + o)) != before[o];
  env.check(changed == 0, std::to_string(changed) + " source bytes changed by a write to the marked command's window");

  bench.driver.wait({id}, 40'000);
  check_all(env, bench.driver, {id});
  env.check(env.drive(1).commands_fetched == 2,
            "command issued " + std::to_string(env.drive(1).commands_fetched) + " times, want 2 (one replay)");
  env.check(env.reg_read(kRegReplayCount) - replays_before == 1, "REPLAY_COUNT counted the replay's own issue");
}

namespace {

// translation completions of one page, and the first data-window read of one
// drive with its first beat
class PageTranslations : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  uint64_t vpn = 0;
  uint16_t requester = 0;
  std::vector<uint64_t> completions;
  uint64_t first_read = 0;
  uint64_t first_beat = 0;
  uint8_t first_resp = 0;

  void clear() {
    completions.clear();
    first_read = 0;
    first_beat = 0;
    asked_ = {};
  }

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (first_read == 0 && dut.s_axi_arvalid && dut.s_axi_arready && dut.s_axi_aruser == requester) first_read = cycle;
    if (first_read != 0 && first_beat == 0 && dut.s_axi_rvalid && dut.s_axi_rready) {
      first_beat = cycle;
      first_resp = dut.s_axi_rresp;
    }
    if (dut.ats_treq_valid && dut.ats_treq_ready && static_cast<uint64_t>(dut.ats_treq_vpn) == vpn)
      asked_[dut.ats_treq_id & 31] = true;
    if (dut.ats_tcpl_valid && dut.ats_tcpl_ready && asked_[dut.ats_tcpl_id & 31]) {
      completions.push_back(cycle);
      asked_[dut.ats_tcpl_id & 31] = false;
    }
  }

 private:
  std::array<bool, 32> asked_{};
};

}  // namespace

// a source page invalidated after pre-translation, its next completion held
// to about 170 or 330 cycles after the drive's first read; only the second
// passes the 256-cycle limit, fails its beats and replays the command
VGD_TEST(write_source_translation_timeout) {
  Bench bench(env, {2});
  PageTranslations& translations = env.own<PageTranslations>();
  constexpr unsigned kDriveLatency = 1500;
  constexpr uint64_t kLimit = 256;
  set_drive_latency(env, kDriveLatency, 0);
  env.agent().options().latency = 30;
  env.agent().options().latency_jitter = 0;
  const unsigned drive = 3;
  translations.requester = env.drive(drive).config().requester;

  struct Case {
    unsigned after_reads;
    bool times_out;
  };
  uint16_t tag = 1;
  for (const Case& c : {Case{170, false}, Case{330, true}}) {
    const std::string name = "completion " + std::to_string(c.after_reads) + " cycles into the reads";
    const uint64_t src = bench.source(4096, PageSize::k4K, false);
    translations.vpn = src >> 12;
    const uint32_t replays = env.reg_read(kRegReplayCount);
    const uint64_t fetched = env.drive(drive).commands_fetched;
    const uint64_t errors = env.drive(drive).source_read_errors;
    const unsigned id = bench.driver.submit(
        2, write_descriptor(drive, 1, kWriteLba + 0x80 * tag, 7, src, bench.buffers.completion(), tag, kPasid));
    ++tag;
    env.run_until([&] { return env.drive(drive).commands_fetched > fetched; }, 20'000, name + ": command fetch");
    // The hold goes in before the invalidation, because the page was seen
    // requested again well before the drive's first read.
    env.agent().hold_translation(kPasid, src, 0, 1, env.cycle() + kDriveLatency + c.after_reads);
    translations.clear();
    env.check(env.agent().invalidate_range(kPasid, src, 12), name + ": invalidation not queued");
    bench.driver.wait({id}, 40'000);
    check_all(env, bench.driver, {id});

    env.check(translations.first_read != 0 && !translations.completions.empty(),
              name + ": no data-window read or no new translation of the page");
    const uint64_t completion = translations.completions.front();
    const int64_t wait = static_cast<int64_t>(completion) - static_cast<int64_t>(translations.first_read);
    env.note(name + ": first read accepted in cycle " + std::to_string(translations.first_read) +
             ", page completion in cycle " + std::to_string(completion) + " (" + std::to_string(wait) +
             " cycles later), first beat in cycle " + std::to_string(translations.first_beat) + " with resp " +
             std::to_string(translations.first_resp));
    if (c.times_out)
      env.check(wait > static_cast<int64_t>(kLimit) + 40, name + ": completion only " + std::to_string(wait) +
                                                              " cycles after the first read");
    else
      env.check(wait > 0 && wait < static_cast<int64_t>(kLimit) - 40,
                name + ": completion " + std::to_string(wait) + " cycles after the first read");

    const uint64_t issues = env.drive(drive).commands_fetched - fetched;
    const uint64_t error_reads = env.drive(drive).source_read_errors - errors;
    const uint32_t marks = env.reg_read(kRegReplayCount) - replays;
    const std::string outcome = std::to_string(issues) + " issues, " + std::to_string(error_reads) +
                                " source reads with an error beat, REPLAY_COUNT +" + std::to_string(marks);
    if (c.times_out)
      env.check(issues == 2 && error_reads >= 1 && marks == 1,
                name + ": " + outcome + ", want 2 issues, error beats and one mark");
    else
      env.check(issues == 1 && error_reads == 0 && marks == 0, name + ": " + outcome + ", want one issue and no error");
  }
}


// a source page mapped with write permission only: its completion counts as not
// present, and the page request asks for read alone; the agent then maps it
// readable at the same frame and the request succeeds
VGD_TEST(write_source_write_only_page) {
  Bench bench(env, {4});
  set_drive_latency(env, 300, 0);
  env.agent().options().prgrsp_latency = 300;
  const uint64_t src = bench.source(4096, PageSize::k4K, false);
  const uint64_t frame = source_pa(env, src);
  env.check(env.agent().protect(kPasid, src, false, true), "the agent could not protect the source page");
  env.agent().pages().plan_fault(kPasid, src, FaultPlan{0, true, frame, true, false});
  const AgentStats before = env.agent().stats();
  const unsigned id =
      bench.driver.submit(4, write_descriptor(5, 1, kWriteLba + 0x200, 7, src, bench.buffers.completion(), 1, kPasid));
  env.check(env.scoreboard().prediction(id).expected.status == kSuccess,
            "the reference model does not predict SUCCESS");
  bench.driver.wait({id}, 40'000);
  check_all(env, bench.driver, {id});

  const AgentStats& after = env.agent().stats();
  const uint64_t page_requests = after.page_requests - before.page_requests;
  const uint64_t read_only = after.read_only_page_requests - before.read_only_page_requests;
  env.check(page_requests >= 1, "no page request for a source page without read permission");
  env.check(read_only == page_requests && after.source_write_page_requests == before.source_write_page_requests,
            std::to_string(page_requests) + " page requests, " + std::to_string(read_only) +
                " of them with write clear, want every one: " + env.agent().first_source_write_request());
  env.check(env.drive(5).source_read_errors == 0, "the drive saw an error beat");
}

}  // namespace vgd
