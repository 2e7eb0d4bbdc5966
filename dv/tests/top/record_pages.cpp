#include <functional>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;
constexpr unsigned kRing = 6;
constexpr unsigned kOtherRings[] = {13, 40};
constexpr unsigned kDrive = 1;
constexpr uint64_t kAbsentRecord = 0x7e00'0000'0000ULL;

// page requests for one page, as the agent takes them
struct PageRequestWatch : ClockedModel {
  PageRequestWatch(const uint64_t& cycle, uint32_t pasid, uint64_t va) : ClockedModel(cycle), pasid(pasid), vpn(va >> 12) {}

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (!dut.ats_prq_valid || !dut.ats_prq_ready || dut.ats_prq_pasid != pasid || dut.ats_prq_vpn != vpn) return;
    ++count;
    if (first == 0) first = cycle;
    read_write = read_write && dut.ats_prq_read && dut.ats_prq_write;
  }
  void reset() override { count = 0; }

  uint32_t pasid;
  uint64_t vpn;
  unsigned count = 0;
  uint64_t first = 0;
  bool read_write = true;
};

struct RecordCase {
  unsigned code = 0;       // page response for the record page
  bool respond = true;
  unsigned latency = 50;   // page request to response
  uint32_t prg_timeout = 0;
  unsigned others = 6;     // requests on other rings, posted once the page request is out
  bool others_first = false;  // they must all complete while the page group is open
};

uint32_t ring_status(Env& env) { return env.reg_read(ring_status_reg(kRing)); }

MemModel& memory_at(Env& env, const Driver& driver, uint64_t pa) { return driver.local(pa) ? env.hbm() : env.host(); }

void run_record_page(Env& env, const RecordCase& c) {
  env.reset();
  follow_invalidations(env);
  Driver driver(env);
  driver.bring_up();
  env.agent().options().prgrsp_latency = c.latency;
  env.agent().options().prgrsp_latency_jitter = 0;
  if (c.prg_timeout != 0) set_prg_timeout(env, c.prg_timeout);
  RingConfig config;
  config.pasid = kPasid;
  driver.setup_ring(kRing, config);
  for (unsigned ring : kOtherRings) driver.setup_ring(ring, config);
  Buffers buffers(driver, kPasid);
  set_drive_latency(env, 150, 100);

  const uint64_t destination = buffers.destination(2048, PageSize::k4K, false);
  const uint64_t cpl = buffers.destination(4096, PageSize::k4K, false) + 0x40;
  const uint64_t old_pa = env.agent().translate(kPasid, cpl).physical(cpl);
  auto& watch = env.own<PageRequestWatch>(kPasid, cpl);

  env.drive(kDrive).hold_data = true;
  const unsigned id = driver.submit(kRing, read_descriptor(kDrive, 1, 0x800, 3, destination, cpl, 77, kPasid, true));
  env.run_until([&] { return env.drive(kDrive).commands_fetched >= 1; }, 50'000, "the drive to fetch the command");
  env.check(watch.count == 0, "page request for the record page while it was present");

  // the page is taken away and comes back at a new frame on a successful page response
  env.agent().unmap(kPasid, cpl);
  FaultPlan plan;
  plan.code = c.code;
  plan.respond = c.respond;
  plan.pa = env.agent().fresh_frame(4096, false);
  env.agent().pages().plan_fault(kPasid, cpl, plan);
  env.check(env.agent().invalidate_range(kPasid, cpl, 12), "the invalidation could not be queued");
  env.run_until([&] { return env.agent().invalidations_open() == 0; }, 5'000, "the record page's invalidation");
  env.scoreboard().record_page_changed(kPasid, cpl);
  const bool granted = c.code == 0 && c.respond;
  const uint64_t new_pa = plan.pa + (cpl & 0xfff);
  env.note("record page " + hex(cpl & ~0xfffULL) + " paged out, page response " +
           (c.respond ? "code " + std::to_string(c.code) : std::string("never sent")));

  std::vector<unsigned> others;
  auto post_others = [&] {
    for (unsigned i = 0; i < c.others; ++i) {
      const unsigned ring = kOtherRings[i % 2];
      const uint64_t dst = buffers.destination(4096 * (1 + i % 3), PageSize::k4K, i % 2);
      others.push_back(driver.submit(ring, read_descriptor(2 + i % 4, 1, 0x10000 + 0x100 * i,
                                                            static_cast<uint16_t>(8 * (1 + i % 3) - 1), dst,
                                                            buffers.completion(i % 2), static_cast<uint16_t>(100 + i),
                                                            kPasid, true)));
    }
  };
  if (!c.others_first) post_others();
  env.drive(kDrive).hold_data = false;

  // The ring's interrupt is watched here rather than by the scoreboard, so that
  // a halt of the ring is read back and reported as such.
  uint32_t status = 0;
  const unsigned group_bit = 1u << (kRing / 8);
  auto wait = [&](const std::function<bool()>& done, uint64_t cycles, const std::string& what) {
    env.irq_to_scoreboard = false;
    const uint64_t start = env.cycle();
    while (!done()) {
      if (env.dut().irq_group & group_bit) {
        status = ring_status(env);
        if (status & 1) break;
      }
      if (env.cycle() - start > cycles) env.fail("watchdog: " + what + " not reached within " + std::to_string(cycles) + " cycles");
      env.step();
    }
    env.irq_to_scoreboard = true;
  };

  if (c.others_first) {
    wait([&] { return watch.count != 0 || env.scoreboard().done(id); }, 50'000, "the page request for the record page");
    env.check(!(status & 1) && watch.count != 0,
              "ring " + std::to_string(kRing) + " STATUS " + hex(status) + (env.scoreboard().done(id) ? ", record written" : "") +
                  " with no page request for the record page " + hex(cpl & ~0xfffULL) + ", which is not present");
    post_others();
    env.run_until(
        [&] {
          for (unsigned other : others)
            if (!env.scoreboard().done(other)) return false;
          return true;
        },
        uint64_t{c.latency} - 500, "the other rings' records while the record page's group is open");
    env.check(!env.scoreboard().done(id), "record written before its page response");
  }
  wait([&] { return env.scoreboard().done(id); }, 100'000 + 2ULL * c.latency + c.prg_timeout,
       "a record or a halt of ring " + std::to_string(kRing));
  const std::string requests = std::to_string(watch.count) + " page requests for the record page " +
                               hex(cpl & ~0xfffULL);

  if (granted) {
    env.check(!(status & 1), "ring " + std::to_string(kRing) + " halted with STATUS " + hex(status) +
                                 " and no record; want the record at pa " + hex(new_pa) +
                                 " after a page request for its page and a successful response (" + requests + ")");
    env.check(watch.count == 1 && watch.read_write, requests + ", want one with read 1 and write 1");
    driver.check_record(id);
    driver.check_data(id);
    env.check(memory_at(env, driver, new_pa).store().write_count(new_pa) == 1,
              "record not written once at its new frame " + hex(new_pa));
    env.check(memory_at(env, driver, old_pa).store().write_count(old_pa) == 0,
              "record written at the frame the page left, " + hex(old_pa));
  } else {
    env.check(watch.count == 1 && watch.read_write,
              requests + " (read 1 and write 1 wanted once) before the record page failed");
    const uint8_t cause = driver.wait_halt(kRing, 20'000);
    status = ring_status(env);
    env.check(cause == kHaltRecordFault && (status & 0xffff) == 0x0401,
              "ring STATUS " + hex(status) + ", want 0x0401 (halted, RECORD_FAULT)");
    env.check(env.reg_read(kRegIrqStatusLo) & (1u << kRing), "RECORD_FAULT halt did not set IRQ_STATUS");
    env.run_until([&] { return ((ring_status(env) >> 16) & 0x7ff) == 0; }, 2'000,
                  "the request slot freed after RECORD_FAULT");
    env.check(memory_at(env, driver, old_pa).store().write_count(old_pa) == 0 &&
                  memory_at(env, driver, new_pa).store().write_count(new_pa) == 0,
              "a record was written for a page that failed");
    if (!c.respond) env.check(env.reg_read(kRegPrgTimeoutCount) == 1, "PRG_TIMEOUT_COUNT is not 1");
    driver.clear_interrupt(kRing);
    driver.clear_halt(kRing);
  }

  driver.wait(others, 200'000);
  check_all(env, driver, others);
}

// A descriptor that fails validation has no check before a first command, so
// its record page is first translated when the record is due.
void run_invalid_record_page(Env& env, unsigned code) {
  env.reset();
  follow_invalidations(env);
  Driver driver(env);
  driver.bring_up();
  env.agent().options().prgrsp_latency = 50;
  RingConfig config;
  config.pasid = kPasid;
  driver.setup_ring(kRing, config);
  Buffers buffers(driver, kPasid);
  auto& watch = env.own<PageRequestWatch>(kPasid, kAbsentRecord);

  FaultPlan plan;
  plan.code = code;
  plan.pa = env.agent().fresh_frame(4096, true);
  env.agent().pages().plan_fault(kPasid, kAbsentRecord, plan);
  Descriptor invalid = read_descriptor(kDrive, 0, 0x800, 3, buffers.destination(2048, PageSize::k4K, false),
                                       kAbsentRecord + 0x80, 78, kPasid, true);
  const unsigned id = driver.submit(kRing, invalid);
  const Prediction& p = env.scoreboard().prediction(id);
  env.check(p.expected.status == kInvalid && p.expected.detail == kDetailNsid, "reference model does not predict NSID");

  if (code == 0) {
    driver.wait({id}, 20'000);
    env.check(watch.count == 1 && watch.read_write,
              std::to_string(watch.count) + " page requests for the record page " + hex(kAbsentRecord) +
                  " of an invalid descriptor, want one with read 1 and write 1");
    driver.check_record(id);
    env.check(env.hbm().store().write_count(plan.pa + 0x80) == 1, "record not at the granted frame " + hex(plan.pa));
  } else {
    env.check(driver.wait_halt(kRing, 20'000) == kHaltRecordFault, "halt cause is not RECORD_FAULT");
    env.check(watch.count == 1, std::to_string(watch.count) + " page requests for the record page " +
                                    hex(kAbsentRecord) + " of an invalid descriptor before RECORD_FAULT, want one");
    driver.clear_interrupt(kRing);
    driver.clear_halt(kRing);
  }
}

// The record page is paged out while the drive holds the data. The first page
// response maps it readable only, so the translation after it grants too
// little and the page is asked for again. The second maps it writable at
// another frame, where the record goes.
void run_record_page_read_only(Env& env) {
  env.reset();
  follow_invalidations(env);
  Driver driver(env);
  driver.bring_up();
  env.agent().options().prgrsp_latency = 50;
  env.agent().options().prgrsp_latency_jitter = 0;
  RingConfig config;
  config.pasid = kPasid;
  driver.setup_ring(kRing, config);
  Buffers buffers(driver, kPasid);
  set_drive_latency(env, 150, 100);

  const uint64_t destination = buffers.destination(2048, PageSize::k4K, false);
  const uint64_t cpl = buffers.destination(4096, PageSize::k4K, false) + 0x40;
  const uint64_t old_pa = env.agent().translate(kPasid, cpl).physical(cpl);
  auto& watch = env.own<PageRequestWatch>(kPasid, cpl);

  env.drive(kDrive).hold_data = true;
  const unsigned id = driver.submit(kRing, read_descriptor(kDrive, 1, 0x900, 3, destination, cpl, 79, kPasid, false));
  env.run_until([&] { return env.drive(kDrive).commands_fetched >= 1; }, 50'000, "the drive to fetch the command");

  env.agent().unmap(kPasid, cpl);
  const uint64_t read_only_frame = env.agent().fresh_frame(4096, false);
  const uint64_t writable_frame = env.agent().fresh_frame(4096, true);
  FaultPlan plan;
  plan.pa = read_only_frame;
  plan.write = false;
  env.agent().pages().plan_fault(kPasid, cpl, plan);
  env.check(env.agent().invalidate_range(kPasid, cpl, 12), "the invalidation could not be queued");
  env.run_until([&] { return env.agent().invalidations_open() == 0; }, 5'000, "the record page's invalidation");
  env.scoreboard().record_page_changed(kPasid, cpl);
  env.check(env.scoreboard().prediction(id).waits_for_page,
            "reference model does not predict further page requests for a page granted read only");

  unsigned answers = 0;
  env.agent().set_page_fault_handler([&](uint32_t pasid, const std::vector<uint64_t>& vpns) -> unsigned {
    if (pasid != kPasid || vpns.size() != 1 || vpns[0] != cpl >> 12) env.fail("page request for a page other than the record's");
    ++answers;
    if (answers == 1) {
      env.agent().map(kPasid, cpl & ~0xfffULL, read_only_frame, PageSize::k4K, true, false);
    } else {
      plan.pa = writable_frame;
      plan.write = true;
      env.agent().pages().plan_fault(kPasid, cpl, plan);
      env.agent().map(kPasid, cpl & ~0xfffULL, writable_frame, PageSize::k4K, true, true);
      env.scoreboard().record_page_changed(kPasid, cpl);
    }
    return 0;
  });
  env.drive(kDrive).hold_data = false;

  // a halt raises the ring's interrupt, as the descriptor asks for none
  env.irq_to_scoreboard = false;
  uint32_t status = 0;
  const uint64_t start = env.cycle();
  while (!env.scoreboard().done(id)) {
    if (ring_interrupt(env, kRing)) {
      status = ring_status(env);
      break;
    }
    if (env.cycle() - start > 50'000) env.fail("watchdog: no record or halt of ring 6 within 50,000 cycles");
    env.step();
  }
  env.irq_to_scoreboard = true;
  const std::string requests = std::to_string(watch.count) + " page requests for the record page " +
                               hex(cpl & ~0xfffULL) + " and " + std::to_string(answers) + " answers";
  env.check(!(status & 1), "ring 6 halted with STATUS " + hex(status) + " after " + requests +
                               "; want a second page request after the read-only grant, then the record");
  env.check(watch.count == 2 && watch.read_write, requests + ", want two, each with read 1 and write 1");
  driver.check_record(id);
  driver.check_data(id);
  const uint64_t new_pa = writable_frame + (cpl & 0xfff);
  env.check(env.hbm().store().write_count(new_pa) == 1, "record not written once at the writable frame " + hex(new_pa));
  env.check(env.host().store().write_count(read_only_frame + (cpl & 0xfff)) == 0,
            "record written at the read-only frame " + hex(read_only_frame));
  env.check(env.hbm().store().write_count(old_pa) == 0, "record written at the frame the page left, " + hex(old_pa));
  env.agent().set_page_fault_handler(nullptr);
}

}  // namespace

// the first page response for the record page grants read only
VGD_TEST(record_page_granted_read_only) { run_record_page_read_only(env); }

VGD_TEST(record_page_invalid_granted) { run_invalid_record_page(env, 0); }
VGD_TEST(record_page_invalid_refused) { run_invalid_record_page(env, 1); }

VGD_TEST(record_page_request_success) { run_record_page(env, RecordCase{}); }

VGD_TEST(record_page_request_failure) {
  RecordCase c;
  c.code = 15;
  run_record_page(env, c);
}

VGD_TEST(record_page_request_timeout) {
  RecordCase c;
  c.respond = false;
  c.prg_timeout = 3000;
  run_record_page(env, c);
}

// the record waiting for its page response holds back no record of other rings
VGD_TEST(record_page_request_others) {
  RecordCase c;
  c.latency = 8000;
  c.others = 8;
  c.others_first = true;
  run_record_page(env, c);
}

}  // namespace vgd
