#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "clocked.h"

class Vvgd_top;
class VerilatedContext;

namespace vgd {

class LiteMaster;
class MemModel;
class ListMemory;
struct MemWrite;
enum class Port : uint8_t;
class Link;
class Drive;
class Agent;
class RefModel;
class Scoreboard;

// thrown to end a test at once; Env records the reason
struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

struct EnvOptions {
  std::string test;
  uint64_t seed = 1;
  uint64_t max_cycles = 20'000'000;  // whole-test watchdog
  bool trace = false;
  bool log_axi = false;  // print every AW and AR handshake
  std::vector<std::string> plusargs;
};

class Env {
 public:
  explicit Env(const EnvOptions& options);
  ~Env();

  Vvgd_top& dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }
  const uint64_t& cycle_ref() const { return cycle_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t seed() const { return options_.seed; }

  // models registered here are driven and sampled every cycle, in order; the
  // model must outlive the test, so tests use own() for models of their own
  void add(ClockedModel& model);
  template <typename T, typename... Args>
  T& own(Args&&... args) {
    auto model = std::make_unique<T>(cycle_, std::forward<Args>(args)...);
    T& ref = *model;
    owned_.push_back(std::move(model));
    add(ref);
    return ref;
  }

  // one clock cycle: drive, eval, sample, rising edge, falling edge
  void step(uint64_t cycles = 1);

  // rst_n low for at least 16 cycles; every model's reset() is called on the
  // first low cycle. release_reset() raises rst_n and runs the cycles up to D2,
  // so it returns in the first cycle after reset with no step of it run yet.
  // raise_rst_n() only raises the pin, and step() ends the reset at D2.
  void reset(unsigned cycles = 16);
  void assert_reset();
  void release_reset();
  void raise_rst_n();
  bool in_reset() const { return in_reset_; }
  unsigned release_edges() const { return release_edges_; }

  // steps until pred() holds; on max_cycles the test fails with what
  void run_until(const std::function<bool()>& pred, uint64_t max_cycles, const std::string& what);
  void run_while_busy(uint64_t max_cycles, const std::string& what);  // until every model is idle

  // register access through the AXI4-Lite driver, blocking
  void reg_write(uint32_t address, uint32_t data);
  uint32_t reg_read(uint32_t address, uint32_t* resp = nullptr);
  LiteMaster& lite() { return *lite_; }

  // outside models
  MemModel& hbm() { return *hbm_; }
  MemModel& host() { return *host_; }
  ListMemory& lists() { return *lists_; }
  Link& link() { return *link_; }
  Drive& drive(unsigned index) { return *drives_.at(index); }
  Agent& agent() { return *agent_; }
  RefModel& ref() { return *ref_; }
  Scoreboard& scoreboard() { return *scoreboard_; }

  // end of test: scoreboard finish, every model's error list, assertions
  void finish();

  // a fresh reference model and scoreboard with the same register setup, for
  // a new phase after a reset or a warm-up whose requests are not checked again
  void restart_scoreboard();

  // checks
  void check(bool condition, const std::string& what);
  [[noreturn]] void fail(const std::string& what);
  void note(const std::string& what);  // printed with the cycle
  uint64_t checks() const { return checks_; }
  bool failed() const { return !failure_.empty(); }
  const std::string& failure() const { return failure_; }

  struct Hooks;

  // R0 to R4 pass before the outputs are quiet, and D0 to D2 before reset ends
  static constexpr unsigned reset_settle_edges = 5;
  static constexpr unsigned reset_release_edges = 3;
  static constexpr unsigned reset_min_cycles = 16;

  // irq_group samples go to the scoreboard; off for events it does not predict
  bool irq_to_scoreboard = true;

  // Tests of replay and recovery check outcomes with their own tracker, because
  // the scoreboard predicts one submission per command. Detaching stops every
  // report to it and its final check. Its predictions are still made and read.
  void detach_scoreboard();
  bool scoreboard_attached() const { return scoreboard_attached_; }

  // every write acknowledged on m_mem or m_up, refused ones included
  std::function<void(Port port, const MemWrite& write)> on_memory_ack;

  // the build under test: the read-write build has the write path
#ifdef VGD_WRITE_PATH
  static constexpr bool write_path_build = VGD_WRITE_PATH != 0;
#else
  static constexpr bool write_path_build = false;
#endif
  // m_mem reads inside this range are descriptor reads, every other read on
  // m_mem or m_up is a source read of the write path
  void set_descriptor_area(uint64_t base, uint64_t bytes) {
    descriptor_base_ = base;
    descriptor_bytes_ = bytes;
  }
  struct SourceReadStats {
    uint64_t mem = 0;
    uint64_t up = 0;
    uint64_t returned = 0;
    uint64_t errors = 0;
    uint64_t first_cycle = 0;
    uint64_t last_cycle = 0;
  };
  const SourceReadStats& source_reads() const { return source_reads_; }

 private:
  void eval_and_check();
  void save_hooks();
  void restore_hooks();
  void check_quiet_in_reset();
  void check_ready_out_of_reset();
  void log_handshakes();
  void collect_model_errors();
  void connect_scoreboard();

  EnvOptions options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vvgd_top> dut_;
  uint64_t cycle_ = 0;
  bool in_reset_ = false;
  bool qacceptn_last_ = true;
  bool tcpl_valid_last_ = false;
  unsigned reset_edges_ = 0;
  unsigned release_edges_ = 0;
  std::mt19937_64 rng_;
  std::vector<ClockedModel*> models_;
  std::vector<std::unique_ptr<ClockedModel>> owned_;
  std::unique_ptr<LiteMaster> lite_;
  std::unique_ptr<MemModel> hbm_;
  std::unique_ptr<MemModel> host_;
  std::unique_ptr<ListMemory> lists_;
  std::unique_ptr<Link> link_;
  std::vector<std::unique_ptr<Drive>> drives_;
  std::unique_ptr<Agent> agent_;
  std::unique_ptr<RefModel> ref_;
  std::unique_ptr<Scoreboard> scoreboard_;
  std::unique_ptr<Hooks> hooks_;
  uint64_t checks_ = 0;
  bool scoreboard_attached_ = true;
  uint64_t descriptor_base_ = 0;
  uint64_t descriptor_bytes_ = 0;
  SourceReadStats source_reads_;
  std::string failure_;
  void* trace_ = nullptr;
};

// test registry: VGD_TEST(name) { ... body using env ... }
using TestBody = std::function<void(Env&)>;
struct TestRegistration {
  TestRegistration(const char* name, TestBody body);
};
#define VGD_TEST(name)                                              \
  static void test_##name(::vgd::Env& env);                         \
  static ::vgd::TestRegistration registration_##name(#name, test_##name); \
  static void test_##name(::vgd::Env& env)

}  // namespace vgd
