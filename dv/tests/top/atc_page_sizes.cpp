#include <map>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 29;
constexpr unsigned kRing = 6;
constexpr uint64_t kRegion = 0x7f40'0000'0000ULL;
constexpr uint64_t kTwoMiB = 0x20'0000;
constexpr unsigned kTranslationLatency = 100;

struct TranslationRecord {
  uint64_t cycle = 0;
  uint32_t pasid = 0;
  uint64_t vpn = 0;
  unsigned id = 0;
  uint64_t answered = 0;
};

struct CompletionRecord {
  uint64_t cycle = 0;
  uint64_t ppn = 0;
  unsigned page_size = 0;
};

// translation requests and completions, and the first inbound data write
class TranslationLog : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  std::vector<TranslationRecord> requests;
  std::vector<CompletionRecord> completions;
  uint64_t first_inbound_write = 0;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (dut.ats_treq_valid && dut.ats_treq_ready)
      requests.push_back({cycle, dut.ats_treq_pasid, static_cast<uint64_t>(dut.ats_treq_vpn), dut.ats_treq_id & 31u, 0});
    if (dut.ats_tcpl_valid && dut.ats_tcpl_ready) {
      for (auto request = requests.rbegin(); request != requests.rend(); ++request) {
        if (request->id != (dut.ats_tcpl_id & 31u)) continue;
        if (request->answered == 0) request->answered = cycle;
        break;
      }
    }
    if (dut.ats_tcpl_valid && dut.ats_tcpl_ready && dut.ats_tcpl_status == 0)
      completions.push_back({cycle, static_cast<uint64_t>(dut.ats_tcpl_ppn), dut.ats_tcpl_page_size});
    if (dut.s_axi_awvalid && dut.s_axi_awready && first_inbound_write == 0 && inbound_data(dut.s_axi_awaddr))
      first_inbound_write = cycle;
  }

  uint64_t aperture = 0;

  // requests for pages in [va, va + bytes) from cycle since on, by 4 KiB page
  std::map<uint64_t, unsigned> pages_requested(uint64_t va, uint64_t bytes, uint64_t since) const {
    std::map<uint64_t, unsigned> pages;
    for (const TranslationRecord& request : requests) {
      const uint64_t address = request.vpn << 12;
      if (request.cycle >= since && request.pasid == kPasid && address - va < bytes) ++pages[address];
    }
    return pages;
  }

 private:
  // the control tags carry data in the lower half of their window
  bool inbound_data(uint64_t address) const {
    const uint64_t offset = address - aperture;
    return offset < (1ULL << 27) &&
           ((offset >> 17) < kControlTagFirst || (offset & (kWindowBytes - 1)) < kWindowBytes / 2);
  }
};

unsigned total(const std::map<uint64_t, unsigned>& pages) {
  unsigned count = 0;
  for (const auto& [page, requests] : pages) count += requests;
  return count;
}

std::string page_list(const std::map<uint64_t, unsigned>& pages, uint64_t base) {
  std::string text;
  for (const auto& [page, requests] : pages)
    text += (text.empty() ? "" : ", ") + std::string("+") + std::to_string((page - base) >> 12) + "x" +
            std::to_string(requests);
  return text.empty() ? "none" : text;
}

struct PageBench {
  Env& env;
  Driver driver;
  Buffers buffers;
  TranslationLog& log;
  uint64_t frames = 0;

  explicit PageBench(Env& e) : env(e), driver(e), buffers(driver, kPasid, 2), log(e.own<TranslationLog>()) {
    env.reset();
    driver.bring_up();
    log.aperture = driver.config().aperture;
    RingConfig ring;
    ring.pasid = kPasid;
    ring.size_log2 = 6;
    driver.setup_ring(kRing, ring);
    frames = driver.config().hbm_base + 0x4000'0000;
    AgentOptions& agent = env.agent().options();
    agent.latency = kTranslationLatency;
    agent.latency_jitter = 0;
  }

  void drive_latency(unsigned drive, unsigned latency) {
    env.drive(drive).config().latency = latency;
    env.drive(drive).config().latency_jitter = 0;
  }

  unsigned post(unsigned drive, uint64_t va, uint64_t bytes, uint16_t tag) {
    return driver.post(kRing, read_descriptor(drive, 1, 0x10000 * tag, static_cast<uint16_t>(bytes / 512 - 1), va,
                                              buffers.completion(), tag, kPasid, true));
  }

  // a page-size change keeps every byte at its frame, then the agent
  // invalidates the whole 2 MiB region and the test waits for its completion
  void invalidate_region(uint64_t region) {
    env.check(env.agent().invalidate_range(kPasid, region, 21), "invalidation not queued");
    env.run_until([&] { return env.agent().invalidations_open() == 0; }, 20'000, "region invalidation to complete");
  }

  void wait_fetched(unsigned drive, uint64_t commands) {
    env.run_until([&] { return env.drive(drive).commands_fetched >= commands; }, 50'000,
                  "drive " + std::to_string(drive) + " to fetch " + std::to_string(commands) + " commands");
  }

  void check_ended(const std::vector<unsigned>& ids) {
    driver.wait(ids, 400'000);
    check_all(env, driver, ids);
    env.check(env.scoreboard().replays_seen() == 0,
              std::to_string(env.scoreboard().replays_seen()) + " commands replayed, want none");
    env.check(env.reg_read(kRegReplayCount) == 0, "REPLAY_COUNT not zero");
  }
};

}  // namespace

// 4 KiB pages turned into one 2 MiB page after pre-translation. Every page is
// held by its command, so the invalidation requests each of the eight again,
// each answer gives the 2 MiB page, and the writes, which come after the
// answers, hit it
VGD_TEST(atc_remap_4k_to_2m) {
  PageBench bench(env);
  const uint64_t va = kRegion;
  const uint64_t pa = bench.frames;
  bench.driver.map(kPasid, va, pa, 8 * 4096, PageSize::k4K);
  bench.drive_latency(0, 3000);
  bench.drive_latency(1, 7000);

  const unsigned first = bench.post(0, va, 4096, 1);
  const unsigned rest = bench.post(1, va + 4096, 7 * 4096, 2);
  bench.driver.doorbell(kRing);
  bench.wait_fetched(0, 1);
  bench.wait_fetched(1, 7);
  auto before = bench.log.pages_requested(va, kTwoMiB, 0);
  env.check(before.size() == 8 && total(before) == 8,
            "pre-translation of eight 4 KiB pages made requests " + page_list(before, va) + ", want one per page");

  env.agent().map(kPasid, va, pa, PageSize::k2M);
  const uint64_t merged = env.cycle();
  bench.invalidate_region(va);
  env.check(bench.log.first_inbound_write == 0, "a data write came before the region invalidation completed");

  bench.check_ended({first, rest});
  auto after = bench.log.pages_requested(va, kTwoMiB, merged);
  env.note("requests after the merge: " + page_list(after, va));

  // one request for each held entry cleared, none for writes made after the answers
  constexpr unsigned kHeld = 8;
  uint64_t last_answer = 0;
  for (const CompletionRecord& completion : bench.log.completions)
    if (completion.cycle >= merged && (completion.ppn << 12) == pa) last_answer = completion.cycle;
  env.check(last_answer != 0 && bench.log.first_inbound_write > last_answer,
            "the first data write came before the answers for the merged page");
  bool each = after.size() == kHeld && total(after) == kHeld;
  for (unsigned page = 0; page < kHeld; ++page) each = each && after.count(va + 4096 * page) == 1;
  env.check(each, std::to_string(total(after)) +
                      " translation requests for the region after it became one 2 MiB page, want one for each of the " +
                      std::to_string(kHeld) + " held 4 KiB pages: " + page_list(after, va));
  for (const CompletionRecord& completion : bench.log.completions)
    if (completion.cycle >= merged && (completion.ppn << 12) == pa)
      env.check(completion.page_size == 2, "completion for the merged page has page_size " +
                                               std::to_string(completion.page_size));
}

// one 2 MiB page split into 4 KiB pages after pre-translation. The held 2 MiB
// entry is requested again at its first 4 KiB page, and writes with a 2 MiB hint
// take 4 KiB completions. Each written page is requested once, and a second time
// only by a write that raced the caching of the first completion, so never while
// the first request is outstanding. Nothing clears the new pages, so once the
// first completion is cached no write asks again.
VGD_TEST(atc_remap_2m_to_4k) {
  PageBench bench(env);
  const uint64_t region = kRegion + kTwoMiB;
  const uint64_t pa = bench.frames + kTwoMiB;
  const uint64_t va = region + 0x4'0000;
  constexpr unsigned kPages = 16;
  bench.driver.map(kPasid, region, pa, kTwoMiB, PageSize::k2M);
  bench.drive_latency(2, 3000);
  bench.drive_latency(3, 5000);

  const unsigned first = bench.post(2, va, kPages * 4096, 3);
  const unsigned second = bench.post(3, va + 0x2'0000, 8 * 4096, 4);
  bench.driver.doorbell(kRing);
  bench.wait_fetched(2, 1);
  bench.wait_fetched(3, 1);
  auto before = bench.log.pages_requested(region, kTwoMiB, 0);
  env.check(total(before) >= 1, "pre-translation made no request for the 2 MiB page");

  env.check(env.agent().split(kPasid, region, PageSize::k4K), "split refused");
  const uint64_t split = env.cycle();
  bench.invalidate_region(region);
  env.check(bench.log.first_inbound_write == 0, "a data write came before the region invalidation completed");

  bench.check_ended({first, second});
  auto after = bench.log.pages_requested(region, kTwoMiB, split);
  const unsigned written = kPages + 8;
  env.note("requests after the split: " + page_list(after, region));

  // the held entry's first page is not written, so it adds a page of its own
  bool pages_match = after.size() == written + 1 && after.count(region) && after[region] == 1;
  env.check(pages_match, std::to_string(total(after)) + " translation requests over " + std::to_string(after.size()) +
                             " pages after the split, want the held 2 MiB entry's first page once and each of the " +
                             std::to_string(written) + " written 4 KiB pages: " + page_list(after, region));
  std::map<uint64_t, std::vector<const TranslationRecord*>> by_page;
  for (const TranslationRecord& request : bench.log.requests)
    if (request.cycle >= split && request.pasid == kPasid && (request.vpn << 12) - region < kTwoMiB)
      by_page[request.vpn << 12].push_back(&request);
  for (const auto& [page, list] : by_page) {
    const bool raced = list.size() == 2 && list[0]->answered != 0 && list[1]->cycle > list[0]->answered;
    env.check(list.size() == 1 || raced, "page +" + std::to_string((page - region) >> 12) + " requested " +
                                             std::to_string(list.size()) +
                                             " times, want once or a second time after the first completion");
  }
  for (const CompletionRecord& completion : bench.log.completions)
    if (completion.cycle >= split && (completion.ppn << 12) - pa < kTwoMiB)
      env.check(completion.page_size == 0, "completion after the split has page_size " +
                                               std::to_string(completion.page_size));
}

}  // namespace vgd
