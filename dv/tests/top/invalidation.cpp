#include <map>
#include <set>

#include "common.h"
#include "translation_resends.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;
constexpr uint32_t kOtherPasid = 23;

// moves every sixteenth destination page in the cycle its first inbound burst is accepted
class PageMover : public ClockedModel {
 public:
  PageMover(const uint64_t& cycle, Env& env) : ClockedModel(cycle), env_(env) {}
  bool active = false;
  unsigned moved = 0;
  std::vector<uint64_t> moved_pages;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (!active || !dut.s_axi_awvalid || !dut.s_axi_awready) return;
    const uint64_t va = env_.scoreboard().inbound_va(dut.s_axi_awaddr);
    if (va == 0 || !seen_.insert(va >> 12).second || seen_.size() % 16 != 0) return;
    Agent& agent = env_.agent();
    if (agent.invalidations_open() < 32 && agent.remap(kPasid, va & ~0xfffULL, agent.fresh_frame(4096, true))) {
      ++moved;
      moved_pages.push_back(va & ~0xfffULL);
    }
  }
  void reset() override { seen_.clear(); }

 private:
  Env& env_;
  std::set<uint64_t> seen_;
};

struct Bench {
  Driver driver;
  Buffers buffers;
  std::vector<unsigned> rings;

  Bench(Env& env, std::vector<unsigned> ring_list = {0, 9, 33}, unsigned credit = 32)
      : driver(env), buffers(driver, kPasid), rings(std::move(ring_list)) {
    env.reset();
    follow_invalidations(env);
    driver.bring_up();
    for (unsigned ring : rings) {
      RingConfig config;
      config.pasid = kPasid;
      config.size_log2 = 7;
      config.credit = credit;
      driver.setup_ring(ring, config);
    }
  }

  void doorbells() {
    for (unsigned ring : rings) driver.doorbell(ring);
  }
};

// requests end as the scoreboard predicts; data is checked there, at either
// frame of a moved page
void wait_all(Bench& bench, const std::vector<unsigned>& ids, uint64_t cycles) {
  bench.driver.wait(ids, cycles);
  for (unsigned id : ids) bench.driver.check_record(id);
}

void wait_invalidations(Env& env, uint64_t cycles) {
  env.run_until([&] { return env.agent().invalidations_open() == 0; }, cycles, "invalidations to complete");
}

bool is_data_write(const Vvgd_top& dut, uint64_t aperture) {
  if (!dut.s_axi_awvalid) return false;
  const uint64_t offset = dut.s_axi_awaddr - aperture;
  // control tags carry data in the lower half of their window
  return offset < (1ULL << 27) && ((offset >> 17) < kControlTagFirst || (offset & (kWindowBytes - 1)) < kWindowBytes / 2);
}

// a physical address a record may be written to, and the cycle it was mapped from
struct RecordFrame {
  uint64_t pa = 0;
  uint64_t since = 0;
};

// the agent moves completion pages too, so a record may sit at any frame its
// address had while the request was open, but must be written exactly once
void check_record_frames(Env& env, Driver& driver, unsigned id, const std::vector<RecordFrame>& frames) {
  const Prediction& p = env.scoreboard().prediction(id);
  if (!p.record) return;
  unsigned writes = 0;
  const RecordFrame* written = nullptr;
  for (const RecordFrame& frame : frames) {
    MemModel& memory = driver.local(frame.pa) ? env.hbm() : env.host();
    const unsigned count = memory.store().write_count(frame.pa);
    if (count == 0) continue;
    writes += count;
    written = &frame;
  }
  const std::string what = "record of request " + std::to_string(id);
  env.check(writes == 1, what + " written " + std::to_string(writes) + " times over the " +
                             std::to_string(frames.size()) + " frames of its page");

  MemModel& memory = driver.local(written->pa) ? env.hbm() : env.host();
  env.check(memory.store().ack_cycle(written->pa) >= written->since,
            what + " acknowledged in cycle " + std::to_string(memory.store().ack_cycle(written->pa)) +
                " at a frame mapped only from cycle " + std::to_string(written->since));
  uint8_t bytes[16];
  memory.store().read_block(written->pa, bytes, 16);
  const Record seen = Record::parse(bytes);
  env.check(seen == p.expected, what + ": seen " + seen.text() + ", want " + p.expected.text());
}

// random read traffic in two PASIDs with the agent invalidating at random
void random_invalidation_traffic(Env& env, unsigned requests, unsigned rate, uint64_t minimum) {
  Bench bench(env, {0, 9});
  ResendMonitor& resends = env.own<ResendMonitor>();

  // record frames from each post on
  std::map<unsigned, std::vector<RecordFrame>> record_frames;
  auto record_pasid = [&env](unsigned id) {
    return env.ref().setup().rings[env.scoreboard().prediction(id).ring].pasid;
  };
  env.agent().set_remap_observer([&](uint32_t pasid, uint64_t va, uint64_t old_pa, uint64_t bytes) {
    env.scoreboard().remapped(pasid, va, old_pa, bytes);
    for (auto& [id, frames] : record_frames) {
      const uint64_t cpl = env.scoreboard().prediction(id).descriptor.cpl_va;
      if (env.scoreboard().done(id) || record_pasid(id) != pasid || cpl - va >= bytes) continue;
      frames.push_back(RecordFrame{env.agent().translate(pasid, cpl).physical(cpl), env.cycle()});
    }
  });

  RingConfig other_ring;
  other_ring.pasid = kOtherPasid;
  other_ring.size_log2 = 7;
  other_ring.credit = 32;
  bench.driver.setup_ring(33, other_ring);
  Buffers other(bench.driver, kOtherPasid, 1);
  set_drive_latency(env, 300, 1500);
  AgentOptions& agent = env.agent().options();
  agent.latency = 30;
  agent.latency_jitter = 60;
  agent.invalidations_per_100k_cycles = rate;
  agent.global_percent = 3;
  agent.pasid_percent = 10;
  agent.any_pasid_percent = 15;
  agent.remap_percent = 45;

  TrafficShape shape;
  shape.rings = bench.rings;
  shape.max_blocks = 160;
  TrafficShape other_shape = shape;
  other_shape.rings = {33};
  std::vector<unsigned> ids;
  while (ids.size() < requests) {
    const bool second = random_below(env, 3) == 0;
    auto more = post_random(env, bench.driver, second ? other : bench.buffers,
                            std::min<unsigned>(requests - ids.size(), 12), second ? other_shape : shape);
    for (unsigned id : more) {
      const Prediction& p = env.scoreboard().prediction(id);
      if (p.record) record_frames[id].push_back(RecordFrame{p.record_pa, env.cycle()});
    }
    ids.insert(ids.end(), more.begin(), more.end());
    bench.doorbells();
    bench.driver.doorbell(33);
    env.run_until([&] { return env.scoreboard().open_requests() < 40; }, 400'000, "open requests below 40");
  }
  bench.driver.wait(ids, 2'000'000);
  agent.invalidations_per_100k_cycles = 0;
  wait_invalidations(env, 50'000);
  follow_invalidations(env);

  unsigned moved_records = 0;
  for (unsigned id : ids) {
    check_record_frames(env, bench.driver, id, record_frames[id]);
    if (record_frames[id].size() > 1) ++moved_records;
  }
  env.note(std::to_string(moved_records) + " of " + std::to_string(ids.size()) +
           " records had their page moved while the request was open");
  invalidation_figure(env, minimum);
  env.note("REPLAY_COUNT " + std::to_string(env.reg_read(kRegReplayCount)) + ", " +
           std::to_string(env.scoreboard().replays_seen()) + " commands issued again, " +
           std::to_string(env.agent().stats().requests) + " translation requests");
  env.check(env.agent().poisoned_frames() > 0, "no moved page was retired, so the poison check never armed");

  // every page stays mapped and no error is injected, so each replay mark is a staging timeout
  constexpr uint64_t kStagingLimit = 256;
  const AgentStats& stats = env.agent().stats();
  env.check(stats.not_present == 0 && stats.errors == 0, "a translation came back not present or failed");
  const uint32_t timeouts = env.reg_read(kRegReplayCount);
  const uint64_t replays = env.scoreboard().replays_seen();
  const ResendFigures figures = resend_figures(resends, env.agent().invalidations_done(), kStagingLimit);
  std::printf("FIGURE staging: %u staging timeouts, %llu commands replayed, %llu of %llu translation requests sent "
              "again, %llu chains of requests over 256 cycles, longest %llu cycles\n",
              timeouts, static_cast<unsigned long long>(replays), static_cast<unsigned long long>(figures.resends),
              static_cast<unsigned long long>(figures.requests), static_cast<unsigned long long>(figures.long_chains),
              static_cast<unsigned long long>(figures.longest_chain));
  env.check(replays <= timeouts, std::to_string(replays) + " commands replayed after " + std::to_string(timeouts) +
                                     " staging timeouts");

  // the agent answers within 90 cycles, so a chain past the staging limit holds
  // at least three requests, and every two beyond the first two need a covering
  // invalidation
  env.check(figures.unexplained == 0, std::to_string(figures.unexplained) +
                                          " chains of re-sent translation requests outran the staging limit with too "
                                          "few invalidations to cover them, the first: " + figures.first_unexplained);

  // Staging timeouts are counted, not failed. Only a lone miss has an answer
  // bound, and a write that misses behind other misses can wait for its page's
  // request or across two runs of requests, so a timeout is possible with
  // every run inside the staging limit.
  env.note("at most " + std::to_string(resends.max_outstanding) + " translation requests outstanding");
  if (figures.longest_chain < kStagingLimit && timeouts > 0)
    env.note(std::to_string(timeouts) + " staging timeouts with every translation chain inside the staging limit");
}

}  // namespace

// the latency target under random traffic with ranges, whole-PASID, global and moved pages
VGD_TEST(inv_latency_random) { random_invalidation_traffic(env, 90, 400, 40); }

// pages of commands in flight are moved; no write reaches an old frame after its completion
VGD_TEST(inv_remap_in_flight) {
  Bench bench(env, {4});
  set_drive_latency(env, 800, 800);
  env.agent().options().latency = 40;
  std::vector<unsigned> ids;
  std::vector<uint64_t> destinations;
  for (unsigned i = 0; i < 24; ++i) {
    const PageSize size = static_cast<PageSize>(i % 3);
    const bool host = i % 4 == 3;
    const uint64_t dst = bench.buffers.destination(32 * 1024, size, host, 512 * (i % 8));
    destinations.push_back(dst);
    ids.push_back(bench.driver.post(4, read_descriptor(i % 8, 1, 0x1000 * i, 63, dst, bench.buffers.completion(),
                                                       static_cast<uint16_t>(i), kPasid)));
  }
  bench.driver.doorbell(4);

  // every destination page moves once, while its commands are in flight
  unsigned moved = 0;
  while (moved < destinations.size()) {
    env.step(100 + random_below(env, 200));
    const uint64_t va = destinations[moved] + 4096 * random_below(env, 8);
    const Translation t = env.agent().translate(kPasid, va);
    if (env.agent().remap(kPasid, t.page_va, env.agent().fresh_frame(page_bytes(t.size), random_below(env, 2))))
      ++moved;
  }
  wait_all(bench, ids, 1'000'000);
  wait_invalidations(env, 50'000);
  invalidation_figure(env, destinations.size());
  env.check(env.agent().stats().poison_checks > 0, "no write was checked against the retired frames");
}

// 32 invalidations at once, 31 single pages and one sweep, then 32 single pages
// (96 probes), of cached pages while other pages take traffic
VGD_TEST(inv_32_in_flight) {
  Bench bench(env, {2});
  set_drive_latency(env, 200, 400);
  env.agent().options().latency = 30;

  // the first requests leave their pages cached
  std::vector<unsigned> warm;
  std::vector<uint64_t> pages;
  for (unsigned i = 0; i < 16; ++i) {
    const uint64_t dst = bench.buffers.destination(16 * 1024, PageSize::k4K, i % 2);
    for (unsigned p = 0; p < 4; ++p) pages.push_back(dst + 4096 * p);
    warm.push_back(bench.driver.post(2, read_descriptor(i % 8, 1, 0x100 * i, 31, dst, bench.buffers.completion(),
                                                        static_cast<uint16_t>(i), kPasid)));
  }
  bench.driver.doorbell(2);
  bench.driver.wait(warm, 200'000);

  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 16; ++i) {
    const uint64_t dst = bench.buffers.destination(32 * 1024, PageSize::k4K, i % 2);
    ids.push_back(bench.driver.post(2, read_descriptor(i % 8, 1, 0x4000 + 0x100 * i, 63, dst,
                                                       bench.buffers.completion(), static_cast<uint16_t>(16 + i), kPasid)));
  }
  bench.driver.doorbell(2);
  env.run_until([&] { return env.hbm().write_bursts + env.host().write_bursts > 200; }, 100'000, "traffic");

  // completions are held for the 40 cycles it takes to offer all 32, so that
  // every itag is outstanding at once; the latencies include the hold
  AgentOptions& agent = env.agent().options();
  agent.invcpl_ready_percent = 0;
  for (unsigned i = 0; i < 31; ++i) env.check(env.agent().invalidate_range(kPasid, pages[i], 12), "queue full");
  env.check(env.agent().invalidate_range(kPasid, pages[40], 16), "queue full");
  env.step(40);
  agent.invcpl_ready_percent = 100;
  wait_invalidations(env, 20'000);
  agent.invcpl_ready_percent = 0;
  for (unsigned i = 0; i < 32; ++i) {
    const uint64_t page = pages[(i * 7) % pages.size()];
    const Translation t = env.agent().translate(kPasid, page);
    bool queued = i % 2 ? env.agent().remap(kPasid, page, env.agent().fresh_frame(4096, true))
                        : env.agent().invalidate_range(kPasid, t.page_va, 12);
    env.check(queued, "queue full");
  }
  env.step(40);
  agent.invcpl_ready_percent = 100;
  wait_invalidations(env, 20'000);
  env.check(env.agent().stats().max_invalidations_outstanding == 32, "never 32 invalidations outstanding");
  env.check(!std::all_of(ids.begin(), ids.end(), [&](unsigned id) { return env.scoreboard().done(id); }),
            "the traffic ended before the invalidations");
  wait_all(bench, ids, 400'000);
  for (unsigned id : warm) bench.driver.check_record(id);
  invalidation_figure(env, 64);
}

// a targeted invalidation of a burst's page 0 to 20 cycles after the burst's AW
VGD_TEST(inv_hit_pipeline_sweep) {
  Bench bench(env, {6});
  set_drive_latency(env, 150, 0);
  for (unsigned d = 0; d < 8; ++d) {
    env.drive(d).config().random_split = false;
    env.drive(d).config().reorder = false;
  }
  env.agent().options().latency = 20;
  const uint64_t aperture = bench.driver.config().aperture;
  for (unsigned offset = 0; offset <= 20; ++offset) {
    const uint64_t dst = bench.buffers.destination(4096, PageSize::k4K, offset % 3 == 2);
    unsigned id = bench.driver.submit(
        6, read_descriptor(offset % 8, 1, 0x10 * offset, 7, dst, bench.buffers.completion(), offset, kPasid));
    Agent& agent = env.agent();
    agent.arm([aperture](const Vvgd_top& dut) { return is_data_write(dut, aperture); }, offset,
              [&agent, dst] { agent.remap(kPasid, dst, agent.fresh_frame(4096, (dst & 0x1000) != 0)); });
    bench.driver.wait({id}, 100'000);
    env.check(!agent.armed(), "offset " + std::to_string(offset) + ": the invalidation never fired");
    wait_invalidations(env, 5'000);
    bench.driver.check_record(id);
  }
  invalidation_figure(env, 21);
}

// the completion-record page moves while the request's commands are in flight
VGD_TEST(inv_record_page) {
  Bench bench(env, {3});
  set_drive_latency(env, 2500, 2000);
  std::vector<unsigned> ids;
  std::vector<uint64_t> records;
  for (unsigned i = 0; i < 4; ++i) {
    const uint64_t dst = bench.buffers.destination(64 * 1024, PageSize::k4K, false);
    const uint64_t cpl = bench.buffers.destination(4096, PageSize::k4K, i % 2) + 16 * i;
    records.push_back(cpl);
    ids.push_back(bench.driver.post(3, read_descriptor(i, 1, 0x2000 * i, 127, dst, cpl, 40 + i, kPasid, true)));
  }
  bench.driver.doorbell(3);
  env.run_until([&] { return env.link().payload_bytes > 0; }, 100'000, "first data");

  std::vector<uint64_t> old_frames;
  for (uint64_t cpl : records) {
    old_frames.push_back(env.agent().translate(kPasid, cpl).physical(cpl));
    env.check(env.agent().remap(kPasid, cpl, env.agent().fresh_frame(4096, (cpl & 0x10) != 0)), "queue full");
  }
  wait_invalidations(env, 20'000);
  for (unsigned id : ids) env.check(!env.scoreboard().done(id), "request ended before its record page moved");
  wait_all(bench, ids, 400'000);
  for (size_t i = 0; i < records.size(); ++i) {
    const uint64_t fresh = env.agent().translate(kPasid, records[i]).physical(records[i]);
    MemModel& now = bench.driver.local(fresh) ? env.hbm() : env.host();
    MemModel& before = bench.driver.local(old_frames[i]) ? env.hbm() : env.host();
    env.check(now.store().write_count(fresh) == 1, "record " + std::to_string(i) + " is not at its new address");
    env.check(before.store().write_count(old_frames[i]) == 0, "record " + std::to_string(i) + " went to the old frame");
  }
  invalidation_figure(env, records.size());
}

// a refill answered in the cycles around a probe and a sweep of its page
VGD_TEST(inv_refill_race) {
  Bench bench(env, {7});
  set_drive_latency(env, 1500, 0);
  constexpr unsigned kLatency = 120;
  env.agent().options().latency = kLatency;
  env.agent().options().latency_jitter = 0;
  std::vector<unsigned> ids;
  for (unsigned offset = 0; offset < 12; ++offset) {
    bench.buffers.align(1 << 16);
    const uint64_t dst = bench.buffers.destination(4096, PageSize::k4K, false);
    const uint64_t vpn = dst >> 12;
    unsigned id = bench.driver.submit(
        7, read_descriptor(offset % 8, 1, 0x40 * offset, 7, dst, bench.buffers.completion(), offset, kPasid));
    ids.push_back(id);
    Agent& agent = env.agent();
    // the completion is offered kLatency cycles after the request; the probe and
    // the sweep land from 6 cycles before it to 5 after
    agent.arm([vpn](const Vvgd_top& dut) { return dut.ats_treq_valid && dut.ats_treq_vpn == vpn; },
              kLatency - 6 + offset, [&agent, dst] {
                agent.remap(kPasid, dst, agent.fresh_frame(4096, true));
                agent.invalidate_range(kPasid, dst & ~0xffffULL, 16);
              });
    bench.driver.wait({id}, 100'000);
    env.check(!agent.armed(), "offset " + std::to_string(offset) + ": the invalidations never fired");
    wait_invalidations(env, 5'000);
    bench.driver.check_record(id);
  }
  invalidation_figure(env, 24);
}

// back-to-back small invalidations while data writes wait 3,000 cycles for their B.
// Each may wait for the writes translated before its clear, whatever their page.
VGD_TEST(inv_long_b_latency) {
  Bench bench(env, {1});
  set_drive_latency(env, 200, 200);
  MemConfig& mem = env.hbm().config();
  mem.write_latency = 3000;
  mem.latency_jitter = 0;
  mem.max_writes = 256;
  std::vector<unsigned> ids;
  std::vector<uint64_t> idle_pages;
  for (unsigned i = 0; i < 12; ++i) {
    const uint64_t dst = bench.buffers.destination(16 * 1024, PageSize::k4K, false);
    ids.push_back(bench.driver.post(1, read_descriptor(i % 8, 1, 0x300 * i, 31, dst, bench.buffers.completion(true),
                                                       static_cast<uint16_t>(i), kPasid)));
    idle_pages.push_back(bench.buffers.destination(4096, PageSize::k4K, false));
  }
  bench.driver.doorbell(1);
  env.run_until([&] { return env.hbm().write_bursts > 20; }, 100'000, "data writes in flight");
  for (unsigned round = 0; round < 3; ++round) {
    for (unsigned i = 0; i < 6; ++i) {
      const uint64_t page = idle_pages[(round * 6 + i) % idle_pages.size()];
      env.check(env.agent().remap(kPasid, page, env.agent().fresh_frame(4096, true)), "queue full");
      env.step(40 + random_below(env, 40));
    }
    env.step(1000);
  }
  wait_invalidations(env, 50'000);
  wait_all(bench, ids, 400'000);
  invalidation_figure(env, 18);
}

// the drive writes 1,100 cycles after it fetches the command. The page is
// invalidated at the fetch, so its entry is cleared before the data comes, and
// every translation of the page is held until hold cycles after the data starts.
uint64_t stage_first_data(Env& env, Bench& bench, unsigned ring, unsigned drive, uint64_t dst, unsigned hold) {
  constexpr unsigned kDriveLatency = 1100;
  set_drive_latency(env, kDriveLatency, 0);
  for (unsigned d = 0; d < 8; ++d) env.drive(d).config().random_split = false;
  env.agent().options().latency = 20;
  env.agent().options().latency_jitter = 0;
  bench.driver.doorbell(ring);
  env.run_until([&] { return env.drive(drive).commands_fetched > 0; }, 100'000, "command fetched");
  env.agent().hold_translation(kPasid, dst, 0, 4, env.cycle() + kDriveLatency + hold);
  env.check(env.agent().invalidate_range(kPasid, dst, 12), "queue full");
  return env.cycle();
}

// one page's translation held past the staging limit after an invalidation
VGD_TEST(inv_staging_timeout) {
  Bench bench(env, {5});
  const uint64_t dst = bench.buffers.destination(8192, PageSize::k4K, false);
  unsigned id = bench.driver.post(5, read_descriptor(2, 1, 0x900, 15, dst, bench.buffers.completion(), 1, kPasid));
  stage_first_data(env, bench, 5, 2, dst, 600);
  wait_invalidations(env, 5'000);
  bench.driver.wait({id}, 200'000);
  bench.driver.check_record(id);
  bench.driver.check_data(id, false);
  env.check(env.reg_read(kRegReplayCount) >= 1, "REPLAY_COUNT did not count the discarded write");
  env.check(env.reg_read(kRegEventStatus) & kEventReplay, "EVENT_STATUS[3] not set");
  env.check(env.scoreboard().replays_seen() >= 1, "the command was not issued again");
}

// a completion entry arrives while its command's data still waits in staging
VGD_TEST(inv_cqe_while_staged) {
  Bench bench(env, {5});
  const uint64_t dst = bench.buffers.destination(4096, PageSize::k4K, false);
  const uint64_t frame = env.agent().translate(kPasid, dst).page_pa;
  unsigned id = bench.driver.post(5, read_descriptor(3, 1, 0xa00, 7, dst, bench.buffers.completion(), 2, kPasid));
  uint64_t cqe_cycle = 0;
  uint64_t last_data = 0;
  env.drive(3).on_cqe = [&, previous = env.drive(3).on_cqe](const Cqe& cqe) {
    previous(cqe);
    cqe_cycle = env.cycle();
  };
  env.hbm().on_write_ack = [&, previous = env.hbm().on_write_ack](const MemWrite& write) {
    previous(write);
    if (write.address >> 12 == frame >> 12) last_data = env.cycle();
  };
  stage_first_data(env, bench, 5, 3, dst, 150);
  bench.driver.wait({id}, 100'000);
  bench.driver.check_data(id);
  bench.driver.check_record(id);
  env.check(env.reg_read(kRegReplayCount) == 0, "data waiting under the staging limit was discarded");
  env.check(cqe_cycle != 0 && last_data > cqe_cycle,
            "the data did not wait in staging past the completion entry (entry in cycle " + std::to_string(cqe_cycle) +
                ", last data B in cycle " + std::to_string(last_data) + ")");
}

// invalidation and translation ports keep moving while m_mem refuses writes and s_axi stalls.
// The invalidations may wait for writes held at m_mem, but not once none is left.
VGD_TEST(inv_progress_stalled) {
  Bench bench(env, {8});
  set_drive_latency(env, 100, 100);
  constexpr unsigned kStall = 6000;
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 16; ++i) {
    const uint64_t dst = bench.buffers.destination(32 * 1024, PageSize::k4K, false);
    ids.push_back(bench.driver.post(8, read_descriptor(i % 8, 1, 0x500 * i, 63, dst, bench.buffers.completion(true),
                                                       static_cast<uint16_t>(i), kPasid)));
  }
  std::vector<uint64_t> idle;
  for (unsigned i = 0; i < 32; ++i) idle.push_back(bench.buffers.destination(4096, PageSize::k4K, i % 2));
  bench.driver.doorbell(8);
  env.run_until([&] { return env.hbm().write_bursts > 4; }, 100'000, "first data");

  env.hbm().config().aw_stall = 1.0;
  env.step(1500);
  const uint64_t blocked_before = env.link().w_blocked_cycles + env.link().aw_blocked_cycles;
  const uint64_t translations_before = env.agent().stats().completions;
  for (uint64_t page : idle) env.check(env.agent().remap(kPasid, page, env.agent().fresh_frame(4096, true)), "full");
  // requests to host memory need translations while the inbound port is stalled
  std::vector<unsigned> late;
  for (unsigned i = 0; i < 4; ++i) {
    const uint64_t dst = bench.buffers.destination(16 * 1024, PageSize::k4K, true);
    late.push_back(bench.driver.post(8, read_descriptor(i, 2, 0x9000 + 0x100 * i, 31, dst,
                                                        bench.buffers.completion(true), 100 + i, kPasid)));
  }
  bench.driver.doorbell(8);
  env.step(kStall);
  const uint64_t blocked = env.link().w_blocked_cycles + env.link().aw_blocked_cycles - blocked_before;
  env.check(blocked > kStall / 2, "s_axi was blocked on only " + std::to_string(blocked) + " cycles of the stall");
  env.check(env.agent().stats().completions > translations_before, "no translation completed during the stall");

  // writes held at m_mem may hold the invalidations until it resumes
  ids.insert(ids.end(), late.begin(), late.end());
  env.hbm().config().aw_stall = 0.0;
  wait_invalidations(env, 20'000);
  wait_all(bench, ids, 400'000);

  // with no write left, m_mem refusing writes must not delay them
  env.hbm().config().aw_stall = 1.0;
  env.step(200);
  env.check(env.hbm().idle() && env.host().idle(), "a write is still in flight on the masters");
  for (uint64_t page : idle) env.check(env.agent().remap(kPasid, page, env.agent().fresh_frame(4096, true)), "full");
  env.run_until([&] { return env.agent().invalidations_open() == 0; }, 3'000,
                "invalidations with m_mem refusing writes and no write in flight");
  env.hbm().config().aw_stall = 0.0;
  invalidation_figure(env, 64);
}

// reset with invalidations outstanding, then one offered in the first cycle after reset
VGD_TEST(inv_reset_outstanding) {
  Bench bench(env, {1, 20});
  set_drive_latency(env, 200, 600);
  env.agent().options().invalidations_per_100k_cycles = 2000;
  TrafficShape shape;
  shape.rings = bench.rings;
  shape.max_blocks = 128;
  auto abandoned = post_random(env, bench.driver, bench.buffers, 40, shape);
  bench.doorbells();
  env.run_until([&] { return env.agent().invalidations_open() > 0 && env.cycle() > 3000; }, 100'000,
                "traffic with invalidations outstanding");
  env.agent().options().invalidations_per_100k_cycles = 0;
  env.note("reset with " + std::to_string(env.agent().invalidations_open()) + " invalidations open");

  env.assert_reset();
  env.step(16 + random_below(env, 8));
  env.release_reset();
  env.check(env.agent().invalidate_pasid(kPasid), "queue full");
  const uint64_t released = env.cycle();
  const size_t done_before = env.agent().invalidations_done().size();
  env.run_until([&] { return env.agent().invalidations_done().size() > done_before; }, 2'000,
                "invalidation after reset");
  const InvalidationRecord& first = env.agent().invalidations_done().back();
  env.check(first.accepted_at <= released + 1, "invalidation offered in the first cycle after reset accepted in cycle " +
                                                   std::to_string(first.accepted_at) + ", reset ended in cycle " +
                                                   std::to_string(released));

  std::vector<uint64_t> old_pages;
  for (unsigned i = 0; i < 16 && i < abandoned.size(); ++i)
    old_pages.push_back(env.scoreboard().prediction(abandoned[i]).descriptor.dst_va);
  env.restart_scoreboard();
  follow_invalidations(env);
  Driver again(env);
  again.bring_up();
  for (unsigned ring : {1u, 20u}) {
    RingConfig config;
    config.pasid = kPasid;
    config.size_log2 = 7;
    again.setup_ring(ring, config);
  }
  // the second phase moves pages of the abandoned requests while new traffic runs
  Buffers second(again, kPasid, 1);
  auto ids = post_random(env, again, second, 40, shape);
  for (unsigned ring : {1u, 20u}) again.doorbell(ring);
  for (uint64_t va : old_pages) {
    env.step(300);
    const Translation t = env.agent().translate(kPasid, va);
    env.check(env.agent().remap(kPasid, t.page_va, env.agent().fresh_frame(page_bytes(t.size), true)), "queue full");
  }
  again.wait(ids, 1'000'000);
  for (unsigned id : ids) again.check_record(id);
  wait_invalidations(env, 20'000);
  invalidation_figure(env, 2);
}

// throughput_cold with one page in sixteen invalidated while its command is in flight
VGD_TEST(throughput_invalidate) {
  Bench bench(env, {0, 1, 2, 3, 4, 5, 6, 7}, 512);
  constexpr double kClockHz = 333e6;
  constexpr unsigned kWindow = 30'000;
  constexpr unsigned kLatency = 33'300;
  for (unsigned d = 0; d < 8; ++d) {
    DriveConfig& drive = env.drive(d).config();
    drive.random_split = false;
    drive.reorder = false;
    drive.fetch_batch = 8;
  }
  env.agent().options().latency = 267;
  env.agent().options().latency_jitter = 0;
  set_drive_latency(env, kLatency, 0);
  env.link().bytes_per_cycle = 84.5;

  // translations take 267 cycles, past the 256-cycle staging limit, and the
  // first burst to a moved page is discarded and its command replayed. Seed 51
  // moves 13 pages of one request, so REPLAY_LIMIT is set to its largest value.
  constexpr unsigned kReplayLimit = 15;
  env.reg_write(kRegReplayLimit, kReplayLimit);
  env.check((env.reg_read(kRegReplayLimit) & 0xf) == kReplayLimit, "REPLAY_LIMIT does not read back 15");

  std::vector<uint64_t> buffers;
  for (unsigned b = 0; b < 48; ++b) buffers.push_back(bench.buffers.destination(128 * 1024, PageSize::k4K, false));
  std::vector<unsigned> ids;
  for (unsigned b = 0; b < buffers.size(); ++b)
    ids.push_back(bench.driver.post(b % 8, read_descriptor(b % 8, 1, 0x100000 * b, 255, buffers[b],
                                                           bench.buffers.completion(), static_cast<uint16_t>(b), kPasid)));
  bench.doorbells();
  Link& link = env.link();
  env.run_until([&] { return link.payload_bytes > 0; }, kLatency + 20'000, "first data");
  env.step(4'000);

  // every sixteenth page to start arriving in the window moves at its first burst
  PageMover& mover = env.own<PageMover>(env);
  const uint64_t bytes0 = link.payload_bytes;
  mover.active = true;
  env.step(kWindow);
  mover.active = false;
  const double gbps = static_cast<double>(link.payload_bytes - bytes0) / kWindow * kClockHz / 1e9;

  // printed at the end of the window and again at the end of the test, so that a
  // later failure still leaves the measured rate on the result line
  auto figure = [&](const char* when) {
    std::printf("FIGURE throughput_invalidate: %.2f GB/s, %u replays (commands marked for replay %s; %llu issued "
                "again; %u pages moved in a %u-cycle window; REPLAY_LIMIT %u)\n",
                gbps, env.reg_read(kRegReplayCount), when,
                static_cast<unsigned long long>(env.scoreboard().replays_seen()), mover.moved, kWindow, kReplayLimit);
    std::fflush(stdout);
  };
  figure("by the end of the window");
  wait_all(bench, ids, 600'000);
  wait_invalidations(env, 50'000);
  figure("in the whole run");

  // moved pages per request, for the choice of REPLAY_LIMIT
  unsigned most = 0;
  unsigned most_request = 0;
  for (unsigned b = 0; b < buffers.size(); ++b) {
    const auto count = std::count_if(mover.moved_pages.begin(), mover.moved_pages.end(),
                                     [&](uint64_t page) { return page - buffers[b] < 128 * 1024; });
    if (static_cast<unsigned>(count) > most) {
      most = static_cast<unsigned>(count);
      most_request = b;
    }
  }
  env.note("at most " + std::to_string(most) + " pages moved in one request (request " +
           std::to_string(most_request) + ")");
  env.check(mover.moved >= 20, "only " + std::to_string(mover.moved) + " pages moved in the window");
  env.check(env.agent().stats().invalidations == mover.moved, "not every moved page's invalidation completed");
}

}  // namespace vgd
