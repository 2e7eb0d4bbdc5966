#pragma once

#include <array>
#include <string>

#include "common.h"

namespace vgd {

// offers one translation completion for a request that was never sent
class TcplPoke : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  bool armed = false;
  bool accepted = false;
  uint64_t accepted_at = kNever;

  void drive(Vvgd_top& dut) override {
    if (!armed) return;
    dut.ats_tcpl_valid = 1;
    dut.ats_tcpl_id = 7;
    dut.ats_tcpl_status = 0;
    dut.ats_tcpl_ppn = 0x123456;
    dut.ats_tcpl_page_size = 0;
    dut.ats_tcpl_read = 1;
    dut.ats_tcpl_write = 1;
  }
  void sample(Vvgd_top& dut) override {
    if (armed && dut.ats_tcpl_ready) {
      armed = false;
      accepted = true;
      accepted_at = cycle;
    }
  }
  void reset() override { armed = false; }
};

// offers one page-request group response for a group that was never opened
class PrgrspPoke : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  bool armed = false;
  uint64_t accepted_at = kNever;
  uint32_t prg_index = 0x1a5;
  uint32_t pasid = 17;

  void drive(Vvgd_top& dut) override {
    if (!armed) return;
    dut.ats_prgrsp_valid = 1;
    dut.ats_prgrsp_prg_index = prg_index;
    dut.ats_prgrsp_pasid = pasid;
    dut.ats_prgrsp_code = 0;
  }
  void sample(Vvgd_top& dut) override {
    if (armed && dut.ats_prgrsp_ready) {
      armed = false;
      accepted_at = cycle;
    }
  }
  void reset() override { armed = false; }
};

// the page requests taken, and the group of the last one
class PrqWatch : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  uint64_t taken = 0;
  uint32_t prg_index = 0;
  uint32_t pasid = 0;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (!dut.ats_prq_valid || !dut.ats_prq_ready) return;
    ++taken;
    prg_index = dut.ats_prq_prg_index;
    pasid = dut.ats_prq_pasid;
  }
};

// first offer and first transfer on every input port; owned after the other
// models, so drive() sees the valids they set for the cycle
class InputWatch : public ClockedModel {
 public:
  enum Input { kLiteAw, kLiteW, kLiteAr, kInboundAw, kInboundW, kInboundAr, kTcpl, kInv, kPrgrsp, kInputs };

  InputWatch(const uint64_t& cycle, Env& env) : ClockedModel(cycle), env_(env) { clear(); }

  std::array<uint64_t, kInputs> offered{};
  std::array<uint64_t, kInputs> taken{};
  std::array<unsigned, kInputs> offered_in_reset{};

  void clear() {
    offered.fill(kNever);
    taken.fill(kNever);
    offered_in_reset.fill(0);
  }

  void drive(Vvgd_top& dut) override {
    const std::array<uint8_t, kInputs> valid = valids(dut);
    for (unsigned n = 0; n < kInputs; ++n) {
      if (!valid[n]) continue;
      if (offered[n] == kNever) offered[n] = cycle;
      if (env_.in_reset()) ++offered_in_reset[n];
    }
  }

  void sample(Vvgd_top& dut) override {
    const std::array<uint8_t, kInputs> valid = valids(dut);
    const std::array<uint8_t, kInputs> ready = {dut.s_axil_awready, dut.s_axil_wready, dut.s_axil_arready,
                                             dut.s_axi_awready,  dut.s_axi_wready,  dut.s_axi_arready,
                                             dut.ats_tcpl_ready, dut.ats_inv_ready, dut.ats_prgrsp_ready};
    for (unsigned n = 0; n < kInputs; ++n)
      if (valid[n] && ready[n] && taken[n] == kNever) taken[n] = cycle;
  }

  static const char* name(unsigned input) {
    static const char* const names[kInputs] = {"s_axil AW", "s_axil W", "s_axil AR", "s_axi AW",   "s_axi W",
                                               "s_axi AR",  "ats_tcpl", "ats_inv",   "ats_prgrsp"};
    return names[input];
  }

 private:
  static std::array<uint8_t, kInputs> valids(const Vvgd_top& dut) {
    return {dut.s_axil_awvalid, dut.s_axil_wvalid, dut.s_axil_arvalid, dut.s_axi_awvalid,  dut.s_axi_wvalid,
            dut.s_axi_arvalid,  dut.ats_tcpl_valid, dut.ats_inv_valid,  dut.ats_prgrsp_valid};
  }

  Env& env_;
};

// an aperture write and a two-beat read that the register values at reset refuse
struct InboundProbe {
  uint8_t write_resp = 0xff;
  uint8_t read_resp = 0xff;
  bool read_zero = false;

  void post(Env& env) {
    LinkWrite write = Link::make_write(0x1000, 256, 0x0108, [](unsigned offset) { return uint8_t(offset); });
    write.done = [this](uint8_t resp) { write_resp = resp; };
    env.link().post_write(1, std::move(write));
    LinkRead read;
    read.address = 0x0800'0000;
    read.len = 1;
    read.user = 0x0108;
    read.done = [this](const std::vector<Beat>& beats, uint8_t resp) {
      read_resp = resp;
      read_zero = true;
      for (const Beat& beat : beats)
        for (uint8_t byte : beat.data) read_zero = read_zero && byte == 0;
    };
    env.link().post_read(1, std::move(read));
  }

  bool done() const { return write_resp != 0xff && read_resp != 0xff; }

  void check(Env& env) {
    env.run_until([this] { return done(); }, 200, "inbound responses after reset");
    env.check(write_resp == kRespSlverr || write_resp == kRespDecerr,
              "inbound write after reset answered " + std::to_string(write_resp));
    env.check(read_resp == kRespSlverr || read_resp == kRespDecerr,
              "inbound read after reset answered " + std::to_string(read_resp));
    env.check(read_zero, "refused read returned non-zero data");
  }
};

// a transfer on every input port: a register write, a refused inbound write and read, a
// translation completion, a page response and an invalidation
struct PortOffers {
  TcplPoke& tcpl;
  PrgrspPoke& prgrsp;
  InboundProbe inbound;
  bool lite_done = false;
  uint8_t lite_resp = 0xff;
  size_t invalidations = 0;
  uint32_t pasid;

  explicit PortOffers(Env& env, uint32_t pasid = 17)
      : tcpl(env.own<TcplPoke>()), prgrsp(env.own<PrgrspPoke>()), pasid(pasid) {}

  void post(Env& env, uint32_t reg, uint32_t value) {
    env.lite().post_write(reg, value, [this](uint32_t, uint8_t r) {
      lite_done = true;
      lite_resp = r;
    });
    inbound.post(env);
    tcpl.armed = true;
    prgrsp.armed = true;
    invalidations = env.agent().invalidations_done().size();
    env.check(env.agent().invalidate_pasid(pasid), "invalidation queue full");
  }

  void finish(Env& env) {
    env.run_until([&] { return lite_done; }, 100, "register write after reset");
    inbound.check(env);
    env.run_until([&] { return tcpl.accepted && prgrsp.accepted_at != kNever; }, 100,
                  "completion and page response after reset");
    env.run_until([&] { return env.agent().invalidations_done().size() > invalidations; }, 2000,
                  "invalidation after reset to complete");
  }

  // what: how the offers met the reset, for the messages
  void check_taken(Env& env, const InputWatch& watch, uint64_t first, const std::string& what) {
    env.check(watch.taken[InputWatch::kLiteAw] == first && watch.taken[InputWatch::kLiteW] == first,
              "register write " + what + " not accepted in the first cycle after reset");
    env.check(lite_resp == kRespOkay, "register write " + what + " answered " + std::to_string(lite_resp));
    env.check(watch.taken[InputWatch::kTcpl] == first + 1, "translation completion " + what + " taken in cycle " +
                                                               std::to_string(watch.taken[InputWatch::kTcpl]) +
                                                               ", first cycle " + std::to_string(first));
    env.check(watch.taken[InputWatch::kInv] <= first + 1,
              "invalidation " + what + " taken in cycle " + std::to_string(watch.taken[InputWatch::kInv]));
    env.check(watch.taken[InputWatch::kPrgrsp] <= first + 1,
              "page response " + what + " taken in cycle " + std::to_string(watch.taken[InputWatch::kPrgrsp]));
  }

  void check_counts(Env& env) {
    env.check(env.reg_read(kRegRejectCount) == 2, "REJECT_COUNT not 2 after two refused accesses");
    const uint32_t events = env.reg_read(kRegEventStatus);
    env.check(events == (kEventRefused | kEventPrgDrop),
              "EVENT_STATUS " + hex(events) + " after a refused write and read and a response for no group");
  }
};

}  // namespace vgd
