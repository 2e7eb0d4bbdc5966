#pragma once

#include <functional>
#include <random>
#include <string>
#include <vector>

#include "common.h"

namespace vgd {

constexpr uint32_t kSglPasid = 17;

// pages moved by the agent keep their contents when they hold lists or the
// sources of WRITE requests, as an operating system copies a page it migrates
inline void follow_list_moves(Env& env) {
  follow_invalidations(env);
  env.agent().set_remap_observer([&env](uint32_t pasid, uint64_t va, uint64_t old_pa, uint64_t bytes) {
    env.lists().moved(pasid, va, old_pa, bytes);
    if (env.scoreboard().source_page(pasid, va, bytes)) {
      const Translation now = env.agent().translate(pasid, va);
      for (uint64_t o = 0; o < bytes; ++o) {
        MemModel& from = env.ref().route(old_pa + o) == Port::kMem ? env.hbm() : env.host();
        MemModel& to = env.ref().route(now.physical(va + o)) == Port::kMem ? env.hbm() : env.host();
        const uint8_t value = from.store().read(old_pa + o);
        to.store().fill(now.physical(va + o), &value, 1);
      }
    }
    env.scoreboard().remapped(pasid, va, old_pa, bytes);
  });
}

// one ring per entry of rings, every drive enabled, lists and buffers of one PASID
struct SglBench {
  Env& env;
  Driver driver;
  Buffers buffers;
  SglBuilder lists;
  std::vector<unsigned> rings;
  uint32_t seed = 1;

  SglBench(Env& e, const DriverConfig& config = {}, std::vector<unsigned> ring_list = {3})
      : env(e), driver(e), buffers(driver, kSglPasid), lists(e, driver, kSglPasid), rings(std::move(ring_list)) {
    env.reset();
    follow_list_moves(env);
    set_drive_latency(env, 300, 200);
    driver.bring_up(config);
    for (unsigned ring : rings) {
      RingConfig ring_config;
      ring_config.pasid = kSglPasid;
      ring_config.size_log2 = 7;
      driver.setup_ring(ring, ring_config);
    }
  }

  unsigned lba_bytes() const { return 1u << driver.config().lba_shift; }

  // the request of a list of entries in segments, READ unless write is set
  Descriptor request(const SglList& list, unsigned drive, uint64_t slba, uint64_t bytes, uint16_t tag,
                     bool write = false) {
    const uint16_t nlb = static_cast<uint16_t>(bytes / lba_bytes() - 1);
    return lists.descriptor(list, drive, write ? 2 : 1, slba, nlb, buffers.completion(), tag, true, write);
  }

  // fills the Data Blocks of a WRITE request's list with a source pattern
  void fill(const std::vector<SglEntry>& entries) {
    for (const SglEntry& entry : entries)
      if (entry.type() == kSglDataBlock && entry.length != 0)
        driver.fill_source(kSglPasid, entry.address, entry.length, seed++);
  }

  void doorbells() {
    for (unsigned ring : rings) driver.doorbell(ring);
  }

  // the walk read every beat it needed and no other, which the memory models
  // check read by read
  void check_beats(unsigned id) {
    const Prediction& p = env.scoreboard().prediction(id);
    if (!p.sgl || p.walk_end != WalkEnd::kLength) return;
    const unsigned read = env.lists().beats_read(id);
    env.check(read == p.segment_beats.size(), "request " + std::to_string(id) + " read " + std::to_string(read) +
                                                  " list beats, want " + std::to_string(p.segment_beats.size()));
  }

  void check(const std::vector<unsigned>& ids) {
    check_all(env, driver, ids);
    for (unsigned id : ids) check_beats(id);
  }
};

// the transfer offset of every Data Block in a list, for tests that look at
// where a list's bytes went
inline uint64_t sgl_bytes(const std::vector<SglEntry>& entries) {
  uint64_t total = 0;
  for (const SglEntry& entry : entries)
    if (entry.type() == kSglDataBlock || entry.type() == kSglBitBucket) total += entry.length;
  return total;
}

// the walk as the model predicts it, for messages
inline std::string describe_walk(const Prediction& p) {
  static const char* const ends[] = {"length", "broken rule", "short list", "read error", "segment fault", "data fault"};
  std::string text = std::string("walk ends at ") + ends[static_cast<unsigned>(p.walk_end)] + ", " +
                     std::to_string(p.commands.size()) + " commands, " + std::to_string(p.segment_beats.size()) +
                     " beats, record " + p.expected.text() + ", cases";
  for (unsigned c = 0; c < kCaseCount; ++c)
    if (p.cases[c]) text += std::string(" ") + sgl_case_name(c);
  return text;
}

// the prediction holds the walker cases the test means to reach
inline void expect_cases(Env& env, unsigned id, std::initializer_list<unsigned> cases) {
  const Prediction& p = env.scoreboard().prediction(id);
  for (unsigned c : cases)
    env.check(p.cases[c], "request " + std::to_string(id) + " does not reach the walker case " + sgl_case_name(c) +
                              " it was built for (" + describe_walk(p) + ")");
}

}  // namespace vgd
