#pragma once

#include <cstddef>
#include <cstdint>
#include <map>
#include <utility>
#include <vector>

namespace vgd {

enum class PageSize : uint8_t { k4K = 0, k64K = 1, k2M = 2 };

inline uint64_t page_bytes(PageSize size) {
  switch (size) {
    case PageSize::k64K: return 1ULL << 16;
    case PageSize::k2M: return 1ULL << 21;
    default: return 1ULL << 12;
  }
}

// status field of a translation completion
enum class TcplStatus : uint8_t { kSuccess = 0, kUnsupported = 1, kAbort = 2 };

struct Mapping {
  uint32_t pasid = 0;
  uint64_t va = 0;  // page base
  uint64_t pa = 0;  // page base
  PageSize size = PageSize::k4K;
  bool read = true;
  bool write = true;
  TcplStatus error = TcplStatus::kSuccess;  // non-success: the agent answers with this status

  uint64_t bytes() const { return page_bytes(size); }
  bool contains(uint64_t address) const { return address - va < bytes(); }
};

// What the agent answers for one address. A page that is not mapped comes back
// as a successful completion with neither permission (not present).
struct Translation {
  TcplStatus status = TcplStatus::kSuccess;
  bool present = false;
  bool read = false;
  bool write = false;
  uint64_t page_va = 0;
  uint64_t page_pa = 0;
  PageSize size = PageSize::k4K;

  bool usable_for_write() const { return status == TcplStatus::kSuccess && present && write; }
  bool usable_for_read() const { return status == TcplStatus::kSuccess && present && read; }
  uint64_t physical(uint64_t va) const { return page_pa + (va - page_va); }
  uint64_t page_end() const { return page_va + page_bytes(size); }
};

// how the agent answers a page request for one 4 KiB page: with code, and on
// success by mapping the page at pa with the given permissions
struct FaultPlan {
  unsigned code = 0;
  bool respond = true;
  uint64_t pa = 0;
  bool read = true;
  bool write = true;
};

class PageTable {
 public:
  // pages must not overlap; map() replaces any page that overlaps the new one
  void map(uint32_t pasid, uint64_t va, uint64_t pa, PageSize size, bool read = true, bool write = true);
  bool unmap(uint32_t pasid, uint64_t va);
  void unmap_pasid(uint32_t pasid);

  // replaces the page holding va by smaller pages over the same physical range
  bool split(uint32_t pasid, uint64_t va, PageSize to);
  bool protect(uint32_t pasid, uint64_t va, bool read, bool write);
  bool fail(uint32_t pasid, uint64_t va, TcplStatus status);

  Translation translate(uint32_t pasid, uint64_t va) const;
  const Mapping* find(uint32_t pasid, uint64_t va) const;

  // pages overlapping [va, va + bytes); every PASID when !pasid_valid
  std::vector<Mapping> overlapping(bool pasid_valid, uint32_t pasid, uint64_t va, uint64_t bytes) const;
  std::vector<Mapping> all() const;
  size_t size() const;

  // page-request answers, kept until replaced
  void plan_fault(uint32_t pasid, uint64_t va, const FaultPlan& plan) { plans_[{pasid, va >> 12}] = plan; }
  const FaultPlan* fault_plan(uint32_t pasid, uint64_t va) const {
    auto it = plans_.find({pasid, va >> 12});
    return it == plans_.end() ? nullptr : &it->second;
  }

 private:
  Mapping* find_mutable(uint32_t pasid, uint64_t va);

  std::map<uint32_t, std::map<uint64_t, Mapping>> tables_;
  std::map<std::pair<uint32_t, uint64_t>, FaultPlan> plans_;
};

}  // namespace vgd
