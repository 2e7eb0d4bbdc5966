#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;

struct Stall {
  double mem = 0;
  double up = 0;
  double link = 0;
  double link_b = 0;
  double lite = 0;
  unsigned agent_percent = 100;
};

void run_traffic(Env& env, unsigned requests, const Stall& stall, unsigned max_blocks) {
  env.reset();
  set_drive_latency(env, 300, 1500);
  for (unsigned d = 0; d < 8; ++d) env.drive(d).config().fetch_batch = 1 + random_below(env, 8);

  MemConfig& mem = env.hbm().config();
  mem.aw_stall = mem.w_stall = mem.ar_stall = stall.mem;
  mem.b_stall = mem.r_stall = stall.mem / 2;
  MemConfig& up = env.host().config();
  up.aw_stall = up.w_stall = up.ar_stall = stall.up;
  up.b_stall = up.r_stall = stall.up / 2;
  Link& link = env.link();
  link.r_stall = stall.link;
  link.b_stall = stall.link_b;
  link.aw_gap = link.w_gap = link.ar_gap = stall.link / 2;
  env.lite().ready_stall = stall.lite;
  AgentOptions& agent = env.agent().options();
  agent.treq_ready_percent = stall.agent_percent;
  agent.tcpl_valid_percent = stall.agent_percent;
  agent.latency = 30;
  agent.latency_jitter = 60;

  Driver driver(env);
  driver.bring_up();
  Buffers buffers(driver, kPasid);
  TrafficShape shape;
  shape.rings = {0, 9, 33, 63};
  shape.max_blocks = max_blocks;
  for (unsigned ring : shape.rings) {
    RingConfig config;
    config.pasid = kPasid;
    config.size_log2 = 6;
    config.weight = 1 + random_below(env, 4);
    config.credit = 8 + random_below(env, 32);
    driver.setup_ring(ring, config);
  }

  // several doorbells per ring as descriptors are posted
  std::vector<unsigned> ids;
  while (ids.size() < requests) {
    unsigned batch = std::min<unsigned>(requests - ids.size(), 1 + random_below(env, 24));
    auto more = post_random(env, driver, buffers, batch, shape);
    ids.insert(ids.end(), more.begin(), more.end());
    for (unsigned ring : shape.rings) driver.doorbell(ring);
    // keep below the ring size of 64
    env.run_until(
        [&] {
          for (unsigned ring : shape.rings) {
            unsigned pending = 0;
            for (unsigned id : ids)
              if (env.scoreboard().prediction(id).ring == ring && !env.scoreboard().done(id)) ++pending;
            if (pending > 32) return false;
          }
          return true;
        },
        400'000, "rings to drain below half");
  }
  driver.wait(ids, 2'000'000);
  check_all(env, driver, ids);
}

}  // namespace

VGD_TEST(random_traffic) { run_traffic(env, 80, Stall{}, 160); }

VGD_TEST(random_traffic_backpressure) {
  Stall stall;
  stall.mem = stall.up = 0.4;
  stall.link = 0.3;
  stall.lite = 0.3;
  stall.agent_percent = 60;
  run_traffic(env, 80, stall, 160);
}

VGD_TEST(backpressure_m_mem) {
  Stall stall;
  stall.mem = 0.85;
  run_traffic(env, 60, stall, 128);
}

VGD_TEST(backpressure_m_up) {
  Stall stall;
  stall.up = 0.85;
  run_traffic(env, 60, stall, 128);
}

VGD_TEST(backpressure_s_axi_responses) {
  Stall stall;
  stall.link = 0.8;
  run_traffic(env, 60, stall, 128);
}

VGD_TEST(backpressure_s_axi_b) {
  Stall stall;
  stall.link_b = 0.8;
  run_traffic(env, 60, stall, 128);
}

VGD_TEST(backpressure_s_axil_and_agent) {
  Stall stall;
  stall.lite = 0.8;
  stall.agent_percent = 15;
  run_traffic(env, 60, stall, 128);
}

}  // namespace vgd
