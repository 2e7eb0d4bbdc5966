#pragma once

#include <cstdint>
#include <vector>

#include "../agent/page_table.h"
#include "../ref/ref_model.h"
#include "driver.h"
#include "env.h"

namespace vgd {

// where a list starts, as a descriptor gives it
struct SglList {
  uint64_t first = 0;   // dst_va
  uint16_t count = 0;   // bytes 18-19: descriptors of the first segment minus one
  std::vector<uint64_t> segments;
};

struct ScatterOptions {
  unsigned lba_bytes = 512;
  unsigned max_blocks = 16;       // per piece
  unsigned bucket_percent = 0;    // pieces that are Bit Buckets
  unsigned zero_percent = 0;      // zero-length Data Blocks (to an unmapped page) or Bit Buckets put in between
  bool shuffle = true;            // Data Blocks out of address order
  PageSize size = PageSize::k4K;
  unsigned host_percent = 0;
  unsigned max_offset_blocks = 7; // start of a Data Block within its first page
};

// Lays out scatter-gather lists on list pages of one PASID, and hands out the
// buffers their Data Blocks name. Virtual and physical ranges are its own, so
// it can sit beside the tests' destination buffers.
class SglBuilder {
 public:
  SglBuilder(Env& env, Driver& driver, uint32_t pasid, unsigned region = 0);

  uint32_t pasid() const { return pasid_; }

  // a fresh 4 KiB page that holds lists only
  uint64_t list_page(bool host = false);
  // bytes of list space inside one 4 KiB page, 16-byte aligned, at a random
  // offset into a beat when asked, else at the start of a beat. No two rooms
  // share a beat, because the memory models tell walks apart by their beats.
  uint64_t room(uint64_t bytes, bool host = false, bool random_offset = true);
  void write(uint64_t va, const std::vector<SglEntry>& entries);

  // a mapped buffer, offset bytes into fresh pages of the given size
  uint64_t buffer(uint64_t bytes, PageSize size = PageSize::k4K, bool host = false, uint64_t offset = 0);

  // each segment followed by a Segment descriptor to the next, the last link a
  // Last Segment when last is set
  SglList chain(const std::vector<std::vector<SglEntry>>& segments, bool last = true, bool host = false);
  // one segment at va as given, nothing added
  SglList at(uint64_t va, size_t entries) const;

  // Data Blocks and Bit Buckets covering bytes of transfer
  std::vector<SglEntry> scatter(uint64_t bytes, const ScatterOptions& options = {});
  static std::vector<std::vector<SglEntry>> split(const std::vector<SglEntry>& entries, unsigned per_segment);

  Descriptor descriptor(const SglList& list, unsigned drive, uint32_t nsid, uint64_t slba, uint16_t nlb,
                        uint64_t cpl, uint16_t tag, bool irq = true, bool write = false) const;

 private:
  uint64_t fresh(uint64_t bytes, PageSize size, bool host);

  Env& env_;
  Driver& driver_;
  uint32_t pasid_;
  uint64_t next_va_;
  uint64_t next_local_;
  uint64_t next_host_;
  uint64_t page_[2] = {0, 0};  // current list page, local and host
  uint64_t used_[2] = {4096, 4096};
};

}  // namespace vgd
