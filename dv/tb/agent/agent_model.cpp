#include "agent_model.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

#include "Vvgd_top.h"

namespace vgd {

namespace {

std::string hex(uint64_t value) {
  char buffer[24];
  std::snprintf(buffer, sizeof buffer, "0x%llx", static_cast<unsigned long long>(value));
  return buffer;
}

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
  if (on_remap_) on_remap_(pasid, old.va);
  return true;
}

void Agent::unpoison(uint64_t pa, uint64_t bytes) {
  poisoned_.erase(std::remove_if(poisoned_.begin(), poisoned_.end(),
                                 [&](const Retired& r) { return overlaps(r.pa, r.bytes, pa, bytes); }),
                  poisoned_.end());
}

// invalidations

bool Agent::queue_invalidation(InvalidationRecord record, std::vector<Retired> retired) {
  unsigned busy = static_cast<unsigned>(inv_queue_.size());
  for (bool slot : inv_busy_) busy += slot ? 1 : 0;
  if (busy >= 32) return false;
  record.queued = cycle;
  inv_queue_.push_back(record);
  inv_queue_retired_.push_back(std::move(retired));
  return true;
}

bool Agent::invalidate_range(uint32_t pasid, uint64_t va, unsigned size_log2) {
  InvalidationRecord record;
  record.kind = InvalidationKind::kRange;
  record.pasid = pasid;
  record.size_log2 = std::clamp(size_log2, 12U, 63U);
  record.va = va & ~((1ULL << record.size_log2) - 1);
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
  record.size_log2 = 63;
  return queue_invalidation(record, {});
}

std::vector<Agent::Retired> Agent::covered_frames(const InvalidationRecord& record) const {
  std::vector<Mapping> mappings;
  switch (record.kind) {
    case InvalidationKind::kGlobal: mappings = pages_.all(); break;
    case InvalidationKind::kPasid: mappings = pages_.overlapping(true, record.pasid, 0, 0); break;
    default: mappings = pages_.overlapping(true, record.pasid, record.va, 1ULL << record.size_log2); break;
  }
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
    const uint64_t frame = (next_fault_frame_ + victim.bytes() - 1) & ~(victim.bytes() - 1);
    next_fault_frame_ = frame + victim.bytes();
    remap(victim.pasid, victim.va, frame);
  } else {
    const unsigned grow = static_cast<unsigned>(rng_() % 3);
    invalidate_range(victim.pasid, victim.va, size_log2_of(victim.size) + grow);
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

  const uint64_t latency = record.completed - record.accepted;
  const uint64_t drain = record.drain_end > record.accepted ? record.drain_end - record.accepted : 0;
  if (latency > options_.invalidation_bound + drain)
    failure("invalidation itag " + std::to_string(itag) + " took " + std::to_string(latency) + " cycles, bound " +
            std::to_string(options_.invalidation_bound) + " plus a drain of " + std::to_string(drain));

  stats_.invalidations++;
  stats_.invalidation_max_latency = std::max(stats_.invalidation_max_latency, latency);
  done_invalidations_.push_back(record);
  inv_busy_[itag] = false;
  inv_retired_[itag].clear();
  inv_covered_[itag].clear();
}

// memory observer

void Agent::check_write_against_retired(uint64_t address, uint64_t bytes, uint64_t at) {
  for (const Retired& frame : poisoned_) {
    if (at > frame.since && overlaps(address, bytes, frame.pa, frame.bytes))
      failure("write to " + hex(address) + " in cycle " + std::to_string(at) + " uses a translation invalidated in cycle " +
              std::to_string(frame.since));
  }
}

void Agent::write_issued(bool upstream, uint64_t address, uint64_t bytes, uint64_t at) {
  (void)upstream;
  check_write_against_retired(address, bytes, at);
  writes_[write_order_++] = InFlightWrite{address, bytes, at};
}

void Agent::write_acknowledged(bool upstream, uint64_t address, uint64_t bytes, uint64_t at) {
  (void)upstream;
  for (auto it = writes_.begin(); it != writes_.end(); ++it) {
    if (it->second.address == address && it->second.bytes == bytes) {
      writes_.erase(it);
      break;
    }
  }
  for (unsigned itag = 0; itag < 32; ++itag) {
    if (!inv_busy_[itag]) continue;
    for (const Retired& frame : inv_covered_[itag]) {
      if (overlaps(address, bytes, frame.pa, frame.bytes)) {
        inv_open_[itag].drain_end = std::max(inv_open_[itag].drain_end, at);
        break;
      }
    }
  }
}

// page requests

unsigned Agent::default_page_fault(uint32_t pasid, const std::vector<uint64_t>& vpns) {
  if (percent(options_.prg_invalid_percent)) return 1;
  if (percent(options_.prg_failure_percent)) return 15;
  for (uint64_t vpn : vpns) {
    map(pasid, vpn << 12, next_fault_frame_, PageSize::k4K);
    next_fault_frame_ += 0x1000;
  }
  return 0;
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

  if (!inv_valid_ && !inv_queue_.empty()) {
    for (unsigned itag = 0; itag < 32; ++itag) {
      if (inv_busy_[itag]) continue;
      inv_open_[itag] = inv_queue_.front();
      inv_open_[itag].itag = itag;
      inv_retired_[itag] = inv_queue_retired_.front();
      inv_covered_[itag] = covered_frames(inv_open_[itag]);
      inv_covered_[itag].insert(inv_covered_[itag].end(), inv_retired_[itag].begin(), inv_retired_[itag].end());
      inv_busy_[itag] = true;
      inv_queue_.pop_front();
      inv_queue_retired_.pop_front();
      inv_valid_ = true;
      break;
    }
  }
  const InvalidationRecord* offered = nullptr;
  for (unsigned itag = 0; itag < 32 && inv_valid_; ++itag)
    if (inv_busy_[itag] && inv_open_[itag].accepted == 0) offered = &inv_open_[itag];
  dut.ats_inv_valid = inv_valid_ && offered != nullptr;
  dut.ats_inv_itag = offered ? offered->itag : 0;
  dut.ats_inv_pasid_valid = offered ? offered->kind == InvalidationKind::kRange : 0;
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

void Agent::sample(Vvgd_top& dut) {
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
      const unsigned jitter = options_.latency_jitter ? static_cast<unsigned>(rng_() % (options_.latency_jitter + 1)) : 0;
      pending.due = cycle + options_.latency + jitter;
      pending.order = request_order_++;
      stats_.requests++;
    }
  }

  if (offer_.valid && dut.ats_tcpl_ready) {
    pending_[offer_.id].busy = false;
    offer_.valid = false;
    stats_.completions++;
  }

  // invalidations
  if (dut.ats_inv_valid && dut.ats_inv_ready) {
    for (unsigned itag = 0; itag < 32; ++itag) {
      if (inv_busy_[itag] && inv_open_[itag].accepted == 0) {
        inv_open_[itag].accepted = cycle;
        break;
      }
    }
    inv_valid_ = false;
  }
  if (dut.ats_invcpl_valid && invcpl_ready_) {
    const uint32_t itags = dut.ats_invcpl_itags;
    if (itags == 0) failure("invalidation completion with no itag");
    for (unsigned itag = 0; itag < 32; ++itag) {
      if (((itags >> itag) & 1) == 0) continue;
      if (!inv_busy_[itag] || inv_open_[itag].accepted == 0)
        failure("invalidation completion for itag " + std::to_string(itag) + ", which is not in flight");
      else
        complete_invalidation(itag);
    }
  }

  // page requests
  if (dut.ats_prq_valid && prq_ready_) {
    const unsigned index = dut.ats_prq_prg_index;
    PageGroup& group = groups_[index];
    if (group.closed) {
      failure("page request into group " + std::to_string(index) + ", which awaits its response");
    } else {
      if (!group.open) {
        unsigned open = 0;
        for (const PageGroup& other : groups_) open += other.open ? 1 : 0;
        if (open >= options_.prg_credits)
          failure("page-request group " + std::to_string(index) + " opened with " + std::to_string(open) +
                  " groups in flight, credits " + std::to_string(options_.prg_credits));
        group = PageGroup{};
        group.open = true;
        group.pasid = dut.ats_prq_pasid;
        stats_.page_groups++;
      } else if (group.pasid != dut.ats_prq_pasid) {
        failure("page-request group " + std::to_string(index) + " mixes PASIDs");
      }
      group.vpns.push_back(dut.ats_prq_vpn);
      group.read = group.read || dut.ats_prq_read;
      group.write = group.write || dut.ats_prq_write;
      stats_.page_requests++;
      if (dut.ats_prq_last) {
        group.closed = true;
        const unsigned jitter =
            options_.prgrsp_latency_jitter ? static_cast<unsigned>(rng_() % (options_.prgrsp_latency_jitter + 1)) : 0;
        group.due = cycle + options_.prgrsp_latency + jitter;
      }
    }
  }
  for (unsigned index = 0; index < groups_.size(); ++index) {
    PageGroup& group = groups_[index];
    if (!group.closed || group.due > cycle || group.due == 0) continue;
    group.code = page_fault_handler_ ? page_fault_handler_(group.pasid, group.vpns)
                                     : default_page_fault(group.pasid, group.vpns);
    if (group.code != 0) stats_.page_failures++;
    responses_.push_back(Response{index, group.pasid, group.code});
    group.due = 0;
  }
  if (prgrsp_valid_ && dut.ats_prgrsp_ready) {
    groups_[prgrsp_.prg] = PageGroup{};
    prgrsp_valid_ = false;
  }
}

void Agent::reset() {
  pending_ = {};
  offer_ = Offer{};
  inv_queue_.clear();
  inv_queue_retired_.clear();
  inv_busy_ = {};
  for (auto& frames : inv_retired_) frames.clear();
  for (auto& frames : inv_covered_) frames.clear();
  inv_valid_ = false;
  writes_.clear();
  groups_ = {};
  responses_.clear();
  prgrsp_valid_ = false;
}

bool Agent::idle() const {
  if (offer_.valid || prgrsp_valid_ || inv_valid_ || !inv_queue_.empty() || !responses_.empty()) return false;
  for (const PendingTranslation& pending : pending_)
    if (pending.busy) return false;
  for (bool busy : inv_busy_)
    if (busy) return false;
  for (const PageGroup& group : groups_)
    if (group.open) return false;
  return true;
}

}  // namespace vgd
