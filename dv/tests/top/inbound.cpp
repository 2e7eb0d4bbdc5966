#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;

struct Outcome {
  std::string what;
  uint8_t want = 0;
  uint8_t seen = 0xff;
  bool zero = true;
};

// replaces AxBURST of the link's next write and next read with its own values
class BurstOverride : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  bool write_armed = false;
  bool read_armed = false;
  uint8_t burst = 0;

  void drive(Vvgd_top& dut) override {
    if (write_armed && dut.s_axi_awvalid) dut.s_axi_awburst = burst;
    if (read_armed && dut.s_axi_arvalid) dut.s_axi_arburst = burst;
  }
  void sample(Vvgd_top& dut) override {
    if (dut.s_axi_awvalid && dut.s_axi_awready) write_armed = false;
    if (dut.s_axi_arvalid && dut.s_axi_arready) read_armed = false;
  }
  void reset() override { write_armed = read_armed = false; }
};

}  // namespace

// accesses the inbound rules refuse, each from an idle bridge with drives
// enabled: the response, zero read data and REJECT_COUNT; then a normal request
VGD_TEST(inbound_refused_accesses) {
  env.reset();
  Driver driver(env);
  driver.bring_up();
  RingConfig ring;
  ring.pasid = kPasid;
  driver.setup_ring(9, ring);
  const uint64_t aperture = driver.config().aperture;
  const uint16_t drive1 = env.drive(1).config().requester;
  auto byte = [](unsigned offset) { return static_cast<uint8_t>(offset * 7); };

  uint32_t rejects_before = env.reg_read(kRegRejectCount);
  std::vector<Outcome> outcomes;
  outcomes.reserve(32);
  auto write = [&](const std::string& what, uint8_t want, LinkWrite w) {
    outcomes.push_back({what, want});
    Outcome* outcome = &outcomes.back();
    w.done = [outcome](uint8_t resp) { outcome->seen = resp; };
    env.link().post_write(1, std::move(w));
  };
  auto read = [&](const std::string& what, uint8_t want, uint64_t address, uint8_t len, uint8_t size, uint16_t user) {
    outcomes.push_back({what, want});
    Outcome* outcome = &outcomes.back();
    LinkRead r;
    r.address = address;
    r.len = len;
    r.size = size;
    r.user = user;
    r.done = [outcome](const std::vector<Beat>& beats, uint8_t resp) {
      outcome->seen = resp;
      for (const Beat& beat : beats)
        for (uint8_t b : beat.data) outcome->zero = outcome->zero && b == 0;
    };
    env.link().post_read(1, std::move(r));
  };

  const uint64_t window = aperture + (uint64_t{500} << 17);
  write("write outside the aperture", kRespDecerr, Link::make_write(aperture - 0x1000, 128, drive1, byte));
  write("write from an unknown requester", kRespSlverr, Link::make_write(window, 128, 0x7777, byte));
  LinkWrite narrow = Link::make_write(window, 64, drive1, byte);
  narrow.size = 6;
  write("write with AxSIZE 6", kRespSlverr, std::move(narrow));
  write("write of five beats", kRespSlverr, Link::make_write(window, 640, drive1, byte));
  write("write crossing 4 KiB", kRespSlverr, Link::make_write(window + 0xf80, 256, drive1, byte));
  write("write to a tag with no command", kRespSlverr, Link::make_write(window + 0x200, 256, drive1, byte));
  write("partial CQ entry", kRespSlverr, Link::make_write(driver.chunk(1) + 0x2000, 8, drive1, byte));
  write("write to another drive's CQ", kRespSlverr, Link::make_write(driver.chunk(2) + 0x2000, 16, drive1, byte));
  write("write to a reserved chunk offset", kRespSlverr, Link::make_write(driver.chunk(1) + 0x6000, 16, drive1, byte));
  read("read outside the aperture", kRespDecerr, aperture + (uint64_t{1} << 27), 0, 7, drive1);
  read("read from an unknown requester", kRespSlverr, driver.chunk(1), 0, 7, 0x7777);
  read("read of a data window", kRespSlverr, window, 1, 7, drive1);
  read("read of a free tag's PRP list", kRespSlverr, driver.chunk(3) + 0x8000 + 256 * 5, 1, 7,
       env.drive(3).config().requester);
  read("read of another drive's SQ", kRespSlverr, driver.chunk(2), 0, 7, drive1);
  read("read with AxSIZE 6", kRespSlverr, driver.chunk(1), 0, 6, drive1);
  read("read of a reserved chunk offset", kRespSlverr, driver.chunk(1) + 0x5000, 0, 7, drive1);

  env.run_until(
      [&] {
        for (const Outcome& outcome : outcomes)
          if (outcome.seen == 0xff) return false;
        return true;
      },
      5'000, "responses to the refused accesses");
  for (const Outcome& outcome : outcomes) {
    env.check(outcome.seen == outcome.want,
              outcome.what + " answered " + std::to_string(outcome.seen) + ", want " + std::to_string(outcome.want));
    env.check(outcome.zero, outcome.what + " returned non-zero data");
  }
  uint32_t rejects = env.reg_read(kRegRejectCount);
  env.check(rejects == rejects_before + outcomes.size(), "REJECT_COUNT went from " + std::to_string(rejects_before) +
                                                            " to " + std::to_string(rejects) + " over " +
                                                            std::to_string(outcomes.size()) + " refused accesses");
  env.check(env.reg_read(kRegEventStatus) & 4, "EVENT_STATUS[2] not set");

  Buffers buffers(driver, kPasid);
  uint64_t dst = buffers.destination(8192, PageSize::k4K, false);
  unsigned id = driver.submit(9, read_descriptor(1, 1, 0x99, 15, dst, buffers.completion(), 1, kPasid, true));
  driver.wait({id}, 50'000);
  check_all(env, driver, {id});
}

// FIXED and WRAP bursts are refused on s_axi, for an SQ read that INCR makes
// legal and for a completion entry write
VGD_TEST(inbound_burst_type) {
  BurstOverride& override = env.own<BurstOverride>();
  env.reset();
  Driver driver(env);
  driver.bring_up();
  const uint16_t drive1 = env.drive(1).config().requester;
  const uint32_t rejects_before = env.reg_read(kRegRejectCount);
  const uint32_t stale_before = env.reg_read(kRegStaleCount);

  auto read = [&](uint8_t burst, bool armed) {
    override.burst = burst;
    override.read_armed = armed;
    uint8_t resp = 0xff;
    bool zero = true;
    LinkRead r;
    r.address = driver.chunk(1);
    r.len = 1;
    r.user = drive1;
    r.done = [&](const std::vector<Beat>& beats, uint8_t seen) {
      resp = seen;
      for (const Beat& beat : beats)
        for (uint8_t b : beat.data) zero = zero && b == 0;
    };
    env.link().post_read(1, std::move(r));
    env.run_until([&] { return resp != 0xff; }, 2'000, "SQ read with AxBURST " + std::to_string(burst));
    return std::make_pair(resp, zero);
  };
  env.check(read(1, false).first == kRespOkay, "SQ read with INCR refused");
  for (uint8_t burst : {0, 2}) {
    const auto [resp, zero] = read(burst, true);
    env.check(resp == kRespSlverr, "SQ read with AxBURST " + std::to_string(burst) + " answered " + std::to_string(resp));
    env.check(zero, "SQ read with AxBURST " + std::to_string(burst) + " returned non-zero data");
  }

  for (uint8_t burst : {0, 2}) {
    override.burst = burst;
    override.write_armed = true;
    uint8_t resp = 0xff;
    LinkWrite w = Link::make_write(driver.chunk(1) + 0x2000, 16, drive1, [](unsigned) { return uint8_t{0xff}; });
    w.done = [&](uint8_t seen) { resp = seen; };
    env.link().post_write(1, std::move(w));
    env.run_until([&] { return resp != 0xff; }, 2'000, "CQ write with AxBURST " + std::to_string(burst));
    env.check(resp == kRespSlverr, "CQ write with AxBURST " + std::to_string(burst) + " answered " + std::to_string(resp));
  }

  env.step(200);
  const uint32_t rejects = env.reg_read(kRegRejectCount);
  env.check(rejects == rejects_before + 4, "REJECT_COUNT went from " + std::to_string(rejects_before) + " to " +
                                               std::to_string(rejects) + " over four refused bursts");
  env.check(env.reg_read(kRegStaleCount) == stale_before, "a refused CQ write was taken as a completion entry");
}

}  // namespace vgd
