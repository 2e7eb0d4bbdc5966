#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;

// offers one translation completion for a request that was never sent
class TcplPoke : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  bool armed = false;
  bool accepted = false;
  uint64_t offered = 0;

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
    }
    ++offered;
  }
  void reset() override { armed = false; }
};

struct Phase {
  Driver& driver;
  Buffers buffers;
  std::vector<unsigned> ids;
  Phase(Driver& d, uint32_t pasid) : driver(d), buffers(d, pasid) {}
};

void bring_up_rings(Env& env, Driver& driver) {
  driver.bring_up();
  for (unsigned ring : {1u, 20u, 42u}) {
    RingConfig config;
    config.pasid = kPasid;
    config.size_log2 = 7;
    config.credit = 48;
    driver.setup_ring(ring, config);
  }
  (void)env;
}

std::vector<unsigned> start_traffic(Env& env, Driver& driver, Buffers& buffers, unsigned count) {
  TrafficShape shape;
  shape.rings = {1, 20, 42};
  shape.max_blocks = 128;
  auto ids = post_random(env, driver, buffers, count, shape);
  for (unsigned ring : shape.rings) driver.doorbell(ring);
  return ids;
}

// reset asserted at a random point of running traffic, then an access on every
// port in the first cycle after it, then a full second phase that must be clean
void reset_under_traffic(Env& env) {
  TcplPoke& poke = env.own<TcplPoke>();
  env.reset();
  set_drive_latency(env, 200, 600);

  Driver driver(env);
  bring_up_rings(env, driver);
  Buffers first(driver, kPasid);
  auto abandoned = start_traffic(env, driver, first, 80);
  env.step(1500 + random_below(env, 4000));
  unsigned done_before = 0;
  for (unsigned id : abandoned) done_before += env.scoreboard().done(id);
  env.note("reset with " + std::to_string(abandoned.size() - done_before) + " requests open");

  env.assert_reset();
  env.step(16 + random_below(env, 8));
  env.release_reset();

  // first cycle after reset: a register write, an inbound write and read, a completion
  bool lite_done = false;
  uint8_t lite_resp = 0xff;
  env.lite().post_write(0x0028, 0x7, [&](uint32_t, uint8_t resp) {
    lite_done = true;
    lite_resp = resp;
  });
  uint8_t write_resp = 0xff;
  uint8_t read_resp = 0xff;
  bool read_zero = false;
  LinkWrite write = Link::make_write(0x1000, 256, 0x0108, [](unsigned offset) { return uint8_t(offset); });
  write.done = [&](uint8_t resp) { write_resp = resp; };
  env.link().post_write(1, std::move(write));
  LinkRead read;
  read.address = 0x0800'0000;
  read.len = 1;
  read.user = 0x0108;
  read.done = [&](const std::vector<Beat>& beats, uint8_t resp) {
    read_resp = resp;
    read_zero = true;
    for (const Beat& beat : beats)
      for (uint8_t byte : beat.data) read_zero = read_zero && byte == 0;
  };
  env.link().post_read(1, std::move(read));
  poke.armed = true;

  uint64_t release = env.cycle();
  env.run_until([&] { return lite_done; }, 100, "register write after reset");
  env.check(env.lite().address_cycle == release && env.lite().data_cycle == release,
            "register write not accepted in the first cycle after reset");
  env.check(lite_resp == kRespOkay, "register write in the first cycle after reset answered " + std::to_string(lite_resp));
  env.check(env.reg_read(0x0028) == 0x7, "REPLAY_LIMIT write in the first cycle after reset was lost");
  env.run_until([&] { return write_resp != 0xff && read_resp != 0xff; }, 200, "inbound responses after reset");
  env.check(write_resp == kRespSlverr || write_resp == kRespDecerr,
            "inbound write after reset answered " + std::to_string(write_resp));
  env.check(read_resp == kRespSlverr || read_resp == kRespDecerr,
            "inbound read after reset answered " + std::to_string(read_resp));
  env.check(read_zero, "refused read returned non-zero data");
  env.run_until([&] { return poke.accepted; }, 200, "translation completion to be accepted after reset");

  // registers are back at reset
  env.check(env.reg_read(0x0008) == 0, "CTRL not at reset value");
  env.check(env.reg_read(0x0010) == 0, "APERTURE_LO not at reset value");
  env.check(env.reg_read(0x1000 + 0x40 * 20 + 0x14) == 0, "ring 20 CREDIT not at reset value");
  env.check(env.reg_read(0x3000 + 0x80 * 3) == 0, "drive 3 CTRL not at reset value");
  env.check(env.reg_read(0x005c) >= 2, "REJECT_COUNT did not count the refused accesses");
  env.check(env.reg_read(kRegEventStatus) & 4, "EVENT_STATUS[2] not set by the refused accesses");

  // the first phase is abandoned; a new scoreboard sees only the second
  env.restart_scoreboard();
  Driver again(env);
  bring_up_rings(env, again);
  Buffers second(again, kPasid, 1);
  auto ids = start_traffic(env, again, second, 60);
  again.wait(ids, 1'000'000);
  check_all(env, again, ids);
}

}  // namespace

VGD_TEST(reset_mid_traffic) { reset_under_traffic(env); }

}  // namespace vgd
