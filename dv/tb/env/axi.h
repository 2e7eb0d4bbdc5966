#pragma once

#include <array>
#include <cstdint>
#include <cstring>

#include "verilated.h"

namespace vgd {

constexpr unsigned kBeatBytes = 128;
constexpr unsigned kDataWords = kBeatBytes / 4;

// one 1,024-bit beat with its byte strobes
struct Beat {
  std::array<uint8_t, kBeatBytes> data{};
  std::array<uint64_t, 2> strb{};
  bool last = false;
  uint8_t resp = 0;  // read beats only

  bool lane(unsigned i) const { return (strb[i >> 6] >> (i & 63)) & 1; }
  void set_lane(unsigned i) { strb[i >> 6] |= uint64_t{1} << (i & 63); }
  unsigned strobe_count() const {
    return __builtin_popcountll(strb[0]) + __builtin_popcountll(strb[1]);
  }
};

inline void wide_to_bytes(const VlWide<kDataWords>& wide, uint8_t* bytes) {
  for (unsigned w = 0; w < kDataWords; ++w) {
    uint32_t word = wide[w];
    std::memcpy(bytes + 4 * w, &word, 4);
  }
}

inline void bytes_to_wide(const uint8_t* bytes, VlWide<kDataWords>& wide) {
  for (unsigned w = 0; w < kDataWords; ++w) {
    uint32_t word;
    std::memcpy(&word, bytes + 4 * w, 4);
    wide[w] = word;
  }
}

inline void strb_from_wide(const VlWide<4>& wide, std::array<uint64_t, 2>& strb) {
  strb[0] = uint64_t{wide[0]} | (uint64_t{wide[1]} << 32);
  strb[1] = uint64_t{wide[2]} | (uint64_t{wide[3]} << 32);
}

inline void strb_to_wide(const std::array<uint64_t, 2>& strb, VlWide<4>& wide) {
  wide[0] = static_cast<uint32_t>(strb[0]);
  wide[1] = static_cast<uint32_t>(strb[0] >> 32);
  wide[2] = static_cast<uint32_t>(strb[1]);
  wide[3] = static_cast<uint32_t>(strb[1] >> 32);
}

// address of beat n of an INCR burst (first beat may be unaligned)
inline uint64_t incr_beat_address(uint64_t start, unsigned size, unsigned n) {
  uint64_t bytes = uint64_t{1} << size;
  if (n == 0) return start;
  return (start & ~(bytes - 1)) + n * bytes;
}

// a DUT master port seen from the slave model
struct AxiMasterPins {
  CData* awvalid;
  CData* awready;
  CData* awid;
  QData* awaddr;
  CData* awlen;
  CData* awsize;
  CData* awburst;
  CData* awuser;  // null on m_mem
  CData* wvalid;
  CData* wready;
  VlWide<kDataWords>* wdata;
  VlWide<4>* wstrb;
  CData* wlast;
  CData* bvalid;
  CData* bready;
  CData* bid;
  CData* bresp;
  CData* arvalid;
  CData* arready;
  CData* arid;
  QData* araddr;
  CData* arlen;
  CData* arsize;
  CData* arburst;
  CData* aruser;
  CData* rvalid;
  CData* rready;
  CData* rid;
  VlWide<kDataWords>* rdata;
  CData* rresp;
  CData* rlast;
};

constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespSlverr = 2;
constexpr uint8_t kRespDecerr = 3;

}  // namespace vgd
