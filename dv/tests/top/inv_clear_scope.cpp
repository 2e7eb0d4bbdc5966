#include <algorithm>
#include <string>
#include <vector>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;
constexpr uint32_t kOtherPasid = 23;
constexpr unsigned kRing = 12;
constexpr unsigned kOtherRing = 44;

constexpr uint64_t kKiB = 1ULL << 10;
constexpr uint64_t kMiB = 1ULL << 20;
constexpr uint64_t kGiB = 1ULL << 30;

// each case has a 16 GiB window of its own, with its range 4 GiB in
constexpr uint64_t kFirstWindow = 0x5a00'0000'0000ULL;
constexpr uint64_t kCaseSpan = 16 * kGiB;
constexpr uint64_t kRangeBase = 4 * kGiB;
constexpr uint64_t kRecordOffset = 12 * kGiB;

struct Scope {
  InvalidationKind kind = InvalidationKind::kRange;
  bool pasid_valid = true;
  uint32_t pasid = kPasid;
  uint64_t offset = 0;
  unsigned size_log2 = 12;
};

struct Page {
  bool other = false;
  uint64_t offset = 0;
};

struct Case {
  const char* name;
  Scope scope;
  std::vector<Page> pages;
  uint64_t record = kRecordOffset;
  bool same_drive = false;
};

// one 4 KiB page of one PASID, a destination or a record page
struct Target {
  uint32_t pasid = 0;
  uint64_t va = 0;
  bool record = false;
  bool inside = false;
  unsigned slots = 0;
};

bool covers(const Scope& scope, uint64_t base, uint32_t pasid, uint64_t va) {
  if (scope.kind == InvalidationKind::kGlobal) return true;
  if (scope.pasid_valid && pasid != scope.pasid) return false;
  if (scope.kind == InvalidationKind::kPasid || scope.size_log2 >= 63) return true;
  return va >> scope.size_log2 == (base + scope.offset) >> scope.size_log2;
}

std::string describe(const Target& target) {
  return std::string(target.record ? "record page " : "page ") + hex(target.va) + " of PASID " +
         std::to_string(target.pasid);
}

}  // namespace

// An invalidation with the sweep or the probes to itself clears exactly what it
// covers. Each case starts from an empty ATC, caches at most eight 4 KiB
// translations with one READ per page, then applies one invalidation. A second
// READ per page, from another drive in all but one case, must ask for every
// page inside the range and for none outside it, sibling halves of the range's
// aligned block, record pages and the other PASID's pages at addresses inside
// the range included.
VGD_TEST(inv_clear_exact) {
  Driver driver(env);
  env.reset();
  set_drive_latency(env, 100, 50);
  Agent& agent = env.agent();
  agent.options().latency = 40;
  agent.options().latency_jitter = 10;
  driver.bring_up();
  RingConfig ring;
  ring.pasid = kPasid;
  driver.setup_ring(kRing, ring);
  ring.pasid = kOtherPasid;
  driver.setup_ring(kOtherRing, ring);
  TranslationRequests& log = env.own<TranslationRequests>();

  const uint64_t r = kRangeBase;
  const std::vector<Case> cases = {
      {"64 KiB range, lower half of its 128 KiB block",
       {InvalidationKind::kRange, true, kPasid, r, 16},
       {{false, r - 4 * kKiB}, {false, r}, {false, r + 32 * kKiB}, {false, r + 60 * kKiB}, {false, r + 64 * kKiB},
        {false, r + 124 * kKiB}}},
      {"64 KiB range, upper half of its 128 KiB block",
       {InvalidationKind::kRange, true, kPasid, r + 64 * kKiB, 16},
       {{false, r}, {false, r + 60 * kKiB}, {false, r + 64 * kKiB}, {false, r + 124 * kKiB}, {false, r + 128 * kKiB},
        {true, r + 96 * kKiB}}},
      {"64 KiB range, second reads on the same drive",
       {InvalidationKind::kRange, true, kPasid, r, 16},
       {{false, r - 4 * kKiB}, {false, r}, {false, r + 60 * kKiB}, {false, r + 64 * kKiB}, {false, r + 124 * kKiB}},
       kRecordOffset,
       true},
      {"8 KiB range, upper half of its 16 KiB block",
       {InvalidationKind::kRange, true, kPasid, r + 8 * kKiB, 13},
       {{false, r}, {false, r + 4 * kKiB}, {false, r + 8 * kKiB}, {false, r + 12 * kKiB}, {false, r + 16 * kKiB},
        {false, r + 20 * kKiB}}},
      {"2 MiB range with its record page",
       {InvalidationKind::kRange, true, kPasid, r, 21},
       {{false, r - 4 * kKiB}, {false, r}, {false, r + 2 * kMiB - 4 * kKiB}, {false, r + 2 * kMiB},
        {false, r + 4 * kMiB - 4 * kKiB}},
       r + kMiB},
      {"1 GiB range, upper half of its 2 GiB block, with its record page",
       {InvalidationKind::kRange, true, kPasid, r + kGiB, 30},
       {{false, r}, {false, r + kGiB - 4 * kKiB}, {false, r + kGiB}, {false, r + 2 * kGiB - 4 * kKiB},
        {false, r + 2 * kGiB}},
       r + kGiB + 512 * kMiB},
      {"64 KiB range in every PASID",
       {InvalidationKind::kRange, false, 0, r + 64 * kKiB, 16},
       {{false, r + 60 * kKiB}, {false, r + 64 * kKiB}, {false, r + 124 * kKiB}, {true, r + 64 * kKiB},
        {true, r + 128 * kKiB}}},
      {"4 KiB range, probes",
       {InvalidationKind::kRange, true, kPasid, r + 8 * kKiB, 12},
       {{false, r + 4 * kKiB}, {false, r + 8 * kKiB}, {false, r + 12 * kKiB}, {true, r + 8 * kKiB}}},
      {"whole PASID",
       {InvalidationKind::kPasid, true, kPasid, 0, 63},
       {{false, r}, {false, r + 64 * kKiB}, {true, r}, {true, r + 64 * kKiB}}},
  };

  auto queue = [&](const Scope& scope, uint64_t base) {
    if (scope.kind == InvalidationKind::kPasid) return agent.invalidate_pasid(scope.pasid);
    return agent.invalidate_range(scope.pasid, base + scope.offset, scope.size_log2, scope.pasid_valid);
  };
  auto settle = [&](const std::string& what) {
    env.run_until([&] { return agent.invalidations_open() == 0 && agent.outstanding_translations() == 0; }, 5'000,
                  what);
  };

  uint16_t tag = 0;
  uint64_t slba = 0x4'0000;
  bool local = true;
  std::vector<std::string> wrong;
  unsigned inside_pages = 0;
  unsigned inside_requested = 0;
  unsigned outside_pages = 0;
  unsigned outside_requested = 0;
  for (size_t c = 0; c < cases.size(); ++c) {
    const Case& spec = cases[c];
    const uint64_t base = kFirstWindow + c * kCaseSpan;
    const std::string name = spec.name;

    // destination and record pages
    std::vector<Target> targets;
    for (const Page& page : spec.pages)
      targets.push_back({page.other ? kOtherPasid : kPasid, base + page.offset, false, false, 0});
    for (const uint32_t pasid : {kPasid, kOtherPasid}) {
      const bool used = std::any_of(spec.pages.begin(), spec.pages.end(),
                                    [&](const Page& page) { return (page.other ? kOtherPasid : kPasid) == pasid; });
      if (used) targets.push_back({pasid, base + spec.record, true, false, 0});
    }
    for (Target& target : targets) {
      target.inside = covers(spec.scope, base, target.pasid, target.va);
      agent.map(target.pasid, target.va, agent.fresh_frame(4096, local), PageSize::k4K);
      local = !local;
    }
    env.check(targets.size() <= 8, name + ": " + std::to_string(targets.size()) + " translations, more than eight");
    env.check(std::any_of(targets.begin(), targets.end(), [](const Target& t) { return t.inside; }) &&
                  std::any_of(targets.begin(), targets.end(), [](const Target& t) { return !t.inside; }),
              name + ": the case needs pages inside and outside the range");
    auto record_of = [&](uint32_t pasid) {
      for (Target& target : targets)
        if (target.record && target.pasid == pasid) return target.va + 16 * target.slots++;
      env.fail(name + ": no record page for PASID " + std::to_string(pasid));
    };

    // one READ per destination page; the second lands 2 KiB further in, so
    // that no byte is written twice
    auto read_all = [&](bool second) {
      std::vector<unsigned> ids;
      bool rings[2] = {false, false};
      unsigned index = 0;
      for (const Target& target : targets) {
        if (target.record) continue;
        const bool other = target.pasid == kOtherPasid;
        // the second READ goes to the next drive unless the case says
        // otherwise; that drive's micro-TLB does not hold the page, so its
        // writes look up the ATC
        const unsigned drive = (second && !spec.same_drive ? index + 1 : index) % 8;
        const uint64_t dst = target.va + (second ? 2 * kKiB : 0);
        const uint64_t cpl = record_of(target.pasid);
        ids.push_back(
            driver.post(other ? kOtherRing : kRing, read_descriptor(drive, 1, slba, 0, dst, cpl, tag++, target.pasid)));
        slba += 8;
        rings[other] = true;
        ++index;
      }
      if (rings[0]) driver.doorbell(kRing);
      if (rings[1]) driver.doorbell(kOtherRing);
      driver.wait(ids, 50'000);
      check_all(env, driver, ids);
    };

    // empty ATC
    env.check(agent.invalidate_all(), name + ": global invalidation not queued");
    settle(name + ": global invalidation to complete");
    const uint64_t emptied = env.cycle();

    read_all(false);
    settle(name + ": first translations to complete");
    for (const Target& target : targets)
      env.check(log.count(target.pasid, target.va, 4096, emptied) > 0,
                name + ": " + describe(target) + " was not requested after the global invalidation");

    // the invalidation alone
    env.check(queue(spec.scope, base), name + ": invalidation not queued");
    settle(name + ": the invalidation to complete");
    const InvalidationRecord& done = agent.invalidations_done().back();
    env.check(done.accepted && done.accepted_at >= emptied && done.kind == spec.scope.kind &&
                  done.size_log2 == spec.scope.size_log2,
              name + ": the last invalidation completed is not the case's own");
    const uint64_t accepted = done.accepted_at;

    read_all(true);
    settle(name + ": second translations to complete");

    // requests since the acceptance
    std::string inside = "inside";
    std::string outside = "outside";
    for (const Target& target : targets) {
      const unsigned requests = log.count(target.pasid, target.va, 4096, accepted);
      std::string& list = target.inside ? inside : outside;
      list += " " + std::to_string(target.pasid) + ":" + hex(target.va - base) + (target.record ? "r" : "") + "=" +
              std::to_string(requests);
      if (target.inside) {
        ++inside_pages;
        if (requests > 0)
          ++inside_requested;
        else
          wrong.push_back(name + ": " + describe(target) + " inside the range made no translation request");
      } else {
        ++outside_pages;
        if (requests > 0) {
          ++outside_requested;
          wrong.push_back(name + ": " + describe(target) + " outside the range made " + std::to_string(requests) +
                          " translation requests");
        }
      }
    }
    env.note(name + ": requests per page (PASID:offset in the case window, r for a record page) " + inside + ", " +
             outside);
  }

  invalidation_figure(env, 2 * cases.size());
  std::printf("FIGURE inv_clear_exact: %u of %u pages inside the ranges requested again, %u of %u outside, "
              "over %zu cases\n",
              inside_requested, inside_pages, outside_requested, outside_pages, cases.size());
  std::fflush(stdout);
  for (const std::string& line : wrong) env.note(line);
  env.check(wrong.empty(), std::to_string(wrong.size()) + " pages cleared or kept against their range, the first: " +
                               (wrong.empty() ? std::string() : wrong.front()));
}

}  // namespace vgd
