#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "../agent/page_table.h"
#include "../ref/ref_model.h"
#include "mem.h"

namespace vgd {

// Scatter-gather lists in the two memories. Lists live on 4 KiB pages that
// hold nothing else, so a read of such a page on m_mem or m_up is a segment
// read. Each walk the scoreboard predicts gives the beats it may read, in list
// order, and a read is checked against them when the memory takes its AR.
class ListMemory {
 public:
  ListMemory(MemModel& hbm, MemModel& host, const PageTable& pages);

  // the local window, as the driver programmed it
  void set_window(uint64_t base, uint64_t limit) {
    window_base_ = base;
    window_limit_ = limit;
  }

  // a mapped 4 KiB page that holds lists only
  void add_page(uint32_t pasid, uint64_t va);
  bool list_page(uint32_t pasid, uint64_t va) const;
  // a list frame, at its current or an earlier mapping
  bool holds(uint64_t pa) const { return frames_.count(pa >> 12) != 0; }

  // writes descriptors at va through the page table
  void write(uint32_t pasid, uint64_t va, const std::vector<SglEntry>& entries);
  void write_bytes(uint32_t pasid, uint64_t va, const uint8_t* bytes, uint64_t count);
  // the agent moved a page: copy a list page to its new frame, as an operating
  // system does, and take reads at either frame
  void moved(uint32_t pasid, uint64_t va, uint64_t old_pa, uint64_t bytes);

  // the memory models answer list reads with the responses set here; a test
  // that probes with a second instance leaves them to the first
  void answer_reads();
  // every read of the beat at beat_va, at any frame of its page, is answered
  // with resp (SLVERR or DECERR)
  void fail_beat(uint32_t pasid, uint64_t beat_va, uint8_t resp = kRespSlverr);
  uint8_t response(uint32_t pasid, uint64_t beat_va) const;

  // a predicted walk and the beats it may read, in order
  void expect(unsigned request, uint32_t pasid, const std::vector<uint64_t>& beats);
  void clear_walks() { walks_.clear(); }

  // from the memory models: AR handshake and last R beat of a list read
  void read_issued(bool upstream, const MemRead& read, uint64_t cycle);
  void read_returned(bool upstream, const MemRead& read, uint8_t resp, uint64_t cycle);
  void reset();

  unsigned beats_read(unsigned request) const;
  // AR cycle of each beat the walk read, and the cycle its data returned (0 while outstanding)
  std::vector<uint64_t> read_cycles(unsigned request) const;
  std::vector<uint64_t> return_cycles(unsigned request) const;
  // a list page at a frame the page table does not hold yet, such as the
  // frame a page request will map
  void add_frame(uint32_t pasid, uint64_t va, uint64_t pa) { frames_[pa >> 12] = Frame{pasid, va & ~uint64_t{0xfff}}; }
  bool walk_idle(unsigned request) const;
  uint64_t reads = 0;
  uint64_t error_reads = 0;
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  struct Walk {
    uint32_t pasid = 0;
    std::vector<uint64_t> beats;
    size_t next = 0;
    bool outstanding = false;
    std::vector<uint64_t> cycles;
    std::vector<uint64_t> returns;
  };
  struct Frame {
    uint32_t pasid = 0;
    uint64_t va = 0;  // page base
  };
  struct InFlight {
    bool upstream = false;
    uint64_t address = 0;
    unsigned request = 0;
    bool walk = false;
  };

  void error(uint64_t cycle, const std::string& what);
  bool local(uint64_t pa) const { return pa >= window_base_ && pa < window_limit_; }
  MemModel& memory_of(uint64_t pa) { return local(pa) ? hbm_ : host_; }

  MemModel& hbm_;
  MemModel& host_;
  const PageTable& pages_;
  uint64_t window_base_ = 0;
  uint64_t window_limit_ = 0;
  std::map<uint64_t, Frame> frames_;  // by physical page number
  std::map<std::pair<uint32_t, uint64_t>, uint8_t> responses_;
  std::map<unsigned, Walk> walks_;  // by scoreboard request
  std::deque<InFlight> in_flight_;
  std::vector<std::string> errors_;
};

}  // namespace vgd
