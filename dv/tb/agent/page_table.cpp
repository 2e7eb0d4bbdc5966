#include "page_table.h"

namespace vgd {

namespace {

constexpr PageSize kSizes[] = {PageSize::k2M, PageSize::k64K, PageSize::k4K};

}  // namespace

void PageTable::map(uint32_t pasid, uint64_t va, uint64_t pa, PageSize size, bool read, bool write) {
  const uint64_t bytes = page_bytes(size);
  va &= ~(bytes - 1);
  pa &= ~(bytes - 1);

  for (const Mapping& old : overlapping(true, pasid, va, bytes)) tables_[pasid].erase(old.va);

  Mapping mapping;
  mapping.pasid = pasid;
  mapping.va = va;
  mapping.pa = pa;
  mapping.size = size;
  mapping.read = read;
  mapping.write = write;
  tables_[pasid][va] = mapping;
}

bool PageTable::unmap(uint32_t pasid, uint64_t va) {
  const Mapping* mapping = find(pasid, va);
  if (mapping == nullptr) return false;
  tables_[pasid].erase(mapping->va);
  return true;
}

void PageTable::unmap_pasid(uint32_t pasid) { tables_.erase(pasid); }

bool PageTable::split(uint32_t pasid, uint64_t va, PageSize to) {
  const Mapping* found = find(pasid, va);
  if (found == nullptr || page_bytes(to) >= found->bytes()) return false;

  const Mapping old = *found;
  tables_[pasid].erase(old.va);
  for (uint64_t offset = 0; offset < old.bytes(); offset += page_bytes(to)) {
    Mapping piece = old;
    piece.va = old.va + offset;
    piece.pa = old.pa + offset;
    piece.size = to;
    tables_[pasid][piece.va] = piece;
  }
  return true;
}

bool PageTable::protect(uint32_t pasid, uint64_t va, bool read, bool write) {
  Mapping* mapping = find_mutable(pasid, va);
  if (mapping == nullptr) return false;
  mapping->read = read;
  mapping->write = write;
  return true;
}

bool PageTable::fail(uint32_t pasid, uint64_t va, TcplStatus status) {
  Mapping* mapping = find_mutable(pasid, va);
  if (mapping == nullptr) return false;
  mapping->error = status;
  return true;
}

const Mapping* PageTable::find(uint32_t pasid, uint64_t va) const {
  auto table = tables_.find(pasid);
  if (table == tables_.end()) return nullptr;
  for (PageSize size : kSizes) {
    auto entry = table->second.find(va & ~(page_bytes(size) - 1));
    if (entry != table->second.end() && entry->second.size == size) return &entry->second;
  }
  return nullptr;
}

Mapping* PageTable::find_mutable(uint32_t pasid, uint64_t va) { return const_cast<Mapping*>(find(pasid, va)); }

Translation PageTable::translate(uint32_t pasid, uint64_t va) const {
  Translation result;
  const Mapping* mapping = find(pasid, va);
  if (mapping == nullptr) {
    result.page_va = va & ~0xfffULL;
    return result;
  }
  result.status = mapping->error;
  result.present = mapping->error == TcplStatus::kSuccess && (mapping->read || mapping->write);
  result.read = mapping->error == TcplStatus::kSuccess && mapping->read;
  result.write = mapping->error == TcplStatus::kSuccess && mapping->write;
  result.page_va = mapping->va;
  result.page_pa = mapping->pa;
  result.size = mapping->size;
  return result;
}

std::vector<Mapping> PageTable::overlapping(bool pasid_valid, uint32_t pasid, uint64_t va, uint64_t bytes) const {
  std::vector<Mapping> result;
  const uint64_t end = va + bytes;  // a range reaching 2^64 wraps to zero
  for (const auto& [table_pasid, table] : tables_) {
    if (pasid_valid && table_pasid != pasid) continue;
    for (const auto& [base, mapping] : table) {
      const uint64_t mapping_end = base + mapping.bytes();
      const bool starts_before_end = end == 0 || base < end;
      if (starts_before_end && mapping_end > va) result.push_back(mapping);
    }
  }
  return result;
}

std::vector<Mapping> PageTable::all() const { return overlapping(false, 0, 0, 0); }

size_t PageTable::size() const {
  size_t count = 0;
  for (const auto& [pasid, table] : tables_) count += table.size();
  return count;
}

}  // namespace vgd
