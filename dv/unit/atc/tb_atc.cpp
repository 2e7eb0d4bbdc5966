#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_atc_top.h"
#include "verilated.h"

namespace {

// page sizes and results as numbered at the ports
constexpr int PAGE_4K = 0;
constexpr int PAGE_64K = 1;
constexpr int PAGE_2M = 2;
constexpr int HIT = 0;
constexpr int NOPIN = 1;
constexpr int NOT_PRESENT = 2;
constexpr int FAULT = 3;
constexpr int INV_PROBE = 0;
constexpr int INV_SWEEP = 1;
constexpr int INV_GLOBAL = 2;
constexpr int TICKETS = 512;
constexpr int IDS = 32;
constexpr int READ_IDS = 32;
constexpr int READ_WRITE = 1;
constexpr int READ_ONLY = 2;
constexpr int BOTH = READ_WRITE | READ_ONLY;
constexpr uint32_t PASID_POKE = 99;
constexpr int EPOCHS = 4;
constexpr int PIN_INIT_CYCLES = 2100;
constexpr uint64_t VPN_MASK = (uint64_t(1) << 52) - 1;

int size_shift(int size) { return size == PAGE_2M ? 9 : (size == PAGE_64K ? 4 : 0); }
uint64_t page_mask(int size) { return VPN_MASK & ~((uint64_t(1) << size_shift(size)) - 1); }

// set index as the ATS engine computes it for probes
unsigned set_index(uint32_t pasid, uint64_t vpn, int size) {
  uint64_t page = vpn >> size_shift(size);
  unsigned index = (page & 0xff) ^ ((page >> 8) & 0xff) ^ ((page >> 16) & 0xff) ^ (pasid & 0xff) ^
                   ((pasid >> 8) & 0xff) ^ ((pasid >> 16) & 0xf) ^ unsigned(size);
  return index & 0xff;
}

// agent page table: each 2 MiB region holds one layout of equal pages
struct PageEntry {
  uint64_t ppn = 0;
  bool read = false;
  bool write = false;
  bool fault = false;
};

struct Layout {
  int size = PAGE_4K;
  std::vector<PageEntry> pages;
  const PageEntry& at(uint64_t vpn) const { return pages[(vpn & 0x1ff) >> size_shift(size)]; }
};

struct Region {
  Layout current;
  std::vector<std::pair<Layout, int>> retired;  // allowed until invalidation id completes
};

struct AgentAnswer {
  int status = 0;
  uint64_t ppn = 0;
  int size = 0;
  bool read = false;
  bool write = false;
};

struct WorkItem {
  int kind;
  unsigned set;
  bool pasid_valid;
  uint32_t pasid;
  uint64_t vpn;
  unsigned size_log2;
  int inv_id;
  bool first = false;
};

struct Ticket {
  bool busy = false;
  uint32_t pasid;
  uint64_t vpn;
  int hint;
  int stream;
};

struct Request {
  bool busy = false;
  uint32_t pasid;
  uint64_t vpn;
  bool need_write;
  bool pin;
  bool fresh = false;
};

struct Pending {
  uint64_t due;
  int id;
  AgentAnswer answer;
};

// write-path miss, by its id
struct ReadMiss {
  bool busy = false;
  int stream;
  uint32_t pasid;
  uint64_t vpn;
  int hint;
};

struct Release {
  uint64_t due;
  int port;
  int epoch;
};

struct Unpin {
  uint64_t due;
  unsigned slot;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context) { top_ = std::make_unique<Vtb_atc_top>(context); }

  // configuration of a test
  uint64_t seed = 1;
  int latency_min = 5;
  int latency_max = 60;
  int treq_ready_percent = 100;
  bool hold_agent = false;
  std::string error;

  std::mt19937_64 rng;
  uint64_t cycle = 0;
  int treq_count = 0;
  bool flush_request = false;
  int flush_dones = 0;
  int tcpl_count = 0;
  uint64_t tcpl_cycle = 0;
  int lookup_hits = 0;
  int fill_hits = 0;
  int pre_hits = 0;
  int record_hits = 0;
  int walk_hits = 0;
  int walk_not_presents = 0;
  int walk_faults = 0;
  int nopins = 0;
  int not_presents = 0;
  int faults = 0;
  std::vector<uint64_t> treq_vpns;
  std::vector<bool> treq_no_writes;

  // write path
  bool write_path = false;
  std::vector<ReadMiss> reads = std::vector<ReadMiss>(READ_IDS);
  bool read_pending = false;
  int read_id = 0;
  int read_lookup_hits = 0;
  int read_hits = 0;
  int read_not_presents = 0;
  int read_faults = 0;
  std::vector<int> read_results = std::vector<int>(READ_IDS, -1);
  std::vector<uint64_t> read_ppns = std::vector<uint64_t>(READ_IDS, 0);
  std::vector<int> pre_results = std::vector<int>(IDS, -1);
  std::vector<int> record_results = std::vector<int>(IDS, -1);
  std::vector<int> walk_results = std::vector<int>(IDS, -1);
  std::vector<uint64_t> walk_ppns = std::vector<uint64_t>(IDS, 0);
  std::vector<int> walk_epochs = std::vector<int>(IDS, -1);
  // a walk HIT's release is held back until the test hands it over
  bool hold_walk_releases = false;
  std::vector<Release> held_walk_releases;

  std::map<std::pair<uint32_t, uint64_t>, Region> table;
  std::map<int, int> inv_items_left;
  std::map<unsigned, uint64_t> work_taken;  // cycle the last item of each set was taken
  int next_inv_id = 1;
  std::deque<WorkItem> work_queue;
  std::deque<WorkItem> work_applied;
  std::vector<Ticket> tickets = std::vector<Ticket>(TICKETS);
  std::vector<Request> pre = std::vector<Request>(IDS);
  std::vector<Request> record = std::vector<Request>(IDS);
  std::vector<Request> walk = std::vector<Request>(IDS);
  std::map<int, std::pair<uint32_t, uint64_t>> agent_outstanding;
  std::vector<Pending> agent_pending;
  std::deque<Pending> agent_ready;
  std::vector<Release> releases;
  std::vector<Release> fresh_releases;
  std::vector<int> releases_taken;  // reach the counters one cycle after acceptance
  std::vector<Unpin> unpins;
  bool hold_pins = false;
  std::vector<unsigned> held_pins;
  std::map<unsigned, int> pin_counts;
  long epoch_count[EPOCHS] = {0, 0, 0, 0};
  int epoch = 0;
  int previous_epoch = 0;
  bool advance_random = false;
  bool poke_read_port = false;

  // stimulus held until accepted
  bool miss_pending = false;
  int miss_ticket = 0;
  bool pre_pending = false;
  int pre_id = 0;
  bool record_pending = false;
  int record_id = 0;
  bool walk_pending = false;
  int walk_id = 0;
  bool tcpl_pending = false;
  Pending tcpl_current;

  Vtb_atc_top* dut() { return top_.get(); }

  void fail(const std::string& message) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + message;
  }

  // page table
  Layout make_layout(int size, bool allow_holes) {
    Layout layout;
    layout.size = size;
    int pages = 512 >> size_shift(size);
    for (int i = 0; i < pages; i++) {
      PageEntry entry;
      entry.ppn = ((rng() & 0xffffffull) << 9) | (uint64_t(i) << size_shift(size));
      unsigned pick = rng() % 100;
      entry.read = true;
      entry.write = true;
      if (allow_holes && pick < 8) entry.write = false;
      if (allow_holes && pick >= 8 && pick < 12) entry.read = entry.write = false;
      if (allow_holes && pick >= 12 && pick < 14) entry.fault = true;
      layout.pages.push_back(entry);
    }
    return layout;
  }

  Region& region(uint32_t pasid, uint64_t vpn) {
    auto key = std::make_pair(pasid, vpn >> 9);
    auto found = table.find(key);
    if (found == table.end()) {
      Region fresh;
      fresh.current = make_layout(int(rng() % 3), false);
      found = table.emplace(key, fresh).first;
    }
    return found->second;
  }

  // same translations at a smaller page size, so no invalidation is needed
  Layout split(const Layout& layout, int size) {
    Layout result;
    result.size = size;
    int pages = 512 >> size_shift(size);
    for (int i = 0; i < pages; i++) {
      uint64_t offset = uint64_t(i) << size_shift(size);
      PageEntry entry = layout.at(offset);
      entry.ppn = entry.ppn | (offset & ~page_mask(layout.size));
      result.pages.push_back(entry);
    }
    return result;
  }

  void set_layout(uint32_t pasid, uint64_t vpn, const Layout& layout) {
    Region& r = region(pasid, vpn);
    r.current = layout;
  }

  AgentAnswer agent_answer(uint32_t pasid, uint64_t vpn) {
    Region& r = region(pasid, vpn);
    const PageEntry& entry = r.current.at(vpn);
    AgentAnswer answer;
    answer.size = r.current.size;
    if (entry.fault) {
      answer.status = 1;
      return answer;
    }
    answer.ppn = entry.ppn;
    answer.read = entry.read;
    answer.write = entry.write;
    return answer;
  }

  // every layout a lookup may still reflect: the current one and those whose invalidation is not done
  bool any_layout(uint32_t pasid, uint64_t vpn, const std::function<bool(const Layout&, const PageEntry&)>& test) {
    Region& r = region(pasid, vpn);
    if (test(r.current, r.current.at(vpn))) return true;
    for (auto& [layout, id] : r.retired) {
      if (test(layout, layout.at(vpn))) return true;
    }
    return false;
  }

  // an inbound answer gives the 4 KiB page holding the address, whatever the hint
  void check_inbound(const char* what, uint32_t pasid, uint64_t vpn, int hint, int result, uint64_t ppn) {
    bool ok = false;
    if (result == HIT) {
      ok = any_layout(pasid, vpn, [&](const Layout& layout, const PageEntry& e) {
        return !e.fault && e.write && (e.ppn | (vpn & ~page_mask(layout.size))) == ppn;
      });
    } else if (result == NOT_PRESENT) {
      ok = any_layout(pasid, vpn, [&](const Layout&, const PageEntry& e) { return !e.fault && !e.write; });
    } else if (result == FAULT) {
      ok = any_layout(pasid, vpn, [&](const Layout&, const PageEntry& e) { return e.fault; });
    }
    if (!ok) {
      char text[200];
      snprintf(text, sizeof text, "%s: result %d ppn %llx for pasid %u vpn %llx hint %d not allowed", what, result,
               (unsigned long long)ppn, pasid, (unsigned long long)vpn, hint);
      fail(text);
    }
  }

  // a write-path answer gives the 4 KiB page holding the address, read permission needed
  void check_read(const char* what, uint32_t pasid, uint64_t vpn, int result, uint64_t ppn) {
    bool ok = false;
    if (result == HIT) {
      ok = any_layout(pasid, vpn, [&](const Layout& layout, const PageEntry& e) {
        return !e.fault && e.read && (e.ppn | (vpn & ~page_mask(layout.size))) == ppn;
      });
    } else if (result == NOT_PRESENT) {
      ok = any_layout(pasid, vpn, [&](const Layout&, const PageEntry& e) { return !e.fault && !e.read; });
    } else if (result == FAULT) {
      ok = any_layout(pasid, vpn, [&](const Layout&, const PageEntry& e) { return e.fault; });
    }
    if (!ok) {
      char text[200];
      snprintf(text, sizeof text, "%s: result %d ppn %llx for pasid %u vpn %llx not allowed", what, result,
               (unsigned long long)ppn, pasid, (unsigned long long)vpn);
      fail(text);
    }
  }

  void check_xlate(const char* what, const Request& request, int result, uint64_t ppn, int size) {
    bool ok = false;
    auto permitted = [&](const PageEntry& e) { return request.need_write ? e.write : e.read; };
    if (result == HIT || result == NOPIN) {
      ok = any_layout(request.pasid, request.vpn, [&](const Layout& layout, const PageEntry& e) {
        return !e.fault && permitted(e) && layout.size == size && e.ppn == ppn;
      });
    } else if (result == NOT_PRESENT) {
      ok = any_layout(request.pasid, request.vpn,
                      [&](const Layout&, const PageEntry& e) { return !e.fault && !permitted(e); });
    } else {
      ok = any_layout(request.pasid, request.vpn, [&](const Layout&, const PageEntry& e) { return e.fault; });
    }
    if (!ok) {
      char text[200];
      snprintf(text, sizeof text, "%s: result %d ppn %llx size %d for pasid %u vpn %llx not allowed", what, result,
               (unsigned long long)ppn, size, request.pasid, (unsigned long long)request.vpn);
      fail(text);
    }
  }

  // invalidation as the ATS engine sends it
  int invalidate(uint32_t pasid, uint64_t vpn, int size_log2) {
    int id = next_inv_id++;
    std::vector<WorkItem> items;
    uint64_t base = vpn & ~((uint64_t(1) << (size_log2 - 12)) - 1);
    if (size_log2 <= 16) {
      std::set<unsigned> sets;
      int pages = 1 << (size_log2 - 12);
      for (int i = 0; i < pages; i++) sets.insert(set_index(pasid, base + i, PAGE_4K));
      std::vector<std::pair<unsigned, int>> probes;
      for (unsigned s : sets) probes.push_back({s, PAGE_4K});
      probes.push_back({set_index(pasid, base, PAGE_64K), PAGE_64K});
      probes.push_back({set_index(pasid, base, PAGE_2M), PAGE_2M});
      for (auto& [s, sz] : probes) items.push_back({INV_PROBE, s, true, pasid, base, unsigned(size_log2), id});
    } else {
      for (unsigned s = 0; s < 256; s++) items.push_back({INV_SWEEP, s, true, pasid, base, unsigned(size_log2), id});
    }
    items.front().first = true;
    for (auto& item : items) work_queue.push_back(item);
    inv_items_left[id] = int(items.size());
    return id;
  }

  // whole-PASID invalidation: size_log2 64 is carried as 0 in the six-bit field
  int invalidate_pasid(uint32_t pasid) {
    int id = next_inv_id++;
    for (unsigned s = 0; s < 256; s++) work_queue.push_back({INV_SWEEP, s, true, pasid, 0, 0, id, s == 0});
    inv_items_left[id] = 256;
    for (auto& [key, r] : table) {
      if (key.first == pasid) r.retired.push_back({r.current, id});
    }
    return id;
  }

  int invalidate_global() {
    int id = next_inv_id++;
    work_queue.push_back({INV_GLOBAL, 0, false, 0, 0, 12, id, true});
    inv_items_left[id] = 1;
    for (auto& [key, r] : table) {
      r.retired.push_back({r.current, id});
    }
    return id;
  }

  // change the agent's table and queue the matching invalidation
  int remap_region(uint32_t pasid, uint64_t vpn, const Layout& layout) {
    Region& r = region(pasid, vpn);
    int id = invalidate(pasid, vpn & page_mask(PAGE_2M), 21);
    r.retired.push_back({r.current, id});
    r.current = layout;
    return id;
  }

  int remap_page(uint32_t pasid, uint64_t vpn, int page_size_log2, const Layout& layout) {
    Region& r = region(pasid, vpn);
    int id = invalidate(pasid, vpn, page_size_log2);
    r.retired.push_back({r.current, id});
    r.current = layout;
    return id;
  }

  bool invalidation_done(int id) { return inv_items_left.count(id) == 0; }

  void retire_done(int id) {
    for (auto& [key, r] : table) {
      std::vector<std::pair<Layout, int>> keep;
      for (auto& entry : r.retired) {
        if (entry.second != id) keep.push_back(entry);
      }
      r.retired.swap(keep);
    }
  }

  // clock
  void eval_low() {
    top_->clk = 0;
    top_->eval();
  }

  void posedge() {
    top_->clk = 1;
    top_->eval();
    cycle++;
    if (context_->gotError()) {
      fail("assertion failed in the checker");
      context_->gotError(false);
    }
  }

  void clear_inputs() {
    auto* d = top_.get();
    d->pre_req_valid = 0;
    d->record_req_valid = 0;
    d->walk_req_valid = 0;
    d->lookup_valid = 0;
    d->miss_valid = 0;
    d->unpin_split_valid = 0;
    d->unpin_cpl_valid = 0;
    d->release_mem_valid = 0;
    d->release_up_valid = 0;
    d->release_record_valid = 0;
    d->release_walk_mem_valid = 0;
    d->release_walk_up_valid = 0;
    d->read_lookup_valid = 0;
    d->read_miss_valid = 0;
    d->release_read_mem_valid = 0;
    d->release_read_up_valid = 0;
    d->work_valid = 0;
    d->advance = 0;
    d->flush = 0;
    d->treq_ready = 0;
    d->tcpl_valid = 0;
  }

  void forget_traffic() {
    for (auto& t : tickets) t.busy = false;
    for (auto& r : pre) r.busy = false;
    for (auto& r : record) r.busy = false;
    for (auto& r : walk) r.busy = false;
    for (auto& r : reads) r.busy = false;
    agent_outstanding.clear();
    agent_pending.clear();
    agent_ready.clear();
    releases.clear();
    fresh_releases.clear();
    releases_taken.clear();
    unpins.clear();
    held_pins.clear();
    pin_counts.clear();
    for (auto& c : epoch_count) c = 0;
    epoch = 0;
    previous_epoch = 0;
    work_queue.clear();
    work_applied.clear();
    inv_items_left.clear();
    for (auto& [key, r] : table) r.retired.clear();
    miss_pending = pre_pending = record_pending = tcpl_pending = read_pending = walk_pending = false;
    held_walk_releases.clear();
  }

  void reset(int cycles) {
    clear_inputs();
    // the unit registers rst_n, so its flops are reset from the second edge and its reset ends
    // two edges after rst_n rises
    for (int i = 0; i < cycles + 2; i++) {
      top_->rst_n = i >= cycles;
      eval_low();
      if (top_->pre_req_ready || top_->record_req_ready || top_->miss_ready || top_->work_ready ||
          top_->treq_valid || top_->fill_valid || top_->pre_rsp_valid || top_->record_rsp_valid ||
          top_->tcpl_ready || top_->release_ready || top_->unpin_split_ready || top_->unpin_cpl_ready ||
          top_->read_miss_ready || top_->read_answer_valid || (top_->write_path && top_->release_read_ready) ||
          top_->walk_req_ready || top_->walk_rsp_valid || top_->release_walk_ready) {
        if (i > 1) fail("valid or ready high during reset");
      }
      posedge();
    }
    forget_traffic();
  }

  // requests from the tests
  bool issue_miss(int stream, uint32_t pasid, uint64_t vpn, int hint) {
    if (miss_pending) return false;
    for (int t = 0; t < TICKETS; t++) {
      int ticket = (t + int(rng() % TICKETS)) % TICKETS;
      if (!tickets[ticket].busy) {
        tickets[ticket] = {true, pasid, vpn, hint, stream};
        miss_pending = true;
        miss_ticket = ticket;
        return true;
      }
    }
    return false;
  }

  bool issue_pre(uint32_t pasid, uint64_t vpn, bool need_write, bool pin, bool fresh = false) {
    if (pre_pending) return false;
    for (int i = 0; i < IDS; i++) {
      if (!pre[i].busy) {
        pre[i] = {true, pasid, vpn, need_write, pin, fresh};
        pre_pending = true;
        pre_id = i;
        return true;
      }
    }
    return false;
  }

  bool issue_record(uint32_t pasid, uint64_t vpn, bool fresh = false) {
    if (record_pending) return false;
    for (int i = 0; i < IDS; i++) {
      if (!record[i].busy) {
        record[i] = {true, pasid, vpn, true, false, fresh};
        record_pending = true;
        record_id = i;
        return true;
      }
    }
    return false;
  }

  // a walker lookup: read permission only, never a pin
  bool issue_walk(uint32_t pasid, uint64_t vpn, bool fresh = false) {
    if (walk_pending) return false;
    for (int i = 0; i < IDS; i++) {
      int id = (i + int(rng() % IDS)) % IDS;
      if (!walk[id].busy) {
        walk[id] = {true, pasid, vpn, false, false, fresh};
        walk_pending = true;
        walk_id = id;
        return true;
      }
    }
    return false;
  }

  bool issue_read(int stream, uint32_t pasid, uint64_t vpn, int hint) {
    if (read_pending) return false;
    for (int i = 0; i < READ_IDS; i++) {
      int id = (i + int(rng() % READ_IDS)) % READ_IDS;
      if (!reads[id].busy) {
        reads[id] = {true, stream, pasid, vpn, hint};
        read_pending = true;
        read_id = id;
        return true;
      }
    }
    return false;
  }

  int hint_for(uint32_t pasid, uint64_t vpn) { return region(pasid, vpn).current.size; }

  void count(int e) { epoch_count[e]++; }

  void schedule_release(int port, int e) {
    fresh_releases.push_back({cycle + 1 + rng() % 80, port, e});
  }

  // lookup presented by the inbound pipeline in the next cycle
  int lookup_valid = 0;
  int lookup_stream = 0;
  uint32_t lookup_pasid = 0;
  uint64_t lookup_vpn = 0;
  int lookup_hint = 0;

  void present_lookup(int stream, uint32_t pasid, uint64_t vpn, int hint) {
    lookup_valid = 1;
    lookup_stream = stream;
    lookup_pasid = pasid;
    lookup_vpn = vpn;
    lookup_hint = hint;
  }

  bool last_lookup_hit = false;
  uint64_t last_lookup_ppn = 0;

  // write-path lookup presented in the next cycle
  int read_lookup_valid = 0;
  int read_lookup_stream = 0;
  uint32_t read_lookup_pasid = 0;
  uint64_t read_lookup_vpn = 0;
  int read_lookup_hint = 0;
  bool last_read_lookup_hit = false;
  uint64_t last_read_lookup_ppn = 0;

  void present_read_lookup(int stream, uint32_t pasid, uint64_t vpn, int hint) {
    read_lookup_valid = 1;
    read_lookup_stream = stream;
    read_lookup_pasid = pasid;
    read_lookup_vpn = vpn;
    read_lookup_hint = hint;
  }

  // one clock cycle of every neighbour model
  void step() {
    auto* d = top_.get();
    clear_inputs();

    // inbound
    d->lookup_valid = lookup_valid;
    d->lookup_stream = lookup_stream;
    d->lookup_pasid = lookup_pasid;
    d->lookup_vpn = lookup_vpn;
    d->lookup_page_size = lookup_hint;
    if (miss_pending) {
      const Ticket& t = tickets[miss_ticket];
      d->miss_valid = 1;
      d->miss_ticket = miss_ticket;
      d->miss_stream = t.stream;
      d->miss_pasid = t.pasid;
      d->miss_vpn = t.vpn;
      d->miss_page_size = t.hint;
    }
    d->read_lookup_valid = read_lookup_valid;
    d->read_lookup_stream = read_lookup_stream;
    d->read_lookup_pasid = read_lookup_pasid;
    d->read_lookup_vpn = read_lookup_vpn;
    d->read_lookup_page_size = read_lookup_hint;
    if (read_pending) {
      const ReadMiss& r = reads[read_id];
      d->read_miss_valid = 1;
      d->read_miss_id = read_id;
      d->read_miss_stream = r.stream;
      d->read_miss_pasid = r.pasid;
      d->read_miss_vpn = r.vpn;
      d->read_miss_page_size = r.hint;
    }
    if (pre_pending) {
      const Request& r = pre[pre_id];
      d->pre_req_valid = 1;
      d->pre_req_id = pre_id;
      d->pre_req_pasid = r.pasid;
      d->pre_req_vpn = r.vpn;
      d->pre_req_need_write = r.need_write;
      d->pre_req_pin = r.pin;
      d->pre_req_fresh = r.fresh;
    }
    if (record_pending) {
      const Request& r = record[record_id];
      d->record_req_valid = 1;
      d->record_req_id = record_id;
      d->record_req_pasid = r.pasid;
      d->record_req_vpn = r.vpn;
      d->record_req_need_write = 1;
      d->record_req_fresh = r.fresh;
    }
    if (walk_pending) {
      const Request& r = walk[walk_id];
      d->walk_req_valid = 1;
      d->walk_req_id = walk_id;
      d->walk_req_pasid = r.pasid;
      d->walk_req_vpn = r.vpn;
      d->walk_req_fresh = r.fresh;
    }

    // the read-only build must ignore the write-path port, so it is driven without a model
    if (poke_read_port) {
      d->read_lookup_valid = 1;
      d->read_lookup_stream = cycle % 8;
      d->read_lookup_pasid = PASID_POKE;
      d->read_lookup_vpn = cycle & 0xffff;
      d->read_lookup_page_size = 0;
      d->read_miss_valid = 1;
      d->read_miss_id = cycle % READ_IDS;
      d->read_miss_pasid = PASID_POKE;
      d->read_miss_vpn = cycle & 0xffff;
    }

    // flush pulse from the power manager
    if (flush_request) {
      d->flush = 1;
      flush_request = false;
    }

    // invalidation work
    if (!work_queue.empty()) {
      const WorkItem& w = work_queue.front();
      d->work_valid = 1;
      d->work_kind = w.kind;
      d->work_set = w.set;
      d->work_pasid_valid = w.pasid_valid;
      d->work_pasid = w.pasid;
      d->work_vpn = w.vpn;
      d->work_size_log2 = w.size_log2;
      d->work_first = w.first;
    }

    // releases and unpins that are due, one per port
    bool release_ports_used[7] = {false, false, false, false, false, false, false};
    std::vector<Release> later_releases;
    std::vector<Release> offered_releases;
    for (auto& r : releases) {
      if (r.due <= cycle && !release_ports_used[r.port]) {
        release_ports_used[r.port] = true;
        offered_releases.push_back(r);
        if (r.port == 0) {
          d->release_mem_valid = 1;
          d->release_mem_epoch = r.epoch;
        } else if (r.port == 1) {
          d->release_up_valid = 1;
          d->release_up_epoch = r.epoch;
        } else if (r.port == 3) {
          d->release_read_mem_valid = 1;
          d->release_read_mem_epoch = r.epoch;
        } else if (r.port == 4) {
          d->release_read_up_valid = 1;
          d->release_read_up_epoch = r.epoch;
        } else if (r.port == 5) {
          d->release_walk_mem_valid = 1;
          d->release_walk_mem_epoch = r.epoch;
        } else if (r.port == 6) {
          d->release_walk_up_valid = 1;
          d->release_walk_up_epoch = r.epoch;
        } else {
          d->release_record_valid = 1;
          d->release_record_epoch = r.epoch;
        }
      } else {
        later_releases.push_back(r);
      }
    }
    if (poke_read_port) {
      d->release_read_mem_valid = 1;
      d->release_read_mem_epoch = cycle % EPOCHS;
      d->release_read_up_valid = 1;
      d->release_read_up_epoch = (cycle + 1) % EPOCHS;
    }
    bool split_used = false;
    bool cpl_used = false;
    std::vector<Unpin> later_unpins;
    std::vector<Unpin> offered;
    for (auto& u : unpins) {
      if (u.due <= cycle && !split_used && (u.slot & 1)) {
        split_used = true;
        d->unpin_split_valid = 1;
        d->unpin_split_slot = u.slot;
        offered.push_back(u);
      } else if (u.due <= cycle && !cpl_used && !(u.slot & 1)) {
        cpl_used = true;
        d->unpin_cpl_valid = 1;
        d->unpin_cpl_slot = u.slot;
        offered.push_back(u);
      } else {
        later_unpins.push_back(u);
      }
    }

    // agent
    d->treq_ready = (rng() % 100) < unsigned(treq_ready_percent);
    if (!hold_agent) {
      std::vector<Pending> still;
      for (auto& p : agent_pending) {
        if (p.due <= cycle) agent_ready.push_back(p);
        else still.push_back(p);
      }
      agent_pending.swap(still);
    }
    if (!tcpl_pending && !agent_ready.empty()) {
      tcpl_current = agent_ready.front();
      agent_ready.pop_front();
      tcpl_pending = true;
    }
    if (tcpl_pending) {
      d->tcpl_valid = 1;
      d->tcpl_id = tcpl_current.id;
      d->tcpl_status = tcpl_current.answer.status;
      d->tcpl_ppn = tcpl_current.answer.ppn;
      d->tcpl_page_size = tcpl_current.answer.size;
      d->tcpl_read = tcpl_current.answer.read;
      d->tcpl_write = tcpl_current.answer.write;
    }

    // epoch advance, only into an idle epoch
    int next = (epoch + 1) % EPOCHS;
    if (advance_random && (rng() % 16) == 0 && epoch_count[next] == 0) d->advance = 1;

    eval_low();

    if (d->flush_done) flush_dones++;

    // completed invalidation work is visible from this cycle on
    if (d->work_done) {
      if (work_applied.empty()) {
        fail("work_done without work");
      } else {
        int id = work_applied.front().inv_id;
        work_applied.pop_front();
        if (--inv_items_left[id] == 0) {
          inv_items_left.erase(id);
          retire_done(id);
        }
      }
    }

    // registered answers, counted in the cycle before they appear
    if (d->fill_valid) {
      Ticket& t = tickets[d->fill_ticket];
      if (!t.busy) {
        fail("fill for a ticket not outstanding");
      } else {
        check_inbound("fill", t.pasid, t.vpn, t.hint, d->fill_result, d->fill_ppn);
        if (d->fill_result == HIT) {
          fill_hits++;
          if (int(d->fill_epoch) != previous_epoch) fail("fill counted in the wrong epoch");
          count(d->fill_epoch);
          schedule_release(rng() % 2, d->fill_epoch);
        } else if (d->fill_result == NOT_PRESENT) {
          not_presents++;
        } else if (d->fill_result == FAULT) {
          faults++;
        } else {
          fail("fill result NOPIN");
        }
        t.busy = false;
      }
    }
    if (d->pre_rsp_valid) {
      Request& r = pre[d->pre_rsp_id];
      if (!r.busy) {
        fail("pre answer for an id not outstanding");
      } else {
        check_xlate("pre", r, d->pre_rsp_result, d->pre_rsp_ppn, d->pre_rsp_page_size);
        pre_results[d->pre_rsp_id] = d->pre_rsp_result;
        if (d->pre_rsp_result == HIT) {
          pre_hits++;
          if (r.pin) {
            unsigned slot = d->pre_rsp_slot;
            unsigned expected_set = set_index(r.pasid, r.vpn & page_mask(d->pre_rsp_page_size), d->pre_rsp_page_size);
            if ((slot >> 3) != expected_set) fail("pinned slot in the wrong set");
            pin_counts[slot]++;
            if (hold_pins) held_pins.push_back(slot);
            else later_unpins.push_back({cycle + 20 + rng() % 400, slot});
          }
        } else if (d->pre_rsp_result == NOPIN) {
          nopins++;
          if (!r.pin) fail("NOPIN without a pin request");
        } else if (d->pre_rsp_result == NOT_PRESENT) {
          not_presents++;
        } else {
          faults++;
        }
        r.busy = false;
      }
    }
    if (d->record_rsp_valid) {
      Request& r = record[d->record_rsp_id];
      if (!r.busy) {
        fail("record answer for an id not outstanding");
      } else {
        check_xlate("record", r, d->record_rsp_result, d->record_rsp_ppn, d->record_rsp_page_size);
        record_results[d->record_rsp_id] = d->record_rsp_result;
        if (d->record_rsp_result == HIT) {
          record_hits++;
          if (int(d->record_rsp_epoch) != previous_epoch) fail("record counted in the wrong epoch");
          count(d->record_rsp_epoch);
          schedule_release(2, d->record_rsp_epoch);
        } else if (d->record_rsp_result == NOPIN) {
          fail("record result NOPIN");
        }
        r.busy = false;
      }
    }

    if (d->walk_rsp_valid) {
      Request& r = walk[d->walk_rsp_id];
      if (!r.busy) {
        fail("walk answer for an id not outstanding");
      } else {
        check_xlate("walk", r, d->walk_rsp_result, d->walk_rsp_ppn, d->walk_rsp_page_size);
        walk_results[d->walk_rsp_id] = d->walk_rsp_result;
        walk_ppns[d->walk_rsp_id] = d->walk_rsp_ppn;
        walk_epochs[d->walk_rsp_id] = d->walk_rsp_epoch;
        if (d->walk_rsp_result == HIT) {
          walk_hits++;
          if (int(d->walk_rsp_epoch) != previous_epoch) fail("walk counted in the wrong epoch");
          count(d->walk_rsp_epoch);
          if (hold_walk_releases) {
            held_walk_releases.push_back({0, 5 + int(rng() % 2), int(d->walk_rsp_epoch)});
          } else {
            schedule_release(5 + rng() % 2, d->walk_rsp_epoch);
          }
        } else if (d->walk_rsp_result == NOT_PRESENT) {
          walk_not_presents++;
        } else if (d->walk_rsp_result == FAULT) {
          walk_faults++;
        } else {
          fail("walk result NOPIN");
        }
        r.busy = false;
      }
    }

    if (d->read_answer_valid) {
      ReadMiss& r = reads[d->read_answer_id];
      if (!write_path) {
        fail("write-path answer in the read-only build");
      } else if (!r.busy) {
        fail("write-path answer for an id not outstanding");
      } else {
        check_read("read answer", r.pasid, r.vpn, d->read_answer_result, d->read_answer_ppn);
        read_results[d->read_answer_id] = d->read_answer_result;
        read_ppns[d->read_answer_id] = d->read_answer_ppn;
        if (d->read_answer_result == HIT) {
          read_hits++;
          if (int(d->read_answer_epoch) != previous_epoch) fail("write-path answer counted in the wrong epoch");
          count(d->read_answer_epoch);
          schedule_release(3 + rng() % 2, d->read_answer_epoch);
        } else if (d->read_answer_result == NOT_PRESENT) {
          read_not_presents++;
        } else if (d->read_answer_result == FAULT) {
          read_faults++;
        } else {
          fail("write-path answer NOPIN");
        }
        r.busy = false;
      }
    }

    // counters as of the last edge
    if (int(d->epoch) != epoch) fail("epoch differs from the model");
    for (int e = 0; e < EPOCHS; e++) {
      bool idle = (d->epoch_idle >> e) & 1;
      if (idle != (epoch_count[e] == 0)) {
        fail("epoch_idle[" + std::to_string(e) + "] differs from the model count " + std::to_string(epoch_count[e]));
      }
    }

    // combinational micro-TLB answer
    last_lookup_hit = false;
    if (lookup_valid) {
      if (int(d->lookup_epoch) != epoch) fail("lookup epoch differs from the current epoch");
      if (d->lookup_hit) {
        last_lookup_hit = true;
        last_lookup_ppn = d->lookup_ppn;
        lookup_hits++;
        check_inbound("lookup", lookup_pasid, lookup_vpn, lookup_hint, HIT, d->lookup_ppn);
        count(epoch);
        schedule_release(rng() % 2, epoch);
      }
    } else if (d->lookup_hit) {
      fail("lookup hit without lookup");
    }

    // write-path micro-TLB
    last_read_lookup_hit = false;
    if (read_lookup_valid && d->read_lookup_hit) {
      if (int(d->read_lookup_epoch) != epoch) fail("write-path lookup epoch differs from the current epoch");
      last_read_lookup_hit = true;
      last_read_lookup_ppn = d->read_lookup_ppn;
      read_lookup_hits++;
      check_read("read lookup", read_lookup_pasid, read_lookup_vpn, HIT, d->read_lookup_ppn);
      count(epoch);
      schedule_release(3 + rng() % 2, epoch);
    } else if (d->read_lookup_hit) {
      fail("write-path lookup hit without lookup");
    }
    if (!write_path && (d->read_lookup_hit || d->read_miss_ready || d->read_answer_valid || !d->release_read_ready)) {
      fail("write-path outputs not constant in the read-only build");
    }

    // handshakes
    if (d->miss_valid && d->miss_ready) miss_pending = false;
    if (d->pre_req_valid && d->pre_req_ready) pre_pending = false;
    if (d->record_req_valid && d->record_req_ready) record_pending = false;
    if (d->walk_req_valid && d->walk_req_ready) walk_pending = false;
    if (d->read_miss_valid && d->read_miss_ready) read_pending = false;
    if (d->work_valid && d->work_ready) {
      work_taken[work_queue.front().set] = cycle;
      work_applied.push_back(work_queue.front());
      work_queue.pop_front();
    }
    if (d->tcpl_valid && d->tcpl_ready) {
      tcpl_pending = false;
      tcpl_count++;
      tcpl_cycle = cycle;
    }
    if (d->treq_valid && d->treq_ready) {
      treq_count++;
      int id = d->treq_id;
      if (agent_outstanding.count(id)) fail("translation request id reused while outstanding");
      if (!d->treq_pasid_valid) fail("translation request fields");
      agent_outstanding[id] = {d->treq_pasid, d->treq_vpn};
      Pending p;
      p.id = id;
      p.answer = agent_answer(d->treq_pasid, d->treq_vpn);
      // the agent grants no write permission to a read-only request
      if (d->treq_no_write) p.answer.write = false;
      treq_no_writes.push_back(d->treq_no_write);
      p.due = cycle + latency_min + rng() % (latency_max - latency_min + 1);
      agent_pending.push_back(p);
      treq_vpns.push_back(d->treq_vpn);
    }
    if (d->tcpl_valid && d->tcpl_ready) agent_outstanding.erase(int(d->tcpl_id));
    for (int e : releases_taken) epoch_count[e]--;
    releases_taken.clear();
    for (auto& r : offered_releases) {
      bool ready = r.port >= 5 ? d->release_walk_ready : (r.port >= 3 ? d->release_read_ready : d->release_ready);
      if (ready) releases_taken.push_back(r.epoch);
      else later_releases.push_back(r);
    }
    for (auto& u : offered) {
      bool taken = (u.slot & 1) ? d->unpin_split_ready : d->unpin_cpl_ready;
      if (taken) {
        if (--pin_counts[u.slot] < 0) fail("unpin below zero in the model");
      } else {
        later_unpins.push_back(u);
      }
    }
    unpins.swap(later_unpins);
    for (auto& r : fresh_releases) later_releases.push_back(r);
    fresh_releases.clear();
    releases.swap(later_releases);
    previous_epoch = epoch;
    if (d->advance && epoch_count[(epoch + 1) % EPOCHS] == 0) epoch = (epoch + 1) % EPOCHS;

    posedge();
    lookup_valid = 0;
    read_lookup_valid = 0;
  }

  bool busy() {
    if (miss_pending || pre_pending || record_pending || tcpl_pending || read_pending || walk_pending) return true;
    for (auto& r : walk) {
      if (r.busy) return true;
    }
    for (auto& r : reads) {
      if (r.busy) return true;
    }
    for (auto& t : tickets) {
      if (t.busy) return true;
    }
    for (auto& r : pre) {
      if (r.busy) return true;
    }
    for (auto& r : record) {
      if (r.busy) return true;
    }
    return !work_queue.empty() || !work_applied.empty() || !agent_pending.empty() || !agent_ready.empty();
  }

  // runs until every request is answered
  bool drain(int limit) {
    for (int i = 0; i < limit && error.empty(); i++) {
      if (!busy()) return true;
      step();
    }
    if (error.empty()) {
      int t = 0, p = 0, r = 0, w = 0;
      for (auto& x : tickets) t += x.busy;
      for (auto& x : pre) p += x.busy;
      for (auto& x : record) r += x.busy;
      for (auto& x : walk) w += x.busy;
      fail("watchdog: traffic did not drain (tickets " + std::to_string(t) + ", pre " + std::to_string(p) +
           ", record " + std::to_string(r) + ", walk " + std::to_string(w) + ", work " + std::to_string(work_queue.size()) + "/" +
           std::to_string(work_applied.size()) + ", agent " + std::to_string(agent_pending.size()) + "/" +
           std::to_string(agent_ready.size()) + (pre_pending ? ", pre held" : "") +
           (record_pending ? ", record held" : "") + (miss_pending ? ", miss held" : "") + ")");
    }
    return false;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles && error.empty(); i++) step();
  }

  void settle_releases() {
    for (int i = 0; i < 2000 && (!releases.empty() || !releases_taken.empty() || !unpins.empty()) && error.empty();
         i++) {
      step();
    }
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_atc_top> top_;
};

}  // namespace

namespace {

constexpr uint32_t PASID_A = 17;
constexpr uint32_t PASID_B = 23;
constexpr uint64_t REGION0 = 0x7f2000000ull;

uint64_t region_vpn(int region) { return REGION0 + uint64_t(region) * 512; }

bool wait_for(Bench& b, const std::function<bool()>& done, int limit) {
  for (int i = 0; i < limit && b.error.empty(); i++) {
    if (done()) return true;
    b.step();
  }
  if (b.error.empty()) b.fail("watchdog: condition not reached");
  return false;
}

void expect(Bench& b, bool condition, const std::string& message) {
  if (!condition) b.fail(message);
}

void finish(Bench& b) {
  b.drain(20000);
  b.settle_releases();
  for (int e = 0; e < EPOCHS; e++) {
    if (b.epoch_count[e] != 0) b.fail("epoch " + std::to_string(e) + " not drained");
  }
}

void start(Bench& b, uint64_t seed, bool wait_pins) {
  b.seed = seed;
  b.rng.seed(seed);
  b.table.clear();
  b.latency_min = 5;
  b.latency_max = 60;
  b.treq_ready_percent = 100;
  b.hold_agent = false;
  b.advance_random = false;
  b.hold_pins = false;
  b.reset(4);
  b.treq_count = b.tcpl_count = 0;
  b.lookup_hits = b.fill_hits = b.pre_hits = b.record_hits = 0;
  b.walk_hits = b.walk_not_presents = b.walk_faults = 0;
  b.hold_walk_releases = false;
  b.held_walk_releases.clear();
  for (auto& x : b.walk_results) x = -1;
  for (auto& x : b.walk_epochs) x = -1;
  b.nopins = b.not_presents = b.faults = 0;
  b.treq_vpns.clear();
  b.treq_no_writes.clear();
  b.write_path = b.dut()->write_path;
  b.read_lookup_hits = b.read_hits = b.read_not_presents = b.read_faults = 0;
  for (auto& x : b.read_results) x = -1;
  for (auto& x : b.pre_results) x = -1;
  for (auto& x : b.record_results) x = -1;
  if (wait_pins) b.run(PIN_INIT_CYCLES);
}

// translation of one ticket answered by the agent, then by the micro-TLB and by the SRAM for another stream
void test_inbound_basic(Bench& b) {
  start(b, 11, false);
  uint64_t page = region_vpn(0) + 5;
  b.set_layout(PASID_A, page, b.make_layout(PAGE_4K, false));
  b.issue_miss(3, PASID_A, page, PAGE_4K);
  b.drain(2000);
  expect(b, b.fill_hits == 1 && b.treq_count == 1, "first miss not filled by the agent");
  b.present_lookup(3, PASID_A, page, PAGE_4K);
  b.step();
  expect(b, b.last_lookup_hit, "micro-TLB not refilled");
  b.present_lookup(4, PASID_A, page, PAGE_4K);
  b.step();
  expect(b, !b.last_lookup_hit, "micro-TLB of another stream hit");
  b.issue_miss(4, PASID_A, page, PAGE_4K);
  b.drain(2000);
  expect(b, b.fill_hits == 2 && b.treq_count == 1, "SRAM hit went to the agent");
  finish(b);
}

// lookups without a size find each page size, the second time in the SRAM
void test_probe_sizes(Bench& b) {
  start(b, 12, true);
  int sizes[3] = {PAGE_2M, PAGE_64K, PAGE_4K};
  for (int i = 0; i < 3; i++) {
    uint64_t vpn = region_vpn(i) + 0x35;
    b.set_layout(PASID_B, vpn, b.make_layout(sizes[i], false));
    int before = b.treq_count;
    b.issue_pre(PASID_B, vpn, true, false);
    b.drain(2000);
    b.issue_pre(PASID_B, vpn, true, false);
    b.drain(2000);
    b.issue_record(PASID_B, vpn);
    b.drain(2000);
    expect(b, b.treq_count == before + 1, "size " + std::to_string(sizes[i]) + " not cached");
  }
  expect(b, b.pre_hits == 6 && b.record_hits == 3, "probe answers missing");
  finish(b);
}

// many misses to one page make one request
void test_miss_merge(Bench& b) {
  start(b, 13, false);
  uint64_t page = region_vpn(1) + 9;
  b.set_layout(PASID_A, page, b.make_layout(PAGE_4K, false));
  b.hold_agent = true;
  for (int i = 0; i < 20; i++) {
    b.issue_miss(i % 8, PASID_A, page, PAGE_4K);
    wait_for(b, [&] { return !b.miss_pending; }, 100);
  }
  b.run(40);
  expect(b, b.treq_count == 1, "misses to one page not merged");
  b.hold_agent = false;
  finish(b);
  expect(b, b.fill_hits == 20, "merged waiters not all answered");
}

// a probe clears the entry and the micro-TLB, and the next miss asks the agent
void test_invalidate_probe(Bench& b) {
  start(b, 14, false);
  uint64_t page = region_vpn(2) + 0x40;
  b.set_layout(PASID_A, page, b.make_layout(PAGE_4K, false));
  b.issue_miss(1, PASID_A, page, PAGE_4K);
  b.drain(2000);
  Layout changed = b.region(PASID_A, page).current;
  changed.pages[page & 0x1ff].ppn ^= 0x5000;
  int id = b.remap_page(PASID_A, page, 12, changed);
  wait_for(b, [&] { return b.invalidation_done(id); }, 200);
  b.present_lookup(1, PASID_A, page, PAGE_4K);
  b.step();
  expect(b, !b.last_lookup_hit, "micro-TLB entry survived the probe");
  b.issue_miss(1, PASID_A, page, PAGE_4K);
  b.drain(2000);
  expect(b, b.treq_count == 2, "SRAM entry survived the probe");
  finish(b);
}

// a global invalidation empties the SRAM and every micro-TLB
void test_invalidate_global(Bench& b) {
  start(b, 15, true);
  for (int i = 0; i < 6; i++) {
    uint64_t vpn = region_vpn(i % 3) + 17 * i;
    b.issue_miss(i, PASID_B, vpn, b.hint_for(PASID_B, vpn));
    b.drain(2000);
    b.issue_pre(PASID_B, vpn, true, false);
    b.drain(2000);
  }
  int before = b.treq_count;
  int id = b.invalidate_global();
  wait_for(b, [&] { return b.invalidation_done(id); }, 200);
  for (int i = 0; i < 6; i++) {
    uint64_t vpn = region_vpn(i % 3) + 17 * i;
    b.present_lookup(i, PASID_B, vpn, b.hint_for(PASID_B, vpn));
    b.step();
    expect(b, !b.last_lookup_hit, "micro-TLB entry survived the global invalidation");
    b.issue_pre(PASID_B, vpn, true, false);
    b.drain(2000);
  }
  expect(b, b.treq_count > before, "SRAM entries survived the global invalidation");
  finish(b);
}

// a flush on an idle ATC clears it like a global invalidation, answers once and sends no work_done
void test_flush(Bench& b) {
  start(b, 16, true);
  for (int i = 0; i < 6; i++) {
    uint64_t vpn = region_vpn(i % 3) + 17 * i;
    b.issue_miss(i, PASID_B, vpn, b.hint_for(PASID_B, vpn));
    b.drain(2000);
    b.issue_pre(PASID_B, vpn, true, false);
    b.drain(2000);
  }
  b.settle_releases();
  wait_for(b, [&] { return b.dut()->idle; }, 200);
  int before = b.treq_count;
  b.flush_dones = 0;
  b.flush_request = true;
  b.step();
  expect(b, !b.dut()->idle, "idle high in the cycle after a flush");
  wait_for(b, [&] { return b.flush_dones > 0; }, 200);
  // the power manager decides in the cycle after flush_done
  expect(b, b.dut()->idle, "idle low in the cycle after flush_done");
  b.run(50);
  expect(b, b.flush_dones == 1, "flush_done not exactly once");
  wait_for(b, [&] { return b.dut()->idle; }, 200);
  for (int i = 0; i < 6; i++) {
    uint64_t vpn = region_vpn(i % 3) + 17 * i;
    b.present_lookup(i, PASID_B, vpn, b.hint_for(PASID_B, vpn));
    b.step();
    expect(b, !b.last_lookup_hit, "micro-TLB entry survived the flush");
    b.issue_pre(PASID_B, vpn, true, false);
    b.drain(2000);
  }
  expect(b, b.treq_count > before, "SRAM entries survived the flush");
  finish(b);
}

// a flush that meets invalidation work, offered in the same cycle or already taken, leaves every
// item its own work_done and answers the flush once on flush_done
void test_flush_with_work(Bench& b) {
  start(b, 17, true);
  for (int offset = 0; offset < 8 && b.error.empty(); offset++) {
    uint64_t vpn = region_vpn(offset % 3) + 5 * offset;
    b.issue_miss(offset, PASID_A, vpn, b.hint_for(PASID_A, vpn));
    b.drain(2000);
    b.settle_releases();
    wait_for(b, [&] { return b.dut()->idle; }, 200);
    int id = b.invalidate(PASID_A, vpn, 12);
    b.run(offset);
    b.flush_dones = 0;
    b.flush_request = true;
    wait_for(b, [&] { return b.invalidation_done(id) && b.flush_dones > 0; }, 500);
    expect(b, b.invalidation_done(id), "invalidation work lost to a flush");
    expect(b, b.flush_dones > 0, "flush not answered while invalidation work was under way");
    b.run(50);
    expect(b, b.flush_dones == 1, "flush_done not exactly once");
    b.present_lookup(offset, PASID_A, vpn, b.hint_for(PASID_A, vpn));
    b.step();
    expect(b, !b.last_lookup_hit, "micro-TLB entry survived the flush");
  }
  finish(b);
}

// an SRAM refill read before a probe must not install after it, at every offset between the two
void test_refill_race(Bench& b) {
  start(b, 16, true);
  for (int offset = 0; offset < 8 && b.error.empty(); offset++) {
    uint64_t page = region_vpn(3) + 0x80 + offset;
    b.set_layout(PASID_A, page, b.make_layout(PAGE_4K, false));
    b.issue_pre(PASID_A, page, true, false);
    b.drain(2000);
    for (int i = 0; i < offset; i++) b.step();
    b.issue_miss(offset % 8, PASID_A, page, PAGE_4K);
    Layout changed = b.region(PASID_A, page).current;
    changed.pages[page & 0x1ff].ppn ^= 0x9000;
    for (int i = 0; i < 8 - offset; i++) b.step();
    int id = b.remap_page(PASID_A, page, 12, changed);
    wait_for(b, [&] { return b.invalidation_done(id); }, 200);
    for (int i = 0; i < 20; i++) {
      b.present_lookup(offset % 8, PASID_A, page, PAGE_4K);
      b.step();
    }
    b.drain(2000);
  }
  finish(b);
}

// nine pages of one set: the ninth pin finds every way pinned
void test_nopin(Bench& b) {
  start(b, 17, true);
  std::vector<uint64_t> pages;
  unsigned target = set_index(PASID_A, region_vpn(0), PAGE_4K);
  for (uint64_t vpn = region_vpn(0); pages.size() < 9; vpn++) {
    if (set_index(PASID_A, vpn, PAGE_4K) == target) pages.push_back(vpn);
  }
  for (auto vpn : pages) {
    if (b.region(PASID_A, vpn).current.size != PAGE_4K) b.set_layout(PASID_A, vpn, b.make_layout(PAGE_4K, false));
  }
  b.hold_pins = true;
  for (int i = 0; i < 8; i++) {
    b.issue_pre(PASID_A, pages[i], true, true);
    b.drain(2000);
  }
  expect(b, b.pre_hits == 8, "first eight pins not granted");
  b.issue_pre(PASID_A, pages[8], true, true);
  b.drain(2000);
  expect(b, b.nopins == 1, "ninth pin in a full set not answered NOPIN (hits " + std::to_string(b.pre_hits) + ")");
  b.issue_pre(PASID_A, pages[8], true, false);
  b.drain(2000);
  expect(b, b.pre_hits == 9, "lookup without pin not answered HIT");
  for (unsigned slot : b.held_pins) b.unpins.push_back({b.cycle, slot});
  b.held_pins.clear();
  b.hold_pins = false;
  b.settle_releases();
  b.issue_pre(PASID_A, pages[8], true, true);
  b.drain(2000);
  expect(b, b.nopins == 1 && b.pre_hits == 10, "pin after unpins not granted");
  finish(b);
}

// a hit marks its way as recently used, so the fill of a ninth page of the set keeps the hit entry
void test_replacement_keeps_hit(Bench& b) {
  start(b, 60, true);
  std::vector<uint64_t> pages;
  unsigned target = set_index(PASID_A, region_vpn(2), PAGE_4K);
  for (uint64_t vpn = region_vpn(2); pages.size() < 9; vpn++) {
    if (set_index(PASID_A, vpn, PAGE_4K) == target) pages.push_back(vpn);
  }
  for (auto vpn : pages) {
    if (b.region(PASID_A, vpn).current.size != PAGE_4K) b.set_layout(PASID_A, vpn, b.make_layout(PAGE_4K, false));
  }
  for (int i = 0; i < 8; i++) {
    b.issue_pre(PASID_A, pages[i], true, false);
    b.drain(2000);
  }
  expect(b, b.treq_count == 8 && b.pre_hits == 8, "eight pages of one set not filled");
  b.issue_pre(PASID_A, pages[0], true, false);
  b.drain(2000);
  expect(b, b.treq_count == 8 && b.pre_hits == 9, "first page not a hit in a full set");
  b.issue_pre(PASID_A, pages[8], true, false);
  b.drain(2000);
  expect(b, b.treq_count == 9, "ninth page not requested");
  b.issue_pre(PASID_A, pages[0], true, false);
  b.drain(2000);
  expect(b, b.treq_count == 9 && b.pre_hits == 11, "fill of the ninth page replaced the entry just hit");
  finish(b);
}

// clearing a pinned entry asks the agent again without any lookup
void test_pinned_rerequest(Bench& b) {
  start(b, 18, true);
  uint64_t page = region_vpn(1) + 0x123;
  b.set_layout(PASID_B, page, b.make_layout(PAGE_4K, false));
  b.hold_pins = true;
  b.issue_pre(PASID_B, page, true, true);
  b.drain(2000);
  int before = b.treq_count;
  Layout changed = b.region(PASID_B, page).current;
  changed.pages[page & 0x1ff].ppn ^= 0x3000;
  int id = b.remap_page(PASID_B, page, 12, changed);
  wait_for(b, [&] { return b.invalidation_done(id); }, 200);
  b.run(30);
  expect(b, b.treq_count == before + 1 && b.treq_vpns.back() == page, "pinned entry not requested again");
  b.drain(2000);
  b.issue_pre(PASID_B, page, true, false);
  b.drain(2000);
  expect(b, b.treq_count == before + 1, "re-requested translation not installed");
  for (unsigned slot : b.held_pins) b.unpins.push_back({b.cycle, slot});
  b.held_pins.clear();
  finish(b);
}

// counts follow the epoch of each access and drain on release
void test_epochs(Bench& b) {
  start(b, 19, true);
  uint64_t page = region_vpn(0) + 0x11;
  b.set_layout(PASID_A, page, b.make_layout(PAGE_4K, false));
  b.issue_miss(0, PASID_A, page, PAGE_4K);
  b.drain(2000);
  // hold the first access so epoch 0 stays busy while the others turn over
  b.settle_releases();
  b.present_lookup(0, PASID_A, page, PAGE_4K);
  b.step();
  expect(b, b.last_lookup_hit && !b.releases.empty(), "lookup to hold in epoch 0 not counted");
  if (!b.error.empty()) return;
  Release held = b.releases.back();
  b.releases.pop_back();
  b.advance_random = true;
  for (int i = 0; i < 200; i++) {
    b.present_lookup(i % 2, PASID_A, page, PAGE_4K);
    b.step();
  }
  b.issue_record(PASID_A, page);
  b.drain(2000);
  b.advance_random = false;
  expect(b, !(b.dut()->epoch_idle & 1), "epoch 0 idle while an access is counted in it");
  held.due = b.cycle;
  b.releases.push_back(held);
  finish(b);
  expect(b, b.dut()->epoch_idle == 0xf, "epochs not idle after every release");
}

// case 1: an invalidation inside the 2 MiB region of an outstanding miss makes it stale
void test_stale_region(Bench& b) {
  start(b, 21, true);
  uint64_t base = region_vpn(2);
  uint64_t a = base + 3;
  uint64_t c = base + 100;
  b.set_layout(PASID_A, base, b.make_layout(PAGE_2M, false));
  b.hold_agent = true;
  b.issue_pre(PASID_A, a, true, false);
  wait_for(b, [&] { return b.treq_count == 1; }, 200);
  Layout changed = b.split(b.region(PASID_A, base).current, PAGE_4K);
  changed.pages[c & 0x1ff].ppn ^= 0x40000;
  int id = b.remap_page(PASID_A, c, 12, changed);
  wait_for(b, [&] { return b.invalidation_done(id); }, 200);
  b.hold_agent = false;
  b.drain(2000);
  expect(b, b.treq_count == 2, "completion of a stale miss was used");
  b.issue_pre(PASID_A, c, true, false);
  b.drain(2000);
  b.issue_record(PASID_A, c);
  b.drain(2000);
  finish(b);
}

// case 2: only waiters inside the returned page are released
void test_covered_waiters(Bench& b) {
  start(b, 22, true);
  uint64_t base = region_vpn(3);
  uint64_t a = base + 1;
  uint64_t c = base + 300;
  b.set_layout(PASID_B, base, b.make_layout(PAGE_2M, false));
  b.treq_ready_percent = 0;

  // inbound misses merge only within their 4 KiB page, so the read-only build cannot merge two pages;
  // a write-path miss keys its entry at its own page size
  if (b.write_path) {
    b.issue_read(2, PASID_B, a, PAGE_2M);
    wait_for(b, [&] { return !b.read_pending; }, 100);
  } else {
    b.issue_miss(2, PASID_B, a, PAGE_2M);
    wait_for(b, [&] { return !b.miss_pending; }, 100);
  }
  b.run(10);
  b.issue_pre(PASID_B, c, false, false);
  wait_for(b, [&] { return !b.pre_pending; }, 100);
  b.run(10);
  b.set_layout(PASID_B, base, b.split(b.region(PASID_B, base).current, PAGE_4K));
  b.treq_ready_percent = 100;
  b.drain(3000);
  expect(b, b.treq_count == 2, "uncovered waiter not requested at its own address");
  expect(b, b.pre_hits == 1, "uncovered waiter not answered HIT");
  finish(b);
}

// case 3: an invalidation during the waiter walk sends the rest back to the agent
void test_walk_invalidate(Bench& b) {
  start(b, 23, true);
  uint64_t page = region_vpn(0) + 0x1f0;
  b.set_layout(PASID_A, page, b.make_layout(PAGE_4K, false));
  b.hold_agent = true;
  for (int i = 0; i < 48; i++) {
    b.issue_miss(i % 8, PASID_A, page, PAGE_4K);
    wait_for(b, [&] { return !b.miss_pending; }, 100);
  }
  b.run(20);
  expect(b, b.treq_count == 1, "waiters not merged");
  b.hold_agent = false;
  wait_for(b, [&] { return b.tcpl_count == 1; }, 200);
  b.run(10);
  int answered = b.fill_hits;
  Layout changed = b.region(PASID_A, page).current;
  changed.pages[page & 0x1ff].ppn ^= 0x7000;
  int id = b.remap_page(PASID_A, page, 12, changed);
  wait_for(b, [&] { return b.invalidation_done(id); }, 200);
  b.drain(3000);
  expect(b, answered > 0 && answered < 48, "walk not under way when the invalidation was applied");
  expect(b, b.treq_count == 2, "remaining waiters not requested again");
  expect(b, b.fill_hits == 48, "waiters lost");
  finish(b);
}

// case 5: a hit without write permission goes to the agent and the answer replaces the entry
void test_permission_upgrade(Bench& b) {
  start(b, 25, true);
  uint64_t page = region_vpn(1) + 0x77;
  Layout layout = b.make_layout(PAGE_4K, false);
  layout.pages[page & 0x1ff].write = false;
  b.set_layout(PASID_A, page, layout);
  b.issue_pre(PASID_A, page, false, false);
  b.drain(2000);
  expect(b, b.pre_hits == 1 && b.treq_count == 1, "read-only translation not answered");
  b.region(PASID_A, page).current.pages[page & 0x1ff].write = true;
  b.issue_pre(PASID_A, page, true, false);
  b.drain(2000);
  expect(b, b.pre_hits == 2 && b.treq_count == 2, "hit without write permission not sent to the agent");
  b.issue_pre(PASID_A, page, true, false);
  b.drain(2000);
  b.issue_miss(5, PASID_A, page, PAGE_4K);
  b.drain(2000);
  expect(b, b.pre_hits == 3 && b.fill_hits == 1 && b.treq_count == 2, "upgraded entry not installed");
  finish(b);
}

// a fresh lookup skips the SRAM and any request already sent, and its answer replaces the entry
void test_fresh_lookup(Bench& b) {
  start(b, 41, true);
  uint64_t page = region_vpn(2) + 0x10;
  Layout layout = b.make_layout(PAGE_4K, false);
  layout.pages[page & 0x1ff].read = false;
  layout.pages[page & 0x1ff].write = false;
  b.set_layout(PASID_A, page, layout);
  b.hold_agent = true;
  b.issue_pre(PASID_A, page, true, false);
  int first = b.pre_id;
  wait_for(b, [&] { return b.treq_count == 1; }, 200);

  // the page response makes the page present; the request already sent may still say not present
  Region& r = b.region(PASID_A, page);
  r.retired.push_back({r.current, -1});
  r.current.pages[page & 0x1ff].read = true;
  r.current.pages[page & 0x1ff].write = true;
  b.issue_pre(PASID_A, page, true, false, true);
  int second = b.pre_id;
  wait_for(b, [&] { return b.treq_count == 2; }, 200);
  b.hold_agent = false;
  b.drain(2000);
  expect(b, b.pre_results[first] == NOT_PRESENT, "lookup before the page response not answered NOT_PRESENT");
  expect(b, b.pre_results[second] == HIT, "fresh lookup took the earlier request's answer");
  b.issue_pre(PASID_A, page, true, false);
  b.drain(2000);
  expect(b, b.treq_count == 2 && b.pre_results[b.pre_id] == HIT, "fresh answer not cached");

  // a changed translation is seen only through fresh lookups, which must replace the entry
  r.retired.clear();
  r.current.pages[page & 0x1ff].ppn ^= 0x2000;
  b.issue_pre(PASID_A, page, true, false, true);
  b.drain(2000);
  expect(b, b.treq_count == 3, "fresh pre lookup answered from the SRAM");
  b.issue_pre(PASID_A, page, true, false);
  b.drain(2000);
  b.issue_record(PASID_A, page);
  b.drain(2000);
  expect(b, b.treq_count == 3, "fresh answer did not replace the cached entry");
  b.issue_record(PASID_A, page, true);
  b.drain(2000);
  expect(b, b.treq_count == 4 && b.record_results[b.record_id] == HIT, "fresh record lookup answered from the SRAM");
  finish(b);
}

// a fresh lookup merges only into an entry whose request has not left
void test_fresh_merge(Bench& b) {
  start(b, 42, true);
  uint64_t x = region_vpn(0) + 0x21;
  uint64_t y = region_vpn(0) + 0x22;
  b.set_layout(PASID_B, x, b.make_layout(PAGE_4K, false));
  b.treq_ready_percent = 0;
  uint64_t order[4] = {x, y, y, x};
  bool fresh[4] = {false, false, true, true};
  for (int i = 0; i < 4; i++) {
    b.issue_pre(PASID_B, order[i], true, false, fresh[i]);
    wait_for(b, [&] { return !b.pre_pending; }, 100);
    b.run(10);
  }
  b.treq_ready_percent = 100;
  b.drain(2000);
  expect(b, b.treq_count == 3, "fresh lookups merged wrongly (" + std::to_string(b.treq_count) + " requests)");
  expect(b, b.pre_hits == 4, "merged lookups not answered");
  finish(b);
}

// pinned pages in a probe pair and a region sweep back to back are all requested again
void test_rerequest_bursts(Bench& b) {
  start(b, 43, true);
  uint64_t base = region_vpn(1);
  b.set_layout(PASID_A, base, b.make_layout(PAGE_4K, false));
  unsigned first_set = set_index(PASID_A, base, PAGE_4K);
  unsigned second_set = set_index(PASID_A, base + 1, PAGE_4K);
  std::vector<uint64_t> pages;
  int in_first = 0, in_second = 0, others = 0;
  for (uint64_t vpn = base; vpn < base + 512 && pages.size() < 10; vpn++) {
    unsigned set = set_index(PASID_A, vpn, PAGE_4K);
    if (set == first_set && in_first < 3) {
      in_first++;
      pages.push_back(vpn);
    } else if (set == second_set && in_second < 3) {
      in_second++;
      pages.push_back(vpn);
    } else if (set != first_set && set != second_set && others < 4 && vpn % 37 == 0) {
      others++;
      pages.push_back(vpn);
    }
  }
  b.hold_pins = true;
  for (auto vpn : pages) {
    b.issue_pre(PASID_A, vpn, true, true);
    b.drain(2000);
  }
  expect(b, b.pre_hits == int(pages.size()), "pins not granted");
  size_t mark = b.treq_vpns.size();
  Layout changed = b.region(PASID_A, base).current;
  changed.pages[pages[0] & 0x1ff].ppn ^= 0x3000;
  int id1 = b.remap_page(PASID_A, pages[0], 12, changed);
  changed.pages[pages[1] & 0x1ff].ppn ^= 0x3000;
  int id2 = b.remap_page(PASID_A, pages[1], 12, changed);
  for (auto vpn : pages) changed.pages[vpn & 0x1ff].ppn ^= 0x50000;
  int id3 = b.remap_region(PASID_A, base, changed);
  wait_for(b, [&] { return b.invalidation_done(id1) && b.invalidation_done(id2) && b.invalidation_done(id3); },
           3000);
  b.run(100);
  b.drain(3000);
  for (auto vpn : pages) {
    bool seen = false;
    for (size_t i = mark; i < b.treq_vpns.size(); i++) seen = seen || b.treq_vpns[i] == vpn;
    expect(b, seen, "pinned page " + std::to_string(vpn - base) + " not requested again");
  }
  int before = b.treq_count;
  for (auto vpn : pages) {
    b.issue_pre(PASID_A, vpn, true, false);
    b.drain(2000);
  }
  expect(b, b.treq_count == before, "re-requested translations not installed");
  for (unsigned slot : b.held_pins) b.unpins.push_back({b.cycle, slot});
  b.held_pins.clear();
  finish(b);
}

// pins of every PASID and size survive a global invalidation as re-requests
void test_global_rerequest(Bench& b) {
  start(b, 44, true);
  std::vector<std::pair<uint32_t, uint64_t>> pinned;
  std::vector<std::pair<uint32_t, uint64_t>> loose;
  for (int i = 0; i < 6; i++) {
    uint32_t pasid = (i % 2) ? PASID_B : PASID_A;
    uint64_t vpn = region_vpn(i % 3) + 0x31 * (i + 1);
    (i < 4 ? pinned : loose).push_back({pasid, vpn});
  }
  b.hold_pins = true;
  for (auto& [pasid, vpn] : pinned) {
    b.issue_pre(pasid, vpn, true, true);
    b.drain(2000);
  }
  for (auto& [pasid, vpn] : loose) {
    b.issue_pre(pasid, vpn, true, false);
    b.drain(2000);
  }
  size_t mark = b.treq_vpns.size();
  int id = b.invalidate_global();
  wait_for(b, [&] { return b.invalidation_done(id); }, 200);
  b.run(100);
  b.drain(3000);
  for (auto& [pasid, vpn] : pinned) {
    uint64_t base = vpn & page_mask(b.region(pasid, vpn).current.size);
    bool seen = false;
    for (size_t i = mark; i < b.treq_vpns.size(); i++) seen = seen || b.treq_vpns[i] == base;
    expect(b, seen, "pinned page not requested again after the global invalidation");
  }
  expect(b, b.treq_vpns.size() - mark == pinned.size(), "unpinned entries requested again");
  int before = b.treq_count;
  for (auto& [pasid, vpn] : pinned) {
    b.issue_pre(pasid, vpn, true, false);
    b.drain(2000);
  }
  expect(b, b.treq_count == before, "re-requested translations not installed");
  for (unsigned slot : b.held_pins) b.unpins.push_back({b.cycle, slot});
  b.held_pins.clear();
  finish(b);
}

// a whole-PASID sweep clears only that PASID and requests its pinned pages again
void test_pasid_rerequest(Bench& b) {
  start(b, 45, true);
  std::vector<uint64_t> pinned = {region_vpn(0) + 0x11, region_vpn(1) + 0x82, region_vpn(2) + 0x1c3};
  std::vector<uint64_t> loose = {region_vpn(0) + 0x99, region_vpn(3) + 0x5};
  for (int i = 0; i < 4; i++) b.set_layout(PASID_A, region_vpn(i), b.make_layout(PAGE_4K, false));
  b.hold_pins = true;
  for (auto vpn : pinned) {
    b.issue_pre(PASID_A, vpn, true, true);
    b.drain(2000);
  }
  for (auto vpn : loose) {
    b.issue_pre(PASID_A, vpn, true, false);
    b.drain(2000);
    b.issue_pre(PASID_B, vpn, true, false);
    b.drain(2000);
  }
  size_t mark = b.treq_vpns.size();
  int id = b.invalidate_pasid(PASID_A);
  wait_for(b, [&] { return b.invalidation_done(id); }, 2000);
  b.run(100);
  b.drain(3000);
  for (auto vpn : pinned) {
    uint64_t base = vpn & page_mask(b.region(PASID_A, vpn).current.size);
    bool seen = false;
    for (size_t i = mark; i < b.treq_vpns.size(); i++) seen = seen || b.treq_vpns[i] == base;
    expect(b, seen, "pinned page not requested again after the PASID invalidation");
  }
  int before = b.treq_count;
  for (auto vpn : pinned) {
    b.issue_pre(PASID_A, vpn, true, false);
    b.drain(2000);
  }
  expect(b, b.treq_count == before, "re-requested translations not installed");
  for (auto vpn : loose) {
    b.issue_pre(PASID_B, vpn, true, false);
    b.drain(2000);
  }
  expect(b, b.treq_count == before, "another PASID's entries cleared");
  for (auto vpn : loose) {
    b.issue_pre(PASID_A, vpn, true, false);
    b.drain(2000);
  }
  expect(b, b.treq_count == before + int(loose.size()), "unpinned entries of the PASID survived");
  for (unsigned slot : b.held_pins) b.unpins.push_back({b.cycle, slot});
  b.held_pins.clear();
  finish(b);
}

// a translation placed at one edge of an invalidation range
struct RangeEntry {
  const char* place;
  uint32_t pasid;
  uint64_t page;
  bool cleared;
};

// the range in 4 KiB pages; size_log2 0 is the whole 64-bit address space
uint64_t range_pages(unsigned size_log2) { return size_log2 == 0 ? VPN_MASK + 1 : uint64_t(1) << (size_log2 - 12); }

// high bits set, and the sibling block above the range for even sizes and below it for odd ones
uint64_t range_base(unsigned size_log2) {
  if (size_log2 == 0) return 0;
  uint64_t pages = range_pages(size_log2);
  uint64_t base = 0x9a5c3e1f7b2d4ull & ~(pages - 1);
  return (size_log2 % 2) ? (base | pages) : (base & ~pages);
}

bool page_overlaps(uint64_t page, int size, uint64_t base, uint64_t pages) {
  uint64_t span = uint64_t(1) << size_shift(size);
  return page < base + pages && base < page + span;
}

// PASID_A and PASID_ALIAS give every page the same set, so only the PASID compare tells them apart
constexpr uint32_t PASID_ALIAS = PASID_A ^ 0x101;

// pages of one size at the first and last page of the range, next to them outside it, in the sibling
// block and in the first page's set, in the work's PASID (PASID_A) and in PASID_ALIAS
std::vector<RangeEntry> range_entries(unsigned size_log2, bool pasid_valid, int size) {
  uint64_t pages = range_pages(size_log2);
  uint64_t base = range_base(size_log2);
  uint64_t end = base + pages;
  uint64_t mask = page_mask(size);
  uint64_t span = uint64_t(1) << size_shift(size);
  uint64_t first = base & mask;
  uint64_t last = (end - 1) & mask;
  std::vector<std::pair<const char*, uint64_t>> places = {{"first page", first}, {"last page", last}};

  // a page larger than the range holds it, so its neighbours are the pages of that size beside it
  if (first > 0) places.push_back({"below the range", first - span});
  if (last + span <= VPN_MASK) places.push_back({"above the range", last + span});
  if (size_log2 != 0) places.push_back({"sibling block", ((base ^ pages) + pages / 2) & mask});
  places.push_back({"first page's set", first ^ (uint64_t(0x101) << size_shift(size))});

  std::vector<RangeEntry> entries;
  for (uint32_t pasid : {PASID_A, PASID_ALIAS}) {
    std::set<uint64_t> seen;
    for (auto& [place, page] : places) {
      if (!seen.insert(page).second) continue;
      bool cleared = (!pasid_valid || pasid == PASID_A) && page_overlaps(page, size, base, pages);
      entries.push_back({place, pasid, page, cleared});
    }
  }
  return entries;
}

// sweep work as the ATS engine issues it, one item per set from set 0, or the three probes of a 4 KiB range
int apply_range(Bench& b, int kind, unsigned size_log2, bool pasid_valid) {
  int id = b.next_inv_id++;
  uint64_t base = range_base(size_log2);
  std::vector<unsigned> sets;
  if (kind == INV_PROBE) {
    sets = {set_index(PASID_A, base, PAGE_4K), set_index(PASID_A, base, PAGE_64K), set_index(PASID_A, base, PAGE_2M)};
  } else {
    for (unsigned s = 0; s < 256; s++) sets.push_back(s);
  }
  for (size_t i = 0; i < sets.size(); i++) {
    b.work_queue.push_back({kind, sets[i], pasid_valid, PASID_A, base, size_log2, id, i == 0});
  }
  b.inv_items_left[id] = int(sets.size());
  return id;
}

// every work size, with and without a PASID, clears exactly the 4 KiB, 64 KiB and 2 MiB pages that overlap
// its range, and so does the probe work of a 4 KiB range
void test_inv_range_sizes(Bench& b) {
  start(b, 67, true);
  b.latency_min = 5;
  b.latency_max = 5;
  struct Pass {
    int kind;
    unsigned size_log2;
    bool pasid_valid;
  };
  std::vector<unsigned> sizes = {0};
  for (unsigned size_log2 = 12; size_log2 <= 63; size_log2++) sizes.push_back(size_log2);
  std::vector<Pass> passes;
  for (unsigned size_log2 : sizes) {
    passes.push_back({INV_SWEEP, size_log2, true});
    passes.push_back({INV_SWEEP, size_log2, false});
  }
  passes.push_back({INV_PROBE, 12, true});

  int cleared = 0;
  int kept = 0;
  for (auto& pass : passes) {
    for (int size : {PAGE_4K, PAGE_64K, PAGE_2M}) {
      if (!b.error.empty()) return;
      std::vector<RangeEntry> entries = range_entries(pass.size_log2, pass.pasid_valid, size);
      char label[80];
      snprintf(label, sizeof label, "%s of size_log2 %u with pasid_valid %d",
               pass.kind == INV_PROBE ? "probe" : "sweep", pass.size_log2, int(pass.pasid_valid));

      // a ninth entry in a set would replace one
      std::map<unsigned, int> occupancy;
      for (auto& e : entries) {
        if (++occupancy[set_index(e.pasid, e.page, size)] > 8) {
          b.fail(std::string(label) + ": nine test pages in one set");
        }
      }

      // install
      for (auto& e : entries) b.set_layout(e.pasid, e.page, b.make_layout(size, false));
      int requests = b.treq_count;
      for (auto& e : entries) {
        b.issue_pre(e.pasid, e.page, true, false);
        wait_for(b, [&] { return !b.pre_pending; }, 100);
      }
      b.drain(2000);
      expect(b, b.treq_count == requests + int(entries.size()), std::string(label) + ": test pages not installed");

      int id = apply_range(b, pass.kind, pass.size_log2, pass.pasid_valid);
      wait_for(b, [&] { return b.invalidation_done(id); }, 4000);

      // a cleared page goes to the agent, a kept one hits
      for (auto& e : entries) {
        if (!b.error.empty()) return;
        int before = b.treq_count;
        b.issue_pre(e.pasid, e.page, true, false);
        b.drain(2000);
        bool gone = b.treq_count > before;
        if (gone != e.cleared) {
          char text[240];
          snprintf(text, sizeof text, "%s: %s page %llx of PASID %u (%s) %s", label,
                   size == PAGE_2M ? "2 MiB" : (size == PAGE_64K ? "64 KiB" : "4 KiB"), (unsigned long long)e.page,
                   e.pasid, e.place, gone ? "cleared, must stay cached" : "still cached, must be cleared");
          b.fail(text);
        }
        (e.cleared ? cleared : kept)++;
      }

      // empty the ATC and the page table for the next pass
      int global = b.invalidate_global();
      wait_for(b, [&] { return b.invalidation_done(global); }, 200);
      b.drain(2000);
      b.table.clear();
    }
  }
  expect(b, cleared > 0 && kept > 0, "no page cleared or none kept");
  finish(b);
}

// a page smaller than the hint is taken by its waiter wherever it lies, and installed at its size
void test_smaller_page(Bench& b) {
  start(b, 46, true);
  uint64_t base = region_vpn(3);
  b.set_layout(PASID_B, base, b.make_layout(PAGE_4K, false));
  uint64_t a = base + 0x47;
  b.issue_miss(2, PASID_B, a, PAGE_2M);
  b.drain(2000);
  expect(b, b.fill_hits == 1 && b.not_presents == 0, "smaller page not taken by its waiter");
  b.run(4);
  b.present_lookup(2, PASID_B, a, PAGE_2M);
  b.step();
  expect(b, b.last_lookup_hit, "smaller page not installed in the micro-TLB");
  b.present_lookup(2, PASID_B, a + 1, PAGE_2M);
  b.step();
  expect(b, !b.last_lookup_hit, "micro-TLB entry used outside its page");
  b.issue_miss(5, PASID_B, a + 1, PAGE_64K);
  b.drain(2000);
  expect(b, b.fill_hits == 2 && b.treq_count == 2, "second smaller page not taken");

  // a page off its offset within the hint is answered with its own 4 KiB page
  uint64_t c = base + 0x123;
  b.region(PASID_B, c).current.pages[c & 0x1ff].ppn ^= 0x5;
  b.issue_miss(3, PASID_B, c, PAGE_64K);
  b.drain(2000);
  expect(b, b.fill_hits == 3 && b.not_presents == 0, "page off its offset not answered HIT");
  finish(b);
}

// the physical page the agent's current table gives for a virtual page
uint64_t model_page(Bench& b, uint32_t pasid, uint64_t vpn) {
  const Layout& layout = b.region(pasid, vpn).current;
  return layout.at(vpn).ppn | (vpn & ~page_mask(layout.size));
}

// one micro-TLB lookup; a hit must give the page the model holds
bool lookup_lands(Bench& b, int stream, uint32_t pasid, uint64_t vpn, int hint, const std::string& what) {
  b.present_lookup(stream, pasid, vpn, hint);
  b.step();
  if (b.last_lookup_hit) {
    uint64_t expected = model_page(b, pasid, vpn);
    char text[200];
    snprintf(text, sizeof text, "%s: written at physical page %llx, model page %llx", what.c_str(),
             (unsigned long long)b.last_lookup_ppn, (unsigned long long)expected);
    expect(b, b.last_lookup_ppn == expected, text);
  }
  return b.last_lookup_hit;
}

// a command translated at 64 KiB keeps its hint after the range becomes 4 KiB pages, and uses the
// 4 KiB micro-TLB entries that another command installed, wherever their pages lie
void test_smaller_page_utlb(Bench& b) {
  start(b, 47, true);
  const int stream = 6;
  uint64_t base = region_vpn(2);
  uint64_t p = base + 0x35;
  uint64_t q = base + 0x47;
  b.set_layout(PASID_A, base, b.make_layout(PAGE_64K, false));
  b.issue_miss(stream, PASID_A, p, PAGE_64K);
  b.drain(2000);
  expect(b, b.fill_hits == 1, "command A not translated at 64 KiB");

  // P moves off its 64 KiB offset, Q keeps it but moves off its 2 MiB offset
  Layout small = b.make_layout(PAGE_4K, false);
  small.pages[p & 0x1ff].ppn ^= 0x5;
  small.pages[q & 0x1ff].ppn ^= 0x40;
  int id = b.remap_region(PASID_A, base, small);
  wait_for(b, [&] { return b.invalidation_done(id); }, 4000);

  // command B, translated after the remap, writes P and Q with a 4 KiB hint
  b.issue_miss(stream, PASID_A, p, PAGE_4K);
  b.drain(2000);
  b.issue_miss(stream, PASID_A, q, PAGE_4K);
  b.drain(2000);
  expect(b, b.fill_hits == 3 && b.treq_count == 3, "command B's pages not translated by the agent");
  b.run(4);
  expect(b, lookup_lands(b, stream, PASID_A, p, PAGE_4K, "B writes P"), "B's entry for P not installed");

  // command A writes P and Q with its 64 KiB hint, and a 2 MiB hint writes Q
  expect(b, lookup_lands(b, stream, PASID_A, p, PAGE_64K, "A writes P"), "4 KiB entry off its offset missed");
  expect(b, lookup_lands(b, stream, PASID_A, q, PAGE_64K, "A writes Q"), "4 KiB entry in place missed");
  expect(b, lookup_lands(b, stream, PASID_A, q, PAGE_2M, "2 MiB hint writes Q"), "4 KiB entry missed a 2 MiB hint");
  expect(b, !lookup_lands(b, stream, PASID_A, p + 1, PAGE_64K, "A writes next to P"), "4 KiB entry hit outside");
  expect(b, b.treq_count == 3, "a lookup went to the agent");
  finish(b);
}

// 4 KiB entries in the SRAM answer 64 KiB and 2 MiB inbound lookups from another stream after the
// hint's own set misses
void test_smaller_page_sram(Bench& b) {
  start(b, 48, true);
  uint64_t base = region_vpn(1);
  uint64_t p = base + 0x1a3;
  uint64_t q = base + 0x0e6;
  Layout small = b.make_layout(PAGE_4K, false);
  small.pages[p & 0x1ff].ppn ^= 0x9;
  small.pages[q & 0x1ff].ppn ^= 0x100;
  b.set_layout(PASID_B, base, small);
  b.issue_miss(1, PASID_B, p, PAGE_4K);
  b.drain(2000);
  b.issue_miss(1, PASID_B, q, PAGE_4K);
  b.drain(2000);
  expect(b, b.fill_hits == 2 && b.treq_count == 2, "4 KiB pages not translated by the agent");

  // the other stream's micro-TLB is empty, so these go through the SRAM
  expect(b, !lookup_lands(b, 5, PASID_B, p, PAGE_64K, "A writes P"), "micro-TLB of another stream hit");
  b.issue_miss(5, PASID_B, p, PAGE_64K);
  b.drain(2000);
  b.issue_miss(5, PASID_B, q, PAGE_2M);
  b.drain(2000);
  expect(b, b.fill_hits == 4 && b.not_presents == 0 && b.treq_count == 2,
         "64 KiB and 2 MiB misses not answered from the 4 KiB SRAM entries");
  b.run(4);
  expect(b, lookup_lands(b, 5, PASID_B, p, PAGE_64K, "A writes P again"), "SRAM hit not installed at 4 KiB");
  expect(b, lookup_lands(b, 5, PASID_B, q, PAGE_2M, "2 MiB hint writes Q again"), "SRAM hit not installed");
  finish(b);
}

// a page larger than the hint is cached at its own size: later lookups of other 4 KiB pages in it
// hit the micro-TLB, and other streams find it in the SRAM, with no new request
void test_larger_page(Bench& b) {
  start(b, 51, true);
  uint64_t base = region_vpn(5);
  b.set_layout(PASID_A, base, b.make_layout(PAGE_2M, false));
  uint64_t p = base + 0x151;
  b.issue_miss(1, PASID_A, p, PAGE_4K);
  b.drain(2000);
  expect(b, b.fill_hits == 1 && b.treq_count == 1, "2 MiB page not taken by a 4 KiB waiter");
  b.run(4);
  for (int i = 1; i < 6; i++) {
    expect(b, lookup_lands(b, 1, PASID_A, base + ((p + 37 * i) & 0x1ff), PAGE_4K, "4 KiB hint in the 2 MiB page"),
           "micro-TLB entry not installed at 2 MiB");
  }
  b.issue_miss(4, PASID_A, p + 9, PAGE_4K);
  b.drain(2000);
  b.issue_miss(6, PASID_A, p + 0x40, PAGE_64K);
  b.drain(2000);
  expect(b, b.fill_hits == 3 && b.treq_count == 1, "smaller hints not answered from the 2 MiB SRAM entry");

  // remapped from 4 KiB pages to one 2 MiB page: one request for the new page
  uint64_t base2 = region_vpn(6);
  b.set_layout(PASID_B, base2, b.make_layout(PAGE_4K, false));
  b.issue_miss(2, PASID_B, base2 + 3, PAGE_4K);
  b.drain(2000);
  int id = b.remap_region(PASID_B, base2, b.make_layout(PAGE_2M, false));
  wait_for(b, [&] { return b.invalidation_done(id); }, 4000);
  int before = b.treq_count;
  int hits = b.fill_hits;
  for (int i = 0; i < 8; i++) {
    uint64_t vpn = base2 + 3 + i;
    if (!lookup_lands(b, 2, PASID_B, vpn, PAGE_4K, "after the remap")) {
      b.issue_miss(2, PASID_B, vpn, PAGE_4K);
      b.drain(2000);
    }
  }
  expect(b, b.treq_count == before + 1, "remapped 2 MiB page requested more than once");
  expect(b, b.fill_hits == hits + 1 && b.not_presents == 0, "remapped page not answered HIT");
  finish(b);
}

// requests for pages of one region since a mark, by page
std::map<uint64_t, int> requests_since(Bench& b, size_t mark, uint64_t base) {
  std::map<uint64_t, int> pages;
  for (size_t i = mark; i < b.treq_vpns.size(); i++) {
    if ((b.treq_vpns[i] & page_mask(PAGE_2M)) == base) pages[b.treq_vpns[i] - base]++;
  }
  return pages;
}

void issue_miss_now(Bench& b, int stream, uint32_t pasid, uint64_t vpn, int hint) {
  b.issue_miss(stream, pasid, vpn, hint);
  wait_for(b, [&] { return !b.miss_pending; }, 100);
}

void release_pins(Bench& b) {
  for (unsigned slot : b.held_pins) b.unpins.push_back({b.cycle, slot});
  b.held_pins.clear();
  b.hold_pins = false;
}

// eight pinned 4 KiB pages remapped to one 2 MiB page: one re-request per cleared pinned entry, a miss
// in a re-requested page joins it, a miss in another page asks on its own, and later misses hit
void test_rerequest_count(Bench& b) {
  start(b, 61, true);
  uint64_t base = region_vpn(4);
  b.set_layout(PASID_A, base, b.make_layout(PAGE_4K, false));
  b.hold_pins = true;
  for (int i = 0; i < 8; i++) {
    b.issue_pre(PASID_A, base + i, true, true);
    b.drain(2000);
  }
  expect(b, b.pre_hits == 8, "pins not granted");

  size_t mark = b.treq_vpns.size();
  b.hold_agent = true;
  int id = b.remap_region(PASID_A, base, b.make_layout(PAGE_2M, false));
  wait_for(b, [&] { return b.invalidation_done(id); }, 4000);
  b.run(40);
  auto pages = requests_since(b, mark, base);
  bool each = pages.size() == 8;
  for (int i = 0; i < 8; i++) each = each && pages[i] == 1;
  expect(b, each, "cleared pinned entries not requested once each");

  issue_miss_now(b, 1, PASID_A, base + 2, PAGE_4K);
  issue_miss_now(b, 2, PASID_A, base + 0x40, PAGE_4K);
  b.run(20);
  pages = requests_since(b, mark, base);
  expect(b, pages[2] == 1, "miss in a re-requested page not merged into the re-request");
  expect(b, pages[0x40] == 1 && b.treq_vpns.size() == mark + 9, "miss in another page of the region not requested");

  b.hold_agent = false;
  b.drain(2000);
  expect(b, b.fill_hits == 2, "misses not answered HIT");
  size_t settled = b.treq_vpns.size();
  for (int i = 0; i < 8; i++) {
    b.issue_miss(3, PASID_A, base + 0x100 + 5 * i, PAGE_4K);
    b.drain(2000);
  }
  expect(b, b.treq_vpns.size() == settled, "misses after the re-requests not answered from the 2 MiB entry");
  release_pins(b);
  finish(b);
}

// a pinned 2 MiB page split into 4 KiB pages: the re-request of its first page is keyed at 4 KiB, so
// misses elsewhere in the region make their own requests while it is outstanding, and each page is
// requested once
void test_rerequest_split(Bench& b) {
  start(b, 62, true);
  uint64_t base = region_vpn(5);
  b.set_layout(PASID_B, base, b.make_layout(PAGE_2M, false));
  b.hold_pins = true;
  b.issue_pre(PASID_B, base + 70, true, true);
  b.drain(2000);
  expect(b, b.pre_hits == 1, "pin not granted");

  size_t mark = b.treq_vpns.size();
  b.hold_agent = true;
  int id = b.remap_region(PASID_B, base, b.split(b.region(PASID_B, base).current, PAGE_4K));
  wait_for(b, [&] { return b.invalidation_done(id); }, 4000);
  b.run(40);
  auto pages = requests_since(b, mark, base);
  expect(b, pages.size() == 1 && pages[0] == 1, "cleared 2 MiB entry not requested at its first page");

  const uint64_t written[] = {67, 100, 103, 0};
  for (int round = 0; round < 3; round++) {
    for (uint64_t offset : written) issue_miss_now(b, round, PASID_B, base + offset, PAGE_2M);
  }
  b.run(20);
  pages = requests_since(b, mark, base);
  bool each = pages.size() == 4;
  for (uint64_t offset : written) each = each && pages[offset] == 1;
  expect(b, each, "misses in other 4 KiB pages merged into the re-request of the 2 MiB entry");

  b.hold_agent = false;
  b.drain(3000);
  pages = requests_since(b, mark, base);
  each = pages.size() == 4;
  for (uint64_t offset : written) each = each && pages[offset] == 1;
  expect(b, each, "a written page requested more than once");
  expect(b, b.fill_hits == 12 && b.not_presents == 0, "misses not answered HIT");
  release_pins(b);
  finish(b);
}

// a miss presented from 0 to 15 cycles after the completion of its page is accepted: one that looks up
// the SRAM before the install and reaches the miss table after the entry is done makes a new request,
// one presented after the install hits, and every waiter is answered HIT
void test_install_race(Bench& b) {
  start(b, 63, true);
  int raced = 0;
  for (int offset = 0; offset < 16 && b.error.empty(); offset++) {
    uint64_t page = region_vpn(6) + 0x20 + offset;
    b.set_layout(PASID_A, page, b.make_layout(PAGE_4K, false));
    int requests = b.treq_count;
    int completions = b.tcpl_count;
    b.issue_miss(0, PASID_A, page, PAGE_4K);
    wait_for(b, [&] { return b.tcpl_count == completions + 1; }, 400);
    b.run(offset);
    issue_miss_now(b, 1, PASID_A, page, PAGE_4K);
    b.drain(2000);
    int made = b.treq_count - requests;
    expect(b, made == 1 || made == 2, "page requested " + std::to_string(made) + " times for two misses");
    if (made == 2) raced++;
    if (offset == 15) expect(b, made == 1, "miss after the install not answered from the SRAM");
  }
  expect(b, raced > 0, "no miss raced the install");
  expect(b, b.fill_hits == 32 && b.not_presents == 0, "misses not answered HIT");
  finish(b);
}

// A pinned page is fetched again twice while a 2 MiB sweep runs, each fresh record lookup making its
// own request. The second completion is let go at a different cycle in each round, so that in one
// round its fill is written while the lap's item for the page's set clears the pinned way. The way
// must keep the old entry for its re-request, so neither fill may be written into it, the page is
// requested once more after the lap, and a later lookup finds the new translation without a request.
void test_sweep_pinned_fill(Bench& b) {
  uint64_t base = region_vpn(6);
  std::set<int> lags;
  for (int lead = 0; lead < 16 && b.error.empty(); lead++) {
    start(b, 64, true);
    b.set_layout(PASID_A, base, b.make_layout(PAGE_4K, false));
    b.latency_min = 12;
    b.latency_max = 12;
    uint64_t page = 0;
    for (uint64_t offset = 0; offset < 512 && page == 0; offset++) {
      unsigned set = set_index(PASID_A, base + offset, PAGE_4K);
      if (set >= 60 && set <= 160) page = base + offset;
    }
    expect(b, page != 0, "no page with its set inside the lap in this region");
    if (!b.error.empty()) return;
    unsigned set = set_index(PASID_A, page, PAGE_4K);

    b.hold_pins = true;
    b.issue_pre(PASID_A, page, true, true);
    b.drain(2000);
    expect(b, b.pre_hits == 1 && b.held_pins.size() == 1, "pin not granted");

    Layout moved = b.region(PASID_A, base).current;
    moved.pages[page & 0x1ff].ppn ^= 0x5000;
    size_t mark = b.treq_vpns.size();
    int id = b.remap_region(PASID_A, base, moved);
    b.run(8);

    // second request, sent during the lap and held until the lap nears the page's set
    b.hold_agent = true;
    b.issue_record(PASID_A, page, true);
    wait_for(b, [&] { return b.treq_vpns.size() > mark; }, 100);
    wait_for(b, [&] { return b.work_queue.empty() || b.work_queue.front().set + 6 >= set; }, 2000);
    b.run(lead);
    int completions = b.tcpl_count;
    b.hold_agent = false;
    wait_for(b, [&] { return b.tcpl_count > completions; }, 100);
    uint64_t taken = b.tcpl_cycle;
    wait_for(b, [&] { return !b.record[b.record_id].busy; }, 200);
    b.run(10);

    // third request, installed while the lap still runs
    completions = b.tcpl_count;
    b.issue_record(PASID_A, page, true);
    wait_for(b, [&] { return b.tcpl_count > completions && !b.record[b.record_id].busy; }, 200);
    b.run(10);
    expect(b, !b.work_queue.empty(), "lap over before the third fill");
    expect(b, b.record_hits == 2, "fresh record lookups not answered HIT");

    wait_for(b, [&] { return b.invalidation_done(id); }, 4000);
    lags.insert(int(b.work_taken[set]) - int(taken));
    size_t lap_end = b.treq_vpns.size();
    b.run(40);
    b.drain(2000);
    int during = 0;
    int after = 0;
    for (size_t k = mark; k < b.treq_vpns.size(); k++) {
      if (b.treq_vpns[k] == page) (k < lap_end ? during : after)++;
    }
    expect(b, during == 2, "page requested " + std::to_string(during) + " times during the lap");
    expect(b, after == 1, "pinned page requested " + std::to_string(after) + " times after the lap");

    size_t settled = b.treq_vpns.size();
    b.issue_pre(PASID_A, page, true, false);
    b.drain(2000);
    expect(b, b.treq_vpns.size() == settled && b.pre_hits == 2, "new translation not cached after the lap");
    release_pins(b);
    finish(b);
  }

  // the completions straddle the lap's item for the set, so the fill write meets its clear in some round
  expect(b, lags.size() == 16 && *lags.begin() <= 0 && *lags.rbegin() >= 10,
         "completions do not straddle the lap's item for the page's set");
}

// entries that translate one page differently never both answer a lookup
void test_utlb_disagreeing_entries(Bench& b) {
  start(b, 49, true);
  const int stream = 3;
  uint64_t base = region_vpn(0);
  uint64_t p = base + 0x64;
  Layout big = b.make_layout(PAGE_64K, false);
  b.set_layout(PASID_B, base, b.split(big, PAGE_4K));

  // a 4 KiB entry, and a 64 KiB entry for the same translations, agree and are both kept
  b.issue_miss(stream, PASID_B, p, PAGE_4K);
  b.drain(2000);
  b.set_layout(PASID_B, base, big);
  b.issue_miss(stream, PASID_B, p + 1, PAGE_64K);
  b.drain(2000);
  expect(b, b.fill_hits == 2 && b.treq_count == 2, "agreeing pages not translated by the agent");
  b.run(4);
  expect(b, lookup_lands(b, stream, PASID_B, p + 1, PAGE_64K, "64 KiB entry"), "64 KiB entry not installed");
  expect(b, lookup_lands(b, stream, PASID_B, p, PAGE_4K, "both entries"), "agreeing entries did not answer");

  // the table changes and its invalidation has not reached the ATC, so both layouts are allowed
  uint64_t r = base + 0x1c5;
  b.set_layout(PASID_B, base, b.split(big, PAGE_4K));
  b.issue_miss(stream, PASID_B, r, PAGE_4K);
  b.drain(2000);
  Region& region = b.region(PASID_B, base);
  region.retired.push_back({region.current, -1});
  region.current = b.make_layout(PAGE_64K, false);
  uint64_t old_page = region.retired.back().first.at(r).ppn;
  b.issue_miss(stream, PASID_B, r + 1, PAGE_64K);
  b.drain(2000);
  expect(b, b.fill_hits == 4 && b.treq_count == 4, "changed page not translated by the agent");
  b.run(4);
  uint64_t new_page = model_page(b, PASID_B, r);
  expect(b, old_page != new_page, "test pages coincide");
  bool hit = lookup_lands(b, stream, PASID_B, r, PAGE_4K, "page with disagreeing entries");
  expect(b, hit, "page with disagreeing entries not answered");
  finish(b);
}

// a probe of one page leaves the other micro-TLB entries of the stream, and another PASID's entry for that page
void test_utlb_probe_keeps_others(Bench& b) {
  start(b, 50, false);
  const int stream = 4;
  const int pages = 6;
  uint64_t base = region_vpn(1);
  uint64_t vpns[pages];
  b.set_layout(PASID_A, base, b.make_layout(PAGE_4K, false));
  b.set_layout(PASID_B, base, b.make_layout(PAGE_4K, false));
  for (int i = 0; i < pages; i++) {
    vpns[i] = base + 0x21 + 0x13 * i;
    b.issue_miss(stream, PASID_A, vpns[i], PAGE_4K);
    b.drain(2000);
  }
  uint64_t victim = vpns[2];
  b.issue_miss(stream, PASID_B, victim, PAGE_4K);
  b.drain(2000);
  expect(b, b.fill_hits == pages + 1 && b.treq_count == pages + 1, "pages not translated by the agent");
  b.run(4);
  for (int i = 0; i < pages; i++) {
    expect(b, lookup_lands(b, stream, PASID_A, vpns[i], PAGE_4K, "before the probe"),
           "page " + std::to_string(i) + " not installed in the micro-TLB");
  }

  // remap one page of PASID A
  Layout changed = b.region(PASID_A, victim).current;
  changed.pages[victim & 0x1ff].ppn ^= 0x5000;
  int id = b.remap_page(PASID_A, victim, 12, changed);
  wait_for(b, [&] { return b.invalidation_done(id); }, 200);
  b.run(4);

  // the lookups alone must answer, so nothing reaches the SRAM or the agent
  int requests = b.treq_count;
  int fills = b.fill_hits;
  for (int i = 0; i < pages; i++) {
    bool hit = lookup_lands(b, stream, PASID_A, vpns[i], PAGE_4K, "after the probe");
    if (vpns[i] == victim) {
      expect(b, !hit, "probed page still hit in the micro-TLB");
    } else {
      expect(b, hit, "page " + std::to_string(i) + " left the micro-TLB with the probe of another page");
    }
  }
  expect(b, lookup_lands(b, stream, PASID_B, victim, PAGE_4K, "other PASID"),
         "other PASID's entry for the probed page left the micro-TLB");
  expect(b, b.treq_count == requests && b.fill_hits == fills, "micro-TLB lookups reached the agent");

  // the probed page is fetched again
  b.issue_miss(stream, PASID_A, victim, PAGE_4K);
  b.drain(2000);
  expect(b, b.treq_count == requests + 1 && b.fill_hits == fills + 1, "probed page not requested again");
  b.run(4);
  expect(b, lookup_lands(b, stream, PASID_A, victim, PAGE_4K, "refilled page"), "probed page not installed again");
  finish(b);
}

// random traffic with back-pressure, page-table changes and invalidations
void random_traffic(Bench& b, int cycles, int reset_at, bool walks = false) {
  b.advance_random = true;
  b.latency_max = 300;
  b.treq_ready_percent = 60;
  uint64_t hot[8];
  uint32_t hot_pasid[8];
  for (int s = 0; s < 8; s++) {
    hot[s] = region_vpn(int(b.rng() % 4)) + b.rng() % 512;
    hot_pasid[s] = (b.rng() & 1) ? PASID_A : PASID_B;
  }
  for (int c = 0; c < cycles && b.error.empty(); c++) {
    if (c == reset_at) {
      b.reset(3);
      // first cycle after reset: a lookup and a record request
      b.present_lookup(0, hot_pasid[0], hot[0], b.hint_for(hot_pasid[0], hot[0]));
      b.issue_record(hot_pasid[0], hot[0]);
      b.step();
      expect(b, !b.last_lookup_hit, "micro-TLB hit in the first cycle after reset");
      continue;
    }
    unsigned pick = b.rng() % 1000;
    int s = int(b.rng() % 8);
    if (b.rng() % 50 == 0) {
      hot[s] = region_vpn(int(b.rng() % 4)) + b.rng() % 512;
      hot_pasid[s] = (b.rng() & 1) ? PASID_A : PASID_B;
    }
    if (pick < 600) {
      uint64_t vpn = hot[s] + (b.rng() % 4 == 0 ? b.rng() % 3 : 0);
      int hint = b.hint_for(hot_pasid[s], vpn);
      b.present_lookup(s, hot_pasid[s], vpn, hint);
    }
    if (pick >= 600 && pick < 650) {
      uint64_t vpn = hot[s] + b.rng() % 2;
      bool need_write = b.rng() % 10 != 0;
      bool pin = b.rng() % 2;
      b.issue_pre(hot_pasid[s], vpn, need_write, pin, b.rng() % 8 == 0);
    }
    if (pick >= 650 && pick < 670) b.issue_record(hot_pasid[s], hot[s], b.rng() % 8 == 0);
    if (walks && pick >= 670 && pick < 700) b.issue_walk(hot_pasid[s], hot[s] + b.rng() % 3, b.rng() % 16 == 0);
    if (pick == 700 && b.work_queue.size() < 8) {
      uint32_t pasid = (b.rng() & 1) ? PASID_A : PASID_B;
      uint64_t vpn = region_vpn(int(b.rng() % 4)) + b.rng() % 512;
      Region& r = b.region(pasid, vpn);
      unsigned kind = b.rng() % 10;
      if (kind < 6 && r.current.size != PAGE_2M) {
        Layout changed = r.current;
        PageEntry& e = changed.pages[(vpn & 0x1ff) >> size_shift(changed.size)];
        e.ppn ^= uint64_t(1 + b.rng() % 0xfff) << 9;
        e.write = b.rng() % 8 != 0;
        e.fault = b.rng() % 16 == 0;
        b.remap_page(pasid, vpn, 12 + size_shift(changed.size), changed);
      } else if (kind < 9) {
        b.remap_region(pasid, vpn, b.make_layout(int(b.rng() % 3), true));
      } else if (b.rng() % 4 == 0) {
        b.invalidate_global();
      }
    }
    b.step();
    if (b.last_lookup_hit || !b.dut()->lookup_valid) continue;
    if (!b.miss_pending && b.dut()->lookup_valid) {
      b.issue_miss(b.dut()->lookup_stream, uint32_t(b.dut()->lookup_pasid), b.dut()->lookup_vpn,
                   b.dut()->lookup_page_size);
    }
  }
  b.advance_random = false;
  finish(b);
  expect(b, b.lookup_hits > 0 && b.fill_hits > 0 && b.pre_hits > 0 && b.record_hits > 0, "traffic too thin");
  if (walks) expect(b, b.walk_hits > 0 && b.walk_not_presents + b.walk_faults > 0, "walk traffic too thin");
}

void test_random(Bench& b, uint64_t seed) {
  start(b, seed, true);
  random_traffic(b, 30000, -1);
}

// misses sent while sweeps of their region run are answered within the staging timeout
void test_sweep_miss(Bench& b) {
  start(b, 32, true);
  uint64_t base = region_vpn(4);
  b.set_layout(PASID_A, base, b.make_layout(PAGE_4K, false));
  b.latency_min = 60;
  b.latency_max = 90;
  int last = 0;
  for (int i = 0; i < 4; i++) last = b.remap_region(PASID_A, base, b.region(PASID_A, base).current);
  b.run(20);
  for (int i = 0; i < 6 && b.error.empty(); i++) {
    uint64_t page = base + 61 * i + 7;
    expect(b, b.issue_miss(i % 8, PASID_A, page, PAGE_4K), "no free ticket");
    int ticket = b.miss_ticket;
    wait_for(b, [&] { return !b.miss_pending; }, 100);
    int hits = b.fill_hits;
    if (!wait_for(b, [&] { return !b.tickets[ticket].busy; }, 256)) {
      b.fail("miss " + std::to_string(i) + " not answered within 256 cycles of its handshake");
      break;
    }
    expect(b, b.fill_hits == hits + 1, "miss " + std::to_string(i) + " not answered HIT");
  }
  expect(b, !b.invalidation_done(last), "the sweeps ended before the last miss, so nothing was shown");
  finish(b);
}

// A lap marks a request at the first of its three sets that it visits, and only if the request was
// sent before the lap began. The agent holds the requests for the page sent during the lap until
// the lap has passed one of its sets and lets them go between the sets, so a request marked at
// every set it is outstanding at would be sent four times.
void test_sweep_resend(Bench& b) {
  start(b, 52, true);
  uint64_t base = region_vpn(4);
  b.set_layout(PASID_A, base, b.make_layout(PAGE_4K, false));
  b.latency_min = 12;
  b.latency_max = 12;
  uint64_t early = 0;
  uint64_t late = 0;
  std::vector<unsigned> late_sets;
  for (uint64_t offset = 0; offset < 512 && late == 0; offset++) {
    uint64_t vpn = base + offset;
    std::vector<unsigned> sets = {set_index(PASID_A, vpn, PAGE_2M), set_index(PASID_A, vpn, PAGE_64K),
                                  set_index(PASID_A, vpn, PAGE_4K)};
    std::sort(sets.begin(), sets.end());
    if (sets[0] < 60 || sets[1] < sets[0] + 40 || sets[2] < sets[1] + 40 || sets[2] > 240) continue;
    if (early == 0) {
      early = vpn;
    } else {
      late = vpn;
      late_sets = sets;
    }
  }
  expect(b, late != 0, "no pages with their sets apart in this region");
  if (!b.error.empty()) return;

  // the early page is held at the agent across the start of the lap
  size_t mark = b.treq_vpns.size();
  b.hold_agent = true;
  b.issue_miss(0, PASID_A, early, PAGE_4K);
  wait_for(b, [&] { return b.treq_vpns.size() > mark; }, 100);
  int id = b.remap_region(PASID_A, base, b.region(PASID_A, base).current);
  b.run(8);
  b.issue_miss(1, PASID_A, late, PAGE_4K);
  wait_for(b, [&] { return b.treq_vpns.size() > mark + 1; }, 100);

  // let the agent answer after the lap passes each of the late page's sets, then hold it again
  auto position = [&] { return b.invalidation_done(id) ? 256 : 256 - b.inv_items_left[id]; };
  for (unsigned set : late_sets) {
    wait_for(b, [&] { return position() > int(set) + 2; }, 2000);
    size_t requests = b.treq_vpns.size();
    int hits = b.fill_hits;
    b.hold_agent = false;
    wait_for(b, [&] { return b.treq_vpns.size() > requests || b.fill_hits > hits || b.agent_outstanding.empty(); },
             200);
    b.hold_agent = true;
  }
  b.hold_agent = false;
  wait_for(b, [&] { return b.invalidation_done(id); }, 4000);
  b.drain(2000);

  auto sent = [&](uint64_t vpn) {
    int count = 0;
    for (size_t k = mark; k < b.treq_vpns.size(); k++) count += b.treq_vpns[k] == vpn;
    return count;
  };
  expect(b, sent(early) <= 2, "page sent before the lap requested " + std::to_string(sent(early)) + " times");
  expect(b, sent(late) == 1, "page sent during the lap requested " + std::to_string(sent(late)) + " times");
  expect(b, b.fill_hits == 2, "misses not both answered HIT");
  finish(b);
}

// A request sent during a lap is never marked by it, also when its completion is taken a few cycles
// before the lap reaches one of the page's sets and the entry is still waiting for its install and
// walk there. The agent lets the completion go at several leads on the lap, so the page must be
// requested once each time and its miss answered HIT.
void test_sweep_done_entry(Bench& b) {
  start(b, 54, true);
  uint64_t base = region_vpn(5);
  b.set_layout(PASID_A, base, b.make_layout(PAGE_4K, false));
  b.latency_min = 12;
  b.latency_max = 12;
  int close = 0;
  uint64_t candidate = base;
  for (int lead = 0; lead < 10 && b.error.empty(); lead++) {
    // a page whose first set in the lap leaves room to send its request before the lap gets there
    uint64_t vpn = 0;
    unsigned first_set = 0;
    for (; vpn == 0 && candidate < base + 512; candidate++) {
      first_set = std::min({set_index(PASID_A, candidate, PAGE_2M), set_index(PASID_A, candidate, PAGE_64K),
                            set_index(PASID_A, candidate, PAGE_4K)});
      if (first_set >= 40 && first_set < 250) vpn = candidate;
    }
    expect(b, vpn != 0, "no page with room before its sets in this region");
    if (!b.error.empty()) return;

    int id = b.remap_region(PASID_A, base, b.region(PASID_A, base).current);
    b.run(8);
    size_t mark = b.treq_vpns.size();
    int hits = b.fill_hits;
    b.hold_agent = true;
    b.issue_miss(lead % 8, PASID_A, vpn, PAGE_4K);
    wait_for(b, [&] { return b.treq_vpns.size() > mark; }, 100);
    wait_for(b, [&] { return b.work_queue.empty() || b.work_queue.front().set + 4 >= first_set; }, 2000);
    b.run(lead);
    int completions = b.tcpl_count;
    b.hold_agent = false;
    wait_for(b, [&] { return b.tcpl_count > completions; }, 100);
    uint64_t taken = b.tcpl_cycle;
    wait_for(b, [&] { return b.invalidation_done(id); }, 4000);
    b.drain(2000);

    int lag = int(b.work_taken[first_set]) - int(taken);
    if (lag >= 0 && lag <= 2) close++;
    int sent = 0;
    for (size_t k = mark; k < b.treq_vpns.size(); k++) sent += b.treq_vpns[k] == vpn;
    expect(b, sent == 1, "page requested " + std::to_string(sent) + " times with its completion taken " +
                             std::to_string(lag) + " cycles before the lap reached its set");
    expect(b, b.fill_hits == hits + 1, "miss not answered HIT");
  }
  expect(b, close > 0, "no completion was taken just before the lap reached its page");
  finish(b);
}

// A lone inbound miss that misses all three sizes is answered within 20 cycles of the agent's
// latency after its handshake: three SRAM reads, the alloc stage, the request, and the hand-over.
void test_miss_overhead(Bench& b) {
  start(b, 53, true);
  uint64_t base = region_vpn(7);
  b.set_layout(PASID_B, base, b.make_layout(PAGE_4K, false));
  const int latency = 100;
  b.latency_min = latency;
  b.latency_max = latency;
  int worst = 0;
  for (int i = 0; i < 8 && b.error.empty(); i++) {
    expect(b, b.issue_miss(i, PASID_B, base + 0x40 * i + 3, PAGE_2M), "no free ticket");
    int ticket = b.miss_ticket;
    wait_for(b, [&] { return !b.miss_pending; }, 100);
    uint64_t handshake = b.cycle;
    wait_for(b, [&] { return !b.tickets[ticket].busy; }, 1000);
    worst = std::max(worst, int(b.cycle - handshake) - latency);
    b.run(20);
  }
  expect(b, b.fill_hits == 8, "misses not answered HIT");
  expect(b, worst <= 20, "a miss took " + std::to_string(worst) + " cycles beyond the agent's latency");
  finish(b);
}

// completions that arrive together after a burst reach their staged waiters at the walk's rate.
// A completion taken in cycle c is sorted in c + 1 and can leave the walk queue in c + 2. The walk
// then takes a cycle to read the list head, one per waiter and one to finish, in which it takes the
// next entry. The answer is registered, so the waiter of the j-th entry with waiters is answered
// within 5 + 3 * j cycles of the first of their completions, whatever installs are still queued.
// 32 entries thus take at most 98 cycles. Completions of pinned re-requests, which have no waiter,
// come first here and must not delay the walk.
void test_handover_rate(Bench& b) {
  start(b, 45, true);
  const int pinned_pages = 8;
  const int waiters = 20;
  uint64_t pin_base = region_vpn(5);
  uint64_t miss_base = region_vpn(6);
  b.set_layout(PASID_A, pin_base, b.make_layout(PAGE_4K, false));
  b.set_layout(PASID_A, miss_base, b.make_layout(PAGE_4K, false));
  b.hold_pins = true;
  std::vector<uint64_t> pinned;
  for (int i = 0; i < pinned_pages; i++) {
    pinned.push_back(pin_base + 0x25 * i + 3);
    b.issue_pre(PASID_A, pinned.back(), true, true);
    b.drain(2000);
  }
  expect(b, b.pre_hits == pinned_pages, "pinned pages not answered HIT");

  // re-requests of the pinned pages, then one miss per page, all held at the agent and due at the
  // release, so that they are answered in request order
  b.latency_min = 10;
  b.latency_max = 10;
  b.hold_agent = true;
  size_t mark = b.treq_vpns.size();
  int id = b.invalidate_global();
  wait_for(b, [&] { return b.invalidation_done(id); }, 200);
  wait_for(b, [&] { return b.treq_vpns.size() == mark + pinned_pages; }, 400);
  std::vector<int> ticket_of;
  std::vector<uint64_t> pages;
  for (int i = 0; i < waiters && b.error.empty(); i++) {
    pages.push_back(miss_base + 0x17 * i + 5);
    expect(b, b.issue_miss(i % 8, PASID_A, pages.back(), PAGE_4K), "no free ticket");
    ticket_of.push_back(b.miss_ticket);
    wait_for(b, [&] { return !b.miss_pending; }, 100);
  }
  wait_for(b, [&] { return b.treq_vpns.size() == mark + pinned_pages + waiters; }, 400);
  for (int i = 0; i < waiters && b.error.empty(); i++) {
    expect(b, b.treq_vpns[mark + pinned_pages + i] == pages[i], "misses not requested in order");
  }
  b.run(20);
  expect(b, b.agent_ready.empty() && b.agent_pending.size() == size_t(pinned_pages + waiters),
         "completions not all held");

  // the agent answers one completion per cycle in request order, so the first waiter's completion
  // is taken in step pinned_pages after the release
  b.hold_agent = false;
  const int first = pinned_pages;
  std::vector<int> answered(waiters, -1);
  int hits = b.fill_hits;
  for (int step = 0; step < 400 && b.error.empty(); step++) {
    b.step();
    for (int j = 0; j < waiters; j++) {
      if (answered[j] < 0 && !b.tickets[ticket_of[j]].busy) answered[j] = step;
    }
  }
  expect(b, b.fill_hits == hits + waiters, "waiters not all answered HIT");
  for (int j = 0; j < waiters && b.error.empty(); j++) {
    int bound = first + 5 + 3 * j;
    if (answered[j] < 0 || answered[j] > bound) {
      b.fail("waiter of entry " + std::to_string(j) + " answered in step " + std::to_string(answered[j]) +
             " after the release, bound " + std::to_string(bound));
    }
  }

  // every completion is still installed: no page goes to the agent again
  int before = b.treq_count;
  for (int i = 0; i < waiters && b.error.empty(); i += 5) {
    b.issue_miss((i + 1) % 8, PASID_A, pages[i], PAGE_4K);
    b.drain(2000);
  }
  for (uint64_t page : pinned) {
    b.issue_pre(PASID_A, page, true, false);
    b.drain(2000);
  }
  expect(b, b.treq_count == before, "a completion was not installed");
  for (unsigned slot : b.held_pins) b.unpins.push_back({b.cycle, slot});
  b.held_pins.clear();
  finish(b);
}

void test_reset_mid_traffic(Bench& b) {
  start(b, 31, true);
  random_traffic(b, 12000, 5000);
}


// write path: a read-only miss asks the agent with no_write, refills its stream's micro-TLB only and
// installs a read-only SRAM entry that serves another stream but not the inbound router
void test_read_hit_miss(Bench& b) {
  start(b, 51, false);
  uint64_t page = region_vpn(0) + 0x21;
  Layout layout = b.make_layout(PAGE_4K, false);
  layout.pages[page & 0x1ff].write = false;
  b.set_layout(PASID_A, page, layout);
  b.present_read_lookup(2, PASID_A, page, PAGE_4K);
  b.step();
  expect(b, !b.last_read_lookup_hit, "empty write-path micro-TLB hit");
  b.issue_read(2, PASID_A, page, PAGE_4K);
  int id = b.read_id;
  b.drain(2000);
  expect(b, b.read_hits == 1 && b.treq_count == 1, "write-path miss not answered by the agent");
  expect(b, b.treq_no_writes.size() == 1 && b.treq_no_writes[0], "read-only miss sent without no_write");
  expect(b, b.read_ppns[id] == layout.pages[page & 0x1ff].ppn, "answer not the page's physical page");
  b.present_read_lookup(2, PASID_A, page, PAGE_4K);
  b.step();
  expect(b, b.last_read_lookup_hit, "write-path micro-TLB not refilled");
  b.present_read_lookup(3, PASID_A, page, PAGE_4K);
  b.step();
  expect(b, !b.last_read_lookup_hit, "write-path micro-TLB of another stream hit");
  b.present_lookup(2, PASID_A, page, PAGE_4K);
  b.step();
  expect(b, !b.last_lookup_hit, "inbound micro-TLB refilled by a write-path answer");
  b.issue_read(3, PASID_A, page, PAGE_4K);
  b.drain(2000);
  expect(b, b.read_hits == 2 && b.treq_count == 1, "write-path SRAM hit went to the agent");
  b.issue_miss(2, PASID_A, page, PAGE_4K);
  b.drain(2000);
  expect(b, b.treq_count == 2 && !b.treq_no_writes[1], "inbound miss not sent to the agent for write permission");
  expect(b, b.not_presents == 1, "read-only page not answered not present to the inbound router");
  finish(b);
}

// write path: every page size under every hint size; the answer and the lookup give the 4 KiB page
void test_read_sizes(Bench& b) {
  start(b, 52, false);
  int sizes[3] = {PAGE_4K, PAGE_64K, PAGE_2M};
  int step = 0;
  for (int page_size : sizes) {
    for (int hint : sizes) {
      uint64_t base = region_vpn(step % 4) + 0x40 * (step / 4) + 0x13;
      uint32_t pasid = 100 + step;
      b.set_layout(pasid, base, b.make_layout(page_size, false));
      int stream = step % 8;
      int before = b.read_hits;
      b.issue_read(stream, pasid, base, hint);
      b.drain(2000);
      expect(b, b.read_hits == before + 1, "write-path miss at size " + std::to_string(page_size) + " hint " +
                                               std::to_string(hint) + " not answered HIT");
      b.present_read_lookup(stream, pasid, base, hint);
      b.step();
      expect(b, b.last_read_lookup_hit, "write-path micro-TLB not refilled at size " + std::to_string(page_size) +
                                            " hint " + std::to_string(hint));
      // a neighbour inside both the page and the hint region uses the same entry
      uint64_t inside = (1ull << size_shift(std::min(page_size, hint))) - 1;
      if (inside != 0) {
        b.present_read_lookup(stream, pasid, base ^ (inside & 0x5), hint);
        b.step();
        expect(b, b.last_read_lookup_hit, "neighbour page missed the write-path micro-TLB");
      }
      step++;
    }
  }
  finish(b);
}

// write path: no read permission is not present, an error completion is a fault, neither is installed,
// and an SRAM entry without read permission is not used
void test_read_results(Bench& b) {
  start(b, 53, true);
  uint64_t base = region_vpn(1);
  Layout layout = b.make_layout(PAGE_4K, false);
  layout.pages[1].read = false;
  layout.pages[1].write = false;
  layout.pages[2].fault = true;
  layout.pages[4].read = false;
  b.set_layout(PASID_A, base, layout);
  b.issue_read(1, PASID_A, base + 1, PAGE_4K);
  int absent = b.read_id;
  b.drain(2000);
  b.issue_read(1, PASID_A, base + 2, PAGE_4K);
  int failed = b.read_id;
  b.drain(2000);
  b.issue_read(1, PASID_A, base + 3, PAGE_4K);
  int present = b.read_id;
  b.drain(2000);
  expect(b, b.read_results[absent] == NOT_PRESENT, "page without read permission not answered not present");
  expect(b, b.read_results[failed] == FAULT, "error completion not answered as a fault");
  expect(b, b.read_results[present] == HIT, "readable page not answered HIT");
  for (int i = 1; i <= 3; i++) {
    b.present_read_lookup(1, PASID_A, base + i, PAGE_4K);
    b.step();
    expect(b, b.last_read_lookup_hit == (i == 3), "write-path micro-TLB holds page " + std::to_string(i));
  }
  // a write-only entry from the inbound router is cached but grants no read
  b.issue_miss(4, PASID_A, base + 4, PAGE_4K);
  b.drain(2000);
  int before = b.treq_count;
  b.issue_read(4, PASID_A, base + 4, PAGE_4K);
  int write_only = b.read_id;
  b.drain(2000);
  expect(b, b.treq_count == before + 1, "SRAM entry without read permission answered the write path");
  expect(b, b.read_results[write_only] == NOT_PRESENT, "write-only page not answered not present");
  // a readable and writable SRAM entry serves the write path
  b.issue_miss(5, PASID_A, base + 5, PAGE_4K);
  b.drain(2000);
  before = b.treq_count;
  b.issue_read(5, PASID_A, base + 5, PAGE_4K);
  b.drain(2000);
  expect(b, b.treq_count == before && b.read_hits == 2, "inbound SRAM entry did not serve the write path");
  finish(b);
}

// write path: read-only misses to one page merge; a write miss never joins them, a read miss joins a write one
void test_read_merge(Bench& b) {
  start(b, 54, false);
  uint64_t page = region_vpn(2) + 0x31;
  b.set_layout(PASID_A, page, b.make_layout(PAGE_4K, false));
  b.hold_agent = true;
  for (int i = 0; i < 10; i++) {
    b.issue_read(i % 8, PASID_A, page, PAGE_4K);
    wait_for(b, [&] { return !b.read_pending; }, 100);
  }
  b.issue_miss(6, PASID_A, page, PAGE_4K);
  wait_for(b, [&] { return !b.miss_pending; }, 100);
  b.run(40);
  expect(b, b.treq_count == 2, "read misses not merged, or the write miss merged into them");
  expect(b, b.treq_no_writes.size() == 2 && b.treq_no_writes[0] && !b.treq_no_writes[1],
         "no_write not set for the reads only");
  b.hold_agent = false;
  b.drain(2000);
  expect(b, b.read_hits == 10 && b.fill_hits == 1, "merged waiters not all answered");

  uint64_t other = region_vpn(2) + 0x32;
  b.hold_agent = true;
  b.issue_miss(1, PASID_A, other, PAGE_4K);
  wait_for(b, [&] { return !b.miss_pending; }, 100);
  // an inbound miss reads all three sizes before it reaches the miss table
  b.run(10);
  for (int i = 0; i < 4; i++) {
    b.issue_read(i, PASID_A, other, PAGE_4K);
    wait_for(b, [&] { return !b.read_pending; }, 100);
  }
  b.run(40);
  expect(b, b.treq_count == 3 && !b.treq_no_writes[2], "read misses did not join the write miss");
  b.hold_agent = false;
  finish(b);
  expect(b, b.read_hits == 14 && b.fill_hits == 2, "waiters of the write miss not all answered");
}

// write path: an install racing a covering invalidation, from the SRAM and from the agent, at every offset
void test_read_refill_race(Bench& b) {
  start(b, 55, true);
  for (int from_sram = 1; from_sram >= 0 && b.error.empty(); from_sram--) {
    for (int offset = 0; offset < 12 && b.error.empty(); offset++) {
      uint64_t page = region_vpn(3) + 0x80 + 16 * from_sram + offset;
      int stream = offset % 8;
      b.set_layout(PASID_B, page, b.make_layout(PAGE_4K, false));
      if (from_sram) {
        b.issue_pre(PASID_B, page, false, false);
        b.drain(2000);
      } else {
        b.latency_min = b.latency_max = 6;
      }
      b.issue_read(stream, PASID_B, page, PAGE_4K);
      Layout changed = b.region(PASID_B, page).current;
      changed.pages[page & 0x1ff].ppn ^= 0x9000;
      for (int i = 0; i < offset; i++) b.step();
      int id = b.remap_page(PASID_B, page, 12, changed);
      wait_for(b, [&] { return b.invalidation_done(id); }, 300);
      for (int i = 0; i < 20; i++) {
        b.present_read_lookup(stream, PASID_B, page, PAGE_4K);
        b.step();
      }
      b.drain(2000);
      b.latency_min = 5;
      b.latency_max = 60;
    }
  }
  finish(b);
}

// write path: lookups and answers hold their epoch until released on either read port
void test_read_epochs(Bench& b) {
  start(b, 56, false);
  uint64_t page = region_vpn(0) + 0x51;
  b.set_layout(PASID_A, page, b.make_layout(PAGE_4K, false));
  b.issue_read(0, PASID_A, page, PAGE_4K);
  b.drain(2000);
  b.settle_releases();
  b.present_read_lookup(0, PASID_A, page, PAGE_4K);
  b.step();
  b.present_read_lookup(0, PASID_A, page, PAGE_4K);
  b.step();
  expect(b, b.read_lookup_hits == 2 && b.releases.size() >= 2, "write-path lookups not counted");
  if (!b.error.empty()) return;
  Release held_mem = b.releases[b.releases.size() - 2];
  Release held_up = b.releases.back();
  b.releases.resize(b.releases.size() - 2);
  held_mem.port = 3;
  held_up.port = 4;
  b.advance_random = true;
  for (int i = 0; i < 200; i++) {
    b.present_read_lookup(0, PASID_A, page, PAGE_4K);
    b.step();
  }
  b.issue_read(1, PASID_A, page, PAGE_4K);
  b.drain(2000);
  b.settle_releases();
  b.advance_random = false;
  expect(b, !(b.dut()->epoch_idle & 1), "epoch 0 idle while two write-path reads are counted in it");
  held_mem.due = b.cycle;
  b.releases.push_back(held_mem);
  b.settle_releases();
  b.run(3);
  expect(b, !(b.dut()->epoch_idle & 1), "epoch 0 idle with one write-path read still counted");
  held_up.due = b.cycle;
  b.releases.push_back(held_up);
  finish(b);
  expect(b, b.dut()->epoch_idle == 0xf, "epochs not idle after every release");
}

// write path: the power flush empties the write-path micro-TLBs and the SRAM
void test_read_flush(Bench& b) {
  start(b, 57, true);
  for (int i = 0; i < 6; i++) {
    uint64_t vpn = region_vpn(i) + 23 * i;
    b.issue_read(i, PASID_B, vpn, b.hint_for(PASID_B, vpn));
    b.drain(2000);
  }
  b.settle_releases();
  wait_for(b, [&] { return b.dut()->idle; }, 200);
  int before = b.treq_count;
  b.flush_dones = 0;
  b.flush_request = true;
  b.step();
  wait_for(b, [&] { return b.flush_dones > 0; }, 200);
  for (int i = 0; i < 6; i++) {
    uint64_t vpn = region_vpn(i) + 23 * i;
    b.present_read_lookup(i, PASID_B, vpn, b.hint_for(PASID_B, vpn));
    b.step();
    expect(b, !b.last_read_lookup_hit, "write-path micro-TLB entry survived the flush");
    b.issue_read(i, PASID_B, vpn, b.hint_for(PASID_B, vpn));
    b.drain(2000);
  }
  expect(b, b.treq_count == before + 6, "SRAM entries survived the flush");
  finish(b);
}

// write path: inbound and write-path misses sent back to back take the SRAM port in turn
void test_read_share(Bench& b) {
  start(b, 59, true);
  std::vector<uint64_t> pages;
  for (int i = 0; i < 8; i++) {
    uint64_t vpn = region_vpn(5) + 7 * i;
    if (i == 0) b.set_layout(PASID_A, vpn, b.make_layout(PAGE_4K, false));
    pages.push_back(vpn);
    b.issue_pre(PASID_A, vpn, true, false);
    b.drain(2000);
  }
  int requests = b.treq_count;
  int fills = b.fill_hits;
  int reads = b.read_hits;
  for (int c = 0; c < 600 && b.error.empty(); c++) {
    if (!b.miss_pending) b.issue_miss(c % 8, PASID_A, pages[c % 8], PAGE_4K);
    if (!b.read_pending) b.issue_read(c % 8, PASID_A, pages[(c + 3) % 8], PAGE_4K);
    b.step();
  }
  finish(b);
  int inbound = b.fill_hits - fills;
  int read = b.read_hits - reads;
  expect(b, b.treq_count == requests, "SRAM hits went to the agent");
  expect(b, inbound >= 250 && read >= 250,
         "SRAM port not shared in turn (" + std::to_string(inbound) + " inbound, " + std::to_string(read) +
             " write-path answers in 600 cycles)");
}

// write path mixed with inbound, pre and record traffic, remaps, invalidations and epoch turns
void test_read_random(Bench& b, uint64_t seed) {
  start(b, seed, true);
  b.advance_random = true;
  b.latency_max = 300;
  b.treq_ready_percent = 60;
  uint64_t hot[8];
  uint32_t hot_pasid[8];
  for (int s = 0; s < 8; s++) {
    hot[s] = region_vpn(int(b.rng() % 4)) + b.rng() % 512;
    hot_pasid[s] = (b.rng() & 1) ? PASID_A : PASID_B;
  }
  for (int c = 0; c < 30000 && b.error.empty(); c++) {
    unsigned pick = b.rng() % 1000;
    int s = int(b.rng() % 8);
    if (b.rng() % 50 == 0) {
      hot[s] = region_vpn(int(b.rng() % 4)) + b.rng() % 512;
      hot_pasid[s] = (b.rng() & 1) ? PASID_A : PASID_B;
    }
    uint64_t vpn = hot[s] + (b.rng() % 4 == 0 ? b.rng() % 3 : 0);
    int hint = b.hint_for(hot_pasid[s], vpn);
    if (pick < 300) b.present_lookup(s, hot_pasid[s], vpn, hint);
    if (pick >= 300 && pick < 600) b.present_read_lookup(s, hot_pasid[s], vpn, hint);
    if (pick >= 600 && pick < 640) b.issue_pre(hot_pasid[s], vpn, b.rng() % 2, b.rng() % 2, b.rng() % 8 == 0);
    if (pick >= 640 && pick < 650) b.issue_record(hot_pasid[s], hot[s]);
    if (pick == 700 && b.work_queue.size() < 8) {
      uint32_t pasid = (b.rng() & 1) ? PASID_A : PASID_B;
      uint64_t target = region_vpn(int(b.rng() % 4)) + b.rng() % 512;
      Region& r = b.region(pasid, target);
      unsigned kind = b.rng() % 10;
      if (kind < 6 && r.current.size != PAGE_2M) {
        Layout changed = r.current;
        PageEntry& e = changed.pages[(target & 0x1ff) >> size_shift(changed.size)];
        e.ppn ^= uint64_t(1 + b.rng() % 0xfff) << 9;
        e.read = b.rng() % 8 != 0;
        e.write = e.read && b.rng() % 4 != 0;
        e.fault = b.rng() % 16 == 0;
        b.remap_page(pasid, target, 12 + size_shift(changed.size), changed);
      } else if (kind < 9) {
        b.remap_region(pasid, target, b.make_layout(int(b.rng() % 3), true));
      } else if (b.rng() % 4 == 0) {
        b.invalidate_global();
      }
    }
    if (pick == 701 && b.rng() % 8 == 0) b.flush_request = true;
    b.step();
    auto* d = b.dut();
    if (d->lookup_valid && !b.last_lookup_hit && !b.miss_pending) {
      b.issue_miss(d->lookup_stream, uint32_t(d->lookup_pasid), d->lookup_vpn, d->lookup_page_size);
    }
    if (d->read_lookup_valid && !b.last_read_lookup_hit && !b.read_pending) {
      b.issue_read(d->read_lookup_stream, uint32_t(d->read_lookup_pasid), d->read_lookup_vpn,
                   d->read_lookup_page_size);
    }
  }
  b.advance_random = false;
  finish(b);
  expect(b, b.read_lookup_hits > 0 && b.read_hits > 0 && b.read_not_presents > 0 && b.lookup_hits > 0 &&
                b.fill_hits > 0,
         "traffic too thin");
}

// walker lookups: a miss asks the agent with no_write set and is answered HIT at each page size, and
// the same page is then found in the SRAM; a fresh lookup skips the SRAM
void test_walker_hit_miss(Bench& b) {
  start(b, 61, false);
  int sizes[3] = {PAGE_4K, PAGE_64K, PAGE_2M};
  for (int i = 0; i < 3 && b.error.empty(); i++) {
    uint64_t vpn = region_vpn(i) + 0x47;
    b.set_layout(PASID_A, vpn, b.make_layout(sizes[i], false));
    int before = b.treq_count;
    b.issue_walk(PASID_A, vpn);
    int first = b.walk_id;
    b.drain(2000);
    expect(b, b.treq_count == before + 1, "walk miss not sent to the agent");
    expect(b, !b.treq_no_writes.empty() && b.treq_no_writes.back(), "walk miss sent without no_write");
    expect(b, b.walk_results[first] == HIT, "walk miss not answered HIT");
    uint64_t ppn = b.walk_ppns[first];
    b.issue_walk(PASID_A, vpn);
    int second = b.walk_id;
    b.drain(2000);
    expect(b, b.treq_count == before + 1, "walk lookup of a cached page went to the agent");
    expect(b, b.walk_results[second] == HIT && b.walk_ppns[second] == ppn, "walk SRAM hit differs from the fill");
    b.issue_walk(PASID_A, vpn, true);
    b.drain(2000);
    expect(b, b.treq_count == before + 2, "fresh walk lookup answered from the SRAM");
  }
  expect(b, b.walk_hits == 9, "walk answers missing");
  // an entry filled for the inbound router grants read too and serves the walker
  uint64_t page = region_vpn(3) + 0x12;
  b.set_layout(PASID_B, page, b.make_layout(PAGE_4K, false));
  b.issue_miss(2, PASID_B, page, PAGE_4K);
  b.drain(2000);
  int before = b.treq_count;
  b.issue_walk(PASID_B, page);
  b.drain(2000);
  expect(b, b.treq_count == before && b.walk_hits == 10, "inbound SRAM entry did not serve the walker");
  finish(b);
}

// walker lookups merge into one request, also into an inbound one, and a write miss never joins theirs
void test_walker_merge(Bench& b) {
  start(b, 62, true);
  uint64_t page = region_vpn(1) + 0x33;
  b.set_layout(PASID_A, page, b.make_layout(PAGE_4K, false));
  b.hold_agent = true;
  for (int i = 0; i < 10; i++) {
    b.issue_walk(PASID_A, page);
    wait_for(b, [&] { return !b.walk_pending; }, 100);
  }
  b.run(40);
  expect(b, b.treq_count == 1, "walk misses to one page not merged");
  expect(b, !b.treq_no_writes.empty() && b.treq_no_writes.back(), "merged walk misses sent without no_write");
  b.issue_pre(PASID_A, page, true, false);
  b.run(40);
  expect(b, b.treq_count == 2, "write miss joined a read-only request");
  b.hold_agent = false;
  b.drain(3000);
  expect(b, b.walk_hits == 10 && b.pre_hits == 1, "merged waiters not all answered");
  // a walk miss joins an inbound miss sent earlier
  uint64_t other = region_vpn(1) + 0x34;
  b.hold_agent = true;
  b.issue_miss(3, PASID_A, other, PAGE_4K);
  b.run(10);
  b.issue_walk(PASID_A, other);
  b.run(40);
  expect(b, b.treq_count == 3, "walk miss did not join an inbound miss");
  b.hold_agent = false;
  finish(b);
  expect(b, b.walk_hits == 11 && b.fill_hits == 1, "joined waiters not answered");
}

// no read permission is NOT_PRESENT, an error completion is FAULT, and a cached write-only entry is not used
void test_walker_results(Bench& b) {
  start(b, 63, true);
  uint64_t base = region_vpn(2);
  Layout layout = b.make_layout(PAGE_4K, false);
  layout.pages[1].read = false;
  layout.pages[1].write = false;
  layout.pages[2].fault = true;
  layout.pages[4].read = false;
  b.set_layout(PASID_A, base, layout);
  b.issue_walk(PASID_A, base + 1);
  int absent = b.walk_id;
  b.drain(2000);
  b.issue_walk(PASID_A, base + 2);
  int failed = b.walk_id;
  b.drain(2000);
  b.issue_walk(PASID_A, base + 3);
  int present = b.walk_id;
  b.drain(2000);
  expect(b, b.walk_results[absent] == NOT_PRESENT, "page without read permission not answered not present");
  expect(b, b.walk_results[failed] == FAULT, "error completion not answered as a fault");
  expect(b, b.walk_results[present] == HIT, "readable page not answered HIT");
  // neither answer was cached
  int before = b.treq_count;
  b.issue_walk(PASID_A, base + 1);
  b.drain(2000);
  b.issue_walk(PASID_A, base + 2);
  b.drain(2000);
  expect(b, b.treq_count == before + 2, "a not-present or failed page answered from the SRAM");
  // a write-only entry from the inbound router is cached but grants no read
  b.issue_miss(4, PASID_A, base + 4, PAGE_4K);
  b.drain(2000);
  before = b.treq_count;
  b.issue_walk(PASID_A, base + 4);
  int write_only = b.walk_id;
  b.drain(2000);
  expect(b, b.treq_count == before + 1, "SRAM entry without read permission answered the walker");
  expect(b, b.walk_results[write_only] == NOT_PRESENT, "write-only page not answered not present");
  finish(b);
}

// a walk HIT is counted in the epoch of its answer and holds it until released on either port
void test_walker_epochs(Bench& b) {
  start(b, 64, true);
  uint64_t page = region_vpn(0) + 0x52;
  b.set_layout(PASID_A, page, b.make_layout(PAGE_4K, false));
  b.issue_walk(PASID_A, page);
  b.drain(2000);
  b.settle_releases();
  // one HIT from the SRAM, one from the agent after a fresh lookup, both held
  b.hold_walk_releases = true;
  b.issue_walk(PASID_A, page);
  b.drain(2000);
  b.issue_walk(PASID_A, page, true);
  b.drain(2000);
  b.hold_walk_releases = false;
  expect(b, b.held_walk_releases.size() == 2, "walk HITs not counted");
  if (!b.error.empty()) return;
  int epoch = b.held_walk_releases[0].epoch;
  expect(b, b.held_walk_releases[1].epoch == epoch, "walk HITs counted in different epochs");
  Release held_mem = b.held_walk_releases[0];
  Release held_up = b.held_walk_releases[1];
  held_mem.port = 5;
  held_up.port = 6;
  b.held_walk_releases.clear();
  b.advance_random = true;
  for (int i = 0; i < 300 && b.error.empty(); i++) {
    if (!b.walk_pending) b.issue_walk(PASID_A, page);
    b.step();
  }
  b.drain(2000);
  b.settle_releases();
  b.advance_random = false;
  expect(b, b.epoch != epoch, "epoch did not advance past the held one");
  expect(b, !((b.dut()->epoch_idle >> epoch) & 1), "epoch idle while two walk reads are counted in it");
  held_mem.due = b.cycle;
  b.releases.push_back(held_mem);
  b.settle_releases();
  b.run(3);
  expect(b, !((b.dut()->epoch_idle >> epoch) & 1), "epoch idle with one walk read still counted");
  held_up.due = b.cycle;
  b.releases.push_back(held_up);
  finish(b);
  expect(b, b.dut()->epoch_idle == 0xf, "epochs not idle after every release");
}

// an invalidation applied 0 to 11 cycles after a walk lookup, from the SRAM and from the agent: every
// answer is one the page table allowed, and the lookup after the invalidation finds the new page
void test_walker_invalidate(Bench& b) {
  start(b, 65, true);
  for (int from_sram = 0; from_sram < 2 && b.error.empty(); from_sram++) {
    for (int offset = 0; offset < 12 && b.error.empty(); offset++) {
      uint64_t page = region_vpn(3) + 0x100 + 16 * from_sram + offset;
      b.set_layout(PASID_B, page, b.make_layout(PAGE_4K, false));
      if (from_sram) {
        b.issue_walk(PASID_B, page);
        b.drain(2000);
      } else {
        b.latency_min = b.latency_max = 6;
      }
      b.issue_walk(PASID_B, page);
      Layout changed = b.region(PASID_B, page).current;
      changed.pages[page & 0x1ff].ppn ^= 0xa000;
      uint64_t new_ppn = changed.pages[page & 0x1ff].ppn;
      for (int i = 0; i < offset; i++) b.step();
      int id = b.remap_page(PASID_B, page, 12, changed);
      wait_for(b, [&] { return b.invalidation_done(id); }, 300);
      b.drain(2000);
      b.issue_walk(PASID_B, page);
      int after = b.walk_id;
      b.drain(2000);
      expect(b, b.walk_results[after] == HIT && b.walk_ppns[after] == new_ppn,
             "walk lookup after the invalidation did not find the new page");
      b.latency_min = 5;
      b.latency_max = 60;
    }
  }
  finish(b);
}

// pre, record and walk lookups sent back to back: pre takes every other turn and record and walk share
// the rest
void test_walker_share(Bench& b) {
  start(b, 66, true);
  std::vector<uint64_t> pages;
  for (int i = 0; i < 8; i++) {
    uint64_t vpn = region_vpn(4) + 5 * i;
    if (i == 0) b.set_layout(PASID_A, vpn, b.make_layout(PAGE_4K, false));
    pages.push_back(vpn);
    b.issue_pre(PASID_A, vpn, true, false);
    b.drain(2000);
  }
  int requests = b.treq_count;
  int pres = b.pre_hits, records = b.record_hits, walks = b.walk_hits;
  for (int c = 0; c < 900 && b.error.empty(); c++) {
    if (!b.pre_pending) b.issue_pre(PASID_A, pages[c % 8], true, false);
    if (!b.record_pending) b.issue_record(PASID_A, pages[(c + 3) % 8]);
    if (!b.walk_pending) b.issue_walk(PASID_A, pages[(c + 5) % 8]);
    b.step();
  }
  finish(b);
  int pre = b.pre_hits - pres, record = b.record_hits - records, walk = b.walk_hits - walks;
  expect(b, b.treq_count == requests, "SRAM hits went to the agent");
  expect(b, pre >= 100 && record >= 50 && walk >= 50 && std::abs(record - walk) <= 2,
         "probe turns not shared (" + std::to_string(pre) + " pre, " + std::to_string(record) + " record, " +
             std::to_string(walk) + " walk answers in 900 cycles)");
}

void test_walker_random(Bench& b, uint64_t seed) {
  start(b, seed, true);
  random_traffic(b, 30000, -1, true);
}

// read-only build: the write-path port is ignored and its outputs stay constant while it is driven
void test_ro_read_port(Bench& b) {
  start(b, 58, true);
  expect(b, !b.write_path, "test of the read-only build run in the read-write build");
  b.poke_read_port = true;
  uint64_t page = region_vpn(0) + 0x61;
  b.issue_miss(1, PASID_A, page, b.hint_for(PASID_A, page));
  b.drain(2000);
  b.settle_releases();
  wait_for(b, [&] { return b.dut()->idle; }, 200);
  b.run(100);
  expect(b, b.dut()->idle && b.dut()->epoch_idle == 0xf, "write-path inputs changed the read-only build");
  b.poke_read_port = false;
  finish(b);
}
}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench bench(context.get());
  bench.eval_low();
  bool write_path = bench.dut()->write_path;
  const char* prefix = write_path ? "" : "ro_";

  struct Test {
    const char* name;
    std::function<void(Bench&)> body;
    int builds = BOTH;
  };
  std::vector<Test> tests = {
      {"inbound_basic", test_inbound_basic},
      {"probe_sizes", test_probe_sizes},
      {"miss_merge", test_miss_merge},
      {"invalidate_probe", test_invalidate_probe},
      {"invalidate_global", test_invalidate_global},
      {"flush", test_flush},
      {"flush_with_work", test_flush_with_work},
      {"refill_race", test_refill_race},
      {"nopin", test_nopin},
      {"replacement_keeps_hit", test_replacement_keeps_hit},
      {"pinned_rerequest", test_pinned_rerequest},
      {"epochs", test_epochs},
      {"case1_stale_region", test_stale_region},
      {"case2_covered_waiters", test_covered_waiters},
      {"case3_walk_invalidate", test_walk_invalidate},
      {"case5_permission_upgrade", test_permission_upgrade},
      {"fresh_lookup", test_fresh_lookup},
      {"fresh_merge", test_fresh_merge},
      {"rerequest_bursts", test_rerequest_bursts},
      {"global_rerequest", test_global_rerequest},
      {"pasid_rerequest", test_pasid_rerequest},
      {"inv_range_sizes", test_inv_range_sizes},
      {"smaller_page", test_smaller_page},
      {"smaller_page_utlb", test_smaller_page_utlb},
      {"smaller_page_sram", test_smaller_page_sram},
      {"larger_page", test_larger_page},
      {"rerequest_count", test_rerequest_count},
      {"rerequest_split", test_rerequest_split},
      {"install_race", test_install_race},
      {"sweep_pinned_fill", test_sweep_pinned_fill},
      {"utlb_disagreeing_entries", test_utlb_disagreeing_entries},
      {"utlb_probe_keeps_others", test_utlb_probe_keeps_others},
      {"sweep_miss", test_sweep_miss},
      {"sweep_resend", test_sweep_resend},
      {"sweep_done_entry", test_sweep_done_entry},
      {"miss_overhead", test_miss_overhead},
      {"handover_rate", test_handover_rate},
      {"reset_mid_traffic", test_reset_mid_traffic},
      {"random_seed_1", [](Bench& b) { test_random(b, 101); }},
      {"random_seed_2", [](Bench& b) { test_random(b, 202); }},
      {"random_seed_3", [](Bench& b) { test_random(b, 303); }},
      {"walker_hit_miss", test_walker_hit_miss},
      {"walker_merge", test_walker_merge},
      {"walker_results", test_walker_results},
      {"walker_epochs", test_walker_epochs},
      {"walker_invalidate", test_walker_invalidate},
      {"walker_share", test_walker_share},
      {"walker_random_1", [](Bench& b) { test_walker_random(b, 601); }},
      {"walker_random_2", [](Bench& b) { test_walker_random(b, 602); }},
      {"read_hit_miss", test_read_hit_miss, READ_WRITE},
      {"read_sizes", test_read_sizes, READ_WRITE},
      {"read_results", test_read_results, READ_WRITE},
      {"read_merge", test_read_merge, READ_WRITE},
      {"read_refill_race", test_read_refill_race, READ_WRITE},
      {"read_epochs", test_read_epochs, READ_WRITE},
      {"read_flush", test_read_flush, READ_WRITE},
      {"read_share", test_read_share, READ_WRITE},
      {"read_random_1", [](Bench& b) { test_read_random(b, 501); }, READ_WRITE},
      {"read_random_2", [](Bench& b) { test_read_random(b, 502); }, READ_WRITE},
      {"read_port_ignored", test_ro_read_port, READ_ONLY},
  };

  const char* only = getenv("ATC_TEST");
  int passed = 0;
  int failed = 0;
  for (auto& test : tests) {
    if (!(test.builds & (write_path ? READ_WRITE : READ_ONLY))) continue;
    std::string name = std::string(prefix) + test.name;
    if (only && std::string(only) != name) continue;
    bench.error.clear();
    test.body(bench);
    if (bench.error.empty()) {
      printf("PASS %s\n", name.c_str());
      passed++;
    } else {
      printf("FAIL %s %s\n", name.c_str(), bench.error.c_str());
      failed++;
    }
    fflush(stdout);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
