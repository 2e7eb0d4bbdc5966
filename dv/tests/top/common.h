#pragma once

#include <algorithm>
#include <cstdio>
#include <cstdint>
#include <limits>
#include <string>
#include <vector>

#include "Vvgd_top.h"
#include "agent_model.h"
#include "drive.h"
#include "driver.h"
#include "env.h"
#include "hex.h"
#include "link.h"
#include "list_memory.h"
#include "lite.h"
#include "mem.h"
#include "scoreboard.h"
#include "sgl_builder.h"

namespace vgd {

constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

constexpr uint32_t kRegId = 0x0000;
constexpr uint32_t kRegVersion = 0x000c;
constexpr uint32_t kRegPowerPolicy = 0x0030;
constexpr uint32_t kRegEventStatus = 0x0050;
constexpr uint32_t kRegStaleCount = 0x0054;
constexpr uint32_t kRegDupCount = 0x0058;
constexpr uint32_t kRegRejectCount = 0x005c;
constexpr uint32_t kRegReplayCount = 0x0060;
constexpr uint32_t kRegIrqStatusLo = 0x0040;
constexpr uint32_t kRegIrqStatusHi = 0x0044;
constexpr uint32_t kRegReplayLimit = 0x0028;
constexpr uint32_t kRegPrgCredits = 0x002c;
constexpr uint32_t kRegPrgTimeout = 0x0034;
constexpr uint32_t kRegTimeoutCount = 0x0068;
constexpr uint32_t kRegPrgTimeoutCount = 0x006c;

constexpr uint32_t kIdValue = 0x5647'4401;
constexpr uint32_t kVersionValue = 0x0001'0001;
constexpr uint32_t kCapsSgl = 1u << 17;

constexpr uint32_t kEventRefused = 1u << 2;
constexpr uint32_t kEventReplay = 1u << 3;
constexpr uint32_t kEventPrgTimeout = 1u << 4;
constexpr uint32_t kEventPrgDrop = 1u << 5;

inline uint32_t ring_status_reg(unsigned ring) { return 0x1000 + 0x40 * ring + 0x24; }
inline uint32_t ring_head_reg(unsigned ring) { return 0x1000 + 0x40 * ring + 0x1c; }
inline uint32_t ring_ctrl_reg(unsigned ring) { return 0x1000 + 0x40 * ring + 0x18; }
inline uint32_t doorbell_reg(unsigned ring) { return 0x2000 + 4 * ring; }
inline uint32_t mailbox_reg(unsigned drive, uint32_t offset) { return 0x4000 + 0x80 * drive + offset; }

inline Descriptor read_descriptor(unsigned drive, uint32_t nsid, uint64_t slba, uint16_t nlb, uint64_t dst,
                                  uint64_t cpl, uint16_t tag, uint32_t pasid, bool irq = false) {
  Descriptor d;
  d.opcode = kOpcodeRead;
  d.flags = irq ? 1 : 0;
  d.drive = static_cast<uint8_t>(drive);
  d.nsid = nsid;
  d.slba = slba;
  d.nlb = nlb;
  d.pasid = pasid;
  d.dst_va = dst;
  d.cpl_va = cpl;
  d.cpl_tag = tag;
  return d;
}

// Hands out virtual ranges, physical frames in HBM or host memory, and
// completion slots, and maps them in the agent's page table.
class Buffers {
 public:
  // separate regions never share a virtual or physical byte
  Buffers(Driver& driver, uint32_t pasid, unsigned region = 0) : driver_(driver), pasid_(pasid) {
    next_va_ += uint64_t{region} << 36;
    next_local_ = driver.config().hbm_base + 0x0100'0000 + (uint64_t{region} << 31);
    next_host_ = 0x0000'0040'0000'0000ULL + (uint64_t{region} << 36);
  }

  // a mapped destination of the given size, offset bytes into a fresh page
  uint64_t destination(uint64_t bytes, PageSize size, bool host, uint64_t offset = 0) {
    uint64_t page = page_bytes(size);
    next_va_ = (next_va_ + page - 1) & ~(page - 1);
    uint64_t va = next_va_;
    uint64_t span = (offset + bytes + page - 1) & ~(page - 1);
    uint64_t& frames = host ? next_host_ : next_local_;
    frames = (frames + page - 1) & ~(page - 1);
    driver_.map(pasid_, va, frames, span, size);
    frames += span;
    next_va_ += span;
    return va + offset;
  }

  // one 16-byte record slot; a new completion page every 256 records
  uint64_t completion(bool host = false) {
    if (cpl_used_ == 256 || cpl_page_ == 0 || cpl_host_ != host) {
      cpl_page_ = destination(4096, PageSize::k4K, host);
      cpl_used_ = 0;
      cpl_host_ = host;
    }
    return cpl_page_ + 16 * cpl_used_++;
  }

  // moves the next destination to a multiple of bytes
  void align(uint64_t bytes) { next_va_ = (next_va_ + bytes - 1) & ~(bytes - 1); }

  uint32_t pasid() const { return pasid_; }

 private:
  Driver& driver_;
  uint32_t pasid_;
  uint64_t next_va_ = 0x7f00'0000'0000ULL;
  uint64_t next_local_;
  uint64_t next_host_;
  uint64_t cpl_page_ = 0;
  unsigned cpl_used_ = 0;
  bool cpl_host_ = false;
};

inline unsigned random_below(Env& env, unsigned bound) { return static_cast<unsigned>(env.rng()() % bound); }

inline bool ring_interrupt(Env& env, unsigned ring) {
  return (env.dut().irq_group >> (ring / 8)) & 1;
}

// drive latency for functional runs, in cycles
inline void set_drive_latency(Env& env, unsigned latency, unsigned jitter) {
  for (unsigned d = 0; d < 8; ++d) {
    env.drive(d).config().latency = latency;
    env.drive(d).config().latency_jitter = jitter;
  }
}

struct TrafficShape {
  std::vector<unsigned> rings = {0};
  uint8_t drives = 0xff;
  unsigned max_blocks = 256;      // 512-byte blocks per request
  bool mixed_pages = true;        // 4 KiB, 64 KiB and 2 MiB
  unsigned host_percent = 30;     // destinations upstream
  unsigned cpl_host_percent = 20;
  bool irq = true;
};

// posts count random requests spread over the shape's rings without ringing
// doorbells; returns the scoreboard ids
inline std::vector<unsigned> post_random(Env& env, Driver& driver, Buffers& buffers, unsigned count,
                                         const TrafficShape& shape) {
  std::vector<unsigned> ids;
  std::vector<unsigned> drives;
  for (unsigned d = 0; d < 8; ++d)
    if (shape.drives & (1u << d)) drives.push_back(d);
  for (unsigned i = 0; i < count; ++i) {
    unsigned ring = shape.rings[random_below(env, shape.rings.size())];
    unsigned drive = drives[random_below(env, drives.size())];
    unsigned blocks = 1 + random_below(env, shape.max_blocks);
    PageSize size = PageSize::k4K;
    if (shape.mixed_pages) size = static_cast<PageSize>(random_below(env, 3));
    bool host = random_below(env, 100) < shape.host_percent;
    uint64_t offset = 512 * random_below(env, 16);
    uint64_t dst = buffers.destination(uint64_t{blocks} * 512, size, host, offset);
    uint64_t cpl = buffers.completion(random_below(env, 100) < shape.cpl_host_percent);
    uint32_t nsid = 1 + random_below(env, 4);
    uint64_t slba = env.rng()() % (1ULL << 32);
    ids.push_back(driver.post(ring, read_descriptor(drive, nsid, slba, static_cast<uint16_t>(blocks - 1), dst, cpl,
                                                    static_cast<uint16_t>(i), buffers.pasid(), shape.irq)));
  }
  return ids;
}

// pages the agent moves are reported to the scoreboard, and bytes of replayed
// commands may be written twice in memory. Call after env.reset().
inline void follow_invalidations(Env& env) {
  env.agent().set_remap_observer([&env](uint32_t pasid, uint64_t va, uint64_t old_pa, uint64_t bytes) {
    env.lists().moved(pasid, va, old_pa, bytes);
    env.scoreboard().remapped(pasid, va, old_pa, bytes);
  });
  env.hbm().rewrite_expected = [&env](uint64_t pa) { return env.scoreboard().rewrite_expected(pa); };
  env.host().rewrite_expected = [&env](uint64_t pa) { return env.scoreboard().rewrite_expected(pa); };
}

// PRG_CREDITS and PRG_TIMEOUT, told to the agent and the reference model too
inline void set_prg_credits(Env& env, unsigned credits) {
  env.reg_write(kRegPrgCredits, credits);
  env.agent().options().prg_credits = credits;
  env.ref().setup().prg_credits = credits;
}

inline void set_prg_timeout(Env& env, uint32_t cycles) {
  env.reg_write(kRegPrgTimeout, cycles);
  env.agent().options().prg_timeout = cycles;
  env.ref().setup().prg_timeout = cycles;
}

// the worst invalidation latency of the test, on the result line
inline void invalidation_figure(Env& env, uint64_t minimum) {
  const Agent& agent = env.agent();
  const uint64_t count = agent.stats().invalidations;
  std::printf("FIGURE invalidation_latency: worst %llu cycles over %llu invalidations (bound 1,000 + drain)\n",
              static_cast<unsigned long long>(agent.stats().invalidation_max_latency),
              static_cast<unsigned long long>(count));
  env.note("worst latency beyond its drain " + std::to_string(agent.stats().invalidation_max_excess) +
           " cycles, at most " + std::to_string(agent.stats().max_itags_per_completion) +
           " itags in one completion, at most " + std::to_string(agent.stats().max_invalidations_outstanding) +
           " outstanding");
  env.check(count >= minimum, "only " + std::to_string(count) + " invalidations completed, want at least " +
                                  std::to_string(minimum));
}

// ats_treq handshakes, by cycle
class TranslationRequests : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  struct Request {
    uint64_t cycle = 0;
    uint32_t pasid = 0;
    uint64_t vpn = 0;
  };
  std::vector<Request> requests;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (dut.ats_treq_valid && dut.ats_treq_ready)
      requests.push_back({cycle, static_cast<uint32_t>(dut.ats_treq_pasid), static_cast<uint64_t>(dut.ats_treq_vpn)});
  }
  void reset() override { requests.clear(); }

  // requests for any 4 KiB page of [va, va + bytes) in pasid, from cycle since on
  unsigned count(uint32_t pasid, uint64_t va, uint64_t bytes, uint64_t since) const {
    unsigned found = 0;
    for (const Request& request : requests)
      if (request.cycle >= since && request.pasid == pasid && (request.vpn << 12) - va < bytes) ++found;
    return found;
  }
};

// every request has ended as predicted, with data and records checked directly too
inline void check_all(Env& env, Driver& driver, const std::vector<unsigned>& ids) {
  for (unsigned id : ids) {
    driver.check_data(id);
    driver.check_record(id);
  }
}

}  // namespace vgd
