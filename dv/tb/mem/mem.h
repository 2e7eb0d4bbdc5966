#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "axi.h"
#include "clocked.h"

class Vvgd_top;

namespace vgd {

// a write burst as the slave saw it, handed to hooks
struct MemWrite {
  uint8_t id = 0;
  uint64_t address = 0;
  uint8_t len = 0;
  uint8_t size = 0;
  uint8_t burst = 0;
  uint8_t user = 0;
  uint8_t resp = kRespOkay;
  uint64_t aw_cycle = 0;      // AW handshake
  uint64_t last_w_cycle = 0;  // WLAST handshake
  uint64_t b_cycle = 0;       // B handshake, 0 until acknowledged
  std::vector<uint64_t> beat_address;
  std::vector<Beat> beats;

  uint64_t strobed_bytes() const;
  // lowest and one past the highest strobed byte address
  uint64_t first_byte() const;
  uint64_t end_byte() const;
  // bytes from address to the end of the last beat
  uint64_t span() const;
  // flattened from address over span(), enables one byte per byte
  void flatten(std::vector<uint8_t>& data, std::vector<uint8_t>& enables) const;
};

struct MemRead {
  uint8_t id = 0;
  uint64_t address = 0;
  uint8_t len = 0;
  uint8_t size = 0;
  uint8_t burst = 0;
  uint8_t user = 0;
  uint64_t ar_cycle = 0;
};

struct MemConfig {
  std::string name;
  unsigned write_latency = 20;   // last W to B, cycles
  unsigned read_latency = 40;    // AR to first R
  unsigned latency_jitter = 8;
  double aw_stall = 0.0;         // probability that AWREADY is low in a cycle
  double w_stall = 0.0;
  double ar_stall = 0.0;
  double b_stall = 0.0;          // probability of holding back BVALID
  double r_stall = 0.0;
  unsigned max_writes = 64;      // bursts accepted and not yet answered
  unsigned max_reads = 64;
  bool reorder = true;           // out of order B and R between IDs
  bool doorbells = false;        // untranslated AWUSER writes go to the doorbell hook
};

// sparse byte store with one acknowledgment record per byte
class MemStore {
 public:
  struct Page {
    std::array<uint8_t, 4096> data{};
    std::array<uint32_t, 4096> ack_cycle{};  // cycle of the B that wrote it
    std::array<uint8_t, 4096> writes{};      // data writes, saturating
  };

  uint8_t read(uint64_t address) const;
  void fill(uint64_t address, const uint8_t* bytes, uint64_t count);  // backdoor
  void read_block(uint64_t address, uint8_t* bytes, uint64_t count) const;
  bool written(uint64_t address) const;
  unsigned write_count(uint64_t address) const;
  uint32_t ack_cycle(uint64_t address) const;
  void clear() { pages_.clear(); }

  Page& page(uint64_t address);
  const Page* find(uint64_t address) const;

 private:
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
};

class MemModel : public ClockedModel {
 public:
  MemModel(const uint64_t& cycle, const AxiMasterPins& pins, MemConfig config, uint64_t seed);

  void drive(Vvgd_top& dut) override;
  void sample(Vvgd_top& dut) override;
  void reset() override;
  bool idle() const override;

  MemConfig& config() { return config_; }
  MemStore& store() { return store_; }
  const MemStore& store() const { return store_; }

  // a region in which a byte may be written more than once (records, rings)
  void allow_rewrite(uint64_t address, uint64_t bytes);
  bool rewrite_allowed(uint64_t address) const;
  // asked for bytes outside those regions, for example by a scoreboard that knows of replays
  std::function<bool(uint64_t address)> rewrite_expected;

  // answer SLVERR to the next count writes or reads that touch [address, address + bytes)
  void inject_write_error(uint64_t address, uint64_t bytes, unsigned count = 1);
  void inject_read_error(uint64_t address, uint64_t bytes, unsigned count = 1, uint8_t resp = kRespSlverr);

  // hooks; on_write_address at the AW handshake (no data yet), on_write_issue
  // at WLAST, on_write_ack at the B handshake
  std::function<void(const MemWrite&)> on_write_address;
  std::function<void(const MemWrite&)> on_write_issue;
  std::function<void(const MemWrite&)> on_write_ack;
  std::function<void(const MemRead&)> on_read;
  // at the last R beat of a read, with the response it carried
  std::function<void(const MemRead&, uint8_t resp)> on_read_done;
  std::function<void(uint64_t address, uint32_t value)> on_doorbell;
  // asked at each AR with no injected error, for a response of the test's choosing
  std::function<uint8_t(uint64_t address)> read_response;

  // protocol or content errors found by the model, in order
  const std::vector<std::string>& errors() const { return errors_; }

  // traffic counters
  uint64_t write_bursts = 0;
  uint64_t write_bytes = 0;
  uint64_t read_bursts = 0;
  uint64_t read_beats = 0;
  uint64_t read_error_bursts = 0;
  unsigned max_reads_outstanding = 0;
  uint64_t doorbells = 0;
  uint64_t aw_stall_cycles = 0;  // AWVALID high, AWREADY low
  uint64_t w_stall_cycles = 0;
  uint64_t ar_stall_cycles = 0;  // ARVALID high, ARREADY low

 private:
  struct PendingWrite {
    uint64_t serial = 0;
    MemWrite write;
    unsigned beats_seen = 0;
    bool complete = false;
    uint64_t ready_cycle = 0;
  };
  struct PendingRead {
    uint64_t serial = 0;
    MemRead read;
    unsigned beats_sent = 0;
    uint64_t ready_cycle = 0;
    uint8_t resp = kRespOkay;
  };
  struct Injection {
    uint64_t address;
    uint64_t bytes;
    unsigned count;
    uint8_t resp = kRespSlverr;
  };

  void error(const std::string& what);
  bool chance(double probability);
  unsigned latency(unsigned base);
  void commit(MemWrite& write);
  // the response of the injection taken, kRespOkay for none
  uint8_t take_injection(std::vector<Injection>& list, uint64_t address, uint64_t bytes);
  PendingWrite* pick_write_response();
  PendingRead* pick_read_response();
  PendingWrite* find_write(uint64_t serial);
  PendingRead* find_read(uint64_t serial);

  AxiMasterPins pins_;
  MemConfig config_;
  std::mt19937_64 rng_;
  MemStore store_;
  std::vector<std::pair<uint64_t, uint64_t>> rewrite_;
  std::vector<Injection> write_errors_;
  std::vector<Injection> read_errors_;
  std::deque<PendingWrite> writes_;  // in AW order
  std::deque<Beat> early_w_;         // W beats ahead of their AW
  std::deque<PendingRead> reads_;
  std::vector<std::string> errors_;

  // outputs chosen in drive(), held until the handshake
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool ar_ready_ = false;
  uint64_t serial_ = 0;
  uint64_t b_serial_ = 0;  // write whose B is on the bus, 0 for none
  uint64_t r_serial_ = 0;
};

}  // namespace vgd
