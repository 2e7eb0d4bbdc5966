#include <algorithm>
#include <set>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;
constexpr uint32_t kOtherPasid = 23;
constexpr unsigned kRing = 12;
constexpr unsigned kOtherRing = 44;
constexpr uint64_t kPage = 0x1000;
constexpr uint64_t kKiB = 0x400;
constexpr uint64_t kMiB = 0x10'0000;
constexpr uint64_t kWindow = 8 * kMiB;

// ats_treq, ats_inv and ats_invcpl handshakes
class PortLog : public TranslationRequests {
 public:
  using TranslationRequests::TranslationRequests;

  struct Invalidation {
    uint64_t accepted = 0;
    unsigned itag = 0;
    uint64_t completed = 0;
  };
  std::vector<Invalidation> invalidations;

  void sample(Vvgd_top& dut) override {
    TranslationRequests::sample(dut);
    if (dut.ats_invcpl_valid && dut.ats_invcpl_ready)
      for (Invalidation& invalidation : invalidations)
        if (invalidation.completed == 0 && ((dut.ats_invcpl_itags >> invalidation.itag) & 1))
          invalidation.completed = cycle;
    if (dut.ats_inv_valid && dut.ats_inv_ready) invalidations.push_back({cycle, dut.ats_inv_itag, 0});
  }
  void reset() override {
    TranslationRequests::reset();
    invalidations.clear();
  }

  bool open(size_t index) const { return invalidations[index].completed == 0; }
};

enum class Expect : uint8_t { kRequested, kKept, kEither };

const char* expect_name(Expect expect) {
  switch (expect) {
    case Expect::kRequested: return "at least one";
    case Expect::kKept: return "none";
    default: return "any";
  }
}

// one cached translation and the 4 KiB pages of its two reads
struct Page {
  std::string name;
  uint32_t pasid = kPasid;
  uint64_t va = 0;
  PageSize size = PageSize::k4K;
  uint64_t reread = 0;  // 4 KiB page of the second read, va unless set
  Expect expect = Expect::kEither;
  unsigned drive = 0;

  uint64_t base() const { return va & ~(page_bytes(size) - 1); }
};

struct Range {
  bool pasid_valid = true;
  uint32_t pasid = kPasid;
  uint64_t va = 0;
  unsigned size_log2 = 16;

  bool covers(uint32_t page_pasid, uint64_t page_va, uint64_t bytes) const {
    const uint64_t size = 1ULL << size_log2;
    return (!pasid_valid || pasid == page_pasid) && page_va < va + size && va < page_va + bytes;
  }
};

struct Rig {
  Env& env;
  Driver driver;
  PortLog& log;
  std::set<uint64_t> windows;
  uint64_t slba = 0x10;
  uint16_t tag = 1;

  // a record page of each PASID, 16 bytes a record
  struct Records {
    uint64_t va = 0;
    unsigned used = 0;
  };
  Records records;
  Records other_records;
  uint64_t emptied = 0;

  explicit Rig(Env& e) : env(e), driver(e), log(e.own<PortLog>()) {
    env.reset();
    follow_invalidations(env);
    set_drive_latency(env, 150, 50);
    env.agent().options().latency = 40;
    env.agent().options().latency_jitter = 10;
    driver.bring_up();
    RingConfig ring;
    ring.pasid = kPasid;
    driver.setup_ring(kRing, ring);
    ring.pasid = kOtherPasid;
    driver.setup_ring(kOtherRing, ring);
  }

  // a random 8 MiB window of virtual space that no earlier case used
  uint64_t window() {
    for (;;) {
      const uint64_t base = (uint64_t{1} << 32) + (env.rng()() % (uint64_t{1} << 24)) * kWindow;
      if (windows.insert(base).second) return base;
    }
  }

  void map(const Page& page) {
    const uint64_t bytes = page_bytes(page.size);
    env.agent().map(page.pasid, page.base(), env.agent().fresh_frame(bytes, true), page.size);
  }

  // fresh record pages, each alone in a window of its own unless the case
  // places the first one
  void new_records(uint64_t record = 0) {
    records = {record ? record : window() + 4 * kMiB, 0};
    other_records = {window() + 4 * kMiB, 0};
    env.agent().map(kPasid, records.va, env.agent().fresh_frame(kPage, true), PageSize::k4K);
    env.agent().map(kOtherPasid, other_records.va, env.agent().fresh_frame(kPage, true), PageSize::k4K);
  }

  // the pages with the record page of each PASID they use
  std::vector<Page> with_records(const std::vector<Page>& pages) const {
    std::vector<Page> all = pages;
    for (const uint32_t pasid : {kPasid, kOtherPasid}) {
      if (std::none_of(pages.begin(), pages.end(), [&](const Page& page) { return page.pasid == pasid; })) continue;
      const uint64_t va = pasid == kPasid ? records.va : other_records.va;
      all.push_back(Page{"record page", pasid, va, PageSize::k4K, 0, Expect::kKept, 0});
    }
    return all;
  }

  // every translation cleared, and nothing requested or in flight
  void empty_atc() {
    env.check(env.agent().invalidate_all(), "global invalidation not queued");
    settle();
    emptied = env.cycle();
  }

  // a page never requested since the ATC was emptied was never cached, so its
  // count after the invalidations would prove nothing
  void check_cached(const std::string& label, const std::vector<Page>& pages) const {
    for (const Page& page : pages)
      env.check(log.count(page.pasid, page.base(), page_bytes(page.size), emptied) > 0,
                label + ": " + page.name + ", PASID " + std::to_string(page.pasid) + " " + hex(page.base()) +
                    ", was not requested after the global invalidation");
  }

  void settle() {
    env.run_until([&] { return env.agent().invalidations_open() == 0 && env.agent().outstanding_translations() == 0; },
                  10'000, "invalidations and translations to complete");
    env.step(64);
  }

  // one 512-byte READ into each page, the first read into the lower half of
  // its 4 KiB page and the second into the upper half, from another drive
  void read(const std::vector<Page>& pages, bool second) {
    std::vector<unsigned> ids;
    std::set<unsigned> rings;
    for (const Page& page : pages) {
      const bool other = page.pasid == kOtherPasid;
      rings.insert(other ? kOtherRing : kRing);
      Records& slots = other ? other_records : records;
      env.check(slots.used < 256, "record page full");
      const uint64_t cpl = slots.va + 16 * slots.used++;
      const uint64_t dst = (second ? page.reread : page.va) + (second ? 0x800 : 0);
      const unsigned drive = second ? (page.drive + 3) % 8 : page.drive;
      ids.push_back(driver.post(other ? kOtherRing : kRing,
                                read_descriptor(drive, 1, slba++, 0, dst, cpl, tag++, page.pasid)));
    }
    for (unsigned ring : rings) driver.doorbell(ring);
    driver.wait(ids, 50'000);
    check_all(env, driver, ids);
    settle();
  }

  // counts of each page since cycle since; fails on the first count that breaks its rule
  void judge(const std::string& label, const std::vector<Page>& pages, uint64_t since) {
    std::string broken;
    for (const Page& page : pages) {
      const uint64_t bytes = page_bytes(page.size);
      const unsigned count = log.count(page.pasid, page.base(), bytes, since);
      const bool ok = page.expect == Expect::kEither || (page.expect == Expect::kRequested) == (count > 0);
      const std::string line = label + ": " + page.name + ", PASID " + std::to_string(page.pasid) + " " +
                               hex(page.base()) + ", " + std::to_string(count) + " requests, want " +
                               expect_name(page.expect);
      env.note(line + (ok ? "" : " (broken)"));
      if (!ok && broken.empty()) broken = line;
    }
    env.check(broken.empty(), broken);
  }
};

// the smallest naturally aligned range holding every range
Range merged(const std::vector<Range>& ranges) {
  Range all = ranges.front();
  for (const Range& range : ranges) {
    all.size_log2 = std::max(all.size_log2, range.size_log2);
    all.pasid_valid = all.pasid_valid && range.pasid_valid && range.pasid == ranges.front().pasid;
  }
  auto holds = [&](unsigned size_log2) {
    const uint64_t block = ranges.front().va >> size_log2;
    for (const Range& range : ranges)
      if ((range.va >> size_log2) != block || ((range.va + (1ULL << range.size_log2) - 1) >> size_log2) != block)
        return false;
    return true;
  };
  while (!holds(all.size_log2)) ++all.size_log2;
  all.va = ranges.front().va & ~((1ULL << all.size_log2) - 1);
  return all;
}

void classify(std::vector<Page>& pages, const std::vector<Range>& ranges) {
  const Range all = merged(ranges);
  for (Page& page : pages) {
    const uint64_t bytes = page_bytes(page.size);
    bool inside = false;
    for (const Range& range : ranges) inside = inside || range.covers(page.pasid, page.base(), bytes);
    if (inside)
      page.expect = Expect::kRequested;
    else if (!all.covers(page.pasid, page.base(), bytes))
      page.expect = Expect::kKept;
    else
      page.expect = Expect::kEither;
  }
}

std::string range_text(const Range& range) {
  return std::string(range.pasid_valid ? "PASID " + std::to_string(range.pasid) : "every PASID") + " " +
         hex(range.va) + " size_log2 " + std::to_string(range.size_log2);
}

bool queue(Env& env, const Range& range) {
  return env.agent().invalidate_range(range.pasid, range.va, range.size_log2, range.pasid_valid);
}

}  // namespace

// Sweep-applied invalidations accepted a few cycles apart share a sweep. Each
// case starts from an empty ATC, caches at most eight 4 KiB pages with one
// READ each, invalidates two 64 KiB ranges 256 KiB apart in one PASID, in two
// PASIDs or in every PASID, or a 64 KiB, an 8 KiB and an every-PASID 4 KiB
// range together, and reads every page again from another drive. A page
// inside a range must be requested again, and a page outside the smallest
// aligned range holding them all (the sibling block below, the page just above,
// another PASID where all name one) must not. With two ranges the pages in
// between are either all requested, when the second joined the first one's
// sweep, or none. A last case chains a third range, accepted after the first
// completed while the second is open.
VGD_TEST(inv_clear_shared_sweep) {
  Rig rig(env);

  struct Case {
    std::string name;
    std::vector<Range> ranges;
    std::vector<Page> pages;
    bool chain = false;
    uint64_t record = 0;
  };
  auto shared = [&](const std::string& name, Range first, Range second, std::vector<Page> pages, uint64_t record) {
    return Case{name, {first, second}, std::move(pages), false, record};
  };

  // the record page of one PASID goes between the ranges where the pages
  // leave only one page there
  std::vector<Case> cases;
  {
    const uint64_t x = rig.window() + 2 * kMiB + 512 * kKiB;
    cases.push_back(shared("one PASID", Range{true, kPasid, x, 16}, Range{true, kPasid, x + 256 * kKiB, 16},
                           {{"first range", kPasid, x + 0x3000},
                            {"second range", kPasid, x + 256 * kKiB + 0xf000},
                            {"between the ranges", kPasid, x + 128 * kKiB},
                            {"just below, sibling block", kPasid, x - kPage},
                            {"just above", kPasid, x + 512 * kKiB},
                            {"first range, other PASID", kOtherPasid, x + 0x3000}},
                           x + 192 * kKiB));
  }
  {
    const uint64_t x = rig.window() + 2 * kMiB + 512 * kKiB;
    cases.push_back(shared("two PASIDs", Range{true, kPasid, x, 16}, Range{true, kOtherPasid, x + 256 * kKiB, 16},
                           {{"first range", kPasid, x + 0x1000},
                            {"second range", kOtherPasid, x + 256 * kKiB + 0x2000},
                            {"first range's addresses, other PASID", kOtherPasid, x + 0x1000},
                            {"second range's addresses, other PASID", kPasid, x + 256 * kKiB + 0x2000},
                            {"just below, sibling block", kPasid, x - kPage},
                            {"just above", kOtherPasid, x + 512 * kKiB}},
                           0));
  }
  {
    const uint64_t x = rig.window() + 2 * kMiB + 512 * kKiB;
    cases.push_back(shared("every PASID", Range{false, 0, x, 16}, Range{false, 0, x + 256 * kKiB, 16},
                           {{"first range", kPasid, x + 0x8000},
                            {"first range", kOtherPasid, x + 0x8000},
                            {"second range", kOtherPasid, x + 256 * kKiB},
                            {"between the ranges", kPasid, x + 384 * kKiB},
                            {"just below, sibling block", kOtherPasid, x - kPage},
                            {"just above", kPasid, x + 512 * kKiB}},
                           x + 448 * kKiB));
  }
  {
    const uint64_t x = rig.window() + 2 * kMiB + 512 * kKiB;
    cases.push_back(Case{"three kinds",
                         {Range{true, kPasid, x, 16}, Range{true, kPasid, x + 288 * kKiB, 13},
                          Range{false, 0, x + 448 * kKiB, 12}},
                         {{"64 KiB range", kPasid, x + 0xa000},
                          {"8 KiB range", kPasid, x + 288 * kKiB + 0x1000},
                          {"4 KiB range in every PASID", kOtherPasid, x + 448 * kKiB},
                          {"64 KiB range's addresses, other PASID", kOtherPasid, x + 0xa000},
                          {"just below, sibling block", kOtherPasid, x - kPage},
                          {"just above", kPasid, x + 512 * kKiB}},
                         false,
                         0});
  }
  {
    const uint64_t y = rig.window() + 3 * kMiB;
    Case chain{"chain",
               {Range{true, kPasid, y, 16}, Range{true, kPasid, y + 512 * kKiB, 16},
                Range{true, kPasid, y + 768 * kKiB, 16}},
               {{"first range", kPasid, y + 0x2000},
                {"second range", kPasid, y + 512 * kKiB + 0x1000},
                {"third range", kPasid, y + 768 * kKiB + 0x4000},
                {"between the first and second", kPasid, y + 256 * kKiB},
                {"between the second and third", kPasid, y + 640 * kKiB},
                {"just below, sibling block", kPasid, y - kPage},
                {"just above", kPasid, y + kMiB}},
               true,
               0};
    cases.push_back(chain);
  }

  unsigned pairs = 0;
  unsigned joined = 0;
  for (Case& c : cases) {
    rig.empty_atc();
    rig.new_records(c.record);
    for (unsigned i = 0; i < c.pages.size(); ++i) {
      c.pages[i].reread = c.pages[i].va;
      c.pages[i].drive = i % 8;
      rig.map(c.pages[i]);
    }
    std::vector<Page> pages = rig.with_records(c.pages);
    classify(pages, c.ranges);
    const unsigned between = static_cast<unsigned>(
        std::count_if(pages.begin(), pages.end(), [](const Page& page) { return page.expect == Expect::kEither; }));
    env.check(pages.size() <= 8, c.name + ": the case table gives " + std::to_string(pages.size()) +
                                     " translations, more than eight");
    env.check(c.ranges.size() != 2 || between >= 2,
              c.name + ": the case table puts fewer than two pages between the ranges");

    rig.read(c.pages, false);
    rig.check_cached(c.name, pages);

    // invalidations a few cycles apart
    std::vector<PortLog::Invalidation>& seen = rig.log.invalidations;
    const size_t first = seen.size();
    auto accept = [&](size_t index) {
      env.check(queue(env, c.ranges[index]), c.name + ": invalidation not queued");
      env.run_until([&] { return seen.size() > first + index; }, 100, c.name + ": acceptance");
    };
    auto set_up = [&](bool reached, const std::string& what) {
      env.check(reached, c.name + ": set-up not reached, " + what +
                             ". The specification allows this timing, so the case must be timed again");
    };
    accept(0);
    const uint64_t since = seen[first].accepted;
    for (size_t i = 1; i < (c.chain ? 2 : c.ranges.size()); ++i) {
      env.step(c.chain ? 40 : 3);
      accept(i);
      set_up(rig.log.open(first), "the first invalidation completed before invalidation " + std::to_string(i + 1) +
                                      " was accepted");
    }
    if (c.chain) {
      env.run_until([&] { return !rig.log.open(first); }, 5'000, c.name + ": first completion");
      set_up(rig.log.open(first + 1), "the second invalidation completed with the first, so no chain formed");
      accept(2);
      set_up(rig.log.open(first + 1), "the second invalidation completed before the third was accepted");
    }
    rig.settle();
    std::string timing;
    for (size_t i = first; i < seen.size(); ++i)
      timing += " accepted " + std::to_string(seen[i].accepted - since) + ", completed " +
                std::to_string(seen[i].completed - since) + ";";
    env.note(c.name + ", cycles after the first acceptance:" + timing + " merged " + range_text(merged(c.ranges)));
    env.check(rig.log.count(kPasid, 0, ~uint64_t{0}, since) == 0 &&
                  rig.log.count(kOtherPasid, 0, ~uint64_t{0}, since) == 0,
              c.name + ": translation requests while the invalidations were applied");

    rig.read(c.pages, true);
    rig.judge(c.name, pages, since);

    // pages between two ranges
    if (c.ranges.size() != 2) continue;
    unsigned requested = 0;
    for (const Page& page : pages)
      if (page.expect == Expect::kEither && rig.log.count(page.pasid, page.base(), page_bytes(page.size), since) > 0)
        ++requested;
    ++pairs;
    if (requested > 0) ++joined;
    env.check(requested == 0 || requested == between,
              c.name + ": " + std::to_string(requested) + " of " + std::to_string(between) +
                  " pages between the ranges requested again, want all if the second range joined the first "
                  "one's sweep and none if it did not");
  }

  // a global clear per case and its ranges
  uint64_t invalidations = 0;
  for (const Case& c : cases) invalidations += 1 + c.ranges.size();
  invalidation_figure(env, invalidations);
  std::printf("FIGURE inv_clear_shared_sweep: %u of %u two-range cases shared one sweep "
              "(pages between the ranges requested again)\n",
              joined, pairs);
  std::fflush(stdout);
}

// Ranges of one 4 KiB page with pasid_valid 1 are applied by targeted probes
// and clear exactly the translations they cover. Each round starts from an
// empty ATC in a random 2 MiB-aligned region, caches a target page and up to
// five others (the pages just below and above, other pages of its 64 KiB and
// 2 MiB blocks, the same address in another PASID), invalidates the target
// and reads every page again. The target must be requested again and no other
// page may be. Some rounds map the target in a 64 KiB or 2 MiB page, whose
// whole translation is then cleared, beside 4 KiB pages.
VGD_TEST(inv_clear_probe_neighbours) {
  constexpr unsigned kRounds = 60;
  Rig rig(env);
  unsigned probes = 0;

  for (unsigned round = 0; round < kRounds; ++round) {
    rig.empty_atc();
    rig.new_records();
    const uint64_t region = rig.window() + 2 * kMiB;
    const std::string label = "round " + std::to_string(round);
    std::vector<Page> pages;
    uint64_t probe = 0;

    const PageSize large = round % 8 == 3 ? PageSize::k64K : round % 8 == 7 ? PageSize::k2M : PageSize::k4K;
    if (large != PageSize::k4K) {
      // large target page beside 4 KiB pages, probed and read again in other 4 KiB pages of it
      const uint64_t bytes = page_bytes(large);
      const uint64_t pages_in = bytes / kPage;
      const uint64_t base = large == PageSize::k2M ? region : region + bytes * (1 + random_below(env, 30));
      const uint64_t read_at = base + kPage * random_below(env, pages_in);
      probe = base + kPage * random_below(env, pages_in);
      Page target{"target", kPasid, read_at, large};
      target.reread = base + kPage * random_below(env, pages_in);
      pages.push_back(target);
      pages.push_back({"4 KiB page just below", kPasid, base - kPage});
      pages.push_back({"4 KiB page just above", kPasid, base + bytes});
      pages.push_back({"same address, other PASID", kOtherPasid, read_at});
      if (large == PageSize::k64K) pages.push_back({"other 64 KiB block", kPasid, base + bytes + 0x2'0000});
    } else {
      const uint64_t target = region + kPage * random_below(env, 512);
      probe = target;
      pages.push_back({"target", kPasid, target});
      const uint64_t block = target & ~uint64_t{0xffff};
      std::vector<Page> pool = {
          {"just below", kPasid, target - kPage},
          {"just above", kPasid, target + kPage},
          {"same 64 KiB block", kPasid, block + kPage * random_below(env, 16)},
          {"same 2 MiB block", kPasid, region + kPage * random_below(env, 512)},
          {"same 2 MiB block", kPasid, region + kPage * random_below(env, 512)},
          {"same address, other PASID", kOtherPasid, target},
      };
      std::shuffle(pool.begin(), pool.end(), env.rng());
      const unsigned wanted = 3 + random_below(env, 3);
      for (const Page& page : pool) {
        if (pages.size() > wanted) break;
        bool taken = false;
        for (const Page& other : pages) taken = taken || (other.pasid == page.pasid && other.va == page.va);
        if (!taken) pages.push_back(page);
      }
    }
    for (unsigned i = 0; i < pages.size(); ++i) {
      if (pages[i].reread == 0) pages[i].reread = pages[i].va;
      pages[i].drive = random_below(env, 8);
      rig.map(pages[i]);
    }

    std::vector<Page> checked = rig.with_records(pages);
    classify(checked, {Range{true, kPasid, probe, 12}});
    env.check(checked.size() <= 8, label + ": the round's pages give " + std::to_string(checked.size()) +
                                       " translations, more than eight");

    rig.read(pages, false);
    rig.check_cached(label, checked);

    const size_t first = rig.log.invalidations.size();
    env.check(env.agent().invalidate_range(kPasid, probe, 12), label + ": invalidation not queued");
    env.run_until([&] { return rig.log.invalidations.size() > first; }, 100, label + ": acceptance");
    const uint64_t since = rig.log.invalidations[first].accepted;
    rig.settle();
    ++probes;

    rig.read(pages, true);
    rig.judge(label + ", probe " + hex(probe), checked, since);
  }
  invalidation_figure(env, kRounds + probes);
}

}  // namespace vgd
