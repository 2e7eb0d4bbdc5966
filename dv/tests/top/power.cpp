#include <cstdio>
#include <fstream>
#include <sstream>

#include "Vvgd_top___024root.h"
#include "common.h"
#include "verilated.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;
constexpr uint32_t kPolicyReset = 0x0100'0000;
constexpr uint32_t kPolicyFields = 0xffff'0001;

// wake and gating limits
constexpr uint64_t kWakeBound = 16;
constexpr uint64_t kIdleCycles = 2000;
constexpr double kGatedTarget = 95.0;

// gate order of the power monitor
constexpr unsigned kGates = 10;
const char* const kGateNames[kGates] = {"regs", "ring", "split", "atc", "ats", "sub", "inb", "cpl", "port", "rcv"};
constexpr unsigned kGateRegs = 0;
constexpr unsigned kGateInb = 6;

uint32_t policy(unsigned hysteresis, bool flush) { return (uint32_t{hysteresis} << 16) | (flush ? 1u : 0u); }

unsigned gates_open(Vvgd_top& dut) { return dut.rootp->vgd_top__DOT__u_power_monitor__DOT__gates_open; }

bool write_gate_open(Vvgd_top& dut) { return dut.rootp->vgd_top__DOT__u_power_monitor__DOT__write_gate_open; }
bool walker_gate_open(Vvgd_top& dut) { return dut.rootp->vgd_top__DOT__u_power_monitor__DOT__walker_gate_open; }

std::string gate_list(unsigned open) {
  std::string text;
  for (unsigned g = 0; g < kGates; ++g)
    if (open & (1u << g)) text += std::string(text.empty() ? "" : " ") + kGateNames[g];
  return text.empty() ? "none" : text;
}

std::string bridge_state(Vvgd_top& dut) {
  return " (qactive " + std::to_string(dut.qactive) + ", clocks open: " + gate_list(gates_open(dut)) + ")";
}

bool input_valid(const Vvgd_top& dut) {
  return dut.s_axil_awvalid || dut.s_axil_wvalid || dut.s_axil_arvalid || dut.s_axi_awvalid || dut.s_axi_wvalid ||
         dut.s_axi_arvalid || dut.ats_inv_valid || dut.ats_tcpl_valid || dut.ats_prgrsp_valid;
}

struct Wake {
  uint64_t start = 0;     // first cycle of AWVALID
  uint64_t accepted = 0;  // AW handshake
  uint64_t from = 0;      // AWVALID, or the rise of qreqn when it waited on a stop
  bool gated = false;     // inbound clock closed in the cycle before AWVALID rose
  bool stopped = false;
  uint64_t latency() const { return accepted - from; }
};

struct TranslationRequest {
  uint64_t cycle = 0;
  uint32_t pasid = 0;
  uint64_t vpn = 0;
};

// The testbench side of the Q-channel, and a recorder of what the power
// manager shows at the ports and at the clock gates. Registered last, so it
// sees the valids the other models drive in the same cycle.
class PowerProbe : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;

  // controller
  bool qreqn = true;
  std::function<bool(Vvgd_top&)> watch;  // marks the first cycle a stimulus is offered
  int lower_after_watch = -1;            // drop qreqn this many cycles after it, if >= 0
  uint64_t watch_cycle = kNever;

  // counts in probe cycles, which go on while the environment is held
  uint64_t ticks = 0;
  uint64_t qreqn_fall = kNever;
  uint64_t qreqn_rise = kNever;
  std::vector<uint64_t> accepts;
  std::vector<uint64_t> denies;
  bool stopped = false;
  uint64_t qactive_idle_high = 0;  // stopped, nothing offered, qactive high
  uint64_t writes_while_denied = 0;
  uint64_t cycles_with_gate_closed = 0;
  uint64_t last_input_transfer = kNever;
  std::vector<Wake> wakes;
  std::vector<TranslationRequest> translations;
  bool qactive_at_fall = false;
  unsigned gates_at_fall = 0;
  bool first_out_of_reset = false;
  bool run_state_after_reset = true;

  void drive(Vvgd_top& dut) override {
    if (watch && watch_cycle == kNever && watch(dut)) {
      watch_cycle = ticks;
      if (lower_after_watch >= 0) lower_at_ = ticks + lower_after_watch;
    }
    if (lower_at_ == ticks) {
      qreqn = false;
      lower_at_ = kNever;
    }
    if (pin_ && !qreqn) qreqn_fall = ticks;
    if (!pin_ && qreqn) qreqn_rise = ticks;
    pin_ = qreqn;
    dut.qreqn = qreqn;
  }

  void sample(Vvgd_top& dut) override {
    if (first_out_of_reset) {
      run_state_after_reset = dut.qacceptn && !dut.qdeny;
      first_out_of_reset = false;
    }
    if (!dut.qacceptn && last_qacceptn_) accepts.push_back(ticks);
    if (dut.qdeny && !last_qdeny_) denies.push_back(ticks);
    last_qacceptn_ = dut.qacceptn;
    last_qdeny_ = dut.qdeny;
    stopped = !dut.qacceptn;
    if (ticks == qreqn_fall) {
      qactive_at_fall = dut.qactive;
      gates_at_fall = gates_open(dut);
    }
    if (stopped && !dut.qreqn && !input_valid(dut) && dut.qactive) ++qactive_idle_high;

    bool write = (dut.m_mem_awvalid && dut.m_mem_awready) || (dut.m_up_awvalid && dut.m_up_awready);
    if (write && dut.qdeny) ++writes_while_denied;
    if (gates_open(dut) != (1u << kGates) - 1) ++cycles_with_gate_closed;
    if ((dut.s_axil_awvalid && dut.s_axil_awready) || (dut.s_axil_wvalid && dut.s_axil_wready) ||
        (dut.s_axil_arvalid && dut.s_axil_arready) || (dut.s_axi_awvalid && dut.s_axi_awready) ||
        (dut.s_axi_wvalid && dut.s_axi_wready) || (dut.s_axi_arvalid && dut.s_axi_arready) ||
        (dut.ats_inv_valid && dut.ats_inv_ready))
      last_input_transfer = ticks;
    if (dut.ats_treq_valid && dut.ats_treq_ready)
      translations.push_back({ticks, dut.ats_treq_pasid, static_cast<uint64_t>(dut.ats_treq_vpn)});

    // inbound write address; the gate is judged from the cycle before the valid
    bool inbound_open = gates_open(dut) & (1u << kGateInb);
    if (dut.s_axi_awvalid && !aw_waiting_) {
      aw_waiting_ = true;
      aw_ = Wake{};
      aw_.start = ticks;
      aw_.gated = !inbound_open_before_;
      aw_.stopped = !dut.qacceptn;
    }
    if (aw_waiting_ && dut.s_axi_awvalid && dut.s_axi_awready) {
      aw_.accepted = ticks;
      aw_.from = aw_.start;
      if (aw_.stopped) aw_.from = std::max(aw_.start, qreqn_rise == kNever ? 0 : qreqn_rise);
      wakes.push_back(aw_);
      aw_waiting_ = false;
    }
    inbound_open_before_ = inbound_open;
    ++ticks;
  }

  void reset() override {
    aw_waiting_ = false;
    inbound_open_before_ = true;
    lower_at_ = kNever;
    last_qacceptn_ = true;
    last_qdeny_ = false;
    stopped = false;
  }

  void arm(std::function<bool(Vvgd_top&)> predicate, int lower_after) {
    watch = std::move(predicate);
    watch_cycle = kNever;
    lower_after_watch = lower_after;
  }

 private:
  bool pin_ = true;
  uint64_t lower_at_ = kNever;
  bool last_qacceptn_ = true;
  bool last_qdeny_ = false;
  bool aw_waiting_ = false;
  bool inbound_open_before_ = true;
  Wake aw_;
};

// Stopped cycles and the exit cycle are clocked here, with every model driven
// and sampled in the environment's order; the environment's cycle count stands
// still meanwhile.
void clock_held(Env& env, PowerProbe& probe) {
  Vvgd_top& dut = env.dut();
  std::vector<ClockedModel*> models = {&env.lite()};
  for (unsigned d = 0; d < 8; ++d) models.push_back(&env.drive(d));
  models.push_back(&env.link());
  models.push_back(&env.hbm());
  models.push_back(&env.host());
  models.push_back(&env.agent());
  models.push_back(&probe);

  auto eval = [&] {
    dut.eval();
    if (dut.contextp()->gotError()) env.fail("DUT assertion failed, message in the log above");
  };
  for (ClockedModel* model : models) model->drive(dut);
  eval();
  for (ClockedModel* model : models) model->sample(dut);
  dut.clk = 1;
  eval();
  dut.clk = 0;
  eval();

  auto first = [&](const std::vector<std::string>& errors) {
    if (!errors.empty()) env.fail(errors.front());
  };
  first(env.link().errors());
  first(env.hbm().errors());
  first(env.host().errors());
  for (unsigned d = 0; d < 8; ++d) first(env.drive(d).errors());
}

void tick(Env& env, PowerProbe& probe) {
  bool held = !env.in_reset() && (!env.dut().qacceptn || probe.stopped);
  if (held)
    clock_held(env, probe);
  else
    env.step();
}

void run(Env& env, PowerProbe& probe, uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) tick(env, probe);
}

void run_until(Env& env, PowerProbe& probe, const std::function<bool()>& done, uint64_t max_cycles,
               const std::string& what) {
  for (uint64_t n = 0; !done(); ++n) {
    if (n >= max_cycles)
      env.fail("watchdog: " + what + " not reached within " + std::to_string(max_cycles) + " cycles");
    tick(env, probe);
  }
}

bool models_idle(Env& env) {
  if (!env.lite().idle() || !env.link().idle() || !env.hbm().idle() || !env.host().idle() || !env.agent().idle())
    return false;
  for (unsigned d = 0; d < 8; ++d)
    if (!env.drive(d).idle()) return false;
  return true;
}

bool all_done(Env& env, const std::vector<unsigned>& ids) {
  for (unsigned id : ids)
    if (!env.scoreboard().done(id)) return false;
  return true;
}

void wait_done(Env& env, PowerProbe& probe, const std::vector<unsigned>& ids, uint64_t max_cycles) {
  run_until(env, probe, [&] { return all_done(env, ids); }, max_cycles,
            std::to_string(ids.size()) + " requests to complete");
}

void settle(Env& env, PowerProbe& probe, uint64_t quiet) {
  run_until(env, probe, [&] { return models_idle(env); }, 400'000, "outside models to go idle");
  run(env, probe, quiet);
}

enum class Answer { kAccept, kDeny };

const char* answer_name(Answer answer) { return answer == Answer::kAccept ? "accept" : "deny"; }

struct AnswerMark {
  size_t accepts = 0;
  size_t denies = 0;
};

AnswerMark mark(const PowerProbe& probe) { return {probe.accepts.size(), probe.denies.size()}; }

// waits for the answer to a qreqn fall made after the mark
Answer wait_answer(Env& env, PowerProbe& probe, AnswerMark since, uint64_t max_cycles) {
  size_t accepts = since.accepts;
  size_t denies = since.denies;
  run_until(env, probe, [&] { return probe.accepts.size() > accepts || probe.denies.size() > denies; }, max_cycles,
            "an answer to qreqn");
  return probe.accepts.size() > accepts ? Answer::kAccept : Answer::kDeny;
}

Answer request_stop(Env& env, PowerProbe& probe, uint64_t max_cycles = 5000) {
  env.check(probe.qreqn, "qreqn already low");
  AnswerMark since = mark(probe);
  probe.qreqn = false;
  return wait_answer(env, probe, since, max_cycles);
}

void raise_qreqn(Env& env, PowerProbe& probe) {
  probe.qreqn = true;
  run_until(env, probe, [&] { return !probe.stopped && !env.dut().qdeny; }, 4, "run state after qreqn rose");
}

// the free lists fill during the first 1,024 cycles after reset, which counts as work
constexpr uint64_t kFillCycles = 1100;
constexpr uint64_t kTableInitCycles = 2048;

PowerProbe& start(Env& env) {
  PowerProbe& probe = env.own<PowerProbe>();
  env.dut().qreqn = 1;
  env.reset();
  env.step(kFillCycles);
  return probe;
}

// read, change the two fields and write back, as the driver does
void write_policy(Env& env, unsigned hysteresis, bool flush) {
  uint32_t value = env.reg_read(kRegPowerPolicy);
  value = (value & ~kPolicyFields) | policy(hysteresis, flush);
  env.reg_write(kRegPowerPolicy, value);
  env.check(env.reg_read(kRegPowerPolicy) == policy(hysteresis, flush), "POWER_POLICY did not read back");
}

void bring_up(Env& env, Driver& driver, const std::vector<unsigned>& rings) {
  driver.bring_up();
  for (unsigned ring : rings) {
    RingConfig config;
    config.pasid = kPasid;
    config.size_log2 = 6;
    config.credit = 16;
    driver.setup_ring(ring, config);
  }
  (void)env;
}

std::vector<unsigned> traffic(Env& env, PowerProbe& probe, Driver& driver, Buffers& buffers, unsigned count,
                              const std::vector<unsigned>& rings, unsigned max_blocks = 64) {
  TrafficShape shape;
  shape.rings = rings;
  shape.max_blocks = max_blocks;
  auto ids = post_random(env, driver, buffers, count, shape);
  for (unsigned ring : rings) driver.doorbell(ring);
  wait_done(env, probe, ids, 1'000'000);
  check_all(env, driver, ids);
  return ids;
}

// a write the inbound rules refuse with SLVERR: no live command in the window
LinkWrite refused_write(Env& env, const Driver& driver, unsigned tag, uint8_t* resp) {
  uint64_t window = driver.config().aperture + (uint64_t{tag} << 17);
  LinkWrite write = Link::make_write(window, 128, env.drive(1).config().requester,
                                     [](unsigned offset) { return static_cast<uint8_t>(offset * 3); });
  write.done = [resp](uint8_t r) { *resp = r; };
  return write;
}

bool in_page(const TranslationRequest& request, uint32_t pasid, uint64_t va, uint64_t bytes) {
  uint64_t address = request.vpn << 12;
  return request.pasid == pasid && address >= va && address < va + bytes;
}

unsigned count_translations(const PowerProbe& probe, uint64_t since, uint32_t pasid, uint64_t va, uint64_t bytes) {
  unsigned count = 0;
  for (const TranslationRequest& request : probe.translations)
    if (request.cycle >= since && in_page(request, pasid, va, bytes)) ++count;
  return count;
}

struct FlopTable {
  uint64_t total = 0;
  std::array<uint64_t, kGates> gated{};
  uint64_t always_on = 0;
  uint64_t write_path = 0;
  uint64_t walker = 0;
  std::vector<std::string> unknown;
};

// per-unit flop counts from the synthesis of this build; a missing or unreadable table fails the test
FlopTable load_flops(Env& env) {
  const std::string path = Env::write_path_build ? "dv/tests/cases/flops_rw.tsv" : "dv/tests/cases/flops_ro.tsv";
  std::ifstream file(path);
  if (!file) env.fail("flop table " + path + " is missing");
  FlopTable table;
  std::string line;
  unsigned rows = 0;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string name;
    std::string count_text;
    std::string rest;
    if (fields >> name >> count_text)
      count_text.erase(std::remove(count_text.begin(), count_text.end(), ','), count_text.end());
    if (name == "instance" && count_text == "flops" && rows == 0) continue;
    if (name.empty() || count_text.empty() || (fields >> rest) ||
        count_text.find_first_not_of("0123456789") != std::string::npos)
      env.fail("unparsed line in " + path + ": " + line);
    uint64_t count = std::stoull(count_text);
    std::string unit = name.rfind("u_", 0) == 0 ? name.substr(2) : name;
    ++rows;
    table.total += count;
    if (unit == "pwr") {
      table.always_on += count;
      continue;
    }
    if (unit == "wrp") {
      table.write_path += count;
      continue;
    }
    if (unit == "sgl") {
      table.walker += count;
      continue;
    }
    if (unit == "mem_port" || unit == "up_port") unit = "port";
    bool found = false;
    for (unsigned g = 0; g < kGates && !found; ++g) {
      if (unit != kGateNames[g]) continue;
      table.gated[g] += count;
      found = true;
    }
    // flops the table cannot place behind a gate count as ungated
    if (!found) table.unknown.push_back(name);
  }
  if (rows == 0 || table.total == 0) env.fail("flop table " + path + " holds no flops");
  if (Env::write_path_build && table.write_path == 0) env.fail("flop table " + path + " has no write path row");
  if (!Env::write_path_build && table.write_path != 0) env.fail("flop table " + path + " has a write path row");
  if (table.walker == 0) env.fail("flop table " + path + " has no walker row");
  return table;
}

std::string percent_text(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%.1f", value);
  return text;
}

}  // namespace

// share of flop bits behind a closed gate after traffic and 2,000 idle cycles
VGD_TEST(power_idle_gating) {
  PowerProbe& probe = start(env);
  set_drive_latency(env, 200, 400);
  Driver driver(env);
  bring_up(env, driver, {0, 21, 50});
  env.check(env.reg_read(kRegPowerPolicy) == kPolicyReset, "POWER_POLICY not at its reset value");
  env.check(gates_open(env.dut()) != 0, "no clock gate open while registers are being written");

  Buffers buffers(driver, kPasid);
  traffic(env, probe, driver, buffers, 30, {0, 21, 50}, 96);
  settle(env, probe, 0);
  run(env, probe, kIdleCycles);

  unsigned open = gates_open(env.dut());
  FlopTable flops = load_flops(env);
  uint64_t gated = 0;
  for (unsigned g = 0; g < kGates; ++g) {
    if (!(open & (1u << g))) gated += flops.gated[g];
    env.note(std::string("gate ") + kGateNames[g] + (open & (1u << g) ? " open, " : " closed, ") +
             std::to_string(flops.gated[g]) + " flop bits");
  }
  if (Env::write_path_build) {
    bool write_open = write_gate_open(env.dut());
    if (!write_open) gated += flops.write_path;
    env.note(std::string("gate wrp ") + (write_open ? "open, " : "closed, ") + std::to_string(flops.write_path) +
             " flop bits");
  }
  bool walker_open = walker_gate_open(env.dut());
  if (!walker_open) gated += flops.walker;
  env.note(std::string("gate sgl ") + (walker_open ? "open, " : "closed, ") + std::to_string(flops.walker) +
           " flop bits");
  env.note("always-on power manager " + std::to_string(flops.always_on) + " flop bits");
  for (const std::string& name : flops.unknown) env.note("flop table row " + name + " has no gate, counted ungated");
  double share = 100.0 * static_cast<double>(gated) / static_cast<double>(flops.total);
  std::printf("FIGURE idle_gating: %s%% of %llu flop bits gated after 2,000 idle cycles (target 95%%)\n",
              percent_text(share).c_str(), static_cast<unsigned long long>(flops.total));
  env.check(share >= kGatedTarget, "idle gating " + percent_text(share) + "% below the target of 95% (open: " +
                                       gate_list(open) + ")");
  env.check(probe.accepts.empty() && probe.denies.empty(), "Q-channel answered with qreqn high");
}

// inbound write address accepted within 16 cycles of AWVALID at a gated bridge
// and of the rise of qreqn after a stop
VGD_TEST(power_wake) {
  PowerProbe& probe = start(env);
  Driver driver(env);
  bring_up(env, driver, {3});
  uint32_t rejects = env.reg_read(kRegRejectCount);

  // refused writes at an idle bridge
  for (unsigned round = 0; round < 4; ++round) {
    settle(env, probe, kIdleCycles);
    env.check(!(gates_open(env.dut()) & (1u << kGateInb)),
              "inbound clock still open after 2,000 idle cycles" + bridge_state(env.dut()));
    uint8_t resp = 0xff;
    env.link().post_write(1, refused_write(env, driver, 400 + round, &resp));
    run_until(env, probe, [&] { return resp != 0xff; }, 2000, "refused write response");
    env.check(resp == kRespSlverr, "write to a tag with no live command answered " + std::to_string(resp));
  }
  env.check(env.reg_read(kRegRejectCount) == rejects + 4, "REJECT_COUNT did not count the four refused writes");

  // data writes after a long drive latency, with a short hysteresis so that
  // the inbound clock closes while the drive works
  write_policy(env, 8, false);
  set_drive_latency(env, 3000, 0);
  Buffers buffers(driver, kPasid);
  for (unsigned round = 0; round < 4; ++round) {
    TrafficShape shape;
    shape.rings = {3};
    shape.max_blocks = 24;
    auto ids = post_random(env, driver, buffers, 1, shape);
    driver.doorbell(3);
    wait_done(env, probe, ids, 200'000);
    check_all(env, driver, ids);
    settle(env, probe, 200);
  }

  // a write offered while stopped
  for (unsigned round = 0; round < 3; ++round) {
    settle(env, probe, 300);
    env.check(request_stop(env, probe) == Answer::kAccept,
            "stop denied at an idle bridge" + bridge_state(env.dut()));
    run(env, probe, 10 + 20 * round);
    uint8_t resp = 0xff;
    env.link().post_write(1, refused_write(env, driver, 600 + round, &resp));
    run(env, probe, 25);
    env.check(probe.stopped && resp == 0xff, "write taken while stopped");
    raise_qreqn(env, probe);
    run_until(env, probe, [&] { return resp != 0xff; }, 2000, "refused write response after the stop");
    env.check(resp == kRespSlverr, "write offered while stopped answered " + std::to_string(resp));
  }
  env.check(env.reg_read(kRegRejectCount) == rejects + 7,
            "REJECT_COUNT did not count the writes offered while stopped");

  uint64_t worst = 0;
  unsigned gated = 0;
  unsigned stopped = 0;
  for (const Wake& wake : probe.wakes) {
    if (!wake.gated && !wake.stopped) continue;
    gated += wake.gated && !wake.stopped;
    stopped += wake.stopped;
    worst = std::max(worst, wake.latency());
  }
  std::printf("FIGURE wake: %llu cycles worst (target 16)\n", static_cast<unsigned long long>(worst));
  env.note(std::to_string(gated) + " writes met a closed inbound clock, " + std::to_string(stopped) +
           " waited on a stop, " + std::to_string(probe.wakes.size()) + " writes in all");
  env.check(gated >= 4 && stopped == 3, "too few wakes measured");
  env.check(worst <= kWakeBound, "wake took " + std::to_string(worst) + " cycles, bound 16");
}

// accept at an idle bridge, stopped state, wake valid, exit; deny while work
// is in flight and accept once it has drained
VGD_TEST(power_qchannel) {
  PowerProbe& probe = start(env);
  set_drive_latency(env, 400, 800);
  Driver driver(env);
  bring_up(env, driver, {2, 40});
  Buffers buffers(driver, kPasid);
  traffic(env, probe, driver, buffers, 12, {2, 40});
  settle(env, probe, 300);

  // accept in the cycle after qreqn falls, with the flush off
  env.check(request_stop(env, probe) == Answer::kAccept,
            "stop denied at an idle bridge" + bridge_state(env.dut()));
  env.check(probe.accepts.back() == probe.qreqn_fall + 1,
            "qacceptn fell " + std::to_string(probe.accepts.back() - probe.qreqn_fall) + " cycles after qreqn");
  run(env, probe, 50);
  env.check(gates_open(env.dut()) == 0, "clock open while stopped: " + gate_list(gates_open(env.dut())));
  env.check(!env.dut().qactive, "qactive high while stopped with nothing offered");

  // a register read offered while stopped waits for the exit
  bool read_done = false;
  uint32_t id = 0;
  env.lite().post_read(kRegId, [&](uint32_t value, uint8_t) {
    read_done = true;
    id = value;
  });
  run(env, probe, 30);
  env.check(env.dut().qactive && !read_done, "stopped bridge took a read or kept qactive low");
  raise_qreqn(env, probe);
  run_until(env, probe, [&] { return read_done; }, 100, "register read after the exit");
  env.check(id == kIdValue, "ID read after the exit returned the wrong value");

  // deny while requests are in flight; the bridge keeps running
  auto ids = post_random(env, driver, buffers, 24, TrafficShape{{2, 40}, 0xff, 128});
  driver.doorbell(2);
  driver.doorbell(40);
  run(env, probe, 600);
  env.check(!all_done(env, ids), "requests ended before the stop was asked");
  env.check(request_stop(env, probe) == Answer::kDeny, "stop accepted with requests in flight");
  env.check(probe.denies.back() == probe.qreqn_fall + 1,
            "qdeny rose " + std::to_string(probe.denies.back() - probe.qreqn_fall) + " cycles after qreqn");
  uint64_t writes = probe.writes_while_denied;
  run(env, probe, 1500);
  env.check(probe.writes_while_denied > writes, "no data written while the stop was denied");
  raise_qreqn(env, probe);

  // the controller asks again until the bridge accepts
  unsigned denied = 1;
  for (;;) {
    run(env, probe, 300);
    Answer answer = request_stop(env, probe);
    if (answer == Answer::kAccept) break;
    ++denied;
    env.check(denied < 200, "stop still denied after the traffic drained" + bridge_state(env.dut()));
    run(env, probe, 5);
    raise_qreqn(env, probe);
  }
  env.check(all_done(env, ids), "stop accepted before every request ended");
  env.check(env.hbm().idle() && env.host().idle() && env.link().idle() && env.agent().idle(),
            "stop accepted with an access outstanding");
  env.note("accepted after " + std::to_string(denied) + " denials");
  run(env, probe, 40);
  raise_qreqn(env, probe);
  check_all(env, driver, ids);
  env.check(probe.qactive_idle_high == 0,
            "qactive high in " + std::to_string(probe.qactive_idle_high) + " stopped cycles with nothing offered");
}

// Pending descriptors are in flight only while their ring may fetch them. Four
// wait behind the tail of ring 3 while it cannot fetch, and a stop is asked
// for once the bridge is otherwise idle.
VGD_TEST(power_pending_descriptors) {
  PowerProbe& probe = start(env);
  set_drive_latency(env, 100, 50);
  Driver driver(env);
  bring_up(env, driver, {3});
  Buffers buffers(driver, kPasid);
  run(env, probe, kTableInitCycles);

  uint16_t tag = 1;
  auto descriptor = [&]() {
    const uint64_t dst = buffers.destination(4096, PageSize::k4K, false);
    const Descriptor d = read_descriptor(tag % 8, 1, 0x100 * tag, 7, dst, buffers.completion(), tag, kPasid, true);
    ++tag;
    return d;
  };
  auto ask = [&](const std::string& name, const std::vector<unsigned>& ids) {
    settle(env, probe, 300);
    for (unsigned id : ids) env.check(!env.scoreboard().done(id), name + ": a pending descriptor was carried out");
    env.check(request_stop(env, probe) == Answer::kAccept,
              name + ": stop denied with descriptors pending that the ring may not fetch" + bridge_state(env.dut()));
    run(env, probe, 20);
    raise_qreqn(env, probe);
  };

  struct Hold {
    const char* name;
    uint32_t address;
    uint32_t held;
    uint32_t released;
  };
  const Hold holds[] = {
      {"ring enable clear", ring_ctrl_reg(3), 2, 3},
      {"CTRL.enable clear", kRegCtrl, 0, 1},
      {"CREDIT zero", ring_reg(3, 0x14), 0, 16},
  };
  for (const Hold& hold : holds) {
    env.reg_write(hold.address, hold.held);
    std::vector<unsigned> ids;
    for (unsigned i = 0; i < 4; ++i) ids.push_back(driver.post(3, descriptor()));
    driver.doorbell(3);
    ask(hold.name, ids);
    env.reg_write(hold.address, hold.released);
    wait_done(env, probe, ids, 200'000);
    check_all(env, driver, ids);
  }

  // halted by CPL_ALIGN, with the descriptors behind it waiting
  const uint16_t bad_index = driver.tail(3);
  Descriptor bad = descriptor();
  bad.cpl_va += 8;
  driver.post(3, bad);
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 3; ++i) ids.push_back(driver.post(3, descriptor()));
  driver.doorbell(3);
  env.check(driver.wait_halt(3, 50'000) == kHaltCplAlign, "halt cause is not CPL_ALIGN");
  ask("ring halted", ids);
  Descriptor fixed = bad;
  fixed.cpl_va -= 8;
  ids.push_back(driver.replace(3, bad_index, fixed));
  driver.clear_interrupt(3);
  driver.clear_halt(3);
  wait_done(env, probe, ids, 200'000);
  check_all(env, driver, ids);
}

// a stop racing a doorbell, an inbound write and an invalidation, the valid
// one cycle before, in the same cycle and after the fall of qreqn
VGD_TEST(power_qchannel_race) {
  PowerProbe& probe = start(env);
  set_drive_latency(env, 300, 300);
  Driver driver(env);
  bring_up(env, driver, {7});
  Buffers buffers(driver, kPasid);
  traffic(env, probe, driver, buffers, 6, {7});
  uint32_t rejects = env.reg_read(kRegRejectCount);
  unsigned refused = 0;

  enum class Kind { kDoorbell, kInbound, kInvalidation };
  const char* const kind_names[] = {"doorbell", "inbound write", "invalidation"};
  struct Case {
    Kind kind;
    int offset;  // cycle of the first valid minus the cycle qreqn is first low
    bool flush;
  };
  std::vector<Case> cases;
  for (Kind kind : {Kind::kDoorbell, Kind::kInbound, Kind::kInvalidation})
    for (int offset : {-1, 0, 1, 2}) cases.push_back({kind, offset, false});
  cases.push_back({Kind::kDoorbell, 1, true});
  cases.push_back({Kind::kInbound, 0, true});
  cases.push_back({Kind::kInvalidation, 1, true});

  std::vector<unsigned> ids;
  unsigned tag = 700;
  for (const Case& race : cases) {
    std::string name = std::string(kind_names[static_cast<int>(race.kind)]) + " at offset " +
                       std::to_string(race.offset) + (race.flush ? " with flush" : "");
    write_policy(env, 256, race.flush);

    // the models read idle while a posted request is still inside the bridge
    wait_done(env, probe, ids, 400'000);
    settle(env, probe, 400);
    if (env.dut().qactive) {
      std::string state = bridge_state(env.dut());
      uint64_t from = probe.ticks;
      run_until(env, probe, [&] { return !env.dut().qactive; }, 100'000, name + ": qactive to fall");
      env.fail(name + ": bridge busy 400 cycles after the previous case ended" + state + ", qactive fell " +
               std::to_string(probe.ticks - from) + " cycles later");
    }

    uint8_t resp = 0xff;
    bool written = false;
    std::function<bool(Vvgd_top&)> offered;
    std::function<void()> launch;
    switch (race.kind) {
      case Kind::kDoorbell: {
        TrafficShape shape;
        shape.rings = {7};
        shape.max_blocks = 16;
        auto more = post_random(env, driver, buffers, 1, shape);
        ids.insert(ids.end(), more.begin(), more.end());
        offered = [](Vvgd_top& dut) { return dut.s_axil_awvalid || dut.s_axil_wvalid; };
        launch = [&] {
          env.lite().post_write(0x2000 + 4 * 7, driver.tail(7), [&](uint32_t, uint8_t r) {
            written = true;
            resp = r;
          });
        };
        break;
      }
      case Kind::kInbound:
        offered = [](Vvgd_top& dut) { return static_cast<bool>(dut.s_axi_awvalid); };
        launch = [&] { env.link().post_write(1, refused_write(env, driver, tag++, &resp)); };
        ++refused;
        break;
      case Kind::kInvalidation: {
        uint64_t page = buffers.destination(4096, PageSize::k4K, false);
        offered = [](Vvgd_top& dut) { return static_cast<bool>(dut.ats_inv_valid); };
        launch = [&, page] { env.check(env.agent().invalidate_range(kPasid, page, 12), "invalidation not queued"); };
        break;
      }
    }

    AnswerMark since = mark(probe);
    if (race.offset <= 0) {
      probe.arm(offered, -race.offset);
      launch();
    } else {
      probe.arm(offered, -1);
      probe.qreqn = false;
      run(env, probe, race.offset);
      launch();
    }
    Answer answer = wait_answer(env, probe, since, 5000);
    run_until(env, probe, [&] { return probe.watch_cycle != kNever; }, 100, name + ": stimulus offered");
    int64_t offset = static_cast<int64_t>(probe.watch_cycle) - static_cast<int64_t>(probe.qreqn_fall);
    env.check(offset == race.offset, name + ": valid came at offset " + std::to_string(offset));
    // with the flush the decision is taken again after it, so a valid in the flush denies (Power)
    Answer want = (offset <= 0 || race.flush) ? Answer::kDeny : Answer::kAccept;
    env.check(answer == want,
              name + ": " + answer_name(answer) + ", expected " + answer_name(want) + "; when qreqn fell qactive " +
                  std::to_string(probe.qactive_at_fall) + ", clocks open: " + gate_list(probe.gates_at_fall));
    probe.arm(nullptr, -1);

    run(env, probe, 20);
    if (answer == Answer::kAccept) {
      env.check(env.dut().qactive, name + ": qactive low while stopped with a valid offered");
      env.check(probe.last_input_transfer == kNever || probe.last_input_transfer <= probe.qreqn_fall,
                name + ": transfer taken after qreqn fell and before the exit");
    }
    raise_qreqn(env, probe);
    settle(env, probe, 0);
    if (race.kind == Kind::kDoorbell)
      env.check(written && resp == kRespOkay, name + ": doorbell write not answered OKAY");
    if (race.kind == Kind::kInbound)
      env.check(resp == kRespSlverr, name + ": refused write answered " + std::to_string(resp));
  }
  wait_done(env, probe, ids, 400'000);
  check_all(env, driver, ids);
  env.check(env.reg_read(kRegRejectCount) == rejects + refused, "REJECT_COUNT did not count the refused writes");
}

namespace {

// a warm 2 MiB page and completion page, a stop with POWER_POLICY[0] as given,
// then a request to the same pages; counts the agent requests it makes
void atc_across_stop(Env& env, bool flush) {
  PowerProbe& probe = start(env);
  set_drive_latency(env, 200, 0);
  Driver driver(env);
  bring_up(env, driver, {12});
  write_policy(env, 256, flush);
  Buffers buffers(driver, kPasid);
  const uint64_t page = buffers.destination(4096, PageSize::k2M, false);
  const uint64_t record = buffers.completion();
  const uint64_t record_page = record & ~uint64_t{0xfff};
  auto request = [&](uint64_t offset, uint16_t tag) {
    unsigned id = driver.submit(12, read_descriptor(0, 1, 0x1000 + tag * 64, 7, page + offset,
                                                    tag == 1 ? record : buffers.completion(), tag, kPasid));
    wait_done(env, probe, {id}, 200'000);
    check_all(env, driver, {id});
  };

  uint64_t since = probe.ticks;
  request(0, 1);
  env.check(count_translations(probe, since, kPasid, page, 0x20'0000) >= 1, "cold page not requested from the agent");
  env.check(count_translations(probe, since, kPasid, record_page, 0x1000) >= 1,
            "cold completion page not requested from the agent");

  // the same pages again without a stop stay cached
  since = probe.ticks;
  request(0x10000, 2);
  env.check(count_translations(probe, since, kPasid, page, 0x20'0000) == 0, "warm page requested again without a stop");
  env.check(count_translations(probe, since, kPasid, record_page, 0x1000) == 0,
            "warm completion page requested again without a stop");

  settle(env, probe, 300);
  env.check(request_stop(env, probe) == Answer::kAccept,
            "stop denied at an idle bridge" + bridge_state(env.dut()));
  run(env, probe, 100);
  raise_qreqn(env, probe);
  run(env, probe, 50);

  since = probe.ticks;
  request(0x20000, 3);
  unsigned data = count_translations(probe, since, kPasid, page, 0x20'0000);
  unsigned records = count_translations(probe, since, kPasid, record_page, 0x1000);
  env.note("after the stop: " + std::to_string(data) + " data and " + std::to_string(records) +
           " record translation requests");
  if (flush) {
    env.check(data >= 1, "flushed ATC answered the warm data page without the agent");
    env.check(records >= 1, "flushed ATC answered the warm completion page without the agent");
  } else {
    env.check(data == 0, "retained ATC asked the agent again for the warm data page");
    env.check(records == 0, "retained ATC asked the agent again for the warm completion page");
  }
}

}  // namespace

VGD_TEST(power_atc_retained) { atc_across_stop(env, false); }

VGD_TEST(power_atc_flushed) { atc_across_stop(env, true); }

// POWER_POLICY fields, reset value and refused partial writes, and the
// hysteresis seen at the register clock gate
VGD_TEST(power_policy_register) {
  PowerProbe& probe = start(env);
  env.check(env.reg_read(kRegPowerPolicy) == kPolicyReset, "POWER_POLICY reset value");
  Driver driver(env);
  bring_up(env, driver, {1});
  Buffers buffers(driver, kPasid);
  traffic(env, probe, driver, buffers, 2, {1});

  for (unsigned hysteresis : {4u, 64u, 300u}) {
    write_policy(env, hysteresis, false);
    settle(env, probe, hysteresis + 200);
    env.check(gates_open(env.dut()) == 0, "clock open at an idle bridge: " + gate_list(gates_open(env.dut())));

    // the register read wakes the register unit; its gate closes after the hysteresis
    bool read_done = false;
    uint32_t id = 0;
    env.lite().post_read(kRegId, [&](uint32_t value, uint8_t) {
      read_done = true;
      id = value;
    });
    run_until(env, probe, [&] { return read_done; }, 100, "register read at a gated bridge");
    env.check(id == kIdValue, "ID read at a gated bridge returned the wrong value");
    uint64_t last = probe.ticks - 1;
    run_until(env, probe, [&] { return !(gates_open(env.dut()) & (1u << kGateRegs)); }, hysteresis + 100,
              "register clock to close");
    uint64_t closed = probe.ticks;
    env.note("hysteresis " + std::to_string(hysteresis) + ": register clock closed " + std::to_string(closed - last) +
             " cycles after the read data");
    env.check(closed - last >= hysteresis, "register clock closed before the hysteresis ran out");
    env.check(closed - last <= hysteresis + 16, "register clock closed late");
  }

  // fields, and a partial write refused
  env.reg_write(kRegPowerPolicy, 0xffff'ffff);
  env.check(env.reg_read(kRegPowerPolicy) == kPolicyFields, "POWER_POLICY bits outside the fields do not read zero");
  bool done = false;
  uint8_t resp = 0;
  LiteMaster::Op partial;
  partial.write = true;
  partial.address = kRegPowerPolicy;
  partial.data = policy(9, false);
  partial.strobe = 0x3;
  partial.done = [&](uint32_t, uint8_t r) {
    done = true;
    resp = r;
  };
  env.lite().post(partial);
  run_until(env, probe, [&] { return done; }, 1000, "partial write");
  env.check(resp == kRespSlverr, "partial POWER_POLICY write answered " + std::to_string(resp));
  env.check(env.reg_read(kRegPowerPolicy) == kPolicyFields, "partial POWER_POLICY write changed the register");

  // units idle for longer than a newly lowered hysteresis close at once
  run(env, probe, 300);
  write_policy(env, 4, false);
  run(env, probe, 200);
  env.check(gates_open(env.dut()) == 0,
            "clock open 200 cycles after the hysteresis was lowered to 4: " + gate_list(gates_open(env.dut())));
  write_policy(env, 0x100, false);
  env.check(env.reg_read(kRegPowerPolicy) == kPolicyReset, "POWER_POLICY not restored");
}

// a stop soon after bring-up with no request made, and the clocks after 2,000 idle cycles;
// the bridge is busy initializing its tables for the first 2,048 cycles after reset (Power)
VGD_TEST(power_idle_after_bring_up) {
  PowerProbe& probe = start(env);
  const uint64_t released = env.cycle() - kFillCycles;
  Driver driver(env);
  bring_up(env, driver, {4});
  run(env, probe, 300);
  // 32 cycles for the idle flops and the power manager to see the end of the clear
  while (env.cycle() < released + kTableInitCycles + 32) run(env, probe, 1);
  if (request_stop(env, probe) == Answer::kDeny) {
    std::string state = bridge_state(env.dut());
    uint64_t from = probe.ticks;
    run_until(env, probe, [&] { return !env.dut().qactive; }, 100'000, "qactive to fall");
    env.fail("stop denied 300 cycles after bring-up" + state + ", qactive fell " + std::to_string(probe.ticks - from) +
             " cycles later");
  }
  run(env, probe, 20);
  raise_qreqn(env, probe);
  run(env, probe, kIdleCycles);
  env.check(gates_open(env.dut()) == 0, "clock open after 2,000 idle cycles: " + gate_list(gates_open(env.dut())));
  env.check(!env.dut().qactive, "qactive high after 2,000 idle cycles");
  Buffers buffers(driver, kPasid);
  traffic(env, probe, driver, buffers, 4, {4});
}

// reset while stopped, the run state and an access in the first cycle after
// reset, and an access in the first cycle after a later wake
VGD_TEST(power_reset_quiesced) {
  PowerProbe& probe = start(env);
  Driver driver(env);
  bring_up(env, driver, {5});
  write_policy(env, 32, true);
  Buffers warm(driver, kPasid);
  traffic(env, probe, driver, warm, 3, {5});
  settle(env, probe, 300);
  env.check(request_stop(env, probe) == Answer::kAccept,
            "stop denied at an idle bridge" + bridge_state(env.dut()));
  run(env, probe, 30);

  // qreqn is raised inside the reset, so it is high when reset ends
  env.assert_reset();
  env.step(8);
  probe.qreqn = true;
  env.step(12);
  env.release_reset();
  probe.first_out_of_reset = true;
  bool read_done = false;
  uint32_t value = 0;
  uint8_t resp = 0xff;
  env.lite().post_read(kRegPowerPolicy, [&](uint32_t v, uint8_t r) {
    read_done = true;
    value = v;
    resp = r;
  });
  uint64_t release = env.cycle();
  env.run_until([&] { return read_done; }, 100, "register read after reset");
  env.check(probe.run_state_after_reset, "Q-channel not in the run state in the first cycle after reset");
  env.check(env.lite().address_cycle == release, "register read not accepted in the first cycle after reset");
  env.check(resp == kRespOkay && value == kPolicyReset, "POWER_POLICY after reset read " + std::to_string(value));

  // a fresh start after the reset
  run(env, probe, kFillCycles);
  env.restart_scoreboard();
  Driver again(env);
  bring_up(env, again, {5});
  write_policy(env, 16, false);
  Buffers buffers(again, kPasid, 1);
  traffic(env, probe, again, buffers, 8, {5});
  settle(env, probe, 300);

  // register read and inbound write offered in the first cycle after the exit
  env.check(request_stop(env, probe) == Answer::kAccept,
            "stop after reset denied at an idle bridge" + bridge_state(env.dut()));
  run(env, probe, 40);
  probe.qreqn = true;
  tick(env, probe);
  read_done = false;
  env.lite().post_read(kRegId, [&](uint32_t v, uint8_t r) {
    read_done = true;
    value = v;
    resp = r;
  });
  uint8_t write_resp = 0xff;
  env.link().post_write(1, refused_write(env, again, 900, &write_resp));
  size_t wakes = probe.wakes.size();
  tick(env, probe);
  env.check(!probe.stopped, "qacceptn not high in the cycle after qreqn rose");
  run_until(env, probe, [&] { return read_done && write_resp != 0xff; }, 200, "accesses after the exit");
  env.check(resp == kRespOkay && value == kIdValue, "ID read in the first cycle after the exit");
  env.check(write_resp == kRespSlverr, "refused write after the exit answered " + std::to_string(write_resp));
  env.check(probe.wakes.size() == wakes + 1 && probe.wakes.back().accepted - probe.qreqn_rise <= kWakeBound,
            "inbound write after the exit not accepted within 16 cycles of qreqn");

  auto ids = traffic(env, probe, again, buffers, 8, {5});
  (void)ids;
}

namespace {

// random traffic on four rings with a short hysteresis; optionally the
// controller asks for a stop at random and checks that an accept comes only
// with no request in flight
void gated_traffic(Env& env, unsigned requests, bool quiesce) {
  PowerProbe& probe = start(env);
  set_drive_latency(env, 300, 1500);
  for (unsigned d = 0; d < 8; ++d) env.drive(d).config().fetch_batch = 1 + random_below(env, 8);
  AgentOptions& agent = env.agent().options();
  agent.latency = 30;
  agent.latency_jitter = 60;

  Driver driver(env);
  driver.bring_up();
  write_policy(env, 4, quiesce);
  Buffers buffers(driver, kPasid);
  TrafficShape shape;
  shape.rings = {0, 9, 33, 63};
  shape.max_blocks = 160;
  for (unsigned ring : shape.rings) {
    RingConfig config;
    config.pasid = kPasid;
    config.size_log2 = 6;
    config.weight = 1 + random_below(env, 4);
    config.credit = 8 + random_below(env, 32);
    driver.setup_ring(ring, config);
  }

  std::vector<unsigned> ids;
  uint64_t next_stop = probe.ticks + 200 + random_below(env, 2000);
  unsigned accepted = 0;
  unsigned denied = 0;
  auto controller = [&] {
    if (!quiesce || probe.ticks < next_stop) return;
    Answer answer = request_stop(env, probe);
    if (answer == Answer::kAccept) {
      env.check(all_done(env, ids) && env.lite().idle() && env.hbm().idle() && env.host().idle(),
                "stop accepted with a request or an access in flight");
      ++accepted;
    } else {
      ++denied;
    }
    run(env, probe, 1 + random_below(env, 40));
    raise_qreqn(env, probe);
    next_stop = probe.ticks + 50 + random_below(env, 3000);
  };

  while (ids.size() < requests) {
    unsigned batch = std::min<unsigned>(requests - ids.size(), 1 + random_below(env, 24));
    auto more = post_random(env, driver, buffers, batch, shape);
    ids.insert(ids.end(), more.begin(), more.end());
    // doorbells go through the probe's clocking, since a stop may be in progress
    for (unsigned ring : shape.rings) {
      bool written = false;
      env.lite().post_write(0x2000 + 4 * ring, driver.tail(ring), [&](uint32_t, uint8_t) { written = true; });
      run_until(env, probe, [&] { return written; }, 1000, "doorbell write");
    }
    for (uint64_t n = 0;; ++n) {
      env.check(n < 400'000, "rings did not drain below half");
      bool below = true;
      for (unsigned ring : shape.rings) {
        unsigned pending = 0;
        for (unsigned id : ids)
          if (env.scoreboard().prediction(id).ring == ring && !env.scoreboard().done(id)) ++pending;
        below = below && pending <= 32;
      }
      if (below) break;
      tick(env, probe);
      controller();
    }
    unsigned idle = random_below(env, 3) == 0 ? 1000 + random_below(env, 3000) : 0;
    for (unsigned n = 0; n < idle; ++n) {
      tick(env, probe);
      controller();
    }
  }
  for (uint64_t n = 0; !all_done(env, ids); ++n) {
    env.check(n < 2'000'000, "requests did not complete");
    tick(env, probe);
    controller();
  }
  check_all(env, driver, ids);

  uint64_t worst = 0;
  unsigned gated = 0;
  for (const Wake& wake : probe.wakes) {
    if (!wake.gated && !wake.stopped) continue;
    ++gated;
    worst = std::max(worst, wake.latency());
  }
  env.note(std::to_string(gated) + " inbound writes met a closed clock or a stop, worst " + std::to_string(worst) +
           " cycles; " + std::to_string(accepted) + " stops accepted, " + std::to_string(denied) + " denied");
  env.check(worst <= kWakeBound, "inbound write accepted " + std::to_string(worst) + " cycles after its wake");
  // the registered enables keep a receiver open while a clocked sender has a busy
  // sender, so under this traffic the gates close only once the bridge drains
  settle(env, probe, 300);
  env.check(probe.cycles_with_gate_closed > 0, "no clock gate closed during the run");
  if (!quiesce) return;
  env.check(denied > 0, "no random stop was denied");
  settle(env, probe, 300);
  env.check(request_stop(env, probe) == Answer::kAccept,
            "stop denied at an idle bridge after the traffic" + bridge_state(env.dut()));
  run(env, probe, 20);
  raise_qreqn(env, probe);
}

}  // namespace

VGD_TEST(power_random_traffic) { gated_traffic(env, 80, false); }

VGD_TEST(power_random_quiesce) { gated_traffic(env, 80, true); }

}  // namespace vgd
