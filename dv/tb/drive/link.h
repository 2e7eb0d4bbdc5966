#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "axi.h"
#include "clocked.h"

class Vvgd_top;

namespace vgd {

struct LinkWrite {
  uint64_t address = 0;
  uint8_t size = 7;
  uint16_t user = 0;  // requester ID
  bool payload = true;  // data, as opposed to a completion entry
  std::vector<Beat> beats;
  std::function<void()> taken;  // AW and last W beat accepted, B not yet seen
  std::function<void(uint8_t resp)> done;
};

struct LinkRead {
  uint64_t address = 0;
  uint8_t len = 0;
  uint8_t size = 7;
  uint16_t user = 0;
  std::function<void(const std::vector<Beat>& beats, uint8_t resp)> done;
};

// Link between the drives and s_axi. It keeps each source's writes in
// posting order, arbitrates round robin between sources per burst, and never
// waits on anything but s_axi itself.
class Link : public ClockedModel {
 public:
  Link(const uint64_t& cycle, unsigned sources, uint64_t seed);

  void post_write(unsigned source, LinkWrite write);
  void post_read(unsigned source, LinkRead read);
  // forget a source's writes and reads that have not reached s_axi yet
  void drop(unsigned source);

  void drive(Vvgd_top& dut) override;
  void sample(Vvgd_top& dut) override;
  void reset() override;
  bool idle() const override;

  // build a write of [address, address + bytes) with data from byte_at(offset)
  static LinkWrite make_write(uint64_t address, unsigned bytes, uint16_t user,
                              const std::function<uint8_t(unsigned offset)>& byte_at);

  // settings
  double aw_gap = 0.0;         // probability of holding back a new AW
  double w_gap = 0.0;          // probability of holding back a new W beat
  double ar_gap = 0.0;
  double b_stall = 0.0;        // probability that BREADY is low
  double r_stall = 0.0;
  double bytes_per_cycle = 0;  // W payload rate limit, 0 for none
  unsigned ids_per_source = 4;
  unsigned read_ids = 4;       // AR IDs per source, 1 gives every read the same ID
  unsigned max_aw_ahead = 8;   // AWs issued before their W data

  // counters
  uint64_t writes_issued = 0;
  uint64_t write_bytes = 0;     // strobed bytes accepted
  uint64_t payload_bytes = 0;   // of which data
  uint64_t w_beats = 0;
  uint64_t w_valid_cycles = 0;  // WVALID high
  uint64_t w_blocked_cycles = 0;  // WVALID high and WREADY low
  uint64_t wready_low_cycles = 0;
  uint64_t aw_blocked_cycles = 0;
  uint64_t cycles = 0;
  uint64_t slverr_writes = 0;
  uint64_t r_beats = 0;
  uint64_t r_okay_beats = 0;
  uint64_t r_stalled_cycles = 0;  // RVALID high, RREADY low
  uint64_t ar_blocked_cycles = 0;
  uint64_t last_ar_cycle = 0;  // cycle of the latest AR handshake
  unsigned read_limit = 0;     // reads the bridge may hold at once, 0 for no check
  unsigned max_reads_outstanding = 0;
  uint64_t ar_handshakes = 0;

  const std::vector<std::string>& errors() const { return errors_; }
  size_t pending_writes(unsigned source) const { return write_queue_[source].size(); }

 private:
  struct Issued {
    LinkWrite write;
    unsigned source;
  };
  struct WaitB {
    uint8_t id = 0;
    LinkWrite write;
    bool address_done = false;
    bool data_done = false;
  };
  struct ReadIssued {
    uint8_t id = 0;
    LinkRead read;
    std::vector<Beat> beats;
    uint8_t resp = 0;
  };

  void error(const std::string& what);
  bool chance(double probability);
  static void check_taken(WaitB& wait);
  int next_source(const std::vector<std::deque<LinkWrite>>& queues, unsigned& pointer);
  int next_read_source();

  unsigned sources_;
  std::mt19937_64 rng_;
  std::vector<std::deque<LinkWrite>> write_queue_;
  std::vector<std::deque<LinkRead>> read_queue_;
  std::vector<unsigned> next_id_;
  unsigned write_pointer_ = 0;
  unsigned read_pointer_ = 0;

  // channel state
  bool aw_valid_ = false;
  WaitB* aw_ = nullptr;  // burst on AW, already queued for W and B
  std::deque<std::pair<uint8_t, WaitB*>> w_queue_;  // AW presented, data pending
  unsigned w_beat_ = 0;
  bool w_valid_ = false;
  bool ar_valid_ = false;
  uint8_t ar_id_ = 0;
  LinkRead ar_;
  bool b_ready_ = true;
  bool r_ready_ = true;
  double credit_ = 0;

  std::deque<WaitB> b_wait_;  // in AW order, all IDs together
  std::deque<ReadIssued> r_wait_;  // in AR order
  std::vector<std::string> errors_;
};

}  // namespace vgd
