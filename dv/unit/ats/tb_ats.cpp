#include <algorithm>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_ats_top.h"
#include "verilated.h"

namespace {

constexpr int SLOTS = 32;
constexpr int SETS = 256;
constexpr int EPOCHS = 4;
constexpr int INV_PROBE = 0;
constexpr int INV_SWEEP = 1;
constexpr int INV_GLOBAL = 2;
constexpr int WAITERS = 2048;
// groups of the record source are kept under their waiter plus this offset
constexpr int RECORD_KEY = 4096;
constexpr int RECORD_WAITERS = 1024;
constexpr int LATENCY_LIMIT = 1000;
constexpr uint64_t VPN_MASK = (uint64_t(1) << 52) - 1;

// vpn bits a range of 2^log2 bytes ignores
uint64_t low_mask(int log2) {
  if (log2 <= 12) return 0;
  if (log2 >= 64) return VPN_MASK;
  return (uint64_t(1) << (log2 - 12)) - 1;
}

unsigned set_index(uint32_t pasid, uint64_t vpn, int size) {
  int shift = size == 2 ? 9 : (size == 1 ? 4 : 0);
  uint64_t page = vpn >> shift;
  unsigned index = (page & 0xff) ^ ((page >> 8) & 0xff) ^ ((page >> 16) & 0xff) ^ (pasid & 0xff) ^
                   ((pasid >> 8) & 0xff) ^ ((pasid >> 16) & 0xf) ^ unsigned(size);
  return index & 0xff;
}

struct Range {
  bool pasid_valid = false;
  uint32_t pasid = 0;
  uint64_t base = 0;
  int log2 = 12;
};

bool contains(const Range& outer, const Range& inner) {
  if (outer.pasid_valid && (!inner.pasid_valid || inner.pasid != outer.pasid)) return false;
  if (outer.log2 < inner.log2) return false;
  return ((outer.base ^ inner.base) & ~low_mask(outer.log2) & VPN_MASK) == 0;
}

Range merge(const Range& a, const Range& b) {
  Range m;
  m.pasid_valid = a.pasid_valid && b.pasid_valid && a.pasid == b.pasid;
  m.pasid = a.pasid;
  m.log2 = std::max(a.log2, b.log2);
  while (m.log2 < 64 && ((a.base ^ b.base) & ~low_mask(m.log2) & VPN_MASK) != 0) m.log2++;
  m.base = a.base & ~low_mask(m.log2);
  return m;
}

struct Slot {
  bool busy = false;
  bool sweep_class = false;
  uint64_t accepted = 0;
  uint64_t applied = 0;
  Range range;
  std::bitset<SETS> need;
};

struct Item {
  int kind;
  unsigned set;
  Range range;
  uint64_t accepted;
  uint64_t due;
};

struct Access {
  uint64_t start;
  uint64_t end;
  int epoch;
};

struct InvRequest {
  int itag;
  bool global;
  bool pasid_valid;
  uint32_t pasid;
  uint64_t vpn;
  int size_log2;
};

struct Group {
  bool record = false;
  uint64_t serial;
  uint32_t pasid;
  uint64_t vpn;
  bool write;
  bool sent = false;
  bool no_send = false;
  uint64_t sent_cycle = 0;
  uint32_t timeout = 0;
  int prg_index = -1;
  bool matched = false;
  bool success = false;
  bool timed_out = false;
};

struct AgentResponse {
  uint64_t due;
  int prg_index;
  uint32_t pasid;
  int code;
};

struct PageRequest {
  bool record = false;
  int waiter;
  uint32_t pasid;
  uint64_t vpn;
  bool write;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context) { top_ = std::make_unique<Vtb_ats_top>(context); }

  // invalidation traffic
  int inv_rate = 0;
  int weight_probe = 1;
  int weight_sweep = 1;
  int weight_global = 0;
  std::vector<int> sweep_sizes = {13, 16, 21, 30};
  int pasids = 3;
  bool allow_whole = false;
  int work_ready_percent = 70;
  int invcpl_ready_percent = 100;
  bool check_latency = false;
  uint64_t drain_allowance = 0;

  // accesses counted in the epochs
  int access_rate = 0;
  int access_min = 5;
  int access_max = 60;

  // page requests
  int prq_rate = 0;
  int record_prq_rate = 0;
  int record_rsp_ready_percent = 100;
  int credits = 16;
  uint32_t timeout = 0x100000;
  int prq_ready_percent = 100;
  int page_rsp_ready_percent = 100;
  int respond_min = 3;
  int respond_max = 40;
  int mix_fail = 0;
  int mix_invalid = 0;
  int mix_silent = 0;
  int mix_late = 0;
  int mix_duplicate = 0;
  int mix_wrong_generation = 0;
  int mix_wrong_pasid = 0;
  int mix_odd_code = 0;
  bool silent_needs_timeout = false;
  // groups sent with different timeouts can expire together
  int timeout_slack = 4;

  std::string error;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  uint64_t since_release = 0;
  bool in_reset = false;

  // invalidation model
  Slot slots[SLOTS];
  std::deque<Item> atc_items;
  uint64_t last_work_accept = 0;
  uint64_t last_due = 0;
  bool inv_pending = false;
  InvRequest inv_current;
  int sweep_outstanding = 0;
  Range sweep_bound;
  std::vector<Access> accesses;
  long epoch_count[EPOCHS] = {0, 0, 0, 0};
  int epoch = 0;
  uint64_t max_latency = 0;
  long completions = 0;
  long transfers = 0;
  long shared_transfers = 0;
  long advances = 0;
  uint64_t last_advance = 0;
  bool advanced_once = false;
  bool done_since_take = false;
  long accepted_invs = 0;
  bool work_done_now = false;

  // page-request model
  std::map<int, Group> groups;
  std::deque<int> send_order;
  std::map<int, int> active_index;
  std::vector<AgentResponse> agent;
  bool prq_pending = false;
  PageRequest prq_current;
  bool record_pending = false;
  PageRequest record_current;
  int next_record_waiter = 0;
  long record_answers = 0;
  long split_answers = 0;
  long contended_takes = 0;
  int passed_over[2] = {0, 0};
  int next_waiter = 0;
  uint64_t next_serial = 1;
  uint64_t last_release = 0;
  long expected_drops = 0;
  long drop_pulses = 0;
  long timeout_pulses = 0;
  long possible_timeouts = 0;
  long must_timeouts = 0;
  std::multimap<uint64_t, std::pair<int, uint64_t>> timeout_possible_at;
  std::multimap<uint64_t, std::pair<int, uint64_t>> timeout_must_at;
  std::set<uint64_t> timed_out_serials;
  std::map<int, int> slot_generation;
  long sweep_items = 0;
  std::set<unsigned> sweep_sets;
  size_t max_groups = 0;
  long answers = 0;
  long successes = 0;
  long prq_sent = 0;

  // settings as the engine sees them, one cycle after cfg
  int driven_credits = 16;
  uint32_t driven_timeout = 0x100000;
  int applied_credits = 16;
  uint32_t applied_timeout = 0x100000;
  uint64_t cfg_changed = 0;
  long boundary_sends = 0;
  long boundary_accepts = 0;
  std::map<int, uint64_t> slot_last_send;
  uint64_t credits_serial = 0;

  Vtb_ats_top* dut() { return top_.get(); }

  void fail(const std::string& message) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + message;
  }

  int pick(int n) { return n <= 1 ? 0 : int(rng() % unsigned(n)); }
  bool chance(int percent) { return int(rng() % 100) < percent; }

  // model state lost in a reset
  void clear_model() {
    for (auto& s : slots) s = Slot();
    atc_items.clear();
    last_due = 0;
    inv_pending = false;
    sweep_outstanding = 0;
    accesses.clear();
    for (auto& c : epoch_count) c = 0;
    epoch = 0;
    advanced_once = false;
    done_since_take = false;
    groups.clear();
    send_order.clear();
    active_index.clear();
    agent.clear();
    prq_pending = false;
    record_pending = false;
    passed_over[0] = passed_over[1] = 0;
    expected_drops = drop_pulses = 0;
    timeout_pulses = possible_timeouts = must_timeouts = 0;
    timeout_possible_at.clear();
    timeout_must_at.clear();
    timed_out_serials.clear();
    slot_generation.clear();
    slot_last_send.clear();
  }

  // invalidation requests
  bool make_inv(InvRequest& request) {
    std::vector<int> free;
    for (int i = 0; i < SLOTS; i++) {
      if (!slots[i].busy) free.push_back(i);
    }
    if (free.empty()) return false;
    request.itag = free[pick(int(free.size()))];
    int total = weight_probe + weight_sweep + weight_global;
    int draw = pick(total);
    request.global = false;
    request.pasid = 1 + pick(pasids);
    request.pasid_valid = true;
    if (draw < weight_probe) {
      request.size_log2 = 12;
      request.vpn = (rng() & 0xfffff) | ((rng() & 3) << 40);
    } else if (draw < weight_probe + weight_sweep) {
      request.size_log2 = sweep_sizes[pick(int(sweep_sizes.size()))];
      request.pasid_valid = chance(75);
      if (request.size_log2 == 12) request.pasid_valid = false;
      if (allow_whole && chance(10)) request.size_log2 = 63;
      request.vpn = ((rng() & 0xffffff) | ((rng() & 3) << 40)) & ~low_mask(request.size_log2);
    } else {
      request.global = true;
      request.pasid_valid = chance(50);
      request.size_log2 = 12;
      request.vpn = rng() & 0xfff;
    }
    return true;
  }

  void accept_inv(const InvRequest& request) {
    Slot& slot = slots[request.itag];
    if (slot.busy) fail("harness sent a busy itag");
    slot = Slot();
    slot.busy = true;
    slot.accepted = cycle;
    accepted_invs++;
    if (request.global) {
      slot.range = Range{false, 0, 0, 64};
      slot.need.set();
    } else if (request.pasid_valid && request.size_log2 == 12) {
      slot.range = Range{true, request.pasid, request.vpn, 12};
      for (int size = 0; size < 3; size++) slot.need.set(set_index(request.pasid, request.vpn, size));
    } else {
      int log2 = request.size_log2 >= 63 ? 64 : request.size_log2;
      slot.range = Range{request.pasid_valid, request.pasid, request.vpn & ~low_mask(log2), log2};
      slot.need.set();
      slot.sweep_class = true;
      sweep_bound = sweep_outstanding == 0 ? slot.range : merge(sweep_bound, slot.range);
      sweep_outstanding++;
    }
  }

  // work items as the ATC sees them
  void accept_item(const Item& item) {
    if (item.kind == INV_PROBE) {
      if (!item.range.pasid_valid || item.range.log2 != 12) fail("probe item is not a 4 KiB PASID probe");
    } else if (item.kind == INV_SWEEP) {
      sweep_items++;
      sweep_sets.insert(item.set);
      if (sweep_outstanding == 0) fail("sweep item with no range invalidation outstanding");
      else if (!contains(sweep_bound, item.range)) fail("sweep parameters wider than the merge of the joined ranges");
    } else if (item.kind != INV_GLOBAL) {
      fail("unknown work kind");
    }
    atc_items.push_back(item);
  }

  void apply_item(const Item& item) {
    for (auto& slot : slots) {
      if (!slot.busy || slot.need.none() || slot.accepted >= item.accepted) continue;
      if (item.kind == INV_GLOBAL) {
        slot.need.reset();
      } else if (slot.need.test(item.set) && contains(item.range, slot.range)) {
        slot.need.reset(item.set);
      }
      if (slot.need.none()) slot.applied = cycle;
    }
  }

  void complete(uint32_t mask) {
    transfers++;
    if (__builtin_popcount(mask) > 1) shared_transfers++;
    if (mask == 0) fail("empty completion transfer");
    for (int i = 0; i < SLOTS; i++) {
      if (!(mask & (1u << i))) continue;
      Slot& slot = slots[i];
      char text[160];
      if (!slot.busy) {
        snprintf(text, sizeof text, "itag %d completed but not outstanding", i);
        fail(text);
        continue;
      }
      if (slot.need.any()) {
        snprintf(text, sizeof text, "itag %d completed with %zu sets not cleared", i, slot.need.count());
        fail(text);
      }
      if (!advanced_once || last_advance <= slot.applied) {
        snprintf(text, sizeof text, "itag %d completed with no epoch advance after its work was done", i);
        fail(text);
      }
      for (auto& access : accesses) {
        if (access.start <= slot.applied) {
          snprintf(text, sizeof text, "itag %d completed while an access from cycle %llu is in flight", i,
                   (unsigned long long)access.start);
          fail(text);
          break;
        }
      }
      uint64_t latency = cycle - slot.accepted;
      max_latency = std::max(max_latency, latency);
      if (check_latency && latency > LATENCY_LIMIT + drain_allowance) {
        snprintf(text, sizeof text, "itag %d took %llu cycles", i, (unsigned long long)latency);
        fail(text);
      }
      slot.busy = false;
      completions++;
      if (slot.sweep_class) sweep_outstanding--;
    }
  }

  bool inv_outstanding() const {
    for (auto& slot : slots) {
      if (slot.busy) return true;
    }
    return inv_pending;
  }

  // page requests
  int limit() const { return applied_credits == 0 ? SLOTS : std::min(applied_credits, SLOTS); }

  static int key_of(const PageRequest& request) {
    return request.record ? RECORD_KEY + request.waiter : request.waiter;
  }

  void make_prq(PageRequest& request) {
    request.record = false;
    while (groups.count(next_waiter)) next_waiter = (next_waiter + 1) % WAITERS;
    request.waiter = next_waiter;
    next_waiter = (next_waiter + 1) % WAITERS;
    request.pasid = 1 + pick(pasids);
    request.vpn = rng() & VPN_MASK;
    request.write = chance(80);
  }

  // a record's page request: waiter {0, rid}, read and write
  void make_record_prq(PageRequest& request) {
    request.record = true;
    while (groups.count(RECORD_KEY + next_record_waiter)) {
      next_record_waiter = (next_record_waiter + 1) % RECORD_WAITERS;
    }
    request.waiter = next_record_waiter;
    next_record_waiter = (next_record_waiter + 1) % RECORD_WAITERS;
    request.pasid = 1 + pick(pasids);
    request.vpn = rng() & VPN_MASK;
    request.write = true;
  }

  void plan_responses(const Group& group) {
    uint32_t timeout = group.timeout;
    uint64_t s = cycle;
    uint64_t latest = timeout == 0 ? ~uint64_t(0) : (timeout > 48 ? s + timeout - 40 : s);
    auto early = [&](int extra) {
      uint64_t due = s + respond_min + pick(respond_max - respond_min + 1) + extra;
      return std::min(due, latest);
    };
    uint64_t after = timeout == 0 ? s + 2000 : s + timeout + 90;
    int total = 100;
    int draw = pick(total);
    int code = 0;
    int odd = chance(mix_odd_code) ? 2 + pick(13) : 0;
    if (draw < mix_fail) code = 15;
    else if (draw < mix_fail + mix_invalid) code = 1;
    else if (odd) code = odd;
    bool silent = chance(mix_silent);
    bool late = chance(mix_late);
    if (chance(mix_wrong_generation)) {
      int wrong = group.prg_index ^ ((1 + pick(15)) << 5);
      agent.push_back({early(0), wrong, group.pasid, 0});
    }
    if (chance(mix_wrong_pasid)) agent.push_back({early(0), group.prg_index, group.pasid ^ 0x80, 0});
    if (silent_needs_timeout && timeout == 0) silent = false;
    if (silent || (timeout != 0 && latest <= s + 1)) return;
    uint64_t due = late ? after + pick(20) : early(0);
    agent.push_back({due, group.prg_index, group.pasid, code});
    if (chance(mix_duplicate)) agent.push_back({due + 1 + pick(30), group.prg_index, group.pasid, pick(2) ? 0 : 15});
  }

  void agent_response(const AgentResponse& response) {
    auto found = active_index.find(response.prg_index);
    if (found != active_index.end()) {
      Group& group = groups[found->second];
      bool eligible = group.sent && !group.matched && !group.timed_out;
      if (eligible && group.timeout != 0 && cycle + 4 >= group.sent_cycle + group.timeout) {
        fail("harness response inside the timeout window");
      }
      if (eligible && group.pasid == response.pasid) {
        group.matched = true;
        group.success = response.code == 0;
        return;
      }
    }
    expected_drops++;
  }

  void answer(bool record, int waiter, bool success) {
    auto found = groups.find(record ? RECORD_KEY + waiter : waiter);
    char text[160];
    if (found == groups.end()) {
      snprintf(text, sizeof text, "%s for waiter %d that has no request from that source",
               record ? "record_page_rsp" : "page_rsp", waiter);
      fail(text);
      return;
    }
    Group& group = found->second;
    answers++;
    if (record) record_answers++;
    else split_answers++;
    if (success) successes++;
    if (group.no_send) {
      if (success) fail("success with PRG_CREDITS 0");
    } else if (!group.sent) {
      fail("page_rsp before the page request was sent");
    } else if (group.matched) {
      if (success != group.success) {
        snprintf(text, sizeof text, "waiter %d success %d, response gave %d", waiter, success, group.success);
        fail(text);
      }
    } else if (group.timeout != 0 && cycle >= group.sent_cycle + group.timeout) {
      if (success) fail("success for a group that timed out");
      group.timed_out = true;
      timed_out_serials.insert(group.serial);
    } else {
      snprintf(text, sizeof text, "page_rsp for waiter %d before any response or timeout", waiter);
      fail(text);
    }
    if (group.prg_index >= 0) active_index.erase(group.prg_index);
    groups.erase(found);
    last_release = cycle;
  }

  void timers() {
    while (!timeout_possible_at.empty() && timeout_possible_at.begin()->first <= cycle) {
      auto [waiter, serial] = timeout_possible_at.begin()->second;
      timeout_possible_at.erase(timeout_possible_at.begin());
      auto found = groups.find(waiter);
      if (found != groups.end() && found->second.serial == serial && !found->second.matched) possible_timeouts++;
    }
    while (!timeout_must_at.empty() && timeout_must_at.begin()->first <= cycle) {
      auto [waiter, serial] = timeout_must_at.begin()->second;
      timeout_must_at.erase(timeout_must_at.begin());
      auto found = groups.find(waiter);
      if (found != groups.end() && found->second.serial == serial) {
        if (!found->second.matched) {
          found->second.timed_out = true;
          must_timeouts++;
        }
      } else if (timed_out_serials.erase(serial)) {
        must_timeouts++;
      }
    }
  }

  // one clock cycle
  bool releasing = false;

  void step(bool reset = false) {
    auto* d = dut();
    d->rst_n = reset && !releasing ? 0 : 1;
    // groups answered without a send also advance a slot's generation
    if (applied_credits != driven_credits) {
      credits_serial = next_serial;
      slot_generation.clear();
    }
    applied_credits = driven_credits;
    applied_timeout = driven_timeout;
    if (credits != driven_credits || timeout != driven_timeout) cfg_changed = cycle;
    driven_credits = credits;
    driven_timeout = timeout;
    d->prg_credits = unsigned(credits);
    d->prg_timeout = timeout;

    // atc side
    bool work_ready = !reset && cycle != last_work_accept + 1 && chance(work_ready_percent);
    bool done = !reset && !atc_items.empty() && atc_items.front().due == cycle;
    d->work_ready = work_ready;
    d->work_done = done;
    d->epoch = unsigned(epoch);
    unsigned idle = 0;
    for (int e = 0; e < EPOCHS; e++) {
      if (epoch_count[e] == 0) idle |= 1u << e;
    }
    d->epoch_idle = idle;

    // agent side
    if (!reset && !inv_pending && inv_rate && chance(inv_rate)) inv_pending = make_inv(inv_current);
    d->ats_inv_valid = inv_pending;
    d->ats_inv_itag = unsigned(inv_current.itag);
    d->ats_inv_pasid_valid = inv_current.pasid_valid;
    d->ats_inv_pasid = inv_current.pasid;
    d->ats_inv_global = inv_current.global;
    d->ats_inv_vpn = inv_current.vpn;
    d->ats_inv_size_log2 = unsigned(inv_current.size_log2);
    d->ats_invcpl_ready = chance(invcpl_ready_percent);
    d->ats_prq_ready = chance(prq_ready_percent);
    std::sort(agent.begin(), agent.end(), [](const AgentResponse& a, const AgentResponse& b) { return a.due < b.due; });
    bool respond = !reset && !agent.empty() && agent.front().due <= cycle;
    d->ats_prgrsp_valid = respond;
    if (respond) {
      d->ats_prgrsp_prg_index = unsigned(agent.front().prg_index);
      d->ats_prgrsp_pasid = agent.front().pasid;
      d->ats_prgrsp_code = unsigned(agent.front().code);
    }

    // splitter side
    if (!reset && !prq_pending && prq_rate && chance(prq_rate)) {
      make_prq(prq_current);
      prq_pending = true;
    }
    d->page_req_valid = prq_pending;
    d->page_req_waiter = unsigned(prq_current.waiter);
    d->page_req_pasid = prq_current.pasid;
    d->page_req_vpn = prq_current.vpn;
    d->page_req_write = prq_current.write;
    d->page_rsp_ready = chance(page_rsp_ready_percent);

    // completion engine side
    if (!reset && !record_pending && record_prq_rate && chance(record_prq_rate)) {
      make_record_prq(record_current);
      record_pending = true;
    }
    d->record_page_req_valid = record_pending;
    d->record_page_req_waiter = unsigned(record_current.waiter);
    d->record_page_req_pasid = record_current.pasid;
    d->record_page_req_vpn = record_current.vpn;
    d->record_page_req_write = record_current.write;
    d->record_page_rsp_ready = chance(record_rsp_ready_percent);

    d->clk = 0;
    d->eval();

    // sample this cycle's handshakes
    bool inv_take = d->ats_inv_valid && d->ats_inv_ready;
    bool work_take = d->work_valid && d->work_ready;
    bool cpl_take = d->ats_invcpl_valid && d->ats_invcpl_ready;
    uint32_t cpl_mask = d->ats_invcpl_itags;
    bool advance = d->advance;
    bool prq_take = d->page_req_valid && d->page_req_ready;
    bool record_take = d->record_page_req_valid && d->record_page_req_ready;
    bool record_answer_take = d->record_page_rsp_valid && d->record_page_rsp_ready;
    int record_answer_waiter = int(d->record_page_rsp_waiter);
    bool record_answer_success = d->record_page_rsp_success;
    bool both_offered = d->page_req_valid && d->record_page_req_valid;
    bool sent = d->ats_prq_valid && d->ats_prq_ready;
    bool rsp_take = d->ats_prgrsp_valid && d->ats_prgrsp_ready;
    bool answer_take = d->page_rsp_valid && d->page_rsp_ready;
    int answer_waiter = int(d->page_rsp_waiter);
    bool answer_success = d->page_rsp_success;
    int sent_index = int(d->ats_prq_prg_index);
    uint32_t sent_pasid = d->ats_prq_pasid;
    uint64_t sent_vpn = uint64_t(d->ats_prq_vpn) & VPN_MASK;
    bool sent_write = d->ats_prq_write;
    bool sent_read = d->ats_prq_read;
    bool sent_last = d->ats_prq_last;
    bool drop_pulse = d->stat_prg_drop;
    bool timeout_pulse = d->stat_prg_timeout;
    Item item{int(d->work_kind), unsigned(d->work_set),
              Range{bool(d->work_pasid_valid), uint32_t(d->work_pasid), uint64_t(d->work_vpn) & VPN_MASK,
                    d->work_size_log2 == 0 ? 64 : int(d->work_size_log2)},
              cycle, 0};

    if (reset) {
      since_release = 0;
    } else {
      if (advance && !done_since_take) fail("advance with no work done since the last advance");
      since_release++;
      if (since_release >= 2 && (!d->ats_inv_ready || !d->ats_prgrsp_ready)) {
        fail("ats_inv_ready or ats_prgrsp_ready low after reset");
      }
      if ((d->page_req_valid || d->record_page_req_valid) && !prq_take && !record_take &&
          int(groups.size()) < limit() && cycle > last_release + 3 && cycle > cfg_changed + 3 && since_release > 3) {
        fail("page_req refused with a credit and a slot free");
      }
      if (prq_take && record_take) fail("page requests of both sources accepted in one cycle");
      // a waiting source is passed over at most once
      if (prq_take && d->record_page_req_valid && ++passed_over[1] > 1) fail("record page request passed over twice");
      if (record_take && d->page_req_valid && ++passed_over[0] > 1) fail("splitter page request passed over twice");
      if (prq_take) passed_over[0] = 0;
      if (record_take) passed_over[1] = 0;
      if (both_offered && (prq_take || record_take)) contended_takes++;
    }

    d->clk = 1;
    d->eval();
    if (context_->gotError()) {
      fail("assertion failed in the checker");
      context_->gotError(false);
    }

    if (!reset) {
      if (done) {
        apply_item(atc_items.front());
        atc_items.pop_front();
      }
      if (cpl_take) complete(cpl_mask);
      if (inv_take) {
        accept_inv(inv_current);
        inv_pending = false;
      }
      if (work_take) {
        last_work_accept = cycle;
        uint64_t due = std::max(cycle + 1 + pick(2), last_due + 1);
        last_due = due;
        item.due = due;
        accept_item(item);
      }
      bool taken = advance && epoch_count[(epoch + 1) % EPOCHS] == 0;
      if (taken) done_since_take = done;
      else if (done) done_since_take = true;
      if (taken) {
        epoch = (epoch + 1) % EPOCHS;
        advances++;
        last_advance = cycle;
        advanced_once = true;
      }

      // accesses end, then start in the epoch of this cycle
      for (size_t i = 0; i < accesses.size();) {
        if (accesses[i].end <= cycle) {
          epoch_count[accesses[i].epoch]--;
          accesses[i] = accesses.back();
          accesses.pop_back();
        } else {
          i++;
        }
      }
      if (access_rate && chance(access_rate)) {
        int drove = int(d->epoch);
        uint64_t end = cycle + access_min + pick(access_max - access_min + 1);
        accesses.push_back({cycle, end, drove});
        epoch_count[drove]++;
      }

      // page requests
      if (rsp_take) {
        agent_response(agent.front());
        agent.erase(agent.begin());
      }
      if (answer_take) answer(false, answer_waiter, answer_success);
      if (record_answer_take) answer(true, record_answer_waiter, record_answer_success);
      if (sent) {
        if (send_order.empty()) {
          fail("page request sent with none waiting");
        } else {
          int waiter = send_order.front();
          Group& group = groups[waiter];
          int index = sent_index;
          if (sent_pasid != group.pasid || sent_vpn != group.vpn || sent_write != group.write || !sent_read ||
              !sent_last) {
            char text[200];
            snprintf(text, sizeof text, "page request fields or order differ from page_req: waiter %d pasid %u/%u vpn %llx/%llx write %d/%d read %d last %d",
                     waiter, sent_pasid, group.pasid, (unsigned long long)sent_vpn, (unsigned long long)group.vpn,
                     int(sent_write), int(group.write), int(sent_read), int(sent_last));
            fail(text);
          }
          if (active_index.count(index)) fail("prg_index reused while its group is outstanding");
          auto last = slot_generation.find(index & 31);
          if (last != slot_generation.end() && last->second == (index >> 5)) {
            fail("group slot used again with the same generation");
          }
          slot_generation[index & 31] = index >> 5;
          // both uses accepted under the current credit limit
          auto previous = slot_last_send.find(index & 31);
          if (previous != slot_last_send.end() && previous->second >= credits_serial &&
              group.serial - previous->second - 1 < uint64_t(SLOTS - limit())) {
            fail("group slot " + std::to_string(index & 31) + " used again after only " +
                 std::to_string(group.serial - previous->second - 1) + " other groups");
          }
          slot_last_send[index & 31] = group.serial;
          if (cycle == cfg_changed || cycle == cfg_changed + 1) boundary_sends++;
          send_order.pop_front();
          group.sent = true;
          group.sent_cycle = cycle;
          group.timeout = applied_timeout;
          group.prg_index = index;
          active_index[index] = waiter;
          prq_sent++;
          plan_responses(group);
          if (group.timeout != 0) {
            timeout_possible_at.insert({cycle + group.timeout, {waiter, group.serial}});
            timeout_must_at.insert({cycle + group.timeout + timeout_slack, {waiter, group.serial}});
          }
        }
      }
      if (prq_take || record_take) {
        const PageRequest& taken = record_take ? record_current : prq_current;
        if (int(groups.size()) >= limit()) fail("page_req accepted beyond the credit limit");
        Group group;
        group.record = taken.record;
        group.serial = next_serial++;
        group.pasid = taken.pasid;
        group.vpn = taken.vpn & VPN_MASK;
        group.write = taken.write;
        group.no_send = applied_credits == 0;
        if (cycle == cfg_changed || cycle == cfg_changed + 1) boundary_accepts++;
        groups[key_of(taken)] = group;
        if (!group.no_send) send_order.push_back(key_of(taken));
        max_groups = std::max(max_groups, groups.size());
        if (record_take) record_pending = false;
        else prq_pending = false;
      }
      if (drop_pulse) drop_pulses++;
      if (timeout_pulse) timeout_pulses++;
      timers();
      if (drop_pulses > expected_drops) fail("prg_drop pulse for a response that matched a group");
      if (timeout_pulses > possible_timeouts) fail("prg_timeout pulse before PRG_TIMEOUT cycles");
      if (timeout_pulses < must_timeouts) fail("group not timed out within PRG_TIMEOUT + " + std::to_string(timeout_slack) + " cycles");
    }
    cycle++;
  }

  // the unit registers rst_n, so its reset ends two edges after rst_n rises
  void reset(int cycles) {
    clear_model();
    for (int i = 0; i < cycles; i++) step(true);
    releasing = true;
    step(true);
    step(true);
    releasing = false;
  }

  bool quiet() const {
    return !inv_outstanding() && atc_items.empty() && groups.empty() && agent.empty() && !prq_pending &&
           !record_pending && !timeout_owed();
  }

  // a group that timed out or may still time out has its deadline ahead
  bool timeout_owed() const {
    for (auto& [due, entry] : timeout_must_at) {
      auto found = groups.find(entry.first);
      if (found != groups.end() && found->second.serial == entry.second && !found->second.matched) return true;
      if (timed_out_serials.count(entry.second)) return true;
    }
    return false;
  }

  // stop new traffic and wait for everything outstanding
  void drain(int limit_cycles = 20000) {
    inv_rate = 0;
    prq_rate = 0;
    record_prq_rate = 0;
    access_rate = 0;
    int waited = 0;
    while (!quiet() && waited < limit_cycles && error.empty()) {
      step();
      waited++;
    }
    for (int i = 0; i < 10; i++) step();
    if (!quiet()) {
      int busy = 0;
      for (auto& slot : slots) busy += slot.busy;
      char text[160];
      snprintf(text, sizeof text, "watchdog: %d itags and %zu page-request groups still outstanding", busy,
               groups.size());
      fail(text);
    }
    if (drop_pulses != expected_drops) {
      fail("prg_drop pulses " + std::to_string(drop_pulses) + ", expected " + std::to_string(expected_drops));
    }
    if (timeout_pulses != must_timeouts) {
      fail("prg_timeout pulses " + std::to_string(timeout_pulses) + ", expected " + std::to_string(must_timeouts));
    }
  }

  void run(int cycles) {
    for (int i = 0; i < cycles && error.empty(); i++) step();
  }

  // a request held from the first cycle after reset
  void hold_inv(const InvRequest& request) {
    inv_current = request;
    inv_pending = true;
  }

  void start_access(uint64_t duration) {
    accesses.push_back({cycle, cycle + duration, epoch});
    epoch_count[epoch]++;
  }

  void hold_prq() {
    make_prq(prq_current);
    prq_pending = true;
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_ats_top> top_;
};

using BenchPtr = std::unique_ptr<Bench>;

void expect(Bench& b, bool condition, const std::string& message) {
  if (!condition) b.fail(message);
}

void test_inv_probe(Bench& b) {
  b.inv_rate = 20;
  b.weight_sweep = 0;
  b.access_rate = 30;
  // the old epochs drain within two access lifetimes
  b.check_latency = true;
  b.drain_allowance = 2 * 60;
  b.reset(4);
  b.run(6000);
  b.drain();
  expect(b, b.completions > 150, "too few probe invalidations completed");
}

void test_inv_global(Bench& b) {
  b.inv_rate = 10;
  b.weight_probe = 2;
  b.weight_sweep = 0;
  b.weight_global = 2;
  b.access_rate = 25;
  // the old epochs drain within two access lifetimes
  b.check_latency = true;
  b.drain_allowance = 2 * 60;
  b.reset(4);
  b.run(6000);
  b.drain();
  expect(b, b.completions > 100, "too few invalidations completed");
}

void test_inv_sweep(Bench& b) {
  // a lone range request takes exactly one lap
  b.work_ready_percent = 100;
  b.reset(4);
  b.hold_inv(InvRequest{4, false, true, 9, uint64_t(0x40000), 21});
  b.drain(3000);
  expect(b, b.sweep_items == SETS && b.sweep_sets.size() == SETS,
         "lone sweep took " + std::to_string(b.sweep_items) + " items over " + std::to_string(b.sweep_sets.size()) +
             " sets");

  b.work_ready_percent = 70;
  b.inv_rate = 4;
  b.weight_probe = 0;
  b.sweep_sizes = {12, 13, 14, 16, 21, 22, 30, 40, 52};
  b.access_rate = 20;
  // the old epochs drain within two access lifetimes
  b.check_latency = true;
  b.drain_allowance = 2 * 60;
  b.reset(4);
  b.run(12000);
  b.drain();
  expect(b, b.completions > 30, "too few sweeps completed");
}

void test_inv_latency(Bench& b) {
  b.check_latency = true;
  b.work_ready_percent = 100;
  b.reset(4);
  // 31 probes and one sweep, then sweeps and probes, then 32 sweeps, each in 32 consecutive cycles
  for (int round = 0; round < 3; round++) {
    for (int i = 0; i < SLOTS; i++) {
      InvRequest request;
      request.itag = i;
      request.global = false;
      request.pasid_valid = true;
      request.pasid = 1 + (i % 3);
      request.vpn = uint64_t(0x4000 + 0x321 * i);
      request.size_log2 = 12;
      bool sweep = (round == 0 && i == SLOTS - 1) || (round == 1 && i % 2) || round == 2;
      if (sweep) {
        request.size_log2 = 13 + (i % 20);
        request.pasid_valid = i % 5 != 0;
        request.vpn = (uint64_t(0x12345) << (i % 7)) & ~low_mask(request.size_log2);
      }
      b.hold_inv(request);
      b.step();
      while (b.inv_pending) b.step();
    }
    b.drain(3000);
  }
  expect(b, b.completions == 3 * SLOTS, "not every invalidation completed");
  printf("  inv_latency: worst %llu cycles\n", (unsigned long long)b.max_latency);
}

void test_inv_epochs(Bench& b) {
  b.inv_rate = 6;
  b.weight_global = 1;
  b.access_rate = 40;
  b.access_min = 100;
  b.access_max = 700;
  // the old epochs drain within two access lifetimes
  b.check_latency = true;
  b.drain_allowance = 2 * 700;
  b.reset(4);
  b.run(15000);
  b.drain();
  expect(b, b.advances > 20, "too few epoch advances");
  expect(b, b.completions > 40, "too few invalidations completed");
}

void test_inv_backpressure(Bench& b) {
  b.inv_rate = 30;
  b.weight_global = 1;
  b.invcpl_ready_percent = 8;
  b.work_ready_percent = 40;
  b.access_rate = 10;
  b.reset(4);
  b.run(8000);
  b.drain();
  expect(b, b.shared_transfers > 10, "completions never shared a transfer");
}

void test_inv_random(Bench& b) {
  b.inv_rate = 15;
  b.weight_probe = 4;
  b.weight_sweep = 2;
  b.weight_global = 1;
  b.sweep_sizes = {12, 13, 16, 17, 21, 25, 33, 47, 62};
  b.invcpl_ready_percent = 60;
  b.work_ready_percent = 60;
  b.access_rate = 30;
  b.access_max = 200;
  b.reset(4);
  b.run(60000);
  b.drain();
}

void test_prq_credits(Bench& b) {
  for (int credits : {0, 1, 16, 40}) {
    b.credits = credits;
    b.prq_rate = 60;
    b.respond_min = 20;
    b.respond_max = 120;
    b.page_rsp_ready_percent = 70;
    b.prq_ready_percent = 70;
    b.max_groups = 0;
    b.prq_sent = 0;
    b.answers = 0;
    b.reset(4);
    b.run(5000);
    b.drain();
    int limit = credits == 0 ? 0 : std::min(credits, SLOTS);
    if (credits == 0) {
      expect(b, b.prq_sent == 0, "page request sent with PRG_CREDITS 0");
      expect(b, b.answers > 100, "too few answers with PRG_CREDITS 0");
    } else {
      expect(b, int(b.max_groups) == limit,
             "PRG_CREDITS " + std::to_string(credits) + ": most groups outstanding " + std::to_string(b.max_groups));
      expect(b, b.answers > 30, "too few page requests answered");
    }
  }
}

void test_prq_responses(Bench& b) {
  b.prq_rate = 40;
  b.credits = 32;
  b.timeout = 600;
  b.respond_min = 2;
  b.respond_max = 300;
  b.mix_fail = 15;
  b.mix_invalid = 15;
  b.mix_odd_code = 10;
  b.mix_silent = 8;
  b.mix_late = 8;
  b.mix_duplicate = 15;
  b.mix_wrong_generation = 15;
  b.mix_wrong_pasid = 10;
  b.page_rsp_ready_percent = 60;
  b.prq_ready_percent = 60;
  b.reset(4);
  b.run(60000);
  b.drain();
  expect(b, b.expected_drops > 50, "too few responses dropped");
  expect(b, b.must_timeouts > 20, "too few timeouts");
  expect(b, b.successes > 50, "too few successes");
}

void test_prq_timeout(Bench& b) {
  for (uint32_t timeout : {1u, 63u, 64u, 65u, 130u, 1000u}) {
    b.timeout = timeout;
    b.credits = 16;
    b.prq_rate = 30;
    b.mix_silent = 100;
    b.prq_ready_percent = 50;
    b.reset(4);
    b.run(3000);
    b.drain();
    expect(b, b.must_timeouts > 10, "too few timeouts for PRG_TIMEOUT " + std::to_string(timeout));
  }

  // no limit: silent groups stay outstanding
  b.timeout = 0;
  b.credits = 8;
  b.prq_rate = 100;
  b.answers = 0;
  b.reset(4);
  b.run(200);
  b.prq_rate = 0;
  b.run(20000);
  expect(b, b.groups.size() == 8, "groups answered with PRG_TIMEOUT 0");
  expect(b, b.timeout_pulses == 0, "prg_timeout with PRG_TIMEOUT 0");

  // the waiting groups are still answered when their responses come
  for (auto& [index, waiter] : b.active_index) {
    b.agent.push_back({b.cycle + 1 + uint64_t(b.pick(50)), index, b.groups[waiter].pasid, 0});
  }
  b.mix_silent = 0;
  b.drain(2000);
  expect(b, b.answers >= 8, "waiting groups not answered after their responses");
}

void test_reset_mid_traffic(Bench& b) {
  b.inv_rate = 20;
  b.weight_global = 1;
  b.access_rate = 20;
  b.prq_rate = 30;
  b.timeout = 500;
  b.mix_silent = 10;
  b.mix_duplicate = 10;
  b.invcpl_ready_percent = 50;
  b.page_rsp_ready_percent = 50;
  b.reset(4);
  for (int round = 0; round < 8 && b.error.empty(); round++) {
    b.run(500 + b.pick(2000));
    b.reset(2 + b.pick(4));
    InvRequest request;
    b.make_inv(request);
    b.hold_inv(request);
    b.hold_prq();
    b.step();
    b.step();
    expect(b, !b.inv_pending, "invalidation not taken by the second cycle after reset");
    expect(b, !b.prq_pending, "page request not taken by the second cycle after reset");
  }
  b.drain();
  expect(b, b.completions > 50, "too few invalidations completed");
}

// the batch of the last request waits for an advance into an epoch held busy
void test_inv_advance_held(Bench& b) {
  b.work_ready_percent = 100;
  b.reset(4);
  b.start_access(4000);
  for (int k = 0; k < 3; k++) {
    int before = b.epoch;
    b.hold_inv(InvRequest{k, false, true, 5, uint64_t(0x100 + k), 12});
    for (int i = 0; i < 500 && b.epoch == before; i++) b.step();
  }
  expect(b, b.epoch == 3, "epoch did not reach 3 with epoch 0 held busy");
  b.hold_inv(InvRequest{7, false, true, 5, 0x200, 12});
  b.run(2000);
  expect(b, b.slots[7].busy, "invalidation completed while the advance it needs is held off");
  b.drain(6000);
  expect(b, b.epoch == 0, "epoch did not advance into epoch 0 after it drained");
}

// the first range of a sweep completes one lap after its join, whatever joins later
void test_inv_sweep_joined(Bench& b) {
  b.check_latency = true;
  b.work_ready_percent = 100;
  for (int pattern = 0; pattern < 2 && b.error.empty(); pattern++) {
    b.reset(4);
    b.run(20);
    if (pattern == 0) {
      b.hold_inv(InvRequest{0, false, true, 17, uint64_t(0x7f0000006), 13});
      b.run(356);
      b.hold_inv(InvRequest{1, false, true, 17, uint64_t(0x7f0000010), 14});
      b.run(43);
      b.hold_inv(InvRequest{2, false, true, 18, uint64_t(0x7f0000020), 14});
      b.run(60);
      b.hold_inv(InvRequest{3, false, true, 17, uint64_t(0x7f0000031), 12});
      b.run(30);
      b.hold_inv(InvRequest{4, false, true, 19, uint64_t(0x7f0000042), 12});
    } else {
      b.hold_inv(InvRequest{0, false, false, 0, uint64_t(0x7f0000006), 13});
      b.run(517);
      b.hold_inv(InvRequest{1, false, true, 17, 0, 63});
    }
    b.run(2);
    uint64_t first = b.slots[0].accepted;
    while (b.slots[0].busy && b.error.empty() && b.cycle < first + 2 * LATENCY_LIMIT) b.step();
    // one lap of two-cycle grants, then the advance and a cycle of completion
    expect(b, !b.slots[0].busy && b.cycle <= first + 2 * SETS + 40,
           "first sweep of pattern " + std::to_string(pattern) + " still open " + std::to_string(b.cycle - first) +
               " cycles after its acceptance");
    b.drain(3000);
  }
}

// probes accepted behind a running sweep complete without waiting for its lap
void test_inv_probe_behind_sweep(Bench& b) {
  b.check_latency = true;
  b.work_ready_percent = 100;
  b.reset(4);
  b.run(20);
  b.hold_inv(InvRequest{0, false, true, 17, uint64_t(0x7f0000000), 21});
  b.run(40);
  for (int k = 1; k < 8 && b.error.empty(); k++) {
    b.hold_inv(InvRequest{k, false, true, uint32_t(16 + k), uint64_t(0x7f0000100 + 0x11 * k), 12});
    b.run(2);
    uint64_t accepted = b.slots[k].accepted;
    while (b.slots[k].busy && b.error.empty() && b.cycle < accepted + LATENCY_LIMIT) b.step();
    // three probes interleaved with sweep items, the advance and the completion
    expect(b, !b.slots[k].busy && b.cycle <= accepted + 40,
           "probe itag " + std::to_string(k) + " still open " + std::to_string(b.cycle - accepted) +
               " cycles after its acceptance behind a sweep");
    b.run(40);
  }
  b.drain(3000);
}

// a whole-PASID invalidation must reach the ATC covering the whole address space
void test_whole_space(Bench& b) {
  b.work_ready_percent = 100;
  b.reset(4);
  InvRequest request{3, false, true, 7, 0, 63};
  b.hold_inv(request);
  b.run(10);
  b.drain(3000);
}

void test_prq_round_robin(Bench& b) {
  b.pasids = 1;
  b.timeout = 50;
  b.respond_min = 2;
  b.respond_max = 12;
  b.prq_ready_percent = 70;
  b.page_rsp_ready_percent = 70;
  for (int credits : {1, 8, 16, 31}) {
    b.credits = credits;
    b.prq_rate = 80;
    b.mix_silent = 20;
    b.prq_sent = 0;
    b.reset(4);
    b.run(8000);
    b.drain();
    expect(b, b.prq_sent > 300, "too few page requests with PRG_CREDITS " + std::to_string(credits));
  }

  // a late response after the slot's previous user plus fifteen more groups
  b.credits = 1;
  b.prq_ready_percent = 100;
  b.reset(4);
  b.mix_silent = 100;
  b.hold_prq();
  int waited = 0;
  while ((b.groups.empty() || !b.groups.begin()->second.sent) && waited++ < 100) b.run(1);
  expect(b, !b.groups.empty() && b.groups.begin()->second.sent, "first page request not sent");
  if (!b.error.empty()) return;
  int late_index = b.groups.begin()->second.prg_index;
  uint32_t late_pasid = b.groups.begin()->second.pasid;
  b.drain();
  b.mix_silent = 0;
  for (int i = 0; i < 15; i++) {
    b.hold_prq();
    b.drain();
  }
  b.mix_silent = 100;
  b.hold_prq();
  waited = 0;
  while ((b.groups.empty() || !b.groups.begin()->second.sent) && waited++ < 100) b.run(1);
  expect(b, !b.groups.empty() && b.groups.begin()->second.sent, "sixteenth page request not sent");
  expect(b, b.active_index.count(late_index) == 0, "the slot and generation of a timed-out group came back after 16 groups");
  long drops = b.expected_drops;
  b.agent.push_back({b.cycle + 1, late_index, late_pasid, 0});
  b.run(10);
  expect(b, b.expected_drops == drops + 1, "late response not taken as a drop");
  b.drain();
}

void test_prq_settings(Bench& b) {
  const int credit_values[] = {0, 1, 3, 16, 32, 40};
  const uint32_t timeout_values[] = {0, 1, 40, 300, 1500};
  b.prq_rate = 70;
  b.prq_ready_percent = 50;
  b.page_rsp_ready_percent = 70;
  b.respond_min = 2;
  b.respond_max = 400;
  b.mix_silent = 30;
  b.mix_late = 10;
  b.mix_fail = 10;
  b.silent_needs_timeout = true;
  b.timeout_slack = 36;
  b.credits = 16;
  b.timeout = 300;
  b.reset(4);
  for (int round = 0; round < 600 && b.error.empty(); round++) {
    if (b.chance(50)) b.credits = credit_values[b.pick(6)];
    else b.timeout = timeout_values[b.pick(5)];
    b.run(10 + b.pick(80));
  }
  b.drain(40000);
  expect(b, b.boundary_sends > 50, "too few page requests sent next to a settings change");
  expect(b, b.boundary_accepts > 50, "too few page requests accepted next to a settings change");
}

// page requests of completion records beside the splitter's: shared credits and slots, turns
// taken when both wait, every answer on the channel of its source
void test_prq_record_source(Bench& b) {
  b.timeout = 400;
  b.respond_min = 2;
  b.mix_fail = 10;
  b.mix_invalid = 5;
  b.mix_silent = 10;
  b.mix_late = 5;
  b.mix_duplicate = 10;
  b.prq_ready_percent = 60;
  b.page_rsp_ready_percent = 60;
  b.record_rsp_ready_percent = 40;
  b.respond_max = 60;
  for (int credits : {0, 2, 5, 32}) {
    b.credits = credits;
    b.prq_rate = 50;
    b.record_prq_rate = 50;
    b.max_groups = 0;
    b.record_answers = b.split_answers = b.contended_takes = 0;
    b.reset(4);
    b.run(15000);
    b.drain();
    std::string name = "PRG_CREDITS " + std::to_string(credits) + ": ";
    expect(b, b.record_answers > 100, name + "too few record page requests answered");
    expect(b, b.split_answers > 100, name + "too few splitter page requests answered");
    expect(b, b.contended_takes > 50, name + "too few page requests taken while both sources waited");
    int limit = credits == 0 ? SLOTS : std::min(credits, SLOTS);
    if (credits != 0) expect(b, int(b.max_groups) == limit, name + "most groups outstanding " + std::to_string(b.max_groups));
  }

  // record requests alone fill every slot the credits allow
  b.credits = 8;
  b.mix_silent = 100;
  b.timeout = 0;
  b.reset(4);
  b.record_prq_rate = 100;
  b.run(300);
  b.record_prq_rate = 0;
  b.run(100);
  expect(b, b.groups.size() == 8, "record page requests did not take the eight credits");
  b.prq_rate = 100;
  b.run(200);
  b.prq_rate = 0;
  expect(b, b.groups.size() == 8 && b.prq_pending, "splitter page request accepted beyond the shared credits");
  for (auto& [index, key] : b.active_index) {
    b.agent.push_back({b.cycle + 1 + uint64_t(b.pick(50)), index, b.groups[key].pasid, 0});
  }
  b.mix_silent = 0;
  b.drain(3000);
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
      {"inv_probe", test_inv_probe, 11, nullptr},
      {"inv_global", test_inv_global, 12, nullptr},
      {"inv_sweep", test_inv_sweep, 13, nullptr},
      {"inv_latency", test_inv_latency, 14, nullptr},
      {"inv_epochs", test_inv_epochs, 15, nullptr},
      {"inv_backpressure", test_inv_backpressure, 16, nullptr},
      {"inv_advance_held", test_inv_advance_held, 23, nullptr},
      {"inv_sweep_joined", test_inv_sweep_joined, 26, nullptr},
      {"inv_probe_behind_sweep", test_inv_probe_behind_sweep, 27, nullptr},
      {"inv_random", test_inv_random, 17, nullptr},
      {"prq_credits", test_prq_credits, 18, nullptr},
      {"prq_responses", test_prq_responses, 19, nullptr},
      {"prq_timeout", test_prq_timeout, 20, nullptr},
      {"reset_mid_traffic", test_reset_mid_traffic, 21, nullptr},
      {"whole_space", test_whole_space, 22, nullptr},
      {"prq_round_robin", test_prq_round_robin, 24, nullptr},
      {"prq_settings", test_prq_settings, 25, nullptr},
      {"prq_record_source", test_prq_record_source, 28, nullptr},
  };

  const char* only = getenv("ATS_TEST");
  const char* offset = getenv("ATS_SEED");
  int passed = 0;
  int failed = 0;
  for (auto& test : tests) {
    if (only && std::string(only) != test.name) continue;
    Bench bench(context.get());
    bench.rng.seed(test.seed + (offset ? std::stoull(offset) * 1000 : 0));
    test.body(bench);
    if (bench.error.empty()) {
      printf("PASS %s\n", test.name);
      passed++;
    } else if (test.known) {
      printf("KNOWN-FAIL %s %s (%s)\n", test.name, bench.error.c_str(), test.known);
    } else {
      printf("FAIL %s %s\n", test.name, bench.error.c_str());
      failed++;
    }
    fflush(stdout);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
