#include "agent_model.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

#include "Vvgd_top.h"
#include "hex.h"

namespace vgd {

namespace {

bool overlaps(uint64_t a, uint64_t a_bytes, uint64_t b, uint64_t b_bytes) {
  return a < b + b_bytes && b < a + a_bytes;
}

unsigned size_log2_of(PageSize size) {
  switch (size) {
    case PageSize::k64K: return 16;
    case PageSize::k2M: return 21;
    default: return 12;
  }
}

std::string describe(const InvalidationRecord& record) {
  if (record.kind == InvalidationKind::kGlobal) return "global";
  if (record.kind == InvalidationKind::kPasid) return "PASID " + std::to_string(record.pasid);
  return std::string(record.pasid_valid ? "PASID " + std::to_string(record.pasid) : "every PASID") + " range " +
         hex(record.va) + " size_log2 " + std::to_string(record.size_log2);
}

}  // namespace

Agent::Agent(const uint64_t& cycle, std::mt19937_64& rng, const AgentOptions& options)
    : ClockedModel(cycle), options_(options), rng_(rng) {}

void Agent::failure(const std::string& what) {
  const std::string text = "agent, cycle " + std::to_string(cycle) + ": " + what;
  if (on_failure_) {
    on_failure_(text);
    return;
  }
  throw std::runtime_error(text);
}

bool Agent::percent(unsigned value) {
  if (value >= 100) return true;
  if (value == 0) return false;
  return rng_() % 100 < value;
}

// page table edits

void Agent::map(uint32_t pasid, uint64_t va, uint64_t pa, PageSize size, bool read, bool write) {
  pages_.map(pasid, va, pa, size, read, write);
  unpoison(pa & ~(page_bytes(size) - 1), page_bytes(size));
}

bool Agent::unmap(uint32_t pasid, uint64_t va) { return pages_.unmap(pasid, va); }
bool Agent::split(uint32_t pasid, uint64_t va, PageSize to) { return pages_.split(pasid, va, to); }
bool Agent::protect(uint32_t pasid, uint64_t va, bool read, bool write) { return pages_.protect(pasid, va, read, write); }
bool Agent::fail(uint32_t pasid, uint64_t va, TcplStatus status) { return pages_.fail(pasid, va, status); }

bool Agent::remap(uint32_t pasid, uint64_t va, uint64_t new_pa) {
  const Mapping* found = pages_.find(pasid, va);
  if (found == nullptr) return false;
  const Mapping old = *found;

  InvalidationRecord record;
  record.kind = InvalidationKind::kRange;
  record.pasid = pasid;
  record.va = old.va;
  record.size_log2 = size_log2_of(old.size);
  if (!queue_invalidation(record, {Retired{old.pa, old.bytes(), 0}})) return false;

  map(pasid, old.va, new_pa, old.size, old.read, old.write);
  if (on_remap_) on_remap_(pasid, old.va, old.pa, old.bytes());
  return true;
}

uint64_t Agent::fresh_frame(uint64_t bytes, bool local) {
  uint64_t& next = local ? next_local_frame_ : next_fault_frame_;
  const uint64_t frame = (next + bytes - 1) & ~(bytes - 1);
  next = frame + bytes;
  return frame;
}

void Agent::unpoison(uint64_t pa, uint64_t bytes) {
  poisoned_.erase(std::remove_if(poisoned_.begin(), poisoned_.end(),
                                 [&](const Retired& r) { return overlaps(r.pa, r.bytes, pa, bytes); }),
                  poisoned_.end());
}

void Agent::arm(std::function<bool(const Vvgd_top&)> trigger, unsigned delay, std::function<void()> action) {
  trigger_ = std::move(trigger);
  trigger_action_ = std::move(action);
  trigger_delay_ = delay;
  trigger_fired_ = false;
}

void Agent::hold_translation(uint32_t pasid, uint64_t va, unsigned extra, unsigned count, uint64_t not_before) {
  const Translation t = pages_.translate(pasid, va);
  const uint64_t bytes = t.present ? page_bytes(t.size) : 4096;
  holds_.push_back(Hold{pasid, va & ~(bytes - 1), bytes, extra, count, not_before});
}

unsigned Agent::release_translations(uint32_t pasid, uint64_t va, uint64_t at) {
  for (Hold& hold : holds_)
    if (hold.pasid == pasid && va - hold.page < hold.bytes) hold.count = 0;
  unsigned released = 0;
  for (PendingTranslation& pending : pending_) {
    if (!pending.busy || pending.pasid != pasid || (pending.vpn << 12) != (va & ~uint64_t{0xfff})) continue;
    pending.due = at;
    ++released;
  }
  return released;
}

// invalidations

unsigned Agent::invalidations_open() const {
  unsigned open = static_cast<unsigned>(inv_queue_.size());
  for (bool busy : inv_busy_) open += busy ? 1 : 0;
  return open;
}

bool Agent::queue_invalidation(InvalidationRecord record, std::vector<Retired> retired) {
  if (invalidations_open() >= 32) return false;
  record.queued = cycle;
  inv_queue_.push_back(record);
  inv_queue_retired_.push_back(std::move(retired));
  return true;
}

bool Agent::invalidate_range(uint32_t pasid, uint64_t va, unsigned size_log2, bool pasid_valid) {
  InvalidationRecord record;
  record.kind = InvalidationKind::kRange;
  record.pasid_valid = pasid_valid;
  record.pasid = pasid_valid ? pasid : 0;
  record.size_log2 = std::clamp(size_log2, 12U, 63U);
  record.va = record.size_log2 == 63 ? 0 : va & ~((1ULL << record.size_log2) - 1);
  return queue_invalidation(record, {});
}

bool Agent::invalidate_pasid(uint32_t pasid) {
  InvalidationRecord record;
  record.kind = InvalidationKind::kPasid;
  record.pasid = pasid;
  record.size_log2 = 63;
  return queue_invalidation(record, {});
}

bool Agent::invalidate_all() {
  InvalidationRecord record;
  record.kind = InvalidationKind::kGlobal;
  record.pasid_valid = false;
  record.size_log2 = 63;
  return queue_invalidation(record, {});
}

std::vector<Agent::Retired> Agent::covered_frames(const InvalidationRecord& record) const {
  std::vector<Mapping> mappings;
  if (record.kind == InvalidationKind::kGlobal)
    mappings = pages_.all();
  else if (record.kind == InvalidationKind::kPasid || record.size_log2 >= 63)
    mappings = pages_.overlapping(record.pasid_valid, record.pasid, 0, 0);
  else
    mappings = pages_.overlapping(record.pasid_valid, record.pasid, record.va, 1ULL << record.size_log2);
  std::vector<Retired> frames;
  for (const Mapping& mapping : mappings) frames.push_back(Retired{mapping.pa, mapping.bytes(), 0});
  return frames;
}

void Agent::random_invalidation() {
  if (options_.invalidations_per_100k_cycles == 0) return;
  if (rng_() % 100000 >= options_.invalidations_per_100k_cycles) return;

  if (percent(options_.global_percent)) {
    invalidate_all();
    return;
  }
  const std::vector<Mapping> mappings = pages_.all();
  if (mappings.empty()) return;
  const Mapping& victim = mappings[rng_() % mappings.size()];
  if (percent(options_.pasid_percent)) {
    invalidate_pasid(victim.pasid);
  } else if (percent(options_.remap_percent)) {
    remap(victim.pasid, victim.va, fresh_frame(victim.bytes(), percent(50)));
  } else {
    const unsigned grow = static_cast<unsigned>(rng_() % 3);
    invalidate_range(victim.pasid, victim.va, size_log2_of(victim.size) + grow, !percent(options_.any_pasid_percent));
  }
}

void Agent::complete_invalidation(unsigned itag) {
  InvalidationRecord& record = inv_open_[itag];
  record.completed = cycle;

  // the retired frames must have no write in flight
  for (const Retired& frame : inv_retired_[itag]) {
    for (const auto& [order, write] : writes_) {
      if (overlaps(write.address, write.bytes, frame.pa, frame.bytes))
        failure("invalidation itag " + std::to_string(itag) + " completed while a write to retired frame " +
                hex(frame.pa) + " issued in cycle " + std::to_string(write.issued) + " is unacknowledged");
    }
    poisoned_.push_back(Retired{frame.pa, frame.bytes, cycle});
  }

  record.last_ack = last_ack_;
  if (record.latency() > options_.invalidation_bound + record.drain())
    failure("invalidation itag " + std::to_string(itag) + " (" + describe(record) + ", accepted in cycle " +
            std::to_string(record.accepted_at) + ") took " + std::to_string(record.latency()) +
            " cycles, bound " + std::to_string(options_.invalidation_bound) + " after the later of its acceptance" +
            " and the last write B in cycle " + std::to_string(record.last_ack) + " (covered writes drained after " +
            std::to_string(record.drain_end > record.accepted_at ? record.drain_end - record.accepted_at : 0) +
            " cycles, every write in flight at acceptance after " + std::to_string(record.drain_any()) + ")");

  stats_.invalidations++;
  stats_.invalidation_max_latency = std::max(stats_.invalidation_max_latency, record.latency());
  stats_.invalidation_max_excess =
      std::max(stats_.invalidation_max_excess, record.latency() > record.drain() ? record.latency() - record.drain() : 0);
  done_invalidations_.push_back(record);
  inv_busy_[itag] = false;
  inv_retired_[itag].clear();
  inv_covered_[itag].clear();
}

// an open invalidation far past its bound with no translated write in flight or
// offered on the masters fails before the end of the test. The margin covers
// writes translated before the clear that are still inside the bridge, which
// are not visible here; the bound itself is checked at completion.
void Agent::check_open_invalidations(const Vvgd_top& dut) {
  const bool offered = dut.m_mem_awvalid || (dut.m_up_awvalid && dut.m_up_awuser == 2);
  if (!writes_.empty() || offered) return;
  for (unsigned itag = 0; itag < 32; ++itag) {
    const InvalidationRecord& record = inv_open_[itag];
    if (!inv_busy_[itag] || !record.accepted) continue;
    const uint64_t start = std::max(record.accepted_at, last_ack_);
    if (cycle - start <= 5 * options_.invalidation_bound) continue;
    failure("invalidation itag " + std::to_string(itag) + " (" + describe(record) + ", accepted in cycle " +
            std::to_string(record.accepted_at) + ") open " + std::to_string(cycle - start) +
            " cycles after the later of its acceptance and the last write B, with no write in flight");
  }
}

// memory observer

void Agent::check_write_against_retired(uint64_t address, uint64_t bytes, uint64_t at, const char* what) {
  stats_.poison_checks++;
  for (const Retired& frame : poisoned_) {
    if (at > frame.since && overlaps(address, bytes, frame.pa, frame.bytes))
      failure(std::string(what) + " to " + hex(address) + " in cycle " + std::to_string(at) + " uses a translation invalidated in cycle " +
              std::to_string(frame.since));
  }
}

void Agent::write_issued(bool upstream, uint64_t address, uint64_t bytes, uint64_t at) {
  (void)upstream;
  check_write_against_retired(address, bytes, at);
  writes_[write_order_++] = InFlightWrite{address, bytes, at};
}

void Agent::read_issued(bool upstream, uint64_t address, uint64_t bytes, uint64_t at) {
  (void)upstream;
  stats_.source_reads++;
  check_write_against_retired(address, bytes, at, "source read");
  writes_[write_order_++] = InFlightWrite{address, bytes, at};
}

void Agent::read_returned(bool upstream, uint64_t address, uint64_t bytes, uint64_t at) {
  write_acknowledged(upstream, address, bytes, at);
}

void Agent::write_acknowledged(bool upstream, uint64_t address, uint64_t bytes, uint64_t at) {
  (void)upstream;
  last_ack_ = std::max(last_ack_, at);
  uint64_t issued = at;
  for (auto it = writes_.begin(); it != writes_.end(); ++it) {
    if (it->second.address == address && it->second.bytes == bytes) {
      issued = it->second.issued;
      writes_.erase(it);
      break;
    }
  }
  // a write issued after a covered frame was translated afresh may use the new translation
  for (unsigned itag = 0; itag < 32; ++itag) {
    InvalidationRecord& record = inv_open_[itag];
    if (!inv_busy_[itag] || !record.accepted) continue;
    const bool before = issued < record.accepted_at ||
                        std::find(record.offered_writes.begin(), record.offered_writes.end(), address) !=
                            record.offered_writes.end();
    if (before) record.any_end = std::max(record.any_end, at);
    if (record.renewed != 0 && issued >= record.renewed) continue;
    for (const Retired& frame : inv_covered_[itag]) {
      if (overlaps(address, bytes, frame.pa, frame.bytes)) {
        record.drain_end = std::max(record.drain_end, at);
        break;
      }
    }
  }
}

// page requests

// a page without a plan is answered with the option's code and stays unmapped,
// which is what the reference model predicts for it
unsigned Agent::default_page_fault(uint32_t pasid, const std::vector<uint64_t>& vpns) {
  unsigned code = 0;
  for (uint64_t vpn : vpns) {
    const FaultPlan* plan = pages_.fault_plan(pasid, vpn << 12);
    if (plan == nullptr) return options_.unplanned_page_code;
    if (!plan->respond) return kNoResponse;
    if (plan->code != 0) code = plan->code;
  }
  if (code != 0) return code;
  for (uint64_t vpn : vpns) {
    const FaultPlan* plan = pages_.fault_plan(pasid, vpn << 12);
    map(pasid, vpn << 12, plan->pa, PageSize::k4K, plan->read, plan->write);
  }
  return 0;
}

void Agent::send_page_response(unsigned prg_index, uint32_t pasid, unsigned code) {
  responses_.push_back(Response{prg_index, pasid, code});
}

unsigned Agent::groups_outstanding() const {
  unsigned count = 0;
  for (const PageGroup& group : groups_) count += group.outstanding ? 1 : 0;
  return count;
}

// translation completions

Agent::Offer Agent::make_offer(unsigned id, const PendingTranslation& pending) {
  const Translation t = pages_.translate(pending.pasid, pending.vpn << 12);
  Offer offer;
  offer.valid = true;
  offer.id = id;
  offer.status = t.status;
  if (t.status != TcplStatus::kSuccess) {
    stats_.errors++;
    return offer;
  }
  offer.size = t.size;
  offer.ppn = t.page_pa >> 12;
  offer.read = t.read;
  offer.write = t.write;
  if (!t.present) stats_.not_present++;
  return offer;
}

unsigned Agent::outstanding_translations() const {
  unsigned count = 0;
  for (const PendingTranslation& pending : pending_) count += pending.busy ? 1 : 0;
  return count;
}

// clocked model

void Agent::drive(Vvgd_top& dut) {
  random_invalidation();

  if (trigger_action_) {
    if (!trigger_fired_ && trigger_(dut)) trigger_fired_ = true;
    if (trigger_fired_) {
      if (trigger_delay_ == 0) {
        auto action = std::move(trigger_action_);
        trigger_action_ = nullptr;
        trigger_ = nullptr;
        action();
      } else {
        --trigger_delay_;
      }
    }
  }

  treq_ready_ = percent(options_.treq_ready_percent);
  dut.ats_treq_ready = treq_ready_;

  if (!offer_.valid && percent(options_.tcpl_valid_percent)) {
    int chosen = -1;
    std::vector<unsigned> due;
    for (unsigned id = 0; id < pending_.size(); ++id)
      if (pending_[id].busy && pending_[id].due <= cycle) due.push_back(id);
    if (!due.empty()) {
      if (options_.in_order) {
        chosen = static_cast<int>(*std::min_element(due.begin(), due.end(), [&](unsigned a, unsigned b) {
          return pending_[a].order < pending_[b].order;
        }));
      } else {
        chosen = static_cast<int>(due[rng_() % due.size()]);
      }
      // the oldest outstanding request holds back a later one in order mode
      if (options_.in_order) {
        for (const PendingTranslation& pending : pending_)
          if (pending.busy && pending.order < pending_[chosen].order) chosen = -1;
      }
    }
    if (chosen >= 0) offer_ = make_offer(static_cast<unsigned>(chosen), pending_[chosen]);
  }
  dut.ats_tcpl_valid = offer_.valid;
  dut.ats_tcpl_id = offer_.id;
  dut.ats_tcpl_status = static_cast<uint8_t>(offer_.status);
  dut.ats_tcpl_ppn = offer_.ppn;
  dut.ats_tcpl_page_size = static_cast<uint8_t>(offer_.size);
  dut.ats_tcpl_read = offer_.read;
  dut.ats_tcpl_write = offer_.write;

  // one invalidation offered at a time, on the lowest free itag
  if (inv_offer_ < 0 && !inv_queue_.empty()) {
    for (unsigned itag = 0; itag < 32; ++itag) {
      if (inv_busy_[itag]) continue;
      InvalidationRecord& record = inv_open_[itag];
      record = inv_queue_.front();
      record.itag = itag;
      record.offered = true;
      inv_retired_[itag] = inv_queue_retired_.front();
      inv_covered_[itag] = covered_frames(record);
      inv_covered_[itag].insert(inv_covered_[itag].end(), inv_retired_[itag].begin(), inv_retired_[itag].end());
      inv_busy_[itag] = true;
      inv_queue_.pop_front();
      inv_queue_retired_.pop_front();
      inv_offer_ = static_cast<int>(itag);
      break;
    }
  }
  const InvalidationRecord* offered = inv_offer_ >= 0 ? &inv_open_[inv_offer_] : nullptr;
  dut.ats_inv_valid = offered != nullptr;
  dut.ats_inv_itag = offered ? offered->itag : 0;
  dut.ats_inv_pasid_valid = offered ? offered->kind != InvalidationKind::kGlobal && offered->pasid_valid : 0;
  dut.ats_inv_pasid = offered ? offered->pasid : 0;
  dut.ats_inv_global = offered ? offered->kind == InvalidationKind::kGlobal : 0;
  dut.ats_inv_vpn = offered ? offered->va >> 12 : 0;
  dut.ats_inv_size_log2 = offered ? offered->size_log2 : 12;

  invcpl_ready_ = percent(options_.invcpl_ready_percent);
  dut.ats_invcpl_ready = invcpl_ready_;

  prq_ready_ = percent(options_.prq_ready_percent);
  dut.ats_prq_ready = prq_ready_;

  if (!prgrsp_valid_ && !responses_.empty()) {
    prgrsp_ = responses_.front();
    responses_.pop_front();
    prgrsp_valid_ = true;
  }
  dut.ats_prgrsp_valid = prgrsp_valid_;
  dut.ats_prgrsp_prg_index = prgrsp_.prg;
  dut.ats_prgrsp_pasid = prgrsp_.pasid;
  dut.ats_prgrsp_code = static_cast<uint8_t>(prgrsp_.code);
}

void Agent::sample_invalidations(const Vvgd_top& dut) {
  if (dut.ats_inv_valid && dut.ats_inv_ready) {
    InvalidationRecord& record = inv_open_[inv_offer_];
    record.accepted = true;
    record.accepted_at = cycle;
    unsigned outstanding = 0;
    for (unsigned itag = 0; itag < 32; ++itag) outstanding += inv_busy_[itag] && inv_open_[itag].accepted ? 1 : 0;
    stats_.max_invalidations_outstanding = std::max(stats_.max_invalidations_outstanding, outstanding);
    if (dut.m_mem_awvalid) record.offered_writes.push_back(dut.m_mem_awaddr);
    if (dut.m_up_awvalid && dut.m_up_awuser == 2) record.offered_writes.push_back(dut.m_up_awaddr);
    inv_offer_ = -1;
  }

  if (dut.ats_invcpl_valid && invcpl_ready_) {
    const uint32_t itags = dut.ats_invcpl_itags;
    if (itags == 0) failure("invalidation completion with no itag");
    // oldest first, so that a batch's earlier drains reach the later itags
    std::vector<unsigned> order;
    for (unsigned itag = 0; itag < 32; ++itag)
      if ((itags >> itag) & 1) order.push_back(itag);
    std::stable_sort(order.begin(), order.end(), [&](unsigned a, unsigned b) {
      return inv_open_[a].accepted_at < inv_open_[b].accepted_at;
    });
    stats_.max_itags_per_completion = std::max(stats_.max_itags_per_completion, static_cast<unsigned>(order.size()));
    for (unsigned itag : order) {
      if (!inv_busy_[itag] || !inv_open_[itag].accepted)
        failure("invalidation completion for itag " + std::to_string(itag) +
                (inv_busy_[itag] ? ", which is offered but not yet accepted" : ", which is not outstanding"));
      else
        complete_invalidation(itag);
    }
  }
  check_open_invalidations(dut);
}

void Agent::sample_page_requests(const Vvgd_top& dut) {
  const unsigned credits = std::min(options_.prg_credits, 32U);

  // the agent's copy of PRG_TIMEOUT releases a group a little before the DUT can
  for (PageGroup& group : groups_) {
    if (group.outstanding && options_.prg_timeout != 0 && cycle >= group.sent + options_.prg_timeout - 2) {
      group.outstanding = false;
      stats_.page_timeouts++;
    }
  }

  if (dut.ats_prq_valid && !prq_ready_) stats_.prq_stall_cycles++;
  if (dut.ats_prq_valid && prq_ready_) {
    const unsigned index = dut.ats_prq_prg_index;
    const unsigned slot = index & 31;
    const std::string name = "page request for group " + std::to_string(index) + " (slot " + std::to_string(slot) +
                             ", generation " + std::to_string(index >> 5) + ")";
    if (credits == 0) failure(name + " sent with PRG_CREDITS 0");
    // a page only WRITE requests read is requested for reading alone
    const bool read_only = source_page && source_page(dut.ats_prq_pasid, uint64_t{dut.ats_prq_vpn} << 12);
    if (!dut.ats_prq_last || !dut.ats_prq_read || (!read_only && !dut.ats_prq_write))
      failure(name + (read_only ? " for a source page is not a single read request (last 1, read 1)"
                                : " is not a single read-write request (last, read, write all 1)"));
    if (read_only && dut.ats_prq_write && stats_.source_write_page_requests++ == 0) {
      const std::string what = name + " in cycle " + std::to_string(cycle) + " for source page " +
                               hex(uint64_t{dut.ats_prq_vpn} << 12) + " has write set";
      std::printf("[%llu] agent: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
      first_source_write_request_ += std::string(first_source_write_request_.empty() ? "" : "; ") + what;
    }
    if (!dut.ats_prq_write) stats_.read_only_page_requests++;
    if (groups_[slot].outstanding) failure(name + " reuses a slot whose group is outstanding");
    if (groups_outstanding() >= credits)
      failure(name + " opened with " + std::to_string(groups_outstanding()) + " groups outstanding, credits " +
              std::to_string(credits));

    PageGroup& group = groups_[slot];
    group.outstanding = true;
    group.index = index;
    group.pasid = dut.ats_prq_pasid;
    group.sent = cycle;
    stats_.page_requests++;
    stats_.page_groups++;
    stats_.max_groups_outstanding = std::max(stats_.max_groups_outstanding, groups_outstanding());

    Scheduled response;
    const unsigned jitter =
        options_.prgrsp_latency_jitter ? static_cast<unsigned>(rng_() % (options_.prgrsp_latency_jitter + 1)) : 0;
    response.due = cycle + options_.prgrsp_latency + jitter;
    response.index = index;
    response.pasid = dut.ats_prq_pasid;
    response.vpns.push_back(dut.ats_prq_vpn);
    scheduled_.push_back(response);
  }

  for (auto it = scheduled_.begin(); it != scheduled_.end();) {
    if (it->due > cycle) {
      ++it;
      continue;
    }
    const unsigned code = page_fault_handler_ ? page_fault_handler_(it->pasid, it->vpns)
                                              : default_page_fault(it->pasid, it->vpns);
    if (code != 0) stats_.page_failures++;
    if (code != kNoResponse) responses_.push_back(Response{it->index, it->pasid, code});
    it = scheduled_.erase(it);
  }

  if (prgrsp_valid_ && dut.ats_prgrsp_ready) {
    PageGroup& group = groups_[prgrsp_.prg & 31];
    if (group.outstanding && group.index == prgrsp_.prg && group.pasid == prgrsp_.pasid)
      group.outstanding = false;
    else
      stats_.stale_responses++;
    prgrsp_valid_ = false;
  }
}

void Agent::sample(Vvgd_top& dut) {
  // these inputs are taken whatever the inbound path and the masters do, except
  // while the bridge is stopped on the Q-channel and in the cycle it leaves the
  // stop; a valid that finds the clock behind the port gated waits one cycle
  const bool stopped = !dut.qacceptn || !qacceptn_last_;
  qacceptn_last_ = dut.qacceptn;
  if (samples_since_reset_ >= 1 && !stopped) {
    if (inv_valid_last_ && !dut.ats_inv_ready) failure("ats_inv_ready low in the second cycle of an invalidation");
    if (prgrsp_valid_last_ && !dut.ats_prgrsp_ready)
      failure("ats_prgrsp_ready low in the second cycle of a page response");
  }
  inv_valid_last_ = dut.ats_inv_valid;
  prgrsp_valid_last_ = dut.ats_prgrsp_valid;
  ++samples_since_reset_;

  // translation requests
  if (dut.ats_treq_valid && !treq_ready_) stats_.treq_stall_cycles++;
  if (dut.ats_treq_valid && treq_ready_) {
    const unsigned id = dut.ats_treq_id;
    if (id >= pending_.size() || pending_[id].busy) {
      failure("translation request id " + std::to_string(id) + " reused while outstanding");
    } else {
      if (!dut.ats_treq_pasid_valid) failure("translation request without a PASID");
      PendingTranslation& pending = pending_[id];
      pending.busy = true;
      pending.pasid = dut.ats_treq_pasid;
      pending.vpn = dut.ats_treq_vpn;
      pending.no_write = dut.ats_treq_no_write;
      if (pending.no_write) stats_.read_only_requests++;
      if (source_page && source_page(pending.pasid, pending.vpn << 12) && !pending.no_write) {
        if (stats_.source_write_requests++ == 0) {
          first_source_write_request_ = "translation request id " + std::to_string(id) + " in cycle " +
                                        std::to_string(cycle) + " for source page " + hex(pending.vpn << 12) +
                                        " asks for write permission";
          std::printf("[%llu] agent: %s\n", static_cast<unsigned long long>(cycle), first_source_write_request_.c_str());
        }
      }
      const unsigned jitter = options_.latency_jitter ? static_cast<unsigned>(rng_() % (options_.latency_jitter + 1)) : 0;
      pending.due = cycle + options_.latency + jitter;
      for (Hold& hold : holds_) {
        if (hold.count == 0 || hold.pasid != pending.pasid || (pending.vpn << 12) - hold.page >= hold.bytes) continue;
        pending.due = std::max(pending.due + hold.extra, hold.not_before);
        --hold.count;
        break;
      }
      pending.order = request_order_++;
      stats_.requests++;
    }
  }

  if (offer_.valid && dut.ats_tcpl_ready) {
    // a completion for a covered frame starts the new translation's writes
    if (offer_.status == TcplStatus::kSuccess && (offer_.read || offer_.write)) {
      const uint64_t pa = offer_.ppn << 12;
      const uint64_t bytes = page_bytes(offer_.size);
      for (unsigned itag = 0; itag < 32; ++itag) {
        InvalidationRecord& record = inv_open_[itag];
        if (!inv_busy_[itag] || !record.accepted || record.renewed != 0) continue;
        for (const Retired& frame : inv_covered_[itag])
          if (overlaps(pa, bytes, frame.pa, frame.bytes)) record.renewed = cycle;
      }
    }
    pending_[offer_.id].busy = false;
    offer_.valid = false;
    stats_.completions++;
  }

  sample_invalidations(dut);
  sample_page_requests(dut);
}

void Agent::reset() {
  pending_ = {};
  offer_ = Offer{};
  inv_queue_.clear();
  inv_queue_retired_.clear();
  inv_busy_ = {};
  inv_offer_ = -1;
  for (auto& frames : inv_retired_) frames.clear();
  for (auto& frames : inv_covered_) frames.clear();
  writes_.clear();
  groups_ = {};
  scheduled_.clear();
  responses_.clear();
  prgrsp_valid_ = false;
  samples_since_reset_ = 0;
  qacceptn_last_ = true;
  inv_valid_last_ = false;
  prgrsp_valid_last_ = false;
  trigger_ = nullptr;
  trigger_action_ = nullptr;
}

bool Agent::idle() const {
  if (offer_.valid || prgrsp_valid_ || inv_offer_ >= 0 || !inv_queue_.empty() || !responses_.empty() ||
      !scheduled_.empty())
    return false;
  for (const PendingTranslation& pending : pending_)
    if (pending.busy) return false;
  for (bool busy : inv_busy_)
    if (busy) return false;
  for (const PageGroup& group : groups_)
    if (group.outstanding) return false;
  return true;
}

}  // namespace vgd
