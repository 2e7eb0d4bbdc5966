#pragma once

#include <cstdint>

namespace vgd {

// Contents of a drive's logical blocks, shared by the drive models and the reference model.
inline uint8_t lba_byte(unsigned drive, uint32_t nsid, uint64_t lba, uint32_t offset) {
  uint64_t x = (static_cast<uint64_t>(drive) << 56) ^ (static_cast<uint64_t>(nsid) << 40) ^
               (lba * 0x9e3779b97f4a7c15ULL) ^ (static_cast<uint64_t>(offset >> 3) * 0xbf58476d1ce4e5b9ULL);
  x ^= x >> 31;
  x *= 0x94d049bb133111ebULL;
  x ^= x >> 29;
  return static_cast<uint8_t>(x >> ((offset & 7) * 8));
}

}  // namespace vgd
