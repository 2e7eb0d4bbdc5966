#include "Vvgd_top___024root.h"
#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;
constexpr unsigned kRing = 3;
constexpr unsigned kAtcGate = 1u << 3;

// counts the cycles in which a translation completion is the only input valid
// while the bridge runs with the ATC clock gate closed
struct TcplWakeProbe : ClockedModel {
  using ClockedModel::ClockedModel;
  uint64_t wakes = 0;

  void drive(Vvgd_top&) override {}

  void sample(Vvgd_top& dut) override {
    const unsigned open = dut.rootp->vgd_top__DOT__u_power_monitor__DOT__gates_open;
    const bool others = dut.s_axil_awvalid || dut.s_axil_wvalid || dut.s_axil_arvalid || dut.s_axi_awvalid ||
                        dut.s_axi_wvalid || dut.s_axi_arvalid || dut.ats_inv_valid || dut.ats_prgrsp_valid;
    if (dut.ats_tcpl_valid && !others && dut.qacceptn && !(open & kAtcGate)) ++wakes;
  }
};

}  // namespace

// with hysteresis 4 and 1,500-cycle translations, idle units are expected to
// close their gates while a request waits for its first translation
VGD_TEST(power_wake_translation) {
  TcplWakeProbe& probe = env.own<TcplWakeProbe>();
  Driver driver(env);
  Buffers buffers(driver, kPasid);
  env.reset();
  follow_invalidations(env);
  set_drive_latency(env, 200, 100);
  env.agent().options().latency = 1500;
  driver.bring_up();
  RingConfig config;
  config.pasid = kPasid;
  driver.setup_ring(kRing, config);
  env.reg_write(kRegPowerPolicy, (env.reg_read(kRegPowerPolicy) & ~0xffff'0001u) | (4u << 16));

  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 3; ++i) {
    const uint64_t dst = buffers.destination(8192, PageSize::k4K, i == 1);
    ids.push_back(driver.submit(kRing, read_descriptor(i, 1, 0x800 * i, 15, dst, buffers.completion(),
                                                       static_cast<uint16_t>(i), kPasid, true)));
    driver.wait({ids.back()}, 100'000);
  }
  check_all(env, driver, ids);

  env.check(probe.wakes > 0, "no translation completion met a closed ATC clock gate with no other valid offered");
  env.note(std::to_string(probe.wakes) + " cycles with ats_tcpl_valid alone and the ATC clock gate closed");
}

}  // namespace vgd
