#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;
constexpr unsigned kRing = 12;

// WRITE requests store blocks from here up, as in the write-path tests
constexpr uint64_t kWriteLba = 1ULL << 40;

void start(Env& env, Driver& driver, unsigned credit) {
  env.reset();
  follow_invalidations(env);
  driver.bring_up();
  RingConfig config;
  config.pasid = kPasid;
  config.credit = credit;
  driver.setup_ring(kRing, config);
}

}  // namespace

// page requests while the agent takes ats_prq on one cycle in four, so that
// every group waits at the port and is still sent once
VGD_TEST(prq_backpressure) {
  Driver driver(env);
  Buffers buffers(driver, kPasid);
  start(env, driver, 32);
  set_drive_latency(env, 200, 200);
  AgentOptions& agent = env.agent().options();
  agent.latency = 30;
  agent.latency_jitter = 20;
  agent.prgrsp_latency = 300;
  agent.prgrsp_latency_jitter = 300;
  agent.prq_ready_percent = 25;

  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 16; ++i) {
    const uint64_t dst = buffers.destination(4 * 4096, PageSize::k4K, i % 3 == 0);
    const uint64_t va = dst + 4096 * (i % 4);
    env.agent().unmap(kPasid, va);
    FaultPlan plan;
    plan.code = i % 5 == 4 ? 15 : 0;
    plan.pa = env.agent().fresh_frame(4096, i % 2 != 0);
    env.agent().pages().plan_fault(kPasid, va, plan);
    ids.push_back(driver.post(kRing, read_descriptor(i % 8, 1, 0x1000 * i, 31, dst, buffers.completion(),
                                                     static_cast<uint16_t>(i), kPasid, true)));
  }
  driver.doorbell(kRing);
  driver.wait(ids, 400'000);
  check_all(env, driver, ids);

  const AgentStats& stats = env.agent().stats();
  env.check(stats.page_groups == 16, std::to_string(stats.page_groups) + " page-request groups, want 16");
  env.check(stats.prq_stall_cycles > 0, "ats_prq_valid never met ats_prq_ready low");
  env.note(std::to_string(stats.prq_stall_cycles) + " cycles with ats_prq_valid high and ats_prq_ready low");
}

// WRITE requests from host memory while m_up refuses AR on three cycles in
// five, in the read-write build only
VGD_TEST(write_backpressure_m_up_ar) {
  if (!Env::write_path_build) env.fail("needs the read-write build");
  Driver driver(env);
  Buffers buffers(driver, kPasid);
  start(env, driver, 64);
  set_drive_latency(env, 200, 400);
  env.agent().options().latency = 30;
  env.agent().options().latency_jitter = 40;
  MemConfig& up = env.host().config();
  up.ar_stall = 0.6;
  up.read_latency = 300;
  for (unsigned d = 0; d < 8; ++d) env.drive(d).config().max_reads = 16;

  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 24; ++i) {
    const unsigned blocks = 1 + random_below(env, 64);
    const PageSize size = static_cast<PageSize>(random_below(env, 3));
    const uint64_t src = buffers.destination(uint64_t{blocks} * 512, size, true, 512 * random_below(env, 16));
    driver.fill_source(kPasid, src, uint64_t{blocks} * 512, 100 + i);
    Descriptor d = read_descriptor(i % 8, 1, kWriteLba + 0x10000 * i, static_cast<uint16_t>(blocks - 1), src,
                                   buffers.completion(), static_cast<uint16_t>(i), kPasid, true);
    d.opcode = kOpcodeWrite;
    ids.push_back(driver.post(kRing, d));
  }
  driver.doorbell(kRing);
  driver.wait(ids, 1'000'000);
  check_all(env, driver, ids);

  env.check(env.source_reads().up > 100, "only " + std::to_string(env.source_reads().up) + " source reads on m_up");
  env.check(env.host().ar_stall_cycles > 0, "m_up_arvalid never met m_up_arready low");
  env.note(std::to_string(env.host().ar_stall_cycles) + " cycles with m_up_arvalid high and m_up_arready low");
}

}  // namespace vgd
