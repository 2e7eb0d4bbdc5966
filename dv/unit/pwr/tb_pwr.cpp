#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_pwr_top.h"
#include "verilated.h"

namespace {

#ifdef PWR_WRITE_PATH
constexpr bool WRITE_PATH = true;
constexpr int UNITS = 12;
#else
constexpr bool WRITE_PATH = false;
constexpr int UNITS = 11;
#endif
enum UnitIndex { REGS, RING, SPLIT, ATC, ATS, SUB, INB, CPL, PORT, RCV, SGL, WRP };
const char* const UNIT_NAMES[12] = {"regs", "ring", "split", "atc", "ats", "sub",
                                    "inb",  "cpl",  "port",  "rcv", "sgl", "wrp"};

// senders of each unit, from the Power manager document, section Unit order
std::vector<int> senders(int unit) {
  static const std::vector<int> table[12] = {
      {RING, ATS, INB, CPL, RCV},
      {REGS, CPL, PORT, RCV},
      {REGS, RING, ATC, ATS, SUB, CPL, RCV, SGL},
      {REGS, SPLIT, ATS, INB, CPL, SGL, WRP},
      {REGS, SPLIT, ATC, CPL},
      {REGS, SPLIT, INB, CPL, PORT, RCV},
      {REGS, SPLIT, ATC, SUB, CPL, PORT, RCV, WRP},
      {REGS, RING, SPLIT, ATC, ATS, INB, PORT, RCV},
      {RING, SUB, INB, CPL, SGL, WRP},
      {REGS, SPLIT, CPL},
      {REGS, SPLIT, ATC, PORT},
      {REGS, SPLIT, ATC, INB, PORT},
  };
  std::vector<int> list;
  for (int sender : table[unit])
    if (sender < UNITS) list.push_back(sender);
  return list;
}

const std::vector<int> FEEDS[12] = {senders(0), senders(1), senders(2),  senders(3),
                                    senders(4), senders(5), senders(6),  senders(7),
                                    senders(8), senders(9), senders(10), senders(11)};

// wake sources, each opening every gate
struct Source {
  const char* name;
  int target;
};
const Source SOURCES[] = {
    {"s_axil_awvalid", REGS}, {"s_axil_wvalid", REGS}, {"s_axil_arvalid", REGS},
    {"s_axi_awvalid", INB},   {"s_axi_wvalid", INB},   {"s_axi_arvalid", INB},
    {"ats_inv_valid", ATS},   {"ats_tcpl_valid", ATC}, {"ats_prgrsp_valid", ATS},
};
constexpr int SOURCE_COUNT = sizeof(SOURCES) / sizeof(SOURCES[0]);
constexpr int READIES = 13;

// unit behind each ready, in the bit order of ready_in
const int READY_UNIT[READIES] = {REGS, REGS, REGS, INB, INB, INB, ATC, ATS, ATS, PORT, PORT, PORT, PORT};

bool feeds(int receiver, int sender) {
  const auto& list = FEEDS[receiver];
  return std::find(list.begin(), list.end(), sender) != list.end();
}


struct Unit {
  int work = 0;
  int timer = 0;
  bool out_valid = false;
  int out_target = 0;
  bool idle = true;
  bool flushing = false;
};

// reference q-channel states
enum QState { Q_RUN, Q_FLUSH, Q_FLUSH_WAIT, Q_SETTLE, Q_STOPPED, Q_DENIED };

// controller states; C_EARLY follows a rise of qreqn before the answer
enum Ctrl { C_RUN, C_REQUEST, C_STOPPED, C_EXIT, C_DENIED, C_CONTINUE, C_EARLY };

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context) { top_ = std::make_unique<Vtb_pwr_top>(context); }

  std::mt19937_64 rng;
  // port split and readies draw from their own generator, so the rest of the stimulus is unchanged
  std::mt19937_64 side_rng;
  std::string error;
  uint64_t cycle = 0;

  // settings
  unsigned hysteresis = 16;
  bool flush_on_quiesce = false;
  int wake_rate = 0;            // per mille per source and cycle
  int forward_percent = 50;     // finished work passed to a unit it feeds
  int work_min = 0;             // cycles per work item
  int work_max = 6;
  int request_rate = 0;         // per mille per cycle, controller in C_RUN
  int stop_hold_max = 20;       // cycles the controller stays stopped without qactive
  int deny_hold_max = 4;
  int flush_delay_min = 0;
  int flush_delay_max = 12;
  bool exit_on_qactive = true;

  // results
  int accepts = 0;
  int denies = 0;
  int flushes = 0;
  int exits = 0;
  long gated_cycles = 0;
  long unit_cycles = 0;
  long wakes_taken = 0;
  long transfers = 0;

  // scripted stimulus
  std::array<bool, SOURCE_COUNT> pending{};
  bool qreqn = true;
  Ctrl ctrl = C_RUN;

  // state seen in the last cycle
  QState q_state = Q_RUN;
  bool last_qacceptn = true;
  bool last_qdeny = false;
  bool last_qactive = false;
  unsigned last_ready_out = 0;
  std::array<bool, UNITS> last_enable{};

  // the next step raises qreqn against the protocol, and the checker must flag it at its edge
  bool expect_controller_error = false;

  void fail(const std::string& message) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + message;
  }

  bool chance_mille(int rate) { return rate > 0 && int(rng() % 1000) < rate; }
  int uniform(int low, int high) { return low + int(rng() % unsigned(high - low + 1)); }

  // reset for a number of cycles, from whatever state the bench is in
  void reset(int cycles) {
    for (int i = 0; i < cycles; i++) step(true);
    // the unit registers rst_n once more, so reset ends two edges after it rises
    releasing_ = true;
    step(true);
    step(true);
    releasing_ = false;
    for (auto& unit : units_) unit = Unit{};
    pending.fill(false);
    qreqn = true;
    ctrl = C_RUN;
    q_state = Q_RUN;
    flush_countdown_ = -1;
    done_now_ = false;
    run_.fill(0);
    raised_.fill(false);
    expect_enable_.fill(true);
    allow_open_.fill(false);
    expect_qactive_ = true;
    woke_ = false;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles && error.empty(); i++) step(false);
  }

  // run until cond holds, with a cycle watchdog
  void wait_for(const std::function<bool()>& cond, int limit, const char* what) {
    for (int i = 0; i < limit && error.empty(); i++) {
      if (cond()) return;
      step(false);
    }
    if (!cond()) fail(std::string("watchdog waiting for ") + what);
  }

  void leave() {
    if (ctrl != C_STOPPED) fail("bench asked to leave outside C_STOPPED");
    ctrl = C_EXIT;
    qreqn = true;
  }

  void request() {
    if (ctrl != C_RUN) fail("bench asked for a request outside C_RUN");
    ctrl = C_REQUEST;
    qreqn = false;
  }

  bool all_idle() const {
    for (const auto& unit : units_)
      if (!unit.idle) return false;
    return true;
  }

  bool any_pending() const {
    for (bool p : pending)
      if (p) return true;
    return false;
  }

  const Unit& unit(int index) const { return units_[index]; }
  Vtb_pwr_top* dut() { return top_.get(); }

  void step(bool in_reset) {
    auto* d = top_.get();

    // drive inputs
    d->rst_n = !in_reset || releasing_;
    d->hysteresis = hysteresis;
    d->flush_on_quiesce = flush_on_quiesce;
    unsigned idle_bits = 0;
    // units show busy from their idle flops until reset ends, and idle while rst_n is low tests
    // that reset alone holds the gates open
    for (int u = 0; u < UNITS; u++)
      if ((in_reset && !releasing_) || (!in_reset && units_[u].idle)) idle_bits |= 1u << u;
    // a busy port shows as either master port or both
    bool up_port_idle = true;
    if (!in_reset && !units_[PORT].idle) {
      int split = int(side_rng() % 3);
      if (split == 1) idle_bits |= 1u << PORT;
      up_port_idle = split == 0;
    }
    d->unit_idle = idle_bits;
    d->up_port_idle = up_port_idle;
    unsigned ready_in = unsigned(side_rng()) & ((1u << READIES) - 1);
    d->ready_in = ready_in;
    bool wake[SOURCE_COUNT];
    for (int s = 0; s < SOURCE_COUNT; s++) wake[s] = !in_reset && pending[s];
    d->s_axil_awvalid = wake[0];
    d->s_axil_wvalid = wake[1];
    d->s_axil_arvalid = wake[2];
    d->s_axi_awvalid = wake[3];
    d->s_axi_wvalid = wake[4];
    d->s_axi_arvalid = wake[5];
    d->ats_inv_valid = wake[6];
    d->ats_tcpl_valid = wake[7];
    d->ats_prgrsp_valid = wake[8];
    // the controller raises qreqn only once the unit's own reset has taken hold, since an earlier
    // rise breaks the handshake of a unit that is not yet in reset
    d->qreqn = in_reset && reset_edges_ >= 1 ? 1 : qreqn;
    d->atc_flush_done = !in_reset && done_now_;
    d->clk = 0;
    d->eval();

    std::array<bool, UNITS> enable{};
    for (int u = 0; u < UNITS; u++) enable[u] = (d->unit_enable >> u) & 1;
    bool stopped = d->stopped;

    // the enables are flops behind the unit's reset register, so the gates are checked from the
    // second reset edge
    if (in_reset) {
      if (reset_edges_ >= 2) {
        for (int u = 0; u < UNITS; u++)
          if (!enable[u]) fail(std::string("gate of ") + UNIT_NAMES[u] + " closed during reset");
        if (!d->qacceptn || d->qdeny || d->atc_flush || stopped || !d->qactive)
          fail("q-channel outputs not at their reset values during reset");
        if (d->ready_out != 0) fail("a ready output high during reset");
      }
      tick();
      reset_edges_++;
      last_enable.fill(true);
      last_qacceptn = true;
      last_qdeny = false;
      expect_enable_.fill(true);
      allow_open_.fill(false);
      expect_qactive_ = true;
      woke_ = false;
      return;
    }
    reset_edges_ = 0;

    check_outputs(d, enable, stopped);
    check_protocol(d);
    unsigned expect_ready = 0;
    for (int r = 0; r < READIES; r++)
      if (((ready_in >> r) & 1) && enable[READY_UNIT[r]]) expect_ready |= 1u << r;
    if (d->ready_out != expect_ready) fail("a ready output differs from the unit's ready and its gate");
    if (woke_ && !stopped)
      for (int u = 0; u < UNITS; u++)
        if (!enable[u]) fail(std::string("a wake valid left the gate of ") + UNIT_NAMES[u] + " closed in the next cycle");

    // transfers between units this cycle
    std::array<bool, UNITS> accepted{};
    std::array<bool, UNITS> sent{};
    for (int y = 0; y < UNITS; y++) {
      Unit& sender = units_[y];
      if (!sender.out_valid) continue;
      int x = sender.out_target;
      if (!stopped && !enable[x])
        fail(std::string("valid from ") + UNIT_NAMES[y] + " into gated " + UNIT_NAMES[x]);
      if (!stopped && enable[x] && enable[y]) {
        accepted[x] = true;
        sent[y] = true;
        take(x);
        transfers++;
      }
    }

    // wake transfers, taken only through an open gate
    for (int s = 0; s < SOURCE_COUNT; s++) {
      if (!wake[s]) continue;
      int target = SOURCES[s].target;
      if (!stopped && enable[target]) {
        accepted[target] = true;
        take(target);
        pending[s] = false;
        wakes_taken++;
      }
    }

    // atc flush
    bool flush_done_edge = done_now_;
    if (d->atc_flush) {
      if (!enable[ATC]) fail("atc_flush with the ATC gated");
      if (units_[ATC].flushing || flush_countdown_ >= 0) fail("second atc_flush before done");
      flushes++;
      units_[ATC].flushing = true;
      flush_countdown_ = uniform(flush_delay_min, flush_delay_max);
    }
    if (units_[ATC].flushing && !d->atc_flush && !enable[ATC]) fail("ATC gated while flushing");

    // units busy while gated never happen
    for (int u = 0; u < UNITS; u++) {
      unit_cycles++;
      if (!enable[u]) gated_cycles++;
      const Unit& unit = units_[u];
      if (!enable[u] && (unit.work > 0 || unit.out_valid || unit.flushing))
        fail(std::string("gate of ") + UNIT_NAMES[u] + " closed while it holds work");
    }

    // reference state for the next cycle
    enable_now_ = enable;
    advance_reference(stopped, wake, flush_done_edge);
    advance_controller(d);

    // unit state at the edge
    for (int u = 0; u < UNITS; u++) {
      if (!enable[u]) continue;
      Unit& unit = units_[u];
      if (sent[u]) unit.out_valid = false;
      if (u == ATC && flush_done_edge) unit.flushing = false;
      if (unit.work > 0 && !unit.out_valid) {
        if (unit.timer > 0) {
          unit.timer--;
        } else {
          unit.work--;
          unit.timer = uniform(work_min, work_max);
          if (int(rng() % 100) < forward_percent) {
            std::vector<int> receivers;
            for (int x = 0; x < UNITS; x++)
              if (feeds(x, u)) receivers.push_back(x);
            unit.out_valid = true;
            unit.out_target = receivers[rng() % receivers.size()];
          }
        }
      }
      unit.idle = unit.work == 0 && !unit.out_valid && !accepted[u] && !unit.flushing;
    }

    // flush answer
    done_now_ = false;
    if (flush_countdown_ == 0) {
      done_now_ = true;
      flush_countdown_ = -1;
    } else if (flush_countdown_ > 0) {
      flush_countdown_--;
    }

    // new wakes
    for (int s = 0; s < SOURCE_COUNT; s++)
      if (!pending[s] && chance_mille(wake_rate)) pending[s] = true;

    last_enable = enable;
    last_qacceptn = d->qacceptn;
    last_qdeny = d->qdeny;
    last_qactive = d->qactive;
    last_ready_out = d->ready_out;
    bool error_expected = expect_controller_error;
    expect_controller_error = false;
    tick(error_expected);
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_pwr_top> top_;
  std::array<Unit, UNITS> units_{};
  std::array<uint64_t, UNITS> run_{};
  std::array<bool, UNITS> raised_{};
  int flush_countdown_ = -1;
  bool done_now_ = false;
  int reset_edges_ = 0;
  bool releasing_ = false;
  int hold_ = 0;
  unsigned last_hysteresis_ = 0;

  // registered outputs expected in the next cycle
  std::array<bool, UNITS> enable_now_{};
  std::array<bool, UNITS> expect_enable_{};
  std::array<bool, UNITS> allow_open_{};
  bool expect_qactive_ = true;
  bool woke_ = false;

  void take(int u) {
    if (units_[u].work++ == 0) units_[u].timer = uniform(work_min, work_max);
  }

  void tick(bool error_expected = false) {
    auto* d = top_.get();
    int errors = context_->errorCount();
    d->clk = 1;
    d->eval();
    // a failed assertion also sets gotFinish, which would silence the later ones
    if (context_->gotError() || context_->errorCount() > errors) {
      if (!error_expected) fail("assertion failed in the checker");
      context_->gotError(false);
      context_->gotFinish(false);
    } else if (error_expected) {
      fail("checker did not flag qreqn rising before the answer");
    }
    d->clk = 0;
    d->eval();
    cycle++;
  }

  // a sender that is clocked and has a busy sender of its own can relay a transfer in two cycles
  bool relaying(int y) const {
    if (!enable_now_[y]) return false;
    for (int z : FEEDS[y])
      if (!units_[z].idle) return true;
    return false;
  }

  bool quiet(int u, const bool* wake) const {
    if (!units_[u].idle) return false;
    for (int y : FEEDS[u])
      if (!units_[y].idle || relaying(y)) return false;
    for (int s = 0; s < SOURCE_COUNT; s++)
      if (wake[s]) return false;
    return true;
  }

  void check_outputs(Vtb_pwr_top* d, const std::array<bool, UNITS>& enable, bool stopped) {
    if (bool(d->qactive) != expect_qactive_)
      fail("qactive is not the OR of the wakes and the busy units of the cycle before");

    bool expect_stopped = q_state == Q_STOPPED;
    if (stopped != expect_stopped) fail(expect_stopped ? "stopped low in the stopped state" : "stopped high outside it");
    if (bool(d->qacceptn) != !expect_stopped) fail("qacceptn does not follow the stopped state");
    if (bool(d->qdeny) != (q_state == Q_DENIED)) fail("qdeny does not follow the denied state");
    if (bool(d->atc_flush) != (q_state == Q_FLUSH)) fail("atc_flush not a pulse at the start of the flush");

    for (int u = 0; u < UNITS; u++) {
      // a raised hysteresis may keep a gate open longer than the new figure asks
      if (enable[u] == expect_enable_[u]) continue;
      if (enable[u] && allow_open_[u]) continue;
      fail(std::string("gate of ") + UNIT_NAMES[u] + (enable[u] ? " open" : " closed") + " against the model (quiet run " +
           std::to_string(run_[u]) + ", hysteresis " + std::to_string(hysteresis) + ")");
    }
  }

  // after an early rise the model alone judges the handshake
  void check_protocol(Vtb_pwr_top* d) {
    if (ctrl == C_EARLY) return;
    bool acceptn = d->qacceptn;
    bool deny = d->qdeny;
    if (!acceptn && deny) fail("qacceptn and qdeny asserted together");
    if (acceptn != last_qacceptn) {
      if (!acceptn && ctrl != C_REQUEST) fail("qacceptn fell outside a request");
      if (acceptn && ctrl != C_EXIT) fail("qacceptn rose outside the exit phase");
    }
    if (deny != last_qdeny) {
      if (deny && ctrl != C_REQUEST) fail("qdeny rose outside a request");
      if (!deny && ctrl != C_CONTINUE) fail("qdeny fell before qreqn rose");
    }
  }

  void advance_reference(bool stopped, const bool* wake, bool flush_done) {
    bool any_wake = false;
    for (int s = 0; s < SOURCE_COUNT; s++) any_wake |= wake[s];
    bool quiescent = all_idle() && !any_wake;
    expect_qactive_ = !quiescent;
    woke_ = any_wake;

    switch (q_state) {
      case Q_RUN:
        if (!qreqn) q_state = !quiescent ? Q_DENIED : (flush_on_quiesce ? Q_FLUSH : Q_STOPPED);
        break;
      case Q_FLUSH:
      case Q_FLUSH_WAIT:
        q_state = flush_done ? Q_SETTLE : Q_FLUSH_WAIT;
        break;
      case Q_SETTLE:
        q_state = qreqn ? Q_RUN : (quiescent ? Q_STOPPED : Q_DENIED);
        break;
      case Q_STOPPED:
      case Q_DENIED:
        if (qreqn) q_state = Q_RUN;
        break;
    }

    // gates of the next cycle, from this cycle's quiet runs
    if (hysteresis > last_hysteresis_)
      for (int u = 0; u < UNITS; u++) raised_[u] = run_[u] > 0;
    last_hysteresis_ = hysteresis;
    for (int u = 0; u < UNITS; u++) {
      bool must_open = !quiet(u, wake) || run_[u] < hysteresis;
      if (q_state == Q_STOPPED) expect_enable_[u] = false;
      else if ((q_state == Q_FLUSH || q_state == Q_FLUSH_WAIT) && u == ATC) expect_enable_[u] = true;
      else expect_enable_[u] = must_open;
      allow_open_[u] = raised_[u] && q_state != Q_STOPPED;
    }

    for (int u = 0; u < UNITS; u++) {
      if (stopped || !quiet(u, wake)) {
        run_[u] = 0;
        raised_[u] = false;
      } else {
        run_[u]++;
      }
    }
  }

  void advance_controller(Vtb_pwr_top* d) {
    switch (ctrl) {
      case C_RUN:
        if (chance_mille(request_rate) && d->qacceptn && !d->qdeny) {
          ctrl = C_REQUEST;
          qreqn = false;
        }
        break;
      case C_REQUEST:
        if (!d->qacceptn) {
          accepts++;
          ctrl = C_STOPPED;
          hold_ = uniform(0, stop_hold_max);
        } else if (d->qdeny) {
          denies++;
          ctrl = C_DENIED;
          hold_ = uniform(0, deny_hold_max);
        }
        break;
      case C_STOPPED:
        if ((exit_on_qactive && d->qactive) || hold_-- <= 0) {
          ctrl = C_EXIT;
          qreqn = true;
        }
        break;
      case C_EXIT:
        if (d->qacceptn) {
          exits++;
          ctrl = C_RUN;
        }
        break;
      case C_DENIED:
        if (hold_-- <= 0) {
          ctrl = C_CONTINUE;
          qreqn = true;
        }
        break;
      case C_CONTINUE:
        if (!d->qdeny) ctrl = C_RUN;
        break;
      case C_EARLY:
        if (d->qacceptn && !d->qdeny && q_state == Q_RUN) ctrl = C_RUN;
        break;
    }
  }
};

void expect(Bench& b, bool condition, const std::string& message) {
  if (!condition) b.fail(message);
}

void quiet_down(Bench& b) {
  b.wait_for([&] { return b.all_idle() && !b.any_pending(); }, 5000, "every unit idle");
}

// random work through the feeds table, gates follow the hysteresis exactly
void test_hysteresis(Bench& b) {
  b.hysteresis = 16;
  b.reset(16);
  b.wake_rate = 3;
  b.run(20000);
  expect(b, b.gated_cycles > 0, "no gate ever closed");
  expect(b, b.transfers > 100, "too few transfers between units");
}

// zero hysteresis closes a gate in the first quiet cycle
void test_hysteresis_zero(Bench& b) {
  b.hysteresis = 0;
  b.reset(16);
  b.wake_rate = 5;
  b.run(20000);
  expect(b, b.gated_cycles > b.unit_cycles / 4, "gates rarely closed with zero hysteresis");
}

// the hysteresis register changes while units are quiet
void test_hysteresis_change(Bench& b) {
  b.reset(16);
  b.wake_rate = 2;
  for (int round = 0; round < 40 && b.error.empty(); round++) {
    b.hysteresis = unsigned(b.uniform(0, 64));
    b.run(b.uniform(50, 600));
  }
  b.wake_rate = 0;
  b.hysteresis = 1000;
  quiet_down(b);
  b.hysteresis = 3;
  b.run(5);
  for (int u = 0; u < UNITS; u++) expect(b, !b.last_enable[u], "gate open after the hysteresis was lowered");
  expect(b, b.gated_cycles > 0, "no gate ever closed");
}

// the largest hysteresis holds a quiet gate open for 65,535 cycles
void test_hysteresis_max(Bench& b) {
  b.hysteresis = 0xffff;
  b.reset(16);
  b.wake_rate = 2;
  b.run(3000);
  b.wake_rate = 0;
  quiet_down(b);
  b.run(0xffff - 10);
  for (int u = 0; u < UNITS; u++) expect(b, b.last_enable[u], "gate closed before the hysteresis");
  b.run(20);
  for (int u = 0; u < UNITS; u++) expect(b, !b.last_enable[u], "gate open after the hysteresis");
}

// each wake source after a long quiet spell: ready low in its first cycle, every gate open and
// the transfer taken in the second
void test_wake_next_cycle(Bench& b) {
  b.hysteresis = 8;
  b.forward_percent = 0;
  b.reset(16);
  for (int s = 0; s < SOURCE_COUNT && b.error.empty(); s++) {
    int target = SOURCES[s].target;
    unsigned port_readies = 0;
    for (int r = 0; r < READIES; r++)
      if (READY_UNIT[r] == target) port_readies |= 1u << r;
    quiet_down(b);
    b.run(20);
    for (int u = 0; u < UNITS; u++) expect(b, !b.last_enable[u], "gate open after a quiet spell");
    b.pending[s] = true;
    b.step(false);
    std::string name = SOURCES[s].name;
    for (int u = 0; u < UNITS; u++) expect(b, !b.last_enable[u], name + " opened a gate in its own cycle");
    expect(b, (b.last_ready_out & port_readies) == 0, name + " saw a ready in its own cycle");
    expect(b, !b.last_qactive, "qactive rose in the cycle of the wake");
    expect(b, b.pending[s], name + " taken in its own cycle");
    b.step(false);
    for (int u = 0; u < UNITS; u++) expect(b, b.last_enable[u], name + " missed a unit in the next cycle");
    expect(b, b.last_qactive, "qactive low in the cycle after the wake");
    expect(b, !b.pending[s], name + " not taken in the cycle after it was offered");
  }
}

// accept on an idle bridge, stay stopped, leave on qreqn
void test_accept_exit(Bench& b) {
  b.hysteresis = 4;
  b.exit_on_qactive = false;
  b.stop_hold_max = 1000000;
  b.reset(16);
  for (int round = 0; round < 20 && b.error.empty(); round++) {
    quiet_down(b);
    b.run(round % 7);
    b.request();
    b.wait_for([&] { return b.ctrl == C_STOPPED; }, 10, "accept");
    b.run(b.uniform(1, 30));
    for (int u = 0; u < UNITS; u++) expect(b, !b.last_enable[u], "gate open in the stopped state");
    b.leave();
    b.wait_for([&] { return b.ctrl == C_RUN; }, 50, "exit");
    expect(b, b.last_enable[REGS] && b.last_enable[INB], "gates closed right after the exit");
  }
  expect(b, b.accepts == 20 && b.denies == 0, "idle requests not all accepted");
}

// a busy unit or a pending wake denies the request
void test_deny(Bench& b) {
  b.hysteresis = 4;
  b.work_min = 20;
  b.work_max = 40;
  b.reset(16);
  for (int round = 0; round < 20 && b.error.empty(); round++) {
    quiet_down(b);
    b.pending[(round * 5) % SOURCE_COUNT] = true;
    b.run(2);
    expect(b, !b.all_idle(), "wake left every unit idle");
    b.request();
    b.wait_for([&] { return b.ctrl == C_RUN; }, 50, "deny and continue");
  }
  expect(b, b.denies == 20 && b.accepts == 0, "busy requests not all denied");
}

// a wake one cycle before, in the same cycle as and one cycle after qreqn falls
void test_request_race(Bench& b) {
  b.hysteresis = 2;
  b.forward_percent = 0;
  b.work_max = 0;
  b.reset(16);
  for (int round = 0; round < 27 && b.error.empty(); round++) {
    int order = round % 3;
    int source = round % SOURCE_COUNT;
    quiet_down(b);
    b.run(6);
    int accepts = b.accepts;
    int denies = b.denies;
    if (order == 0) {
      b.pending[source] = true;
      b.step(false);
      b.request();
    } else if (order == 1) {
      b.pending[source] = true;
      b.request();
    } else {
      b.request();
      b.step(false);
      b.pending[source] = true;
      b.step(false);
      expect(b, b.dut()->stopped, "not stopped after an idle request");
      expect(b, b.pending[source], "wake taken while stopped");
    }
    b.wait_for([&] { return b.ctrl == C_RUN; }, 100, "request to end");
    bool accepted = b.accepts == accepts + 1 && b.denies == denies;
    bool denied = b.denies == denies + 1 && b.accepts == accepts;
    expect(b, order == 2 ? accepted : denied,
           std::string("order ") + std::to_string(order) + " " + SOURCES[source].name + " wrong outcome");
    b.wait_for([&] { return !b.pending[source]; }, 10, "wake to be taken after the request");
  }
}

// with the flush policy the ATC is flushed before the accept, and a wake during the flush denies
void test_flush(Bench& b) {
  b.hysteresis = 4;
  b.flush_on_quiesce = true;
  b.exit_on_qactive = false;
  b.stop_hold_max = 5;
  b.forward_percent = 0;
  b.work_min = 60;
  b.work_max = 80;
  b.reset(16);
  for (int round = 0; round < 24 && b.error.empty(); round++) {
    quiet_down(b);
    b.run(10);
    int flushes = b.flushes;
    int accepts = b.accepts;
    bool wake_during = round % 3 == 1;
    b.request();
    b.wait_for([&] { return b.unit(ATC).flushing; }, 5, "atc_flush");
    if (wake_during) b.pending[round % SOURCE_COUNT] = true;
    b.wait_for([&] { return b.ctrl == C_RUN; }, 200, "flush request to end");
    expect(b, b.flushes == flushes + 1, "no flush on quiesce");
    expect(b, (b.accepts == accepts + 1) != wake_during, "wrong outcome around the flush");
  }
  b.flush_on_quiesce = false;
  int flushes = b.flushes;
  quiet_down(b);
  b.run(10);
  b.request();
  b.wait_for([&] { return b.ctrl == C_RUN; }, 100, "request without flush");
  expect(b, b.flushes == flushes, "flush without the policy");
}

// reset in each q-channel state, then a wake in the first cycle after reset
void test_reset_states(Bench& b) {
  b.hysteresis = 0;
  b.flush_on_quiesce = true;
  b.flush_delay_min = 30;
  b.flush_delay_max = 40;
  b.exit_on_qactive = false;
  b.stop_hold_max = 1000;
  b.deny_hold_max = 1000;
  b.forward_percent = 0;
  const QState targets[] = {Q_RUN, Q_FLUSH_WAIT, Q_STOPPED, Q_DENIED, Q_FLUSH, Q_SETTLE};
  for (int round = 0; round < 12 && b.error.empty(); round++) {
    QState target = targets[round % 6];
    b.reset(16);
    quiet_down(b);
    b.run(3);
    if (target == Q_DENIED) b.pending[INB % SOURCE_COUNT] = true;
    if (target != Q_RUN) b.request();
    if (target == Q_FLUSH) {
      b.step(false);
    } else if (target != Q_RUN) {
      b.wait_for([&] { return b.q_state == target; }, 100, "target state");
      if (target != Q_SETTLE) b.run(round < 6 ? 1 : 3);
    }
    expect(b, b.q_state == target, "reset outside the target state");
    b.reset(round < 6 ? 16 : 2);
    b.pending[round % SOURCE_COUNT] = true;
    b.step(false);
    expect(b, !b.pending[round % SOURCE_COUNT], "wake in the first cycle after reset not taken");
    b.run(50);
  }
}

// qreqn raised before the answer: in the flush, in the flush wait, in the settle cycle, and in
// the first cycle of an accept and of a deny
void test_early_rise(Bench& b) {
  b.hysteresis = 4;
  b.exit_on_qactive = false;
  b.forward_percent = 0;
  b.flush_delay_min = 6;
  b.flush_delay_max = 12;
  b.reset(16);
  enum Case { IN_FLUSH, IN_FLUSH_WAIT, IN_SETTLE, AT_ACCEPT, AT_DENY, CASES };
  const char* const names[CASES] = {"in the flush", "in the flush wait", "in the settle cycle", "at the accept",
                                    "at the deny"};
  for (int round = 0; round < 4 * CASES && b.error.empty(); round++) {
    Case when = Case(round % CASES);
    std::string name = names[when];
    bool flushed = when == IN_FLUSH || when == IN_FLUSH_WAIT || when == IN_SETTLE;
    b.flush_on_quiesce = flushed;
    quiet_down(b);
    b.run(3 + round % 4);
    int flushes = b.flushes;
    if (when == AT_DENY) b.pending[round % SOURCE_COUNT] = true;
    b.request();
    if (when == IN_FLUSH) {
      b.step(false);
      expect(b, b.q_state == Q_FLUSH, name + ": no flush");
    } else if (when == IN_FLUSH_WAIT) {
      b.run(3);
      expect(b, b.q_state == Q_FLUSH_WAIT, name + ": not waiting on the flush");
    } else if (when == IN_SETTLE) {
      b.wait_for([&] { return b.q_state == Q_SETTLE; }, 40, "settle cycle");
    } else {
      b.step(false);
    }

    // the rise, flagged by the checker at its edge
    b.ctrl = C_EARLY;
    b.qreqn = true;
    b.expect_controller_error = true;
    b.step(false);
    if (when == AT_ACCEPT) expect(b, !b.last_qacceptn, name + ": accept not shown in the cycle of the rise");
    if (when == AT_DENY) expect(b, b.last_qdeny, name + ": deny not shown in the cycle of the rise");

    int cycles = 0;
    while (b.error.empty() && b.ctrl == C_EARLY && cycles++ < 60) {
      b.step(false);
      if (b.last_qdeny || !b.last_qacceptn) b.fail(name + ": answer shown after the rise was seen");
    }
    expect(b, b.ctrl == C_RUN && b.q_state == Q_RUN, name + ": bridge not back in run");
    expect(b, b.flushes == flushes + (flushed ? 1 : 0), name + ": flush not finished exactly once");
    expect(b, !b.unit(ATC).flushing, name + ": flush still under way in run");
    b.wait_for([&] { return !b.any_pending(); }, 20, "wake after the rise to be taken");
  }
}

// requests, wakes, flushes and hysteresis changes at random
void test_random(Bench& b) {
  b.reset(16);
  for (int round = 0; round < 30 && b.error.empty(); round++) {
    b.hysteresis = unsigned(b.uniform(0, 40));
    b.flush_on_quiesce = b.rng() % 2;
    b.wake_rate = b.uniform(0, 8);
    b.request_rate = b.uniform(5, 100);
    b.exit_on_qactive = b.rng() % 4 != 0;
    b.run(2000);
  }
  expect(b, b.accepts > 20 && b.denies > 20 && b.flushes > 5, "random run missed accepts, denies or flushes");
}

struct Test {
  const char* name;
  std::function<void(Bench&)> body;
  uint64_t seed;
  const char* known;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  std::vector<Test> tests = {
      {"hysteresis", test_hysteresis, 31, nullptr},
      {"hysteresis_zero", test_hysteresis_zero, 32, nullptr},
      {"hysteresis_change", test_hysteresis_change, 33, nullptr},
      {"hysteresis_max", test_hysteresis_max, 41, nullptr},
      {"wake_next_cycle", test_wake_next_cycle, 34, nullptr},
      {"accept_exit", test_accept_exit, 35, nullptr},
      {"deny", test_deny, 36, nullptr},
      {"request_race", test_request_race, 37, nullptr},
      {"flush", test_flush, 38, nullptr},
      {"reset_states", test_reset_states, 39, nullptr},
      {"early_rise", test_early_rise, 42, nullptr},
      {"random", test_random, 40, nullptr},
  };

  const char* only = getenv("PWR_TEST");
  const std::string prefix = WRITE_PATH ? "rw_" : "";
  int passed = 0;
  int failed = 0;
  for (auto& test : tests) {
    std::string name = prefix + test.name;
    if (only && std::string(only) != name) continue;
    Bench bench(context.get());
    bench.rng.seed(test.seed);
    bench.side_rng.seed(test.seed ^ 0x5eedULL);
    test.body(bench);
    if (bench.error.empty()) {
      printf("PASS %s\n", name.c_str());
      passed++;
    } else if (test.known) {
      printf("KNOWN-FAIL %s %s (%s)\n", name.c_str(), bench.error.c_str(), test.known);
    } else {
      printf("FAIL %s %s\n", name.c_str(), bench.error.c_str());
      failed++;
    }
    fflush(stdout);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
