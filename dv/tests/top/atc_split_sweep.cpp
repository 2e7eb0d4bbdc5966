#include <map>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 31;
constexpr uint32_t kOtherPasid = 37;
constexpr uint64_t kTwoMiB = 0x20'0000;
constexpr uint64_t kRegionBase = 0x7e80'0000'0000ULL;
constexpr unsigned kRings[] = {5, 12};
constexpr unsigned kDrives = 4;
constexpr unsigned kRounds = 5;

// translation requests for the hot pages, and the longest run of requests
// for one of them that each follow the previous one's completion
class HotRequests : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  std::vector<uint64_t> pages;
  uint64_t requests = 0;
  unsigned longest_run = 0;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (dut.ats_treq_valid && dut.ats_treq_ready && dut.ats_treq_pasid == kPasid) {
      const uint64_t page = static_cast<uint64_t>(dut.ats_treq_vpn) << 12;
      if (std::find(pages.begin(), pages.end(), page) != pages.end()) {
        ++requests;
        Run& run = runs_[page];
        run.length = run.answered ? run.length + 1 : 1;
        run.answered = false;
        longest_run = std::max(longest_run, run.length);
        open_[dut.ats_treq_id & 31u] = page;
      }
    }
    if (dut.ats_tcpl_valid && dut.ats_tcpl_ready) {
      auto found = open_.find(dut.ats_tcpl_id & 31u);
      if (found == open_.end()) return;
      runs_[found->second].answered = true;
      open_.erase(found);
    }
  }

 private:
  struct Run {
    unsigned length = 0;
    bool answered = false;
  };
  std::map<uint64_t, Run> runs_;
  std::map<unsigned, uint64_t> open_;
};

struct Region {
  uint64_t va = 0;
  uint64_t hot = 0;  // the 4 KiB page written over and over
};

class SplitSweep {
 public:
  explicit SplitSweep(Env& env)
      : env_(env), driver_(env), records_(driver_, kPasid, 3), hot_(env.own<HotRequests>()) {
    env_.reset();
    follow_invalidations(env_);
    driver_.bring_up();
    for (unsigned ring : kRings) {
      RingConfig config;
      config.pasid = kPasid;
      config.size_log2 = 7;
      config.credit = 64;
      driver_.setup_ring(ring, config);
    }
    // REPLAY_LIMIT at its largest, because staging timeouts are expected under this load
    env_.reg_write(kRegReplayLimit, 15);

    AgentOptions& agent = env_.agent().options();
    agent.invalidations_per_100k_cycles = 150;
    agent.remap_percent = 0;
    agent.global_percent = 5;
    agent.pasid_percent = 15;
    agent.any_pasid_percent = 25;
    local_frames_ = driver_.config().hbm_base + 0x4'0000'0000ULL;
  }

  void run() {
    for (unsigned round = 0; round < kRounds; ++round) play(round);
    driver_.wait(ids_, 1'500'000);
    env_.agent().options().invalidations_per_100k_cycles = 0;
    env_.run_until([&] { return env_.agent().invalidations_open() == 0; }, 50'000, "invalidations to complete");
    for (unsigned id : ids_) driver_.check_record(id);

    env_.note(std::to_string(splits_) + " 2 MiB pages split while held, " + std::to_string(queued_) +
              " invalidations queued by the test, " + std::to_string(hot_.requests) +
              " translation requests for the hot pages, longest run " + std::to_string(hot_.longest_run) +
              ", REPLAY_COUNT " +
              std::to_string(env_.reg_read(kRegReplayCount)));
    env_.check(splits_ == kRounds, "only " + std::to_string(splits_) + " of " + std::to_string(kRounds) +
                                       " pages were split while their commands held them");
    invalidation_figure(env_, queued_);
  }

 private:
  unsigned random(unsigned bound) { return random_below(env_, bound); }

  unsigned post(uint64_t va, unsigned blocks) {
    const unsigned drive = random(kDrives);
    const unsigned ring = kRings[random(2)];
    const uint16_t tag = static_cast<uint16_t>(ids_.size());
    const unsigned id =
        driver_.post(ring, read_descriptor(drive, 1 + random(4), 0x1'0000ULL * ids_.size(),
                                           static_cast<uint16_t>(blocks - 1), va, records_.completion(), tag, kPasid));
    ids_.push_back(id);
    return id;
  }

  // one 2 MiB page with a hot 4 KiB page, split while the commands hold it,
  // then swept by a run of invalidations that keep joining
  void play(unsigned round) {
    Region region;
    region.va = kRegionBase + 2 * kTwoMiB * round;
    const bool host = random(3) == 0;
    const uint64_t frame = host ? 0x0000'0050'0000'0000ULL + 2 * kTwoMiB * round : local_frames_ + 2 * kTwoMiB * round;
    driver_.map(kPasid, region.va, frame, kTwoMiB, PageSize::k2M);
    region.hot = region.va + 4096 * (random(2) ? 0 : random(16));
    hot_.pages.push_back(region.hot);

    // answers either quick or close to the staging limit, offered in bursts or one by one
    AgentOptions& agent = env_.agent().options();
    agent.latency = random(2) == 0 ? 4 + random(40) : 110 + random(90);
    agent.latency_jitter = random(40);
    agent.tcpl_valid_percent = 40 + random(61);
    agent.in_order = random(2) == 0;
    for (unsigned d = 0; d < kDrives; ++d) {
      env_.drive(d).config().latency = 900 + random(1'200);
      env_.drive(d).config().latency_jitter = 400;
    }

    // the hot page in slices of one, two or four blocks, each its own request
    std::vector<unsigned> round_ids;
    const unsigned slice = 1u << random(3);
    for (unsigned offset = 0; offset < 8; offset += slice) round_ids.push_back(post(region.hot + 512 * offset, slice));
    const std::vector<unsigned> hot_ids = round_ids;
    if (region.hot != region.va) round_ids.push_back(post(region.va, 8));
    // one command each, so that a first fetch means the whole request was cut
    uint64_t cursor = region.va + 0x1'0000;
    for (unsigned n = 0; n < 6; ++n) {
      const unsigned blocks = 1 + random(128);
      cursor += 512 * random(16);
      if ((cursor & 0x1'ffff) + 512ULL * blocks > 0x2'0000) cursor = (cursor | 0x1'ffff) + 1;
      round_ids.push_back(post(cursor, blocks));
      cursor += 512ULL * blocks;
    }
    for (unsigned id : round_ids)
      env_.check(env_.scoreboard().prediction(id).commands.size() == 1, "request " + std::to_string(id) +
                                                                             " cut into more than one command");
    for (unsigned ring : kRings) driver_.doorbell(ring);

    // pre-translated and placed, so every command holds its 2 MiB entry
    env_.run_until(
        [&] {
          for (unsigned id : round_ids)
            if (env_.scoreboard().first_fetch(id) == 0) return false;
          return true;
        },
        40'000, "round " + std::to_string(round) + " commands to be fetched");

    Agent& agent_model = env_.agent();
    env_.check(agent_model.split(kPasid, region.va, PageSize::k4K), "split refused");
    if (agent_model.invalidate_range(kPasid, region.va, 21)) {
      ++queued_;
      ++splits_;
    }
    if (random(2)) agent_model.hold_translation(kPasid, region.hot, 20 + random(40), 1 + random(3));

    // a run of sweep-class invalidations, with the odd probe and moved page,
    // until the hot page's requests have ended
    const uint64_t end = env_.cycle() + 8'000;
    const unsigned gap = 2 + random(40);
    auto hot_open = [&] {
      for (unsigned id : hot_ids)
        if (!env_.scoreboard().done(id)) return true;
      return false;
    };
    while (env_.cycle() < end && hot_open()) {
      env_.step(1 + random(2 * gap));
      queued_ += sweep_step(region, round) ? 1 : 0;
    }
    previous_ = region;
  }

  bool sweep_step(const Region& region, unsigned round) {
    Agent& agent = env_.agent();
    const unsigned pick = random(100);
    if (pick < 35) return agent.invalidate_range(kPasid, region.va, 21);
    if (pick < 45) return agent.invalidate_range(kPasid, region.hot, 16);
    if (pick < 57) return agent.invalidate_range(kPasid, region.va, 21, false);
    if (pick < 64 && round > 0) return agent.invalidate_range(kPasid, previous_.va, 21);
    if (pick < 72) return agent.invalidate_pasid(kPasid);
    if (pick < 77) return agent.invalidate_pasid(kOtherPasid);
    if (pick < 81) return agent.invalidate_all();
    if (pick < 86) return agent.invalidate_range(kPasid, region.hot, 12);
    // a page of the split range other than the hot one moves to a new frame
    const uint64_t page = region.va + 4096 * (16 + random(480));
    return agent.remap(kPasid, page, agent.fresh_frame(4096, random(2) == 0));
  }

  Env& env_;
  Driver driver_;
  Buffers records_;
  std::vector<unsigned> ids_;
  Region previous_;
  uint64_t local_frames_ = 0;
  uint64_t queued_ = 0;
  unsigned splits_ = 0;
  HotRequests& hot_;
};

}  // namespace

// 2 MiB pages split into 4 KiB pages while their commands hold them, swept
// again and again while the drives write one 4 KiB page of each in slices,
// with slow translations; records and data as the scoreboard predicts
VGD_TEST(atc_split_sweep_random) {
  SplitSweep bench(env);
  bench.run();
}

}  // namespace vgd
