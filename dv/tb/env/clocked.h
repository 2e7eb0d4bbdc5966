#pragma once

#include <cstdint>

class Vvgd_top;

namespace vgd {

// Per cycle: every drive(), eval, every sample(), clk high, eval, clk low,
// eval. drive() reads only outputs already settled; sample() sees the
// handshakes of the coming edge and touches no input.
struct ClockedModel {
  explicit ClockedModel(const uint64_t& cycle) : cycle(cycle) {}
  virtual ~ClockedModel() = default;

  virtual void drive(Vvgd_top& dut) = 0;
  virtual void sample(Vvgd_top& dut) = 0;

  // called once on the first cycle rst_n is low; drop all in-flight state
  virtual void reset() {}

  // nothing queued or outstanding, used to wait for quiet
  virtual bool idle() const { return true; }

  const uint64_t& cycle;
};

}  // namespace vgd
