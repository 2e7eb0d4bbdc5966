#include <array>

#include "Vvgd_top___024root.h"
#include "common.h"
#include "reset_probes.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;

struct Register {
  uint32_t address;
  uint32_t value;
};

// every register with a reset value in the register map, and CAPS of the build under test
std::vector<Register> reset_image() {
  const uint32_t caps = 0x0000'0840 | (Env::write_path_build ? 0x0001'0000 : 0) | kCapsSgl;
  std::vector<Register> image = {
      {0x0000, kIdValue}, {0x0004, caps}, {0x0008, 0}, {0x000c, kVersionValue}, {0x0010, 0}, {0x0014, 0},
      {0x0018, 0}, {0x001c, 0}, {0x0020, 0}, {0x0024, 0}, {0x0028, 4}, {0x002c, 16}, {0x0030, 0x0100'0000},
      {0x0034, 0x0010'0000}, {0x0040, 0}, {0x0044, 0}, {0x0050, 0}, {0x0054, 0}, {0x0058, 0}, {0x005c, 0},
      {0x0060, 0}, {0x0064, 0}, {0x0068, 0}, {0x006c, 0},
  };
  for (uint32_t ring = 0; ring < 64; ++ring) {
    const uint32_t block = 0x1000 + 0x40 * ring;
    for (uint32_t offset = 0; offset <= 0x24; offset += 4) image.push_back({block + offset, offset == 0x10 ? 1u : 0u});
    image.push_back({0x2000 + 4 * ring, 0});
  }
  for (uint32_t drive = 0; drive < 8; ++drive) {
    for (uint32_t offset = 0; offset <= 0x34; offset += 4) image.push_back({0x3000 + 0x80 * drive + offset, 0});
    const uint32_t mailbox = 0x4000 + 0x80 * drive;
    for (uint32_t offset = 0; offset < 0x40; offset += 4) image.push_back({mailbox + offset, 0});
    image.push_back({mailbox + 0x44, 0});
    for (uint32_t offset = 0x50; offset < 0x60; offset += 4) image.push_back({mailbox + offset, 0});
  }
  return image;
}

// every register at its reset value, apart from those written since the reset
void check_reset_values(Env& env, const std::vector<Register>& written = {}) {
  for (const Register& reg : reset_image()) {
    uint32_t want = reg.value;
    for (const Register& change : written)
      if (change.address == reg.address) want = change.value;
    uint32_t resp = 0;
    const uint32_t value = env.reg_read(reg.address, &resp);
    env.check(resp == kRespOkay, "register " + hex(reg.address) + " read after reset answered " + std::to_string(resp));
    env.check(value == want,
              "register " + hex(reg.address) + " reads " + hex(value) + " after reset, reset value " + hex(want));
  }
}

// values away from reset in every kind of register, read back before the reset
void program_away_from_reset(Env& env) {
  std::vector<Register> writes = {
      {0x0010, 0x4000'0000}, {0x0014, 0x12},   {0x0018, 0x0010'0000}, {0x001c, 0x3},  {0x0020, 0x0020'0000},
      {0x0024, 0x3},         {0x0028, 0x9},    {0x002c, 0x5},         {0x0034, 0x1234},
  };
  for (uint32_t ring : {0u, 9u, 33u, 63u}) {
    const uint32_t block = 0x1000 + 0x40 * ring;
    writes.push_back({block + 0x00, 0x0000'5000 + (ring << 12)});
    writes.push_back({block + 0x04, 0x7});
    writes.push_back({block + 0x08, 5});
    writes.push_back({block + 0x0c, 0x77 + ring});
    writes.push_back({block + 0x10, 3});
    writes.push_back({block + 0x14, 9});
    writes.push_back({block + 0x1c, 0x40 + ring});
  }
  for (uint32_t drive : {0u, 5u, 7u}) {
    const uint32_t block = 0x3000 + 0x80 * drive;
    writes.push_back({block + 0x04, 0x0120 + drive});
    writes.push_back({block + 0x08, 0x0000'1000});
    writes.push_back({block + 0x10, 0x0000'2000});
    writes.push_back({block + 0x28, (7u << 16) | 1});
    writes.push_back({block + 0x2c, 4});
    writes.push_back({block + 0x30, 9});
    writes.push_back({block + 0x34, 5000});
    writes.push_back({0x4000 + 0x80 * drive, 0xabcd'0001});
  }
  for (const Register& reg : writes) {
    env.reg_write(reg.address, reg.value);
    env.check(env.reg_read(reg.address) == reg.value, "register " + hex(reg.address) + " did not read back");
  }
}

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

// a clean phase after a reset, seen by a fresh scoreboard
void second_phase(Env& env, unsigned count) {
  env.restart_scoreboard();
  Driver again(env);
  bring_up_rings(env, again);
  Buffers buffers(again, kPasid, 1);
  auto ids = start_traffic(env, again, buffers, count);
  again.wait(ids, 1'000'000);
  check_all(env, again, ids);
}

// traffic on every port, abandoned at a random point
std::vector<unsigned> abandon_traffic(Env& env, Driver& driver, Buffers& buffers, unsigned count) {
  auto abandoned = start_traffic(env, driver, buffers, count);
  env.step(1500 + random_below(env, 4000));
  unsigned done_before = 0;
  for (unsigned id : abandoned) done_before += env.scoreboard().done(id);
  env.note("reset with " + std::to_string(abandoned.size() - done_before) + " requests open");
  return abandoned;
}

// a register write offered in the first cycle after reset is taken in that cycle and kept
void first_cycle_write(Env& env, uint32_t address, uint32_t value) {
  bool done = false;
  uint8_t resp = 0xff;
  env.lite().post_write(address, value, [&](uint32_t, uint8_t r) {
    done = true;
    resp = r;
  });
  const uint64_t first = env.cycle();
  env.run_until([&] { return done; }, 100, "register write after reset");
  env.check(env.lite().address_cycle == first && env.lite().data_cycle == first,
            "register write not accepted in the first cycle after reset");
  env.check(resp == kRespOkay, "register write in the first cycle after reset answered " + std::to_string(resp));
  env.check(env.reg_read(address) == value, "register write in the first cycle after reset was lost");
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
  abandon_traffic(env, driver, first, 80);

  env.assert_reset();
  env.step(16 + random_below(env, 8));
  env.release_reset();

  // first cycle after reset: a register write, an inbound write and read, a completion
  bool lite_done = false;
  uint8_t lite_resp = 0xff;
  env.lite().post_write(kRegReplayLimit, 0x7, [&](uint32_t, uint8_t resp) {
    lite_done = true;
    lite_resp = resp;
  });
  InboundProbe inbound;
  inbound.post(env);
  poke.armed = true;

  const uint64_t release = env.cycle();
  env.run_until([&] { return lite_done; }, 100, "register write after reset");
  env.check(env.lite().address_cycle == release && env.lite().data_cycle == release,
            "register write not accepted in the first cycle after reset");
  env.check(lite_resp == kRespOkay, "register write in the first cycle after reset answered " + std::to_string(lite_resp));
  env.check(env.reg_read(kRegReplayLimit) == 0x7, "REPLAY_LIMIT write in the first cycle after reset was lost");
  inbound.check(env);
  env.run_until([&] { return poke.accepted; }, 200, "translation completion to be accepted after reset");
  env.check(poke.accepted_at == release + 1, "translation completion offered in the first cycle after reset taken in cycle " +
                                                 std::to_string(poke.accepted_at) + ", reset ended before " +
                                                 std::to_string(release));

  // registers are back at reset
  env.check(env.reg_read(kRegCtrl) == 0, "CTRL not at reset value");
  env.check(env.reg_read(0x0010) == 0, "APERTURE_LO not at reset value");
  env.check(env.reg_read(0x1000 + 0x40 * 20 + 0x14) == 0, "ring 20 CREDIT not at reset value");
  env.check(env.reg_read(0x3000 + 0x80 * 3) == 0, "drive 3 CTRL not at reset value");
  env.check(env.reg_read(kRegRejectCount) >= 2, "REJECT_COUNT did not count the refused accesses");
  env.check(env.reg_read(kRegEventStatus) & kEventRefused, "EVENT_STATUS[2] not set by the refused accesses");

  // the first phase is abandoned; a new scoreboard sees only the second
  second_phase(env, 60);
}

// a reset alone: from an idle bridge with registers away from reset
void reset_from_idle(Env& env) {
  env.reset();
  program_away_from_reset(env);
  uint8_t refused = 0xff;
  LinkWrite write = Link::make_write(0x2000, 128, 0x0108, [](unsigned offset) { return uint8_t(offset); });
  write.done = [&](uint8_t resp) { refused = resp; };
  env.link().post_write(2, std::move(write));
  env.run_until([&] { return refused != 0xff; }, 200, "refused write before reset");
  env.check(env.reg_read(kRegRejectCount) == 1, "REJECT_COUNT not counting before reset");
  env.run_while_busy(1000, "idle before reset");
  env.step(200 + random_below(env, 2000));

  env.reset(16 + random_below(env, 48));
  first_cycle_write(env, kRegPrgTimeout, 0x777);
  check_reset_values(env, {{kRegPrgTimeout, 0x777}});
  second_phase(env, 20);
}

// power-up from random state, a reset of random length, then the reset values
void reset_from_power_up(Env& env) {
  env.reset(16 + random_below(env, 80));
  bool done = false;
  uint32_t value = 0;
  uint8_t resp = 0xff;
  env.lite().post_read(kRegId, [&](uint32_t v, uint8_t r) {
    done = true;
    value = v;
    resp = r;
  });
  const uint64_t first = env.cycle();
  env.run_until([&] { return done; }, 100, "ID read after reset");
  env.check(env.lite().address_cycle == first, "register read not accepted in the first cycle after reset");
  env.check(resp == kRespOkay && value == kIdValue, "ID read in the first cycle after reset read " + hex(value));
  check_reset_values(env);
  second_phase(env, 20);
}

// an access on every input port in the first cycle after reset
void first_cycle_accesses(Env& env, bool after_traffic) {
  PortOffers offers(env);
  InputWatch& watch = env.own<InputWatch>(env);
  env.reset();
  Driver driver(env);
  bring_up_rings(env, driver);
  Buffers buffers(driver, kPasid);
  if (after_traffic) {
    set_drive_latency(env, 200, 600);
    abandon_traffic(env, driver, buffers, 40);
  } else {
    env.run_while_busy(1000, "idle before reset");
    env.step(100);
  }

  env.assert_reset();
  env.step(16 + random_below(env, 16));
  env.release_reset();
  watch.clear();

  const uint64_t first = env.cycle();
  offers.post(env, kRegPrgTimeout, 0x4321);
  offers.finish(env);

  for (unsigned n = 0; n < InputWatch::kInputs; ++n) {
    if (n == InputWatch::kLiteAr) continue;
    env.check(watch.offered[n] == first, std::string(InputWatch::name(n)) + " not offered in the first cycle after reset");
  }
  offers.check_taken(env, watch, first, "offered in the first cycle after reset");
  env.note("inbound AW taken in cycle " + std::to_string(watch.taken[InputWatch::kInboundAw] - first) +
           " and AR in cycle " + std::to_string(watch.taken[InputWatch::kInboundAr] - first) + " after reset");

  env.check(env.reg_read(kRegPrgTimeout) == 0x4321, "PRG_TIMEOUT write in the first cycle after reset was lost");
  offers.check_counts(env);
  second_phase(env, 20);
}

// transfers offered in the cycles after D0 or D1 wait for the first cycle after reset
void offered_during_release(Env& env) {
  PortOffers offers(env);
  InputWatch& watch = env.own<InputWatch>(env);
  env.reset();
  set_drive_latency(env, 200, 600);
  Driver driver(env);
  bring_up_rings(env, driver);
  Buffers buffers(driver, kPasid);
  abandon_traffic(env, driver, buffers, 40);

  env.assert_reset();
  env.step(16 + random_below(env, 16));
  env.raise_rst_n();
  // the step to D0, then one more to D1 on odd seeds
  const unsigned release_edges = 1 + static_cast<unsigned>(env.seed() & 1);
  while (env.release_edges() < release_edges) env.step();
  env.check(env.in_reset(), "reset ended before D2");
  watch.clear();
  const uint64_t offered = env.cycle();
  offers.post(env, kRegReplayLimit, 0x2);

  while (env.in_reset()) env.step();
  const uint64_t first = env.cycle();
  env.check(first - offered == 3 - release_edges, "reset ended " + std::to_string(first - offered) +
                                                       " cycles after the offer, after D" +
                                                       std::to_string(release_edges - 1));
  offers.finish(env);

  // every ready was low in the reset cycles, which the environment checks;
  // here the offers are seen to have started there and to be taken afterwards
  for (unsigned n = 0; n < InputWatch::kInputs; ++n) {
    if (n == InputWatch::kLiteAr) continue;
    env.check(watch.offered[n] == offered && watch.offered_in_reset[n] == first - offered,
              std::string(InputWatch::name(n)) + " not offered from the cycle after D" +
                  std::to_string(release_edges - 1));
    env.check(watch.taken[n] >= first, std::string(InputWatch::name(n)) + " taken in cycle " +
                                           std::to_string(watch.taken[n]) + ", before reset ended in " +
                                           std::to_string(first));
  }
  offers.check_taken(env, watch, first, "held from reset");

  env.check(env.reg_read(kRegReplayLimit) == 0x2, "REPLAY_LIMIT write held from reset was lost");
  offers.check_counts(env);
  second_phase(env, 20);
}

unsigned gates_open(Vvgd_top& dut) { return dut.rootp->vgd_top__DOT__u_power_monitor__DOT__gates_open; }

// reset while the power manager holds every unit clock closed
void reset_with_clocks_gated(Env& env) {
  env.reset();
  program_away_from_reset(env);
  Driver driver(env);
  bring_up_rings(env, driver);
  Buffers buffers(driver, kPasid);
  auto ids = start_traffic(env, driver, buffers, 10);
  driver.wait(ids, 1'000'000);
  check_all(env, driver, ids);
  env.reg_write(kRegPowerPolicy, 4u << 16);

  env.run_while_busy(100'000, "idle before reset");
  env.run_until([&] { return gates_open(env.dut()) == 0; }, 20'000, "every unit clock to close");
  env.step(random_below(env, 200));
  env.check(gates_open(env.dut()) == 0, "a unit clock opened while idle");

  // the power monitor checks every clock from R3, and the environment the ports from R4
  env.reset(16 + random_below(env, 16));
  first_cycle_write(env, kRegPrgTimeout, 0x777);
  check_reset_values(env, {{kRegPrgTimeout, 0x777}});
  second_phase(env, 20);
}

// exactly 16 cycles of reset in the middle of traffic
void minimum_reset(Env& env) {
  env.reset();
  set_drive_latency(env, 200, 600);
  Driver driver(env);
  bring_up_rings(env, driver);
  env.reg_write(kRegReplayLimit, 0x9);
  Buffers buffers(driver, kPasid);
  abandon_traffic(env, driver, buffers, 60);

  env.assert_reset();
  env.step(16);
  env.release_reset();
  first_cycle_write(env, kRegReplayLimit, 0x3);
  check_reset_values(env, {{kRegReplayLimit, 0x3}});
  second_phase(env, 40);
}

// the page is taken from the table, and its page request answered success
void absent_page(Env& env, uint64_t va) {
  env.agent().unmap(kPasid, va);
  FaultPlan plan;
  plan.pa = env.agent().fresh_frame(4096, true);
  env.agent().pages().plan_fault(kPasid, va, plan);
}

// requests on ring 20 of four 4 KiB pages, one of them absent
std::vector<unsigned> faulting_requests(Env& env, Driver& driver, Buffers& buffers, unsigned count) {
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < count; ++i) {
    const uint64_t dst = buffers.destination(4 * 4096, PageSize::k4K, false);
    absent_page(env, dst + 4096 * (i % 4));
    ids.push_back(driver.post(20, read_descriptor(i % 8, 1, 0x1000 * i, 31, dst, buffers.completion(),
                                                  static_cast<uint16_t>(i), kPasid, true)));
  }
  driver.doorbell(20);
  return ids;
}

// reset with page-request groups open, then a response for one of them
void reset_with_page_groups_open(Env& env) {
  PrqWatch& prq = env.own<PrqWatch>();
  PrgrspPoke& stale = env.own<PrgrspPoke>();
  env.reset();
  follow_invalidations(env);
  set_drive_latency(env, 200, 200);
  env.agent().options().prgrsp_latency = 100'000;
  Driver driver(env);
  bring_up_rings(env, driver);
  Buffers buffers(driver, kPasid);
  faulting_requests(env, driver, buffers, 6);
  env.run_until([&] { return env.agent().groups_outstanding() >= 3; }, 100'000, "three page-request groups open");
  env.step(random_below(env, 200));
  env.note(std::to_string(env.agent().groups_outstanding()) + " page-request groups open at the reset");

  env.assert_reset();
  env.step(16 + random_below(env, 16));
  env.release_reset();
  const uint64_t first = env.cycle();
  const uint64_t requests_before = prq.taken;
  stale.prg_index = prq.prg_index;
  stale.pasid = prq.pasid;
  stale.armed = true;
  env.run_until([&] { return !stale.armed; }, 10, "response for a group from before the reset to be taken");
  env.check(stale.accepted_at <= first + 1, "page response offered in the first cycle after reset taken in cycle " +
                                                std::to_string(stale.accepted_at) + ", first cycle " +
                                                std::to_string(first));
  env.step(2000);
  env.check(prq.taken == requests_before, "page request sent after reset with no request in flight");
  check_reset_values(env, {{kRegEventStatus, kEventPrgDrop}});

  // page requests work again with PRG_CREDITS at its reset value
  env.restart_scoreboard();
  env.agent().options().prgrsp_latency = 600;
  Driver again(env);
  bring_up_rings(env, again);
  Buffers fresh(again, kPasid, 1);
  const uint64_t groups_before = env.agent().stats().page_groups;
  auto ids = faulting_requests(env, again, fresh, 6);
  again.wait(ids, 400'000);
  check_all(env, again, ids);
  env.check(env.agent().stats().page_groups == groups_before + 6,
            std::to_string(env.agent().stats().page_groups - groups_before) + " page-request groups after reset, want 6");
}

}  // namespace

VGD_TEST(reset_mid_traffic) { reset_under_traffic(env); }
VGD_TEST(reset_idle) { reset_from_idle(env); }
VGD_TEST(reset_power_up) { reset_from_power_up(env); }
VGD_TEST(reset_first_cycle_idle) { first_cycle_accesses(env, false); }
VGD_TEST(reset_first_cycle_traffic) { first_cycle_accesses(env, true); }
VGD_TEST(reset_offer_in_release) { offered_during_release(env); }
VGD_TEST(reset_clocks_gated) { reset_with_clocks_gated(env); }
VGD_TEST(reset_minimum_length) { minimum_reset(env); }
VGD_TEST(reset_page_groups_open) { reset_with_page_groups_open(env); }

}  // namespace vgd
