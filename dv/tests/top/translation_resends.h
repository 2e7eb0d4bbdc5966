#pragma once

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

// ranges above 4 KiB or of every PASID, whole PASIDs and global clears are applied by the sweep
inline bool sweeps(const InvalidationRecord& record) {
  return record.kind != InvalidationKind::kRange || record.size_log2 > 12 || !record.pasid_valid;
}

struct ResendFigures {
  uint64_t requests = 0;
  uint64_t resends = 0;
  uint64_t longest_chain = 0;
  uint64_t long_chains = 0;
  uint64_t unexplained = 0;
  std::string first_unexplained;
};

// A request sent again follows the completion it replaces within a few cycles,
// and a chain is a request with the requests of its page that follow it so. A
// write that races the caching of a completion also makes a new request within
// a few cycles, which the ports do not tell from a re-send. The first completion
// of a chain can be raced once, and each covering invalidation adds at most a
// re-send (or a request after it cleared the page) and one more race, so a chain
// holds at most two requests plus two for each covering invalidation open during
// it. Sweeps that share a lap cover their merged range, which the ports do not
// show, so every sweep open during the chain is counted as covering. A held entry
// that an invalidation cleared is requested again once no clear is under way,
// which can come after that invalidation completed, so a covering invalidation
// that completed since the page's previous chain allows one more request.
inline ResendFigures resend_figures(const ResendMonitor& monitor, const std::vector<InvalidationRecord>& invalidations,
                                    uint64_t chain_limit) {
  constexpr uint64_t kResendGap = 16;
  ResendFigures figures;
  for (const auto& [key, list] : monitor.requests) {
    figures.requests += list.size();
    size_t first = 0;
    for (size_t i = 0; i < list.size(); ++i) {
      const bool resend = i > 0 && list[i - 1].answered != 0 && list[i].sent <= list[i - 1].answered + kResendGap;
      if (resend) ++figures.resends;
      if (!resend) first = i;
      const bool last = i + 1 == list.size() || list[i].answered == 0 ||
                        list[i + 1].sent > list[i].answered + kResendGap;
      if (!last || list[i].answered == 0) continue;

      const uint64_t start = list[first].sent;
      const uint64_t end = list[i].answered;
      figures.longest_chain = std::max(figures.longest_chain, end - start);
      if (end - start < chain_limit) continue;
      ++figures.long_chains;
      // a held entry cleared by an earlier invalidation is requested again once every clear has
      // ended, possibly after that invalidation completed, which allows one more request
      const uint64_t since = first > 0 ? list[first - 1].answered : start;
      uint64_t covering = 0;
      bool cleared_before = false;
      for (const InvalidationRecord& record : invalidations) {
        if (!sweeps(record) && !covers(record, key.first, key.second)) continue;
        if (record.accepted_at <= end && record.completed >= start) ++covering;
        else if (record.completed >= since && record.completed < start) cleared_before = true;
      }
      if (2 * covering + 2 + (cleared_before ? 1 : 0) >= i - first + 1) continue;
      if (figures.unexplained++ == 0)
        figures.first_unexplained = "page " + hex(key.second << 12) + " of PASID " + std::to_string(key.first) +
                                    " requested " + std::to_string(i - first + 1) + " times in a row from cycle " +
                                    std::to_string(start) + " to " + std::to_string(end) + " with " +
                                    std::to_string(covering) + " covering invalidations open";
    }
  }
  return figures;
}

}  // namespace vgd
