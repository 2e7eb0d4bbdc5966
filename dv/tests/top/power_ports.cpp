#include <array>
#include <cstdio>

#include "Vvgd_top___024root.h"
#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 19;
constexpr uint64_t kWakeBound = 16;
constexpr uint64_t kFillCycles = 1100;

// gate order of the power monitor
constexpr unsigned kGates = 10;
constexpr unsigned kAllGates = (1u << kGates) - 1;
const char* const kGateNames[kGates] = {"regs", "ring", "split", "atc", "ats", "sub", "inb", "cpl", "port", "rcv"};
constexpr unsigned kGateRegs = 0;
constexpr unsigned kGateAtc = 3;
constexpr unsigned kGateAts = 4;
constexpr unsigned kGateInb = 6;

// input ports that can wake the bridge, and the unit each one feeds
enum WakePort : unsigned { kLite, kInbound, kInvalidation, kTranslation, kPageResponse, kPorts };
const char* const kPortNames[kPorts] = {"s_axil", "s_axi", "ats_inv", "ats_tcpl", "ats_prgrsp"};
constexpr unsigned kPortGate[kPorts] = {kGateRegs, kGateInb, kGateAts, kGateAtc, kGateAts};

unsigned gates_open(Vvgd_top& dut) { return dut.rootp->vgd_top__DOT__u_power_monitor__DOT__gates_open; }

std::string gate_list(unsigned open) {
  std::string text;
  for (unsigned g = 0; g < kGates; ++g)
    if (open & (1u << g)) text += std::string(text.empty() ? "" : " ") + kGateNames[g];
  return text.empty() ? "none" : text;
}

struct PortSignals {
  bool valid = false;
  bool ready = false;
  bool transfer = false;
};

std::array<PortSignals, kPorts> port_signals(const Vvgd_top& dut) {
  std::array<PortSignals, kPorts> ports;
  // AXI4-Lite and inbound AW and AR; W follows its AW in both master models
  ports[kLite] = {dut.s_axil_awvalid || dut.s_axil_arvalid, dut.s_axil_awready || dut.s_axil_arready,
                  (dut.s_axil_awvalid && dut.s_axil_awready) || (dut.s_axil_arvalid && dut.s_axil_arready)};
  ports[kInbound] = {dut.s_axi_awvalid || dut.s_axi_arvalid, dut.s_axi_awready || dut.s_axi_arready,
                     (dut.s_axi_awvalid && dut.s_axi_awready) || (dut.s_axi_arvalid && dut.s_axi_arready)};
  ports[kInvalidation] = {dut.ats_inv_valid, dut.ats_inv_ready, dut.ats_inv_valid && dut.ats_inv_ready};
  ports[kTranslation] = {dut.ats_tcpl_valid, dut.ats_tcpl_ready, dut.ats_tcpl_valid && dut.ats_tcpl_ready};
  ports[kPageResponse] = {dut.ats_prgrsp_valid, dut.ats_prgrsp_ready, dut.ats_prgrsp_valid && dut.ats_prgrsp_ready};
  return ports;
}

struct WakeRecord {
  unsigned port = 0;
  bool stopped = false;
  uint64_t offered = 0;
  uint64_t from = 0;
  uint64_t taken = 0;
  uint64_t latency() const { return taken - from; }
};

// Registered last, so that drive() still sees the outputs of the last edge and
// sample() sees them after this cycle's inputs. Also the Q-channel controller.
class WakeProbe : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;

  bool qreqn = true;
  uint64_t qreqn_rise = 0;
  bool stopped = false;
  std::vector<uint64_t> accepts;
  std::vector<uint64_t> denies;
  std::vector<WakeRecord> wakes;

  // outputs that changed between edges, and transfers at a closed gate
  uint64_t qactive_changes = 0;
  uint64_t qactive_late = 0;
  uint64_t gate_changes = 0;
  uint64_t ready_while_gated = 0;
  uint64_t taken_while_gated = 0;
  std::string first_violation;

  // stray translation completion, offered when the agent offers none
  bool stray_completion = false;
  unsigned stray_id = 31;

  void drive(Vvgd_top& dut) override {
    qactive_edge_ = dut.qactive;
    gates_edge_ = gates_open(dut);
    if (qreqn && !dut.qreqn) qreqn_rise = cycle;
    dut.qreqn = qreqn;
    stray_offered_ = stray_completion && !dut.ats_tcpl_valid;
    if (stray_offered_) {
      dut.ats_tcpl_valid = 1;
      dut.ats_tcpl_id = stray_id;
      dut.ats_tcpl_status = 0;
      dut.ats_tcpl_ppn = 0x1234;
      dut.ats_tcpl_page_size = 0;
      dut.ats_tcpl_read = 1;
      dut.ats_tcpl_write = 1;
    }
  }

  void sample(Vvgd_top& dut) override {
    if (!dut.qacceptn && last_qacceptn_) accepts.push_back(cycle);
    if (dut.qdeny && !last_qdeny_) denies.push_back(cycle);
    last_qacceptn_ = dut.qacceptn;
    last_qdeny_ = dut.qdeny;
    stopped = !dut.qacceptn;

    const unsigned gates = gates_open(dut);
    if (dut.qactive != qactive_edge_)
      violation(qactive_changes, "qactive moved from " + std::to_string(qactive_edge_) + " to " +
                                     std::to_string(dut.qactive) + " between edges");
    if (gates != gates_edge_)
      violation(gate_changes, "clock-gate enables moved from " + gate_list(gates_edge_) + " to " + gate_list(gates) +
                                  " between edges");

    if (valid_before_ && !dut.qactive) violation(qactive_late, "qactive low in the cycle after an input valid");
    valid_before_ = dut.s_axil_awvalid || dut.s_axil_wvalid || dut.s_axil_arvalid || dut.s_axi_awvalid ||
                    dut.s_axi_wvalid || dut.s_axi_arvalid || dut.ats_inv_valid || dut.ats_tcpl_valid ||
                    dut.ats_prgrsp_valid;
    history.push_back({dut.qreqn != 0, dut.qacceptn != 0, dut.qdeny != 0});

    const auto ports = port_signals(dut);
    for (unsigned p = 0; p < kPorts; ++p) {
      const bool open = (gates_edge_ >> kPortGate[p]) & 1;
      if (ports[p].ready && !open)
        violation(ready_while_gated, std::string(kPortNames[p]) + " ready high with the " + kGateNames[kPortGate[p]] +
                                         " clock closed");
      if (ports[p].transfer && !open)
        violation(taken_while_gated, std::string(kPortNames[p]) + " took a transfer with the " +
                                         kGateNames[kPortGate[p]] + " clock closed");
      track(p, ports[p].valid, ports[p].transfer, gates_edge_, !dut.qacceptn);
    }
    if (stray_offered_ && dut.ats_tcpl_ready) stray_completion = false;
  }

  void reset() override {
    valid_before_ = false;
    last_qacceptn_ = true;
    last_qdeny_ = false;
    stopped = false;
    waiting_ = {};
  }

  unsigned gates_at_edge() const { return gates_edge_; }

  uint64_t violations() const {
    return qactive_changes + qactive_late + gate_changes + ready_while_gated + taken_while_gated;
  }

  // Q-channel levels of every sampled cycle
  struct QLevels {
    bool qreqn = true;
    bool qacceptn = true;
    bool qdeny = false;
  };
  std::vector<QLevels> history;

 private:
  void violation(uint64_t& counter, const std::string& what) {
    if (counter++ == 0 && first_violation.empty()) first_violation = "cycle " + std::to_string(cycle) + ": " + what;
  }

  // a port's offer starts a wake when it meets its unit's clock closed or a stop
  void track(unsigned port, bool valid, bool transfer, unsigned gates, bool is_stopped) {
    Waiting& waiting = waiting_[port];
    if (valid && !waiting.active) {
      waiting.active = true;
      waiting.record = WakeRecord{};
      waiting.record.port = port;
      waiting.record.offered = cycle;
      waiting.record.stopped = is_stopped;
      waiting.counted = is_stopped || !((gates >> kPortGate[port]) & 1);
    }
    if (waiting.active && transfer) {
      waiting.active = false;
      if (!waiting.counted) return;
      WakeRecord& record = waiting.record;
      record.taken = cycle;
      record.from = record.stopped ? std::max(record.offered, qreqn_rise) : record.offered;
      wakes.push_back(record);
    }
  }

  struct Waiting {
    bool active = false;
    bool counted = false;
    WakeRecord record;
  };

  bool qactive_edge_ = false;
  bool valid_before_ = false;
  unsigned gates_edge_ = kAllGates;
  bool last_qacceptn_ = true;
  bool last_qdeny_ = false;
  bool stray_offered_ = false;
  std::array<Waiting, kPorts> waiting_{};
};

struct PowerBench {
  Env& env;
  WakeProbe& probe;
  Driver driver;
  Buffers buffers;
  unsigned refused_tag = 500;

  explicit PowerBench(Env& e) : env(e), probe(e.own<WakeProbe>()), driver(e), buffers(driver, kPasid, 4) {
    env.dut().qreqn = 1;
    env.reset();
    env.step(kFillCycles);
    driver.bring_up();
  }

  void ring(unsigned index, unsigned credit = 16) {
    RingConfig config;
    config.pasid = kPasid;
    config.size_log2 = 6;
    config.credit = credit;
    driver.setup_ring(index, config);
  }

  void policy(unsigned hysteresis, bool flush) {
    env.reg_write(kRegPowerPolicy, (uint32_t{hysteresis} << 16) | (flush ? 1u : 0u));
  }

  bool models_idle() {
    if (!env.lite().idle() || !env.link().idle() || !env.hbm().idle() || !env.host().idle() || !env.agent().idle())
      return false;
    for (unsigned d = 0; d < 8; ++d)
      if (!env.drive(d).idle()) return false;
    return !probe.stray_completion;
  }

  // every clock gate closed, with nothing offered
  void wait_gated() {
    env.run_until([&] { return models_idle(); }, 400'000, "outside models to go idle");
    env.run_until([&] { return gates_open(env.dut()) == 0 && probe.gates_at_edge() == 0; }, 20'000,
                  "every clock gate to close");
    env.step(50);
  }

  void stop() {
    const size_t accepts = probe.accepts.size();
    const size_t denies = probe.denies.size();
    probe.qreqn = false;
    env.run_until([&] { return probe.accepts.size() > accepts || probe.denies.size() > denies; }, 5000,
                  "an answer to qreqn");
    env.check(probe.accepts.size() > accepts, "stop denied at an idle bridge, clocks open: " +
                                                  gate_list(gates_open(env.dut())));
  }

  void exit_stop() {
    probe.qreqn = true;
    env.run_until([&] { return !probe.stopped && !env.dut().qdeny; }, 4, "run state after qreqn rose");
  }

  // offers one transfer at the port; done() holds once it has been answered or taken
  std::function<bool()> offer(unsigned port) {
    switch (port) {
      case kLite: {
        auto done = std::make_shared<bool>(false);
        env.lite().post_read(kRegId, [this, done](uint32_t value, uint8_t) {
          env.check(value == kIdValue, "ID register read " + std::to_string(value) + " after a wake");
          *done = true;
        });
        return [done] { return *done; };
      }
      case kInbound: {
        auto resp = std::make_shared<uint8_t>(0xff);
        const uint64_t window = driver.config().aperture + (uint64_t{refused_tag++} << 17);
        LinkWrite write = Link::make_write(window, 128, env.drive(1).config().requester,
                                           [](unsigned offset) { return static_cast<uint8_t>(offset); });
        write.done = [resp](uint8_t r) { *resp = r; };
        env.link().post_write(1, write);
        return [this, resp] {
          if (*resp == 0xff) return false;
          env.check(*resp == kRespSlverr, "write to a tag with no live command answered " + std::to_string(*resp));
          return true;
        };
      }
      case kInvalidation: {
        const uint64_t page = buffers.destination(4096, PageSize::k4K, false);
        env.check(env.agent().invalidate_range(kPasid, page, 12), "invalidation not queued");
        return [this] { return env.agent().invalidations_open() == 0; };
      }
      case kTranslation:
        probe.stray_completion = true;
        return [this] { return !probe.stray_completion; };
      default: {
        const uint64_t stale = env.agent().stats().stale_responses;
        env.agent().send_page_response(0x1e5, kPasid, 0);
        return [this, stale] { return env.agent().stats().stale_responses > stale; };
      }
    }
  }
};

std::string wake_text(const std::vector<WakeRecord>& wakes, bool stopped) {
  std::string text;
  for (unsigned p = 0; p < kPorts; ++p) {
    uint64_t worst = 0;
    unsigned count = 0;
    for (const WakeRecord& wake : wakes)
      if (wake.port == p && wake.stopped == stopped) {
        worst = std::max(worst, wake.latency());
        ++count;
      }
    text += std::string(text.empty() ? "" : ", ") + kPortNames[p] + " " + (count ? std::to_string(worst) : "none");
  }
  return text;
}

void check_registered(Env& env, const WakeProbe& probe) {
  env.note("between edges: qactive moved in " + std::to_string(probe.qactive_changes) +
           " cycles; qactive low after a valid in " + std::to_string(probe.qactive_late) +
           " cycles; gate enables moved in " + std::to_string(probe.gate_changes) + "; at a closed gate: ready high in " +
           std::to_string(probe.ready_while_gated) + ", transfers taken in " +
           std::to_string(probe.taken_while_gated));
  env.check(probe.violations() == 0, "power outputs not registered or a port open at a closed gate, first at " +
                                         probe.first_violation);
}

void check_wakes(Env& env, const WakeProbe& probe, unsigned per_port_gated, unsigned per_port_stopped) {
  for (unsigned p = 0; p < kPorts; ++p) {
    unsigned gated = 0;
    unsigned stopped = 0;
    for (const WakeRecord& wake : probe.wakes) {
      if (wake.port != p) continue;
      (wake.stopped ? stopped : gated) += 1;
      env.check(wake.latency() <= kWakeBound,
                std::string(kPortNames[p]) + " offer of cycle " + std::to_string(wake.offered) + " taken " +
                    std::to_string(wake.latency()) + " cycles after its wake" + (wake.stopped ? " from a stop" : "") +
                    ", bound 16");
    }
    env.check(gated >= per_port_gated && stopped >= per_port_stopped,
              std::string(kPortNames[p]) + ": " + std::to_string(gated) + " wakes from idle gating and " +
                  std::to_string(stopped) + " from a stop measured");
  }
}

}  // namespace

// one offer at each wake port of a fully gated bridge, and one offered while
// stopped and taken after the exit; wake to transfer per port
VGD_TEST(power_wake_ports) {
  PowerBench bench(env);
  bench.ring(8);
  bench.policy(64, false);
  const uint32_t rejects = env.reg_read(kRegRejectCount);
  const uint32_t events = env.reg_read(kRegEventStatus);
  env.check(!(events & kEventPrgDrop), "EVENT_STATUS[5] set before any page response");

  constexpr unsigned kRounds = 3;
  for (unsigned round = 0; round < kRounds; ++round) {
    for (unsigned port = 0; port < kPorts; ++port) {
      bench.wait_gated();
      auto done = bench.offer(port);
      env.run_until(done, 2000, std::string(kPortNames[port]) + " offer at a gated bridge to be taken");

      bench.wait_gated();
      bench.stop();
      env.step(10 + 7 * round);
      done = bench.offer(port);
      env.step(30);
      env.check(bench.probe.stopped, "bridge left the stop with qreqn low");
      bench.exit_stop();
      env.run_until(done, 2000, std::string(kPortNames[port]) + " offer made while stopped to be taken");
    }
  }

  env.check(env.reg_read(kRegRejectCount) == rejects + 2 * kRounds, "REJECT_COUNT did not count the refused writes");
  env.check(env.reg_read(kRegEventStatus) & kEventPrgDrop, "stray page responses did not set EVENT_STATUS[5]");

  // one traffic pass after the wakes
  TrafficShape shape;
  shape.rings = {8};
  shape.max_blocks = 48;
  auto ids = post_random(env, bench.driver, bench.buffers, 6, shape);
  bench.driver.doorbell(8);
  bench.driver.wait(ids, 400'000);
  check_all(env, bench.driver, ids);

  std::printf("FIGURE wake_ports: worst cycles to accept at a gated bridge %s; after a stop %s (target 16)\n",
              wake_text(bench.probe.wakes, false).c_str(), wake_text(bench.probe.wakes, true).c_str());
  check_wakes(env, bench.probe, kRounds, kRounds);
  check_registered(env, bench.probe);
}

// random traffic on four rings with a four-cycle hysteresis and random stops;
// the power outputs only move at edges and no port takes a transfer at a closed gate
VGD_TEST(power_wake_random) {
  PowerBench bench(env);
  set_drive_latency(env, 300, 1500);
  AgentOptions& agent = env.agent().options();
  agent.latency = 30;
  agent.latency_jitter = 60;
  const std::vector<unsigned> rings = {1, 17, 42, 60};
  for (unsigned ring : rings) bench.ring(ring, 16);
  bench.policy(4, false);

  TrafficShape shape;
  shape.rings = rings;
  shape.max_blocks = 96;
  std::vector<unsigned> ids;
  for (unsigned batch = 0; batch < 6; ++batch) {
    auto more = post_random(env, bench.driver, bench.buffers, 6, shape);
    ids.insert(ids.end(), more.begin(), more.end());
    for (unsigned ring : rings) bench.driver.doorbell(ring);
    const uint64_t until = env.cycle() + 3000 + random_below(env, 3000);
    while (env.cycle() < until) {
      env.step(200 + random_below(env, 600));
      if (random_below(env, 2) == 0) bench.offer(random_below(env, 2) ? kLite : kInbound);
      // a stop, taken or denied, with the exit a few cycles after the answer
      const size_t answers = bench.probe.accepts.size() + bench.probe.denies.size();
      bench.probe.qreqn = false;
      env.run_until([&] { return bench.probe.accepts.size() + bench.probe.denies.size() > answers; }, 5000,
                    "an answer to qreqn");
      env.step(1 + random_below(env, 30));
      bench.exit_stop();
    }
  }
  bench.driver.wait(ids, 2'000'000);
  check_all(env, bench.driver, ids);

  uint64_t worst = 0;
  for (const WakeRecord& wake : bench.probe.wakes)
    if (wake.port == kInbound) worst = std::max(worst, wake.latency());
  std::printf("FIGURE wake_random: %llu cycles worst inbound wake over %zu wakes, %zu stops accepted, %zu denied "
              "(target 16)\n",
              static_cast<unsigned long long>(worst), bench.probe.wakes.size(), bench.probe.accepts.size(),
              bench.probe.denies.size());
  check_wakes(env, bench.probe, 0, 0);
  env.check(!bench.probe.accepts.empty() && !bench.probe.denies.empty(), "stops were not both accepted and denied");
  check_registered(env, bench.probe);
}

// qreqn raised before the answer: in the first cycle of an accept, and during
// the ATC flush; the bridge must end in run with no stop or deny shown after
// the cycle of the rise, and take transfers normally afterwards
VGD_TEST(power_qreqn_early_rise) {
  PowerBench bench(env);
  bench.ring(9);
  TrafficShape shape;
  shape.rings = {9};
  shape.max_blocks = 32;
  std::vector<unsigned> ids;
  unsigned early = 0;
  unsigned early_flush = 0;

  for (bool flush : {false, true}) {
    bench.policy(64, flush);
    for (unsigned low : {1u, 2u, 3u, 4u, 6u, 9u}) {
      const std::string name = std::string(flush ? "flush, " : "no flush, ") + "qreqn low for " + std::to_string(low) +
                               " cycles";
      if (low % 2)
        bench.wait_gated();
      else
        env.run_until([&] { return bench.models_idle(); }, 400'000, "outside models to go idle");
      env.step(300);

      // the bound checkers flag the early rise itself as a controller error, so
      // assertions are off from the cycle before the rise to the one after it
      const size_t fall = bench.probe.history.size();
      bench.probe.qreqn = false;
      env.step(low - 1);
      env.dut().contextp()->assertOn(false);
      env.step(1);
      bench.probe.qreqn = true;
      const size_t rise = bench.probe.history.size();
      env.step(2);
      env.dut().contextp()->assertOn(true);
      auto done = bench.offer(kLite);
      env.step(38);

      // an answer before the rise makes it a legal exit; either way the
      // bridge is in run from the cycle after the rise
      bool answered = false;
      for (size_t c = fall; c < rise; ++c)
        answered = answered || !bench.probe.history[c].qacceptn || bench.probe.history[c].qdeny;
      if (!answered) {
        ++early;
        early_flush += flush ? 1 : 0;
      }
      for (size_t c = rise + 1; c < bench.probe.history.size(); ++c) {
        const auto& levels = bench.probe.history[c];
        env.check(levels.qacceptn && !levels.qdeny,
                  name + ": qacceptn " + std::to_string(levels.qacceptn) + ", qdeny " + std::to_string(levels.qdeny) +
                      " " + std::to_string(c - rise) + " cycles after qreqn rose" +
                      (answered ? "" : " before any answer"));
      }
      env.run_until(done, 200, name + ": register read after the rise");

      auto more = post_random(env, bench.driver, bench.buffers, 2, shape);
      ids.insert(ids.end(), more.begin(), more.end());
      bench.driver.doorbell(9);
      bench.driver.wait(ids, 400'000);
    }
  }
  env.note(std::to_string(early) + " rises before any answer, " + std::to_string(early_flush) + " of them with the flush");
  env.check(early >= 2 && early_flush >= 1, "too few rises came before the answer");

  // a normal stop and exit afterwards
  env.run_until([&] { return bench.models_idle(); }, 400'000, "outside models to go idle");
  env.step(300);
  bench.stop();
  env.step(20);
  bench.exit_stop();
  check_all(env, bench.driver, ids);
  check_registered(env, bench.probe);
}


namespace {

enum Channel : unsigned { kLiteAr, kLiteAw, kLiteW, kInboundAw, kInboundAr, kInvChannel, kPrgrspChannel, kChannels };
const char* const kChannelNames[kChannels] = {"s_axil AR", "s_axil AW", "s_axil W", "s_axi AW",
                                              "s_axi AR",  "ats_inv",   "ats_prgrsp"};

// first valid and handshake of each input channel, and the last rise of qacceptn
class OfferTimes : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;

  struct Offer {
    bool waiting = false;
    bool taken = false;
    uint64_t offered = 0;
    uint64_t handshake = 0;
  };
  std::array<Offer, kChannels> offers{};
  uint64_t qacceptn_rise = 0;

  void clear() { offers = {}; }

  void drive(Vvgd_top&) override {}

  void sample(Vvgd_top& dut) override {
    const bool valid[kChannels] = {dut.s_axil_arvalid != 0, dut.s_axil_awvalid != 0, dut.s_axil_wvalid != 0,
                                   dut.s_axi_awvalid != 0,  dut.s_axi_arvalid != 0,  dut.ats_inv_valid != 0,
                                   dut.ats_prgrsp_valid != 0};
    const bool ready[kChannels] = {dut.s_axil_arready != 0, dut.s_axil_awready != 0, dut.s_axil_wready != 0,
                                   dut.s_axi_awready != 0,  dut.s_axi_arready != 0,  dut.ats_inv_ready != 0,
                                   dut.ats_prgrsp_ready != 0};
    for (unsigned c = 0; c < kChannels; ++c) {
      Offer& offer = offers[c];
      if (valid[c] && !offer.waiting && !offer.taken) {
        offer.waiting = true;
        offer.offered = cycle;
      }
      if (offer.waiting && valid[c] && ready[c]) {
        offer.waiting = false;
        offer.taken = true;
        offer.handshake = cycle;
      }
    }
    if (dut.qacceptn && !last_qacceptn_) qacceptn_rise = cycle;
    last_qacceptn_ = dut.qacceptn;
  }

 private:
  bool last_qacceptn_ = true;
};

enum class Mode { kRunning, kGated, kStopped };
const char* mode_name(Mode mode) {
  return mode == Mode::kRunning ? "clocks running" : mode == Mode::kGated ? "clocks gated" : "stopped";
}

// the channels each offer starts
struct OfferKind {
  const char* name;
  std::vector<Channel> channels;
};

const std::vector<OfferKind>& offer_kinds() {
  static const std::vector<OfferKind> kinds = {
      {"register read", {kLiteAr}},          {"register write", {kLiteAw, kLiteW}},
      {"refused inbound write", {kInboundAw}}, {"refused inbound read", {kInboundAr}},
      {"invalidation", {kInvChannel}},       {"page response", {kPrgrspChannel}},
  };
  return kinds;
}

std::function<bool()> offer_kind(PowerBench& bench, unsigned kind) {
  Env& env = bench.env;
  switch (kind) {
    case 0:
      return bench.offer(kLite);
    case 1: {
      auto done = std::make_shared<bool>(false);
      env.lite().post_write(kRegReplayLimit, 4, [&env, done](uint32_t, uint8_t resp) {
        env.check(resp == kRespOkay, "REPLAY_LIMIT write answered " + std::to_string(resp));
        *done = true;
      });
      return [done] { return *done; };
    }
    case 2:
      return bench.offer(kInbound);
    case 3: {
      auto resp = std::make_shared<uint8_t>(0xff);
      LinkRead read;
      read.address = bench.driver.config().aperture + (uint64_t{bench.refused_tag++} << 17);
      read.len = 0;
      read.size = 7;
      read.user = env.drive(1).config().requester;
      read.done = [resp](const std::vector<Beat>&, uint8_t r) { *resp = r; };
      env.link().post_read(1, std::move(read));
      return [&env, resp] {
        if (*resp == 0xff) return false;
        env.check(*resp == kRespSlverr, "read of a tag with no live command answered " + std::to_string(*resp));
        return true;
      };
    }
    case 4:
      return bench.offer(kInvalidation);
    default:
      return bench.offer(kPageResponse);
  }
}

// cycles from the first valid to the handshake, or from the rise of qacceptn
// for an offer made while stopped
void measure(PowerBench& bench, OfferTimes& times, unsigned kind, Mode mode,
             std::array<std::array<uint64_t, kChannels>, 3>& table) {
  Env& env = bench.env;
  const std::string name = std::string(offer_kinds()[kind].name) + ", " + mode_name(mode);
  if (mode == Mode::kRunning) {
    env.run_until([&] { return bench.models_idle(); }, 400'000, "outside models to go idle");
    env.step(50);
    env.check(bench.probe.gates_at_edge() == kAllGates,
              name + ": clocks closed before the offer: open " + gate_list(bench.probe.gates_at_edge()));
  } else {
    bench.wait_gated();
  }
  times.clear();
  std::function<bool()> done;
  if (mode == Mode::kStopped) {
    bench.stop();
    env.step(10);
    done = offer_kind(bench, kind);
    env.step(20);
    for (Channel c : offer_kinds()[kind].channels)
      env.check(!times.offers[c].taken, name + ": " + kChannelNames[c] + " taken while stopped");
    bench.exit_stop();
  } else {
    done = offer_kind(bench, kind);
  }
  env.run_until(done, 2000, name + " to be answered");
  for (Channel c : offer_kinds()[kind].channels) {
    const OfferTimes::Offer& offer = times.offers[c];
    env.check(offer.taken, name + ": no " + kChannelNames[c] + " handshake seen");
    const uint64_t from = mode == Mode::kStopped ? times.qacceptn_rise : offer.offered;
    env.check(offer.handshake >= from, name + ": " + kChannelNames[c] + " taken before qacceptn rose");
    table[static_cast<unsigned>(mode)][c] = offer.handshake - from;
  }
}

}  // namespace

// one offer at each wake input with every clock running, with every clock
// gated and while stopped; a gated port takes it one cycle later than a running
// one, never in its first cycle, and a stopped one as a running one would from
// the cycle qacceptn rises
VGD_TEST(power_wake_second_cycle) {
  PowerBench bench(env);
  OfferTimes& times = env.own<OfferTimes>();
  std::array<std::array<uint64_t, kChannels>, 3> table{};

  bench.policy(0xffff, false);
  for (unsigned kind = 0; kind < offer_kinds().size(); ++kind)
    measure(bench, times, kind, Mode::kRunning, table);
  bench.policy(8, false);
  for (Mode mode : {Mode::kGated, Mode::kStopped})
    for (unsigned kind = 0; kind < offer_kinds().size(); ++kind)
      measure(bench, times, kind, mode, table);

  std::string text;
  for (unsigned c = 0; c < kChannels; ++c)
    text += std::string(c ? "; " : "") + kChannelNames[c] + " " + std::to_string(table[0][c]) + "/" +
            std::to_string(table[1][c]) + "/" + std::to_string(table[2][c]);
  env.note("cycles to the handshake, running/gated/from the rise of qacceptn: " + text);

  for (unsigned c = 0; c < kChannels; ++c) {
    const uint64_t running = table[0][c];
    const uint64_t want_gated = std::max<uint64_t>(running, 1);
    env.check(table[1][c] == want_gated, std::string(kChannelNames[c]) + " taken " + std::to_string(table[1][c]) +
                                             " cycles after its valid at a gated bridge, want " +
                                             std::to_string(want_gated) + " (" + std::to_string(running) +
                                             " with every clock running)");
    env.check(table[2][c] == running, std::string(kChannelNames[c]) + " offered while stopped taken " +
                                          std::to_string(table[2][c]) + " cycles after qacceptn rose, want " +
                                          std::to_string(running) + " as with every clock running");
  }
  check_registered(env, bench.probe);
}

// stops asked while the bridge fills its free lists and clears its pin counts
// after reset are denied, with qactive high throughout
VGD_TEST(power_busy_after_reset) {
  WakeProbe& probe = env.own<WakeProbe>();
  env.dut().qreqn = 1;
  env.reset();
  const uint64_t start = env.cycle();
  constexpr uint64_t kBusyCycles = 2048;
  constexpr uint64_t kQactiveChecked = 2000;

  uint64_t qactive_low = 0;
  uint64_t first_low = 0;
  auto advance = [&] {
    env.step();
    // qactive is a flop, so its value after the edge is the next cycle's
    const uint64_t next = env.cycle() - start;
    if (next <= kQactiveChecked && !env.dut().qactive && qactive_low++ == 0) first_low = next;
  };
  env.check(env.dut().qactive, "qactive low in the first cycle after reset");

  // every offset is tried before any check fails
  const std::vector<uint64_t> stops = {1, 256, 1024, 1600, 2000};
  std::string accepted;
  for (uint64_t at : stops) {
    while (env.cycle() - start < at) advance();
    const size_t accepts = probe.accepts.size();
    const size_t denies = probe.denies.size();
    probe.qreqn = false;
    for (unsigned n = 0; probe.accepts.size() == accepts && probe.denies.size() == denies; ++n) {
      env.check(n < 64, "no answer to a stop asked " + std::to_string(at) + " cycles after reset");
      advance();
    }
    if (probe.accepts.size() > accepts) accepted += (accepted.empty() ? "" : ", ") + std::to_string(at);
    probe.qreqn = true;
    for (unsigned n = 0; probe.stopped || env.dut().qdeny; ++n) {
      env.check(n < 4, "Q-channel not back in run after the rise of qreqn");
      advance();
    }
  }
  env.note("qactive low in " + std::to_string(qactive_low) + " of the first " + std::to_string(kQactiveChecked) +
           " cycles after reset" + (qactive_low ? ", first in cycle " + std::to_string(first_low) : ""));
  env.check(accepted.empty(), "stops asked " + accepted + " cycles after reset were accepted, want a deny while " +
                                  "the bridge initializes");
  env.check(qactive_low == 0, "qactive low in cycle " + std::to_string(first_low) +
                                  " after reset, while the bridge initializes");

  // idle bridge after the clear
  while (env.cycle() - start < kBusyCycles + 300) advance();
  const size_t accepts = probe.accepts.size();
  const size_t denies = probe.denies.size();
  probe.qreqn = false;
  env.run_until([&] { return probe.accepts.size() > accepts || probe.denies.size() > denies; }, 64,
                "an answer to the stop after the clear");
  env.check(probe.accepts.size() > accepts, "stop denied " + std::to_string(kBusyCycles + 300) +
                                                " cycles after reset with nothing offered");
  env.step(10);
  probe.qreqn = true;
  env.run_until([&] { return !probe.stopped; }, 4, "run state after qreqn rose");
  env.step(10);
}

}  // namespace vgd
