#pragma once

#include <cstdio>
#include <map>
#include <utility>

#include "common.h"

namespace vgd {

// Translation requests and completions at the ports, for bounding how often a
// request is sent again under random invalidation.
class ResendMonitor : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;

  struct Request {
    uint64_t sent = 0;
    uint64_t answered = 0;
  };

  std::map<std::pair<uint32_t, uint64_t>, std::vector<Request>> requests;
  unsigned max_outstanding = 0;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (dut.ats_treq_valid && dut.ats_treq_ready) {
      auto key = std::make_pair(static_cast<uint32_t>(dut.ats_treq_pasid), static_cast<uint64_t>(dut.ats_treq_vpn));
      requests[key].push_back({cycle, 0});
      open_[dut.ats_treq_id & 31] = key;
      ++outstanding_;
      max_outstanding = std::max(max_outstanding, outstanding_);
    }
    if (dut.ats_tcpl_valid && dut.ats_tcpl_ready) {
      auto found = open_.find(dut.ats_tcpl_id & 31);
      if (found == open_.end()) return;
      auto& list = requests[found->second];
      if (!list.empty() && list.back().answered == 0) list.back().answered = cycle;
      open_.erase(found);
      --outstanding_;
    }
  }
  void reset() override {
    requests.clear();
    open_.clear();
    outstanding_ = 0;
  }

 private:
  std::map<unsigned, std::pair<uint32_t, uint64_t>> open_;
  unsigned outstanding_ = 0;
};

inline std::string page_text(uint64_t address) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(address));
  return text;
}

// An invalidation covers a request when its PASID matches and its range
// overlaps the request's 2 MiB region, because the completion may return a
// 2 MiB page (Viborg-GDS interface specification, Invalidation rules).
inline bool covers(const InvalidationRecord& record, uint32_t pasid, uint64_t vpn) {
  if (record.kind == InvalidationKind::kGlobal) return true;
  if (record.kind == InvalidationKind::kPasid) return record.pasid == pasid;
  if (record.pasid_valid && record.pasid != pasid) return false;
  if (record.size_log2 >= 63) return true;
  const uint64_t region = (vpn << 12) & ~((1ULL << 21) - 1);
  const uint64_t end = record.va + (1ULL << record.size_log2);
  return record.va < region + (1ULL << 21) && region < end;
}

// ranges above 4 KiB, whole PASIDs and global clears are applied by the sweep
inline bool sweeps(const InvalidationRecord& record) {
  return record.kind != InvalidationKind::kRange || record.size_log2 > 12;
}

struct ResendFigures {
  uint64_t requests = 0;
  uint64_t resends = 0;
  uint64_t covering = 0;
  uint64_t worst_excess = 0;
  std::string worst;
  uint64_t longest_chain = 0;
};

// A request sent again follows the completion it replaces within a few cycles.
// It is sent again at most once for each invalidation that covers it, so the
// re-sends of a page number at most the covering invalidations still open at
// its first request and accepted before its last. A chain is a request and the
// re-sends that follow it.
inline ResendFigures resend_figures(const ResendMonitor& monitor, const std::vector<InvalidationRecord>& invalidations) {
  constexpr uint64_t kResendGap = 16;
  ResendFigures figures;
  for (const auto& [key, list] : monitor.requests) {
    figures.requests += list.size();
    const uint64_t first = list.front().sent;
    const uint64_t last = list.back().sent;
    std::vector<const InvalidationRecord*> direct;
    std::vector<const InvalidationRecord*> others;
    for (const InvalidationRecord& record : invalidations) {
      if (record.completed < first || record.accepted_at > last) continue;
      (covers(record, key.first, key.second) ? direct : others).push_back(&record);
    }
    // invalidations that share a sweep cover their merged range; sharing is
    // taken to be any overlap in time of two sweeps
    uint64_t covering = direct.size();
    for (const InvalidationRecord* other : others) {
      if (!sweeps(*other)) continue;
      for (const InvalidationRecord* record : direct)
        if (sweeps(*record) && other->accepted_at <= record->completed && record->accepted_at <= other->completed) {
          ++covering;
          break;
        }
    }
    uint64_t resends = 0;
    for (size_t i = 1; i < list.size(); ++i)
      if (list[i - 1].answered != 0 && list[i].sent <= list[i - 1].answered + kResendGap) ++resends;
    figures.resends += resends;
    figures.covering += covering;
    if (resends > covering && resends - covering > figures.worst_excess) {
      figures.worst_excess = resends - covering;
      figures.worst = "page " + page_text(key.second << 12) + " of PASID " + std::to_string(key.first) + " requested " +
                      std::to_string(list.size()) + " times, " + std::to_string(resends) + " of them re-sends, from cycle " + std::to_string(first) + " to " +
                      std::to_string(last) + " with " + std::to_string(covering) + " covering invalidations";
    }

    uint64_t chain_start = list.front().sent;
    for (size_t i = 0; i < list.size(); ++i) {
      if (i > 0 && (list[i - 1].answered == 0 || list[i].sent > list[i - 1].answered + kResendGap))
        chain_start = list[i].sent;
      if (list[i].answered != 0) figures.longest_chain = std::max(figures.longest_chain, list[i].answered - chain_start);
    }
  }
  return figures;
}

}  // namespace vgd
