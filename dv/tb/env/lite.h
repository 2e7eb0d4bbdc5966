#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>

#include "clocked.h"

class Vvgd_top;

namespace vgd {

// AXI4-Lite master, one transfer at a time in posting order
class LiteMaster : public ClockedModel {
 public:
  struct Op {
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
    uint8_t strobe = 0xf;
    std::function<void(uint32_t data, uint8_t resp)> done;
  };

  LiteMaster(const uint64_t& cycle, uint64_t seed) : ClockedModel(cycle), rng_(seed) {}

  void post(Op op) { queue_.push_back(std::move(op)); }
  void post_write(uint32_t address, uint32_t data, std::function<void(uint32_t, uint8_t)> done = nullptr);
  void post_read(uint32_t address, std::function<void(uint32_t, uint8_t)> done);

  void drive(Vvgd_top& dut) override;
  void sample(Vvgd_top& dut) override;
  void reset() override;
  bool idle() const override { return queue_.empty() && !active_; }

  double ready_stall = 0.0;  // probability that BREADY or RREADY is low
  uint64_t transfers = 0;
  uint64_t address_cycle = 0;  // last AW or AR handshake
  uint64_t data_cycle = 0;     // last W handshake

 private:
  std::mt19937_64 rng_;
  std::deque<Op> queue_;
  bool active_ = false;
  Op current_;
  bool address_done_ = false;
  bool data_done_ = false;
  bool response_ready_ = false;
};

}  // namespace vgd
