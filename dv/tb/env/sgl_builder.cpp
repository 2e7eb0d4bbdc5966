#include "sgl_builder.h"

#include <algorithm>

#include "list_memory.h"

namespace vgd {

SglBuilder::SglBuilder(Env& env, Driver& driver, uint32_t pasid, unsigned region)
    : env_(env), driver_(driver), pasid_(pasid) {
  next_va_ = 0x6000'0000'0000ULL + (uint64_t{region} << 36);
  next_local_ = driver.config().hbm_base + 0x4'0000'0000ULL + (uint64_t{region} << 28);
  next_host_ = 0x00c0'0000'0000ULL + (uint64_t{region} << 32);
}

uint64_t SglBuilder::fresh(uint64_t bytes, PageSize size, bool host) {
  const uint64_t page = page_bytes(size);
  next_va_ = (next_va_ + page - 1) & ~(page - 1);
  const uint64_t va = next_va_;
  const uint64_t span = (bytes + page - 1) & ~(page - 1);
  uint64_t& frames = host ? next_host_ : next_local_;
  frames = (frames + page - 1) & ~(page - 1);
  driver_.map(pasid_, va, frames, span, size);
  frames += span;
  next_va_ += span;
  return va;
}

uint64_t SglBuilder::list_page(bool host) {
  const uint64_t va = fresh(4096, PageSize::k4K, host);
  env_.lists().add_page(pasid_, va);
  return va;
}

uint64_t SglBuilder::room(uint64_t bytes, bool host, bool random_offset) {
  if (bytes == 0 || bytes > 4096) env_.fail("list room of " + std::to_string(bytes) + " bytes");
  const unsigned side = host ? 1 : 0;
  // every room starts a beat of its own, so that no beat holds two walks' descriptors
  uint64_t base = (used_[side] + 127) & ~uint64_t{127};
  uint64_t skip = random_offset ? 16 * (env_.rng()() % 8) : 0;
  if (base + skip + bytes > 4096) {
    page_[side] = list_page(host);
    base = 0;
    if (skip + bytes > 4096) skip = 0;
  }
  const uint64_t va = page_[side] + base + skip;
  used_[side] = base + skip + bytes;
  return va;
}

void SglBuilder::write(uint64_t va, const std::vector<SglEntry>& entries) { env_.lists().write(pasid_, va, entries); }

uint64_t SglBuilder::buffer(uint64_t bytes, PageSize size, bool host, uint64_t offset) {
  return fresh(offset + bytes, size, host) + offset;
}

SglList SglBuilder::chain(const std::vector<std::vector<SglEntry>>& segments, bool last, bool host) {
  SglList list;
  std::vector<uint64_t> sizes;
  for (size_t n = 0; n < segments.size(); ++n) {
    const uint64_t entries = segments[n].size() + (n + 1 < segments.size() ? 1 : 0);
    sizes.push_back(entries);
    list.segments.push_back(room(16 * entries, host));
  }
  for (size_t n = 0; n < segments.size(); ++n) {
    std::vector<SglEntry> entries = segments[n];
    if (n + 1 < segments.size()) {
      const uint32_t bytes = static_cast<uint32_t>(16 * sizes[n + 1]);
      const bool final_link = last && n + 2 == segments.size();
      entries.push_back(final_link ? SglEntry::last_segment(list.segments[n + 1], bytes)
                                   : SglEntry::segment(list.segments[n + 1], bytes));
    }
    write(list.segments[n], entries);
  }
  list.first = list.segments.front();
  list.count = static_cast<uint16_t>(sizes.front() - 1);
  return list;
}

SglList SglBuilder::at(uint64_t va, size_t entries) const {
  SglList list;
  list.first = va;
  list.count = static_cast<uint16_t>(entries - 1);
  list.segments.push_back(va);
  return list;
}

std::vector<SglEntry> SglBuilder::scatter(uint64_t bytes, const ScatterOptions& options) {
  struct Piece {
    bool bucket;
    uint64_t bytes;
  };
  std::vector<Piece> pieces;
  for (uint64_t left = bytes; left != 0;) {
    const uint64_t blocks = 1 + env_.rng()() % options.max_blocks;
    const uint64_t take = std::min<uint64_t>(left, blocks * options.lba_bytes);
    const bool bucket = env_.rng()() % 100 < options.bucket_percent;
    pieces.push_back({bucket, take});
    left -= take;
  }

  // buffers in rising address order, then listed shuffled
  std::vector<SglEntry> blocks;
  for (const Piece& piece : pieces) {
    if (piece.bucket) continue;
    const bool host = env_.rng()() % 100 < options.host_percent;
    const uint64_t offset = options.lba_bytes * (env_.rng()() % (options.max_offset_blocks + 1));
    blocks.push_back(SglEntry::data_block(buffer(piece.bytes, options.size, host, offset),
                                          static_cast<uint32_t>(piece.bytes)));
  }
  if (options.shuffle) std::shuffle(blocks.begin(), blocks.end(), env_.rng());

  std::vector<SglEntry> entries;
  size_t next = 0;
  for (const Piece& piece : pieces) {
    if (env_.rng()() % 100 < options.zero_percent)
      entries.push_back(env_.rng()() % 2 ? SglEntry::bit_bucket(0) : SglEntry::data_block(0x5000'0000'0000ULL, 0));
    entries.push_back(piece.bucket ? SglEntry::bit_bucket(static_cast<uint32_t>(piece.bytes)) : blocks[next++]);
  }
  return entries;
}

std::vector<std::vector<SglEntry>> SglBuilder::split(const std::vector<SglEntry>& entries, unsigned per_segment) {
  std::vector<std::vector<SglEntry>> segments;
  for (size_t n = 0; n < entries.size(); n += per_segment)
    segments.emplace_back(entries.begin() + static_cast<std::ptrdiff_t>(n),
                          entries.begin() + static_cast<std::ptrdiff_t>(std::min(entries.size(), n + per_segment)));
  if (segments.empty()) segments.emplace_back();
  return segments;
}

Descriptor SglBuilder::descriptor(const SglList& list, unsigned drive, uint32_t nsid, uint64_t slba, uint16_t nlb,
                                  uint64_t cpl, uint16_t tag, bool irq, bool write) const {
  Descriptor d;
  d.opcode = write ? kOpcodeWrite : kOpcodeRead;
  d.flags = static_cast<uint8_t>(kFlagSgl | (irq ? kFlagIrq : 0));
  d.drive = static_cast<uint8_t>(drive);
  d.nsid = nsid;
  d.slba = slba;
  d.nlb = nlb;
  d.sgl_count = list.count;
  d.pasid = pasid_;
  d.dst_va = list.first;
  d.cpl_va = cpl;
  d.cpl_tag = tag;
  return d;
}

}  // namespace vgd
