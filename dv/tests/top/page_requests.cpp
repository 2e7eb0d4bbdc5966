#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;
constexpr unsigned kRing = 12;

struct Bench {
  Driver driver;
  Buffers buffers;

  explicit Bench(Env& env, unsigned credit = 32) : driver(env), buffers(driver, kPasid) {
    env.reset();
    follow_invalidations(env);
    set_drive_latency(env, 200, 200);
    env.agent().options().latency = 30;
    env.agent().options().latency_jitter = 20;
    env.agent().options().prgrsp_latency = 600;
    driver.bring_up();
    RingConfig config;
    config.pasid = kPasid;
    config.credit = credit;
    driver.setup_ring(kRing, config);
  }

  Descriptor request(unsigned drive, uint64_t slba, unsigned pages, uint16_t tag, bool host = false) {
    const uint64_t dst = buffers.destination(4096ULL * pages, PageSize::k4K, host);
    return read_descriptor(drive, 1, slba, static_cast<uint16_t>(pages * 8 - 1), dst, buffers.completion(), tag,
                           kPasid, true);
  }
};

// the page holding va is taken away, and the agent answers its page request with code
void absent(Env& env, uint64_t va, unsigned code, bool respond = true, bool local = true) {
  env.agent().unmap(kPasid, va);
  FaultPlan plan;
  plan.code = code;
  plan.respond = respond;
  plan.pa = env.agent().fresh_frame(4096, local);
  env.agent().pages().plan_fault(kPasid, va, plan);
}

void finish_all(Bench& bench, const std::vector<unsigned>& ids, uint64_t cycles) {
  bench.driver.wait(ids, cycles);
  for (unsigned id : ids) {
    bench.driver.check_record(id);
    bench.driver.check_data(id);
  }
}

// one request with page 3 of 8 absent, answered with code after latency cycles
void one_fault(Env& env, unsigned code, unsigned latency, Status want) {
  Bench bench(env);
  env.agent().options().prgrsp_latency = latency;
  Descriptor d = bench.request(1, 0x100, 8, 1);
  absent(env, d.dst_va + 3 * 4096, code);
  unsigned id = bench.driver.post(kRing, d);
  unsigned other = bench.driver.post(kRing, bench.request(2, 0x200, 4, 2));
  env.check(env.scoreboard().prediction(id).expected.status == want, "reference model does not predict the status");
  bench.driver.doorbell(kRing);
  finish_all(bench, {id, other}, 200'000 + 2ULL * latency);
  env.check(env.agent().stats().page_groups == 1,
            std::to_string(env.agent().stats().page_groups) + " page-request groups, want 1");
  if (want != kSuccess)
    env.check(env.scoreboard().prediction(id).commands.size() == 3, "commands before the absent page not predicted");
}

}  // namespace

VGD_TEST(prq_success) { one_fault(env, 0, 600, kSuccess); }
VGD_TEST(prq_invalid_request) { one_fault(env, 1, 600, kTranslationFault); }
VGD_TEST(prq_response_failure) { one_fault(env, 15, 600, kTranslationFault); }
VGD_TEST(prq_late_response) { one_fault(env, 0, 60'000, kSuccess); }

// a response that never comes: PRG_TIMEOUT ends the group as a failure
VGD_TEST(prq_timeout) {
  Bench bench(env);
  set_prg_timeout(env, 3000);
  Descriptor d = bench.request(3, 0x300, 6, 3);
  absent(env, d.dst_va + 4 * 4096, 0, false);
  unsigned id = bench.driver.post(kRing, d);
  bench.driver.doorbell(kRing);
  finish_all(bench, {id}, 200'000);
  env.check(env.scoreboard().prediction(id).expected.status == kTranslationFault, "prediction is not a fault");
  env.check(env.reg_read(kRegPrgTimeoutCount) == 1, "PRG_TIMEOUT_COUNT is not 1");
  env.check(env.reg_read(kRegEventStatus) & kEventPrgTimeout, "EVENT_STATUS[4] not set");
  env.check((env.reg_read(kRegEventStatus) & kEventPrgDrop) == 0, "EVENT_STATUS[5] set with no response sent");
}

// one group at a time with many faulting requests
VGD_TEST(prq_credits_one) {
  Bench bench(env);
  set_prg_credits(env, 1);
  env.agent().options().prgrsp_latency = 300;
  env.agent().options().prgrsp_latency_jitter = 300;
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 12; ++i) {
    Descriptor d = bench.request(i % 8, 0x1000 * i, 4, static_cast<uint16_t>(i), i % 3 == 0);
    absent(env, d.dst_va + 4096 * (i % 4), i % 5 == 4 ? 15 : 0, true, i % 2);
    ids.push_back(bench.driver.post(kRing, d));
  }
  bench.driver.doorbell(kRing);
  finish_all(bench, ids, 400'000);
  env.check(env.agent().stats().page_groups == 12, std::to_string(env.agent().stats().page_groups) + " groups, want 12");
  env.check(env.agent().stats().max_groups_outstanding == 1, "more than one group outstanding");
}

// PRG_CREDITS above 32 acts as 32 with 40 requests waiting on absent pages
VGD_TEST(prq_credits_above_32) {
  Bench bench(env, 64);
  set_prg_credits(env, 40);
  env.agent().options().prgrsp_latency = 4000;
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 40; ++i) {
    Descriptor d = bench.request(i % 8, 0x1000 * i, 1, static_cast<uint16_t>(i), i % 2);
    absent(env, d.dst_va, 0, true, i % 3 != 0);
    ids.push_back(bench.driver.post(kRing, d));
  }
  bench.driver.doorbell(kRing);
  finish_all(bench, ids, 400'000);
  env.check(env.agent().stats().page_groups == 40, std::to_string(env.agent().stats().page_groups) + " groups, want 40");
  env.check(env.agent().stats().max_groups_outstanding > 16,
            "at most " + std::to_string(env.agent().stats().max_groups_outstanding) +
                " groups outstanding, so PRG_CREDITS 40 acted as its reset value");
  env.note("at most " + std::to_string(env.agent().stats().max_groups_outstanding) + " groups outstanding");
}

// no page request at all: an absent page fails at once
VGD_TEST(prq_credits_zero) {
  Bench bench(env);
  set_prg_credits(env, 0);
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 4; ++i) {
    Descriptor d = bench.request(i, 0x1000 * i, 4, static_cast<uint16_t>(i));
    absent(env, d.dst_va + 4096 * (i % 4), 0);
    ids.push_back(bench.driver.post(kRing, d));
    env.check(env.scoreboard().prediction(ids.back()).expected.status == kTranslationFault, "prediction not a fault");
  }
  bench.driver.doorbell(kRing);
  finish_all(bench, ids, 200'000);
  env.check(env.agent().stats().page_groups == 0, "page request sent with PRG_CREDITS 0");
}

// a response after the timeout and a response for no group are dropped and counted
VGD_TEST(prq_stale_response) {
  Bench bench(env);
  set_prg_timeout(env, 2000);
  env.agent().options().prgrsp_latency = 4000;
  // the late answer maps nothing, so the request stays a fault whatever the DUT does with it
  env.agent().set_page_fault_handler([](uint32_t, const std::vector<uint64_t>&) { return 0U; });
  Descriptor d = bench.request(4, 0x400, 4, 4);
  env.agent().unmap(kPasid, d.dst_va + 2 * 4096);
  unsigned id = bench.driver.post(kRing, d);
  bench.driver.doorbell(kRing);
  finish_all(bench, {id}, 200'000);
  env.run_until([&] { return env.agent().stats().stale_responses == 1; }, 10'000, "the late response");
  env.step(50);
  env.check(env.reg_read(kRegEventStatus) & kEventPrgDrop, "EVENT_STATUS[5] not set by the late response");
  env.check(env.reg_read(kRegPrgTimeoutCount) == 1, "PRG_TIMEOUT_COUNT is not 1");

  env.reg_write(kRegEventStatus, kEventPrgDrop);
  env.check((env.reg_read(kRegEventStatus) & kEventPrgDrop) == 0, "EVENT_STATUS[5] did not clear");
  env.agent().send_page_response((15u << 5) | 31, 999, 0);
  env.run_until([&] { return env.agent().stats().stale_responses == 2; }, 1'000, "the response for no group");
  env.step(50);
  env.check(env.reg_read(kRegEventStatus) & kEventPrgDrop, "EVENT_STATUS[5] not set by a response for no group");
}

// a page request fails while the drive writes the commands before it
VGD_TEST(prq_failure_mid_command) {
  Bench bench(env);
  set_drive_latency(env, 50, 50);
  env.agent().options().prgrsp_latency = 2500;
  Descriptor d = bench.request(5, 0x500, 16, 5);
  absent(env, d.dst_va + 9 * 4096, 15);
  unsigned id = bench.driver.post(kRing, d);
  unsigned after = bench.driver.post(kRing, bench.request(5, 0x900, 4, 6));
  bench.driver.doorbell(kRing);
  uint64_t bytes_before = 0;
  env.run_until([&] { return env.agent().stats().page_groups == 1; }, 100'000, "the page request");
  bytes_before = env.link().payload_bytes;
  env.step(2000);
  env.check(env.link().payload_bytes > bytes_before, "the drive wrote nothing while the page request was open");
  finish_all(bench, {id, after}, 200'000);
}

// cpl_va not present: a page request, then a record on success or CPL_FAULT on failure
VGD_TEST(prq_cpl_va) {
  Bench bench(env);
  Descriptor granted = bench.request(6, 0x600, 2, 7);
  absent(env, granted.cpl_va, 0, true, false);
  unsigned first = bench.driver.post(kRing, granted);
  Descriptor refused = bench.request(6, 0x700, 2, 8);
  refused.cpl_va = bench.buffers.destination(4096, PageSize::k4K, false);
  absent(env, refused.cpl_va, 15);
  bench.driver.post(kRing, refused);
  // the record page of the last request is mapped, so it asks for no page
  Descriptor mapped = bench.request(7, 0x800, 2, 9);
  mapped.cpl_va = bench.buffers.destination(4096, PageSize::k4K, false);
  unsigned after = bench.driver.post(kRing, mapped);
  bench.driver.doorbell(kRing);
  env.check(bench.driver.wait_halt(kRing, 100'000) == kHaltCplFault, "halt cause is not CPL_FAULT");
  bench.driver.wait({first}, 100'000);
  bench.driver.check_record(first);
  bench.driver.check_data(first);
  bench.driver.clear_interrupt(kRing);
  bench.driver.clear_halt(kRing);
  finish_all(bench, {after}, 100'000);
  env.check(env.agent().stats().page_groups == 2, std::to_string(env.agent().stats().page_groups) +
                                                      " page requests, want one for each record page");
}

// a read-only destination page made writable by a page response
VGD_TEST(prq_permission_upgrade) {
  Bench bench(env);
  Descriptor d = bench.request(0, 0xc00, 4, 10);
  const uint64_t va = d.dst_va + 4096;
  const Translation before = env.agent().translate(kPasid, va);
  env.agent().protect(kPasid, va, true, false);
  FaultPlan plan;
  plan.pa = before.page_pa;
  env.agent().pages().plan_fault(kPasid, va, plan);
  unsigned id = bench.driver.post(kRing, d);
  bench.driver.doorbell(kRing);
  finish_all(bench, {id}, 200'000);
  env.check(env.agent().stats().page_groups == 1,
            std::to_string(env.agent().stats().page_groups) + " page requests, want one");
  env.check(env.agent().translate(kPasid, va).page_pa == before.page_pa, "page moved");
}

// random traffic, random invalidations, and absent pages answered late, with failure or never
VGD_TEST(prq_random) {
  Bench bench(env, 48);
  set_drive_latency(env, 300, 1200);
  set_prg_timeout(env, 5000);
  AgentOptions& agent = env.agent().options();
  agent.prgrsp_latency = 200;
  agent.prgrsp_latency_jitter = 3000;
  agent.invalidations_per_100k_cycles = 250;
  agent.remap_percent = 50;

  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 70; ++i) {
    const unsigned pages = 1 + random_below(env, 12);
    Descriptor d = bench.request(random_below(env, 8), 0x10000 * i, pages, static_cast<uint16_t>(i),
                                 random_below(env, 100) < 30);
    if (random_below(env, 100) < 40) {
      const unsigned roll = random_below(env, 100);
      const unsigned code = roll < 60 ? 0 : roll < 75 ? 1 : 15;
      absent(env, d.dst_va + 4096 * random_below(env, pages), code, roll < 92, random_below(env, 2));
    }
    ids.push_back(bench.driver.post(kRing, d));
    if (i % 6 == 5) {
      bench.driver.doorbell(kRing);
      env.run_until([&] { return env.scoreboard().open_requests() < 24; }, 400'000, "open requests below 24");
    }
  }
  bench.driver.doorbell(kRing);
  bench.driver.wait(ids, 2'000'000);
  for (unsigned id : ids) bench.driver.check_record(id);
  agent.invalidations_per_100k_cycles = 0;
  env.run_until([&] { return env.agent().invalidations_open() == 0; }, 50'000, "invalidations to complete");
  invalidation_figure(env, 5);
  env.check(env.agent().stats().page_groups >= 10, "too few page requests");
}

}  // namespace vgd
