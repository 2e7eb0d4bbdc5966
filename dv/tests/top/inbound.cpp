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

}  // namespace vgd
