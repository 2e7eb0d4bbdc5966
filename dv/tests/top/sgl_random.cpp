#include "sgl_common.h"

namespace vgd {

namespace {

// an entry that breaks a rule of the list format, at random
SglEntry broken_entry(Env& env, SglBench& bench) {
  switch (random_below(env, 5)) {
    case 0: return SglEntry::make(4 + random_below(env, 12), 0, 512);
    case 1: return SglEntry::make(kSglDataBlock, bench.lists.buffer(512), 512, 1 + random_below(env, 15));
    case 2: return SglEntry::data_block(bench.lists.buffer(1024) + 16, 512);
    case 3: return SglEntry::bit_bucket(100);
    default: return SglEntry::segment(bench.lists.list_page() + 8, 32);
  }
}

// Requests with and without lists, READ and (read-write build) WRITE, on
// drives with and without SGL data pointers, under back-pressure on every
// port, random invalidations and page moves, retryable drive errors, and
// lists that break rules, run short, fail a segment read or name a segment
// page that cannot be translated.
void run_random(Env& env, unsigned requests) {
  DriverConfig config;
  config.sgl_pointer_mask = static_cast<uint8_t>(env.rng()());
  SglBench bench(env, config, {0, 9, 33, 63});
  set_drive_latency(env, 300, 1500);
  for (unsigned d = 0; d < 8; ++d) env.drive(d).config().fetch_batch = 1 + random_below(env, 8);

  MemConfig& mem = env.hbm().config();
  mem.aw_stall = mem.w_stall = mem.ar_stall = 0.3;
  mem.b_stall = mem.r_stall = 0.15;
  MemConfig& up = env.host().config();
  up.aw_stall = up.w_stall = up.ar_stall = 0.3;
  up.b_stall = up.r_stall = 0.15;
  env.link().r_stall = 0.2;
  env.link().b_stall = 0.2;
  env.lite().ready_stall = 0.2;
  AgentOptions& agent = env.agent().options();
  agent.latency = 30;
  agent.latency_jitter = 60;
  agent.treq_ready_percent = 70;
  agent.tcpl_valid_percent = 70;
  agent.invalidations_per_100k_cycles = 200;
  agent.remap_percent = 40;

  // a few retryable completions, each replayed
  for (unsigned d = 0; d < 8; ++d)
    env.drive(d).status_hook = [&env](const Sqe&, uint16_t& status, bool& write_data) {
      if (random_below(env, 100) >= 3) return false;
      status = nvme_status(0, 0x81, false);
      write_data = random_below(env, 2) != 0;
      return true;
    };

  std::vector<unsigned> ids;
  unsigned lists_posted = 0;
  unsigned failing = 0;
  uint16_t tag = 0;
  while (ids.size() < requests) {
    const unsigned batch = std::min<unsigned>(requests - static_cast<unsigned>(ids.size()), 1 + random_below(env, 12));
    for (unsigned i = 0; i < batch; ++i, ++tag) {
      const unsigned ring = bench.rings[random_below(env, static_cast<unsigned>(bench.rings.size()))];
      const unsigned drive = random_below(env, 8);
      const bool write = Env::write_path_build && random_below(env, 100) < 30;
      const unsigned blocks = 1 + random_below(env, 96);
      const uint64_t bytes = uint64_t{blocks} * 512;
      const uint64_t slba = (write ? 0x4000'0000ULL : 0) + 0x1000ULL * tag;

      if (random_below(env, 100) < 30) {
        const PageSize size = static_cast<PageSize>(random_below(env, 3));
        const bool host = random_below(env, 100) < 30;
        const uint64_t va = write ? bench.lists.buffer(bytes, size, host, 512 * random_below(env, 8))
                                  : bench.buffers.destination(bytes, size, host, 512 * random_below(env, 8));
        if (write) bench.driver.fill_source(kSglPasid, va, bytes, bench.seed++);
        Descriptor d = read_descriptor(drive, write ? 2 : 1, slba, static_cast<uint16_t>(blocks - 1), va,
                                       bench.buffers.completion(random_below(env, 100) < 20), tag, kSglPasid, true);
        if (write) d.opcode = kOpcodeWrite;
        ids.push_back(bench.driver.post(ring, d));
        continue;
      }

      ScatterOptions options;
      options.bucket_percent = write ? 0 : 20;
      options.zero_percent = write ? 0 : 5;
      options.size = static_cast<PageSize>(random_below(env, 3));
      options.host_percent = 30;
      options.max_blocks = 1 + random_below(env, 32);
      std::vector<SglEntry> entries = bench.lists.scatter(bytes, options);
      if (write) bench.fill(entries);

      // one request in five with a list that fails
      const unsigned fault = random_below(env, 100) < 20 ? 1 + random_below(env, 4) : 0;
      bool whole = true;  // the list covers the request
      if (fault == 1) {
        entries.insert(entries.begin() + random_below(env, static_cast<unsigned>(entries.size() + 1)), broken_entry(env, bench));
      } else if ((fault == 2 || fault == 4) && entries.size() > 1) {
        entries.pop_back();
        whole = false;
      }
      if (whole && random_below(env, 3) == 0) entries.push_back(broken_entry(env, bench));  // past the length
      auto segments = SglBuilder::split(entries, 1 + random_below(env, 6));
      if (fault == 4) {
        // a last segment on a page that is never mapped
        const uint64_t page = 0x5300'0000'0000ULL + 0x1000ULL * tag;
        env.lists().add_frame(kSglPasid, page, 0x00cc'0000'0000ULL + 0x1000ULL * tag);
        segments.back().push_back(SglEntry::segment(page, 32));
      }
      const bool last = fault != 4 && random_below(env, 2) != 0;
      const SglList list = bench.lists.chain(segments, last, random_below(env, 100) < 30);
      if (fault == 3) {
        const uint64_t segment = list.segments[random_below(env, static_cast<unsigned>(list.segments.size()))];
        env.lists().fail_beat(kSglPasid, segment, random_below(env, 2) ? kRespSlverr : kRespDecerr);
      }
      ids.push_back(bench.driver.post(ring, bench.request(list, drive, slba, bytes, tag, write)));
      ++lists_posted;
      failing += env.scoreboard().prediction(ids.back()).expected.status != kSuccess ? 1 : 0;
    }
    bench.doorbells();
    env.run_until(
        [&] {
          for (unsigned ring : bench.rings) {
            unsigned pending = 0;
            for (unsigned id : ids)
              if (env.scoreboard().prediction(id).ring == ring && !env.scoreboard().done(id)) ++pending;
            if (pending > 48) return false;
          }
          return true;
        },
        400'000, "rings to drain");
  }

  bench.driver.wait(ids, 3'000'000);
  agent.invalidations_per_100k_cycles = 0;
  env.run_until([&] { return env.agent().invalidations_open() == 0; }, 50'000, "invalidations to complete");
  env.note(std::to_string(lists_posted) + " requests with lists, " + std::to_string(failing) + " of them failing, " +
           std::to_string(env.scoreboard().replays_seen()) + " replays, " +
           std::to_string(env.agent().stats().invalidations) + " invalidations");
  env.check(lists_posted >= requests / 2 && failing != 0, "the traffic has too few lists or no failing list");
  // data and records are checked by the scoreboard at either frame of a moved page
  for (unsigned id : ids) bench.check_beats(id);
}

}  // namespace

VGD_TEST(sgl_random) { run_random(env, 80); }

}  // namespace vgd
