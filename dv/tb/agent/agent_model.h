#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../env/clocked.h"
#include "page_table.h"

namespace vgd {

// Memory models report every write they take so that the agent can check
// writes against invalidations. Cycles are those of the AW and B handshakes.
struct WriteObserver {
  virtual ~WriteObserver() = default;
  virtual void write_issued(bool upstream, uint64_t address, uint64_t bytes, uint64_t cycle) = 0;
  virtual void write_acknowledged(bool upstream, uint64_t address, uint64_t bytes, uint64_t cycle) = 0;
};

struct AgentOptions {
  // translation channel
  unsigned latency = 267;  // cycles from request to first offer of its completion
  unsigned latency_jitter = 0;
  unsigned treq_ready_percent = 100;
  unsigned tcpl_valid_percent = 100;  // chance per cycle that a due completion is offered
  bool in_order = false;              // completions in request order, else any due one

  // random invalidations, off unless a test asks for them
  unsigned invalidations_per_100k_cycles = 0;
  unsigned global_percent = 2;
  unsigned pasid_percent = 10;
  unsigned any_pasid_percent = 10;  // range invalidations with pasid_valid 0
  unsigned remap_percent = 50;      // a random invalidation first moves the page it covers
  unsigned invcpl_ready_percent = 100;
  uint64_t invalidation_bound = 1000;

  // page requests
  unsigned prq_ready_percent = 100;
  unsigned prgrsp_latency = 1000;
  unsigned prgrsp_latency_jitter = 0;
  unsigned unplanned_page_code = 15;  // answer for a page with no fault plan
  unsigned prg_credits = 16;       // same value the test writes to PRG_CREDITS
  uint32_t prg_timeout = 0x10'0000;  // same value as PRG_TIMEOUT, 0 for none
};

enum class InvalidationKind : uint8_t { kRange, kPasid, kGlobal };

struct InvalidationRecord {
  unsigned itag = 0;
  InvalidationKind kind = InvalidationKind::kRange;
  bool pasid_valid = true;  // ranges only; 0 covers every PASID
  uint32_t pasid = 0;
  uint64_t va = 0;
  unsigned size_log2 = 12;
  uint64_t queued = 0;
  bool offered = false;
  bool accepted = false;
  uint64_t accepted_at = 0;  // ats_inv handshake
  uint64_t completed = 0;    // ats_invcpl handshake carrying its itag
  uint64_t renewed = 0;      // first completion for a covered frame after acceptance, 0 for none
  // the bridge counts accesses per epoch, so an invalidation may wait for every
  // write it translated before the clear, whatever its page. Such a write is
  // acknowledged before the completion, and its B is the latest it can be seen
  // on the masters, so the drain ends at the last B up to the completion.
  uint64_t last_ack = 0;       // last B of a translated write at or before completion
  uint64_t drain_end = 0;      // last B of a covered write under the old translation, for reports
  uint64_t any_end = 0;        // last B of any write on a master at acceptance, for reports
  std::vector<uint64_t> offered_writes;  // AW addresses on the masters, not yet taken, at acceptance

  uint64_t latency() const { return completed - accepted_at; }
  uint64_t drain() const { return last_ack > accepted_at ? last_ack - accepted_at : 0; }
  uint64_t drain_any() const { return any_end > accepted_at ? any_end - accepted_at : 0; }
};

struct AgentStats {
  uint64_t requests = 0;
  uint64_t completions = 0;
  uint64_t not_present = 0;
  uint64_t errors = 0;
  uint64_t treq_stall_cycles = 0;
  uint64_t invalidations = 0;
  uint64_t invalidation_max_latency = 0;
  uint64_t invalidation_max_excess = 0;  // latency minus drain, worst
  unsigned max_itags_per_completion = 0;
  unsigned max_invalidations_outstanding = 0;  // accepted and not completed, at once
  uint64_t page_requests = 0;
  uint64_t page_groups = 0;
  uint64_t prq_stall_cycles = 0;  // ats_prq_valid high, ats_prq_ready low
  uint64_t page_failures = 0;
  uint64_t page_timeouts = 0;     // groups released by the agent's copy of PRG_TIMEOUT
  uint64_t stale_responses = 0;   // responses sent for no outstanding group
  unsigned max_groups_outstanding = 0;
  uint64_t poison_checks = 0;     // writes checked against retired frames
  uint64_t read_only_requests = 0;       // translation requests with no_write set
  uint64_t read_only_page_requests = 0;  // page requests with write clear
  uint64_t source_reads = 0;             // reads checked against retired frames
  uint64_t source_write_requests = 0;    // translation requests for source pages with no_write clear
  uint64_t source_write_page_requests = 0;  // page requests for source pages with write set
};

class Agent : public ClockedModel, public WriteObserver {
 public:
  Agent(const uint64_t& cycle, std::mt19937_64& rng, const AgentOptions& options = {});

  AgentOptions& options() { return options_; }
  const AgentStats& stats() const { return stats_; }

  // page tables; a change to a page the DUT may have cached must be followed by
  // an invalidation, or the DUT may keep using the old translation legally
  PageTable& pages() { return pages_; }
  const PageTable& pages() const { return pages_; }
  void map(uint32_t pasid, uint64_t va, uint64_t pa, PageSize size, bool read = true, bool write = true);
  bool unmap(uint32_t pasid, uint64_t va);
  bool split(uint32_t pasid, uint64_t va, PageSize to);
  bool protect(uint32_t pasid, uint64_t va, bool read, bool write);
  bool fail(uint32_t pasid, uint64_t va, TcplStatus status);  // answer UR or CA for this page
  Translation translate(uint32_t pasid, uint64_t va) const { return pages_.translate(pasid, va); }

  // moves a page to new physical memory and queues the range invalidation;
  // the old frame must see no write once that invalidation has completed
  bool remap(uint32_t pasid, uint64_t va, uint64_t new_pa);
  // a fresh frame of the page's size, local (HBM window) or upstream
  uint64_t fresh_frame(uint64_t bytes, bool local);

  // queue invalidations; false when 32 are already queued or in flight
  bool invalidate_range(uint32_t pasid, uint64_t va, unsigned size_log2, bool pasid_valid = true);
  bool invalidate_pasid(uint32_t pasid);
  bool invalidate_all();
  const std::vector<InvalidationRecord>& invalidations_done() const { return done_invalidations_; }
  unsigned invalidations_open() const;
  uint64_t poisoned_frames() const { return poisoned_.size(); }

  // runs action in drive() delay cycles after the first cycle in which trigger
  // holds, before this cycle's invalidation offer, so an invalidation it queues
  // is offered in that same cycle
  void arm(std::function<bool(const Vvgd_top&)> trigger, unsigned delay, std::function<void()> action);
  bool armed() const { return static_cast<bool>(trigger_action_); }

  // delays the next count translation completions for the page holding va by
  // extra cycles, and until cycle not_before at the earliest
  void hold_translation(uint32_t pasid, uint64_t va, unsigned extra, unsigned count = 1, uint64_t not_before = 0);
  // ends the holds on the page holding va and answers its outstanding
  // translation requests from cycle at; returns how many were outstanding
  unsigned release_translations(uint32_t pasid, uint64_t va, uint64_t at);

  // decides the response code of a page-request group (0, 1 or 15, or
  // kNoResponse); the default follows the page table's fault plans and maps
  // the pages on success
  static constexpr unsigned kNoResponse = 0x100;
  using PageFaultHandler = std::function<unsigned(uint32_t pasid, const std::vector<uint64_t>& vpns)>;
  void set_page_fault_handler(PageFaultHandler handler) { page_fault_handler_ = std::move(handler); }
  // a page response for any index, sent after the scheduled ones
  void send_page_response(unsigned prg_index, uint32_t pasid, unsigned code);
  unsigned groups_outstanding() const;

  // told of every page the agent moves, so a scoreboard can accept either frame
  void set_remap_observer(std::function<void(uint32_t pasid, uint64_t va, uint64_t old_pa, uint64_t bytes)> observer) {
    on_remap_ = std::move(observer);
  }

  // every rule broken at the ports ends here; default throws std::runtime_error
  void set_failure_handler(std::function<void(const std::string&)> handler) { on_failure_ = std::move(handler); }
  unsigned outstanding_translations() const;

  // ClockedModel
  void drive(Vvgd_top& dut) override;
  void sample(Vvgd_top& dut) override;
  void reset() override;
  bool idle() const override;

  // WriteObserver
  void write_issued(bool upstream, uint64_t address, uint64_t bytes, uint64_t cycle) override;
  void write_acknowledged(bool upstream, uint64_t address, uint64_t bytes, uint64_t cycle) override;
  // source reads of the write path, at AR and at their R beat; they hold an
  // invalidation exactly as writes do, until their beat returns
  void read_issued(bool upstream, uint64_t address, uint64_t bytes, uint64_t cycle);
  void read_returned(bool upstream, uint64_t address, uint64_t bytes, uint64_t cycle);

  // pages that only WRITE requests read: their translation requests must ask
  // for read permission only, and their page requests have write clear
  std::function<bool(uint32_t pasid, uint64_t va)> source_page;
  // counted in stats, not failed at once, so that one test owns the rule
  const std::string& first_source_write_request() const { return first_source_write_request_; }

 private:
  struct PendingTranslation {
    bool busy = false;
    uint32_t pasid = 0;
    uint64_t vpn = 0;
    bool no_write = false;
    uint64_t due = 0;
    uint64_t order = 0;
  };

  struct Offer {
    bool valid = false;
    unsigned id = 0;
    TcplStatus status = TcplStatus::kSuccess;
    uint64_t ppn = 0;
    PageSize size = PageSize::k4K;
    bool read = false;
    bool write = false;
  };

  // physical range that an invalidation covers or retires; a retired range
  // turns poisoned at the completion and stays so until it is mapped again
  struct Retired {
    uint64_t pa = 0;
    uint64_t bytes = 0;
    uint64_t since = 0;  // completion cycle, 0 while the invalidation is open
  };

  struct InFlightWrite {
    uint64_t address = 0;
    uint64_t bytes = 0;
    uint64_t issued = 0;
  };

  // a page-request group slot as the DUT uses it; index carries the generation
  struct PageGroup {
    bool outstanding = false;
    unsigned index = 0;
    uint32_t pasid = 0;
    uint64_t sent = 0;
  };

  struct Scheduled {
    uint64_t due = 0;
    unsigned index = 0;
    uint32_t pasid = 0;
    std::vector<uint64_t> vpns;
  };

  struct Response {
    unsigned prg = 0;
    uint32_t pasid = 0;
    unsigned code = 0;
  };

  struct Hold {
    uint32_t pasid = 0;
    uint64_t page = 0;
    uint64_t bytes = 0;
    unsigned extra = 0;
    unsigned count = 0;
    uint64_t not_before = 0;
  };

  void failure(const std::string& what);
  bool percent(unsigned value);
  Offer make_offer(unsigned id, const PendingTranslation& pending);
  bool queue_invalidation(InvalidationRecord record, std::vector<Retired> retired);
  std::vector<Retired> covered_frames(const InvalidationRecord& record) const;
  void unpoison(uint64_t pa, uint64_t bytes);
  void random_invalidation();
  void complete_invalidation(unsigned itag);
  void check_open_invalidations(const Vvgd_top& dut);
  void check_write_against_retired(uint64_t address, uint64_t bytes, uint64_t cycle, const char* what = "write");
  unsigned default_page_fault(uint32_t pasid, const std::vector<uint64_t>& vpns);
  void sample_invalidations(const Vvgd_top& dut);
  void sample_page_requests(const Vvgd_top& dut);

  AgentOptions options_;
  std::mt19937_64& rng_;
  PageTable pages_;
  AgentStats stats_;
  std::function<void(const std::string&)> on_failure_;
  std::function<void(uint32_t, uint64_t, uint64_t, uint64_t)> on_remap_;
  PageFaultHandler page_fault_handler_;
  uint64_t next_fault_frame_ = 0x00a0'0000'0000ULL;
  uint64_t next_local_frame_ = 0x0016'0000'0000ULL;
  uint64_t samples_since_reset_ = 0;
  std::string first_source_write_request_;
  bool qacceptn_last_ = true;
  bool inv_valid_last_ = false;
  bool prgrsp_valid_last_ = false;

  // translation channel
  std::array<PendingTranslation, 32> pending_{};
  uint64_t request_order_ = 0;
  Offer offer_;
  bool treq_ready_ = false;
  std::vector<Hold> holds_;

  // invalidation channel
  std::deque<InvalidationRecord> inv_queue_;
  std::deque<std::vector<Retired>> inv_queue_retired_;
  std::array<std::vector<Retired>, 32> inv_covered_;
  std::array<InvalidationRecord, 32> inv_open_{};
  std::array<bool, 32> inv_busy_{};
  std::array<std::vector<Retired>, 32> inv_retired_;
  int inv_offer_ = -1;
  std::vector<Retired> poisoned_;
  std::vector<InvalidationRecord> done_invalidations_;
  bool invcpl_ready_ = false;
  std::map<uint64_t, InFlightWrite> writes_;  // keyed by issue order
  uint64_t write_order_ = 0;
  uint64_t last_ack_ = 0;  // last B of a translated write
  std::function<bool(const Vvgd_top&)> trigger_;
  std::function<void()> trigger_action_;
  unsigned trigger_delay_ = 0;
  bool trigger_fired_ = false;

  // page requests
  std::array<PageGroup, 32> groups_{};
  std::vector<Scheduled> scheduled_;
  std::deque<Response> responses_;
  bool prq_ready_ = false;
  bool prgrsp_valid_ = false;
  Response prgrsp_;
};

}  // namespace vgd
