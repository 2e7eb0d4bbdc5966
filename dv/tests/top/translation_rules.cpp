#include "recovery.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;
constexpr uint32_t kOtherPasid = 23;
constexpr unsigned kRing = 10;
constexpr unsigned kOtherRing = 42;

// ats_prq handshakes and ats_prgrsp handshakes, by cycle
class PageRequestLog : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  std::vector<uint64_t> sent;
  std::vector<uint64_t> answered;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (dut.ats_prq_valid && dut.ats_prq_ready) sent.push_back(cycle);
    if (dut.ats_prgrsp_valid && dut.ats_prgrsp_ready) answered.push_back(cycle);
  }
  void reset() override {
    sent.clear();
    answered.clear();
  }
};

struct Rig {
  Driver driver;
  Buffers buffers;
  Buffers other;

  explicit Rig(Env& env) : driver(env), buffers(driver, kPasid), other(driver, kOtherPasid, 1) {
    env.reset();
    follow_invalidations(env);
    set_drive_latency(env, 200, 100);
    env.agent().options().latency = 40;
    env.agent().options().latency_jitter = 10;
    driver.bring_up();
    RingConfig ring;
    ring.pasid = kPasid;
    driver.setup_ring(kRing, ring);
    ring.pasid = kOtherPasid;
    driver.setup_ring(kOtherRing, ring);
  }

  unsigned read(bool second, unsigned drive, uint64_t slba, uint64_t dst, uint16_t tag) {
    Buffers& space = second ? other : buffers;
    const unsigned ring = second ? kOtherRing : kRing;
    const unsigned id =
        driver.post(ring, read_descriptor(drive, 1, slba, 7, dst, space.completion(), tag, space.pasid(), true));
    driver.doorbell(ring);
    driver.wait({id}, 50'000);
    driver.check_record(id);
    driver.check_data(id);
    return id;
  }
};

}  // namespace

// Every kind of invalidation clears the cached entries it covers. The page is
// cached by a first request, moved by the agent without an invalidation, and
// then covered by one invalidation: a range in every PASID, a whole PASID, a
// 4 KiB range elsewhere in a cached 2 MiB page, and a global clear. A second
// request to the same address must land at the new frame only.
VGD_TEST(inv_kinds_clear) {
  Rig rig(env);
  Agent& agent = env.agent();

  struct Case {
    const char* name;
    bool second;
    PageSize size;
    uint64_t offset;
    std::function<bool(uint64_t page)> invalidate;
  };
  const std::vector<Case> cases = {
      {"range in every PASID", true, PageSize::k4K, 0,
       [&](uint64_t page) { return agent.invalidate_range(0, page, 12, false); }},
      {"whole PASID", false, PageSize::k64K, 0x6000, [&](uint64_t) { return agent.invalidate_pasid(kPasid); }},
      {"4 KiB range in a 2 MiB page", false, PageSize::k2M, 0x8'0000,
       [&](uint64_t page) { return agent.invalidate_range(kPasid, page + 0x1'3000, 12); }},
      {"range in every PASID over a 2 MiB page", true, PageSize::k2M, 0x4'0000,
       [&](uint64_t page) { return agent.invalidate_range(0, page + 0x1f'f000, 12, false); }},
      {"global", true, PageSize::k64K, 0x2000, [&](uint64_t) { return agent.invalidate_all(); }},
  };

  uint16_t tag = 1;
  uint64_t slba = 0x1000;
  for (const Case& c : cases) {
    Buffers& space = c.second ? rig.other : rig.buffers;
    const uint32_t pasid = space.pasid();
    const uint64_t dst = space.destination(4096, c.size, false, c.offset);
    const unsigned drive = tag % 8;
    rig.read(c.second, drive, slba, dst, tag++);
    slba += 0x100;

    const Translation before = agent.translate(pasid, dst);
    const uint64_t old_pa = before.physical(dst);
    const uint64_t fresh = agent.fresh_frame(page_bytes(c.size), true);
    agent.map(pasid, before.page_va, fresh, c.size);
    const unsigned old_writes = env.hbm().store().write_count(old_pa);

    env.check(c.invalidate(before.page_va), std::string(c.name) + ": invalidation not queued");
    env.run_until([&] { return agent.invalidations_open() == 0; }, 5'000, std::string(c.name) + " to complete");

    rig.read(c.second, drive, slba, dst, tag++);
    slba += 0x100;
    env.check(env.hbm().store().write_count(old_pa) == old_writes,
              std::string(c.name) + ": a request after the invalidation wrote to the page's old frame");
  }
  invalidation_figure(env, cases.size());
}

// A page-request group with no response fails PRG_TIMEOUT to PRG_TIMEOUT + 64
// cycles after it was sent and frees its slot. With PRG_CREDITS 1 the next
// group can only be sent in that slot, and a response 100 cycles before its
// timeout is taken.
VGD_TEST(prq_timeout_window) {
  constexpr uint32_t kTimeout = 1'500;
  constexpr uint32_t kSlack = 64;
  Rig rig(env);
  PageRequestLog& log = env.own<PageRequestLog>();
  set_prg_credits(env, 1);
  set_prg_timeout(env, kTimeout);
  env.agent().options().prgrsp_latency = kTimeout - 100;

  auto absent = [&](uint64_t va, bool respond) {
    env.agent().unmap(kPasid, va);
    FaultPlan plan;
    plan.respond = respond;
    plan.pa = env.agent().fresh_frame(4096, true);
    env.agent().pages().plan_fault(kPasid, va, plan);
  };
  const uint64_t lost = rig.buffers.destination(4096, PageSize::k4K, false);
  const uint64_t late = rig.buffers.destination(4096, PageSize::k4K, false);
  absent(lost, false);
  absent(late, true);
  const unsigned first =
      rig.driver.post(kRing, read_descriptor(1, 1, 0x100, 7, lost, rig.buffers.completion(), 1, kPasid, true));
  const unsigned second =
      rig.driver.post(kRing, read_descriptor(2, 1, 0x200, 7, late, rig.buffers.completion(), 2, kPasid, true));
  env.check(env.scoreboard().prediction(first).expected.status == kTranslationFault, "first not predicted a fault");
  env.check(env.scoreboard().prediction(second).expected.status == kSuccess, "second not predicted a success");
  rig.driver.doorbell(kRing);

  env.run_until([&] { return !log.sent.empty(); }, 20'000, "the first page request");
  const uint64_t sent = log.sent.front();
  std::vector<Sample> samples;
  while (env.cycle() < sent + kTimeout + kSlack + 40) samples.push_back(sample(env, kRegPrgTimeoutCount));
  for (const Sample& s : samples) {
    if (s.end < sent + kTimeout)
      env.check(s.value == 0, "PRG_TIMEOUT_COUNT read " + std::to_string(s.value) + " in cycles " +
                                  std::to_string(s.start - sent) + " to " + std::to_string(s.end - sent) +
                                  " after the page request, before PRG_TIMEOUT had passed");
    if (s.start > sent + kTimeout + kSlack)
      env.check(s.value == 1, "PRG_TIMEOUT_COUNT read " + std::to_string(s.value) + " " +
                                  std::to_string(s.start - sent) + " cycles after the page request, PRG_TIMEOUT " +
                                  std::to_string(kTimeout) + " plus at most " + std::to_string(kSlack));
  }

  rig.driver.wait({first, second}, 20'000);
  for (unsigned id : {first, second}) rig.driver.check_record(id);
  rig.driver.check_data(second);
  env.check(log.sent.size() == 2, std::to_string(log.sent.size()) + " page requests, want 2");
  env.check(log.sent.size() < 2 || log.sent[1] >= sent + kTimeout,
            "second group sent in cycle " + std::to_string(log.sent.back() - sent) +
                " after the first, before the first timed out with PRG_CREDITS 1");
  env.check(env.reg_read(kRegPrgTimeoutCount) == 1, "PRG_TIMEOUT_COUNT is not 1");
  const uint32_t events = env.reg_read(kRegEventStatus);
  env.check(events & kEventPrgTimeout, "EVENT_STATUS[4] not set");
  env.check((events & kEventPrgDrop) == 0, "EVENT_STATUS[5] set by a response inside PRG_TIMEOUT");
  env.note("page requests sent in cycles " + std::to_string(log.sent.front()) + " and " +
           std::to_string(log.sent.back()));
}

// cpl_va answered with an error completion (unsupported request, completer
// abort) halts the ring with CPL_FAULT, consumes the descriptor, writes no
// record and makes no page request
VGD_TEST(cpl_va_translation_error) {
  Rig rig(env);
  PageRequestLog& log = env.own<PageRequestLog>();
  uint16_t tag = 1;
  auto plain = [&](unsigned drive) {
    const uint64_t dst = rig.buffers.destination(4096, PageSize::k4K, false);
    return read_descriptor(drive, 1, 0x100 * tag, 7, dst, rig.buffers.completion(), tag, kPasid, true);
  };
  std::vector<unsigned> ids;
  for (TcplStatus status : {TcplStatus::kUnsupported, TcplStatus::kAbort}) {
    ids.push_back(rig.driver.post(kRing, plain(tag % 8)));
    ++tag;
    Descriptor bad = plain(tag % 8);
    ++tag;
    bad.cpl_va = rig.buffers.destination(4096, PageSize::k4K, false) + 0x40;
    env.check(env.agent().fail(kPasid, bad.cpl_va, status), "record page not mapped");
    rig.driver.post(kRing, bad);
    const uint16_t next = rig.driver.tail(kRing);
    ids.push_back(rig.driver.post(kRing, plain(tag % 8)));
    ++tag;
    rig.driver.doorbell(kRing);
    const std::string name = status == TcplStatus::kUnsupported ? "unsupported request" : "completer abort";
    env.check(rig.driver.wait_halt(kRing, 50'000) == kHaltCplFault, name + ": halt cause is not CPL_FAULT");
    env.check(static_cast<uint16_t>((env.reg_read(ring_head_reg(kRing)) & 0xffff) - next) < 0x8000,
              name + ": HEAD did not pass the descriptor");
    rig.driver.clear_interrupt(kRing);
    rig.driver.clear_halt(kRing);
    rig.driver.wait(ids, 50'000);
  }
  check_all(env, rig.driver, ids);
  env.check(log.sent.empty(), std::to_string(log.sent.size()) + " page requests for record pages that failed");
}

// A command marked by the inbound router is replayed after a new
// pre-translation. When that fails, by an error completion or a failed page
// response, the command ends TRANSLATION_FAULT and is not submitted again.
VGD_TEST(replay_translation_fails) {
  Bench b(env);
  for (unsigned d : {1u, 2u}) {
    env.drive(d).config().latency = 4'000;
    env.drive(d).config().latency_jitter = 0;
  }
  const Descriptor erred = b.read(1, 0x100, 16);
  const Descriptor absent = b.read(2, 0x200, 16);
  const unsigned erred_id = b.submit(0, erred);
  const unsigned absent_id = b.submit(1, absent);
  b.outcomes.expect(erred_id, kTranslationFault);
  b.outcomes.expect(absent_id, kTranslationFault);

  std::vector<uint64_t> page_requests;
  env.agent().set_page_fault_handler([&](uint32_t, const std::vector<uint64_t>& vpns) {
    for (uint64_t vpn : vpns) page_requests.push_back(vpn << 12);
    return 15u;
  });
  env.run_until([&] { return b.outcomes.attempts(erred_id, 0) == 1 && b.outcomes.attempts(absent_id, 0) == 1; },
                20'000, "the first commands to be fetched");
  env.check(env.agent().fail(kRecoveryPasid, erred.dst_va, TcplStatus::kUnsupported), "page not mapped");
  env.check(env.agent().unmap(kRecoveryPasid, absent.dst_va), "page not mapped");
  env.check(env.agent().invalidate_range(kRecoveryPasid, erred.dst_va, 12), "invalidation not queued");
  env.check(env.agent().invalidate_range(kRecoveryPasid, absent.dst_va, 12), "invalidation not queued");
  b.outcomes.wait({erred_id, absent_id}, 40'000);

  for (unsigned id : {erred_id, absent_id}) {
    env.check(b.outcomes.attempts(id, 0) == 1, "command of the failed page submitted again; " + b.outcomes.summary(id));
    env.check(b.outcomes.attempts(id, 1) == 1, "command of the mapped page replayed; " + b.outcomes.summary(id));
  }
  env.check(page_requests.size() == 1 && page_requests.front() == absent.dst_va,
            std::to_string(page_requests.size()) + " page requests, want one for the unmapped page");
  env.check(env.reg_read(kRegReplayCount) == 2, "REPLAY_COUNT is not 2");
  env.check(env.reg_read(kRegEventStatus) & kEventReplay, "EVENT_STATUS[3] not set");
  b.outcomes.finish();
}

// A request of a drive that waits for a page response when the drive is
// contained completes DRIVE_CONTAINED once, unsubmitted, after the response.
VGD_TEST(contained_page_response_waiter) {
  constexpr uint32_t kDriveTimeout = 2'000;
  constexpr unsigned kResponse = 10'000;
  Bench b(env);
  b.tune(5, {128, 3, kDriveTimeout});
  env.drive(5).config().answer_aborts = false;
  env.drive(5).config().refusals_expected = true;
  PageRequestLog& log = env.own<PageRequestLog>();
  env.agent().options().prgrsp_latency = kResponse;

  const unsigned hung = b.submit(0, b.read(5, 0x100, 8));
  b.faults(5, [&](unsigned id, size_t, unsigned, Fault& fault) {
    fault.hang = id == hung;
    return fault.hang;
  });
  env.run_until([&] { return b.outcomes.attempts(hung) == 1; }, 20'000, "the hung command to be fetched");

  Descriptor waiting = b.read(5, 0x200, 8);
  env.agent().unmap(kRecoveryPasid, waiting.dst_va);
  FaultPlan plan;
  plan.pa = env.agent().fresh_frame(4096, true);
  env.agent().pages().plan_fault(kRecoveryPasid, waiting.dst_va, plan);
  const unsigned waiter = b.submit(1, waiting);
  b.outcomes.expect(hung, kDriveContained);
  b.outcomes.expect(waiter, kDriveContained);
  const unsigned healthy = b.submit(2, b.read(4, 0x300, 16));

  env.run_until([&] { return !log.sent.empty(); }, 20'000, "the page request");
  env.run_until([&] { return b.contained(5); }, 4 * kDriveTimeout + 4'000, "drive 5 to be contained");
  const uint64_t contained = env.cycle();
  env.drive(5).stop();
  b.outcomes.wait({hung, waiter, healthy}, 20'000);
  const uint64_t ended = b.outcomes.request(waiter).record_cycle;
  env.note("page request in cycle " + std::to_string(log.sent.front()) + ", CONTAINED[5] read set by cycle " +
           std::to_string(contained) + ", waiting request's record " + b.outcomes.request(waiter).record.text() +
           " in cycle " + std::to_string(ended) +
           (log.answered.empty() ? ", no page response yet"
                                 : ", page response in cycle " + std::to_string(log.answered.front())));
  env.check(b.outcomes.attempts(waiter) == 0, "the waiting request was submitted to the contained drive");
  env.check(env.reg_read(kRegEventStatus) & kEventDriveContained, "EVENT_STATUS[7] not set");
  env.run_until([&] { return !log.answered.empty(); }, kResponse, "the page response");
  // the part waiting for the response keeps its group open until the response
  env.check(ended > log.answered.front(), "the waiting request ended before its page response");
  b.outcomes.finish();
}

}  // namespace vgd

namespace vgd {

namespace {

struct TranslationRequest {
  uint64_t cycle = 0;
  uint64_t vpn = 0;
  bool no_write = false;
};

class TranslationRequestLog : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  std::vector<TranslationRequest> requests;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (dut.ats_treq_valid && dut.ats_treq_ready)
      requests.push_back({cycle, static_cast<uint64_t>(dut.ats_treq_vpn), dut.ats_treq_no_write != 0});
  }
  void reset() override { requests.clear(); }

  std::vector<TranslationRequest> of(uint64_t va, uint64_t since) const {
    std::vector<TranslationRequest> found;
    for (const TranslationRequest& request : requests)
      if (request.vpn == va >> 12 && request.cycle >= since) found.push_back(request);
    return found;
  }
};

}  // namespace

// Read-write build. A WRITE request leaves its source page cached with read
// permission only. The agent then grants write too, without an invalidation,
// as an upgrade needs none. A READ into the page must miss on the cached entry,
// ask the agent again with no_write clear and make no page request, and the
// answer replaces the entry, so a second READ makes no request.
VGD_TEST(atc_permission_miss) {
  if (!Env::write_path_build) env.fail("needs the read-write build");
  Rig rig(env);
  TranslationRequestLog& treq = env.own<TranslationRequestLog>();
  PageRequestLog& prq = env.own<PageRequestLog>();

  const uint64_t page = rig.buffers.destination(4096, PageSize::k4K, false);
  rig.driver.fill_source(kPasid, page, 4096, 7);
  env.agent().protect(kPasid, page, true, false);
  Descriptor source =
      read_descriptor(3, 1, 1ULL << 40, 7, page, rig.buffers.completion(), 1, kPasid, true);
  source.opcode = kOpcodeWrite;
  const unsigned write = rig.driver.post(kRing, source);
  rig.driver.doorbell(kRing);
  rig.driver.wait({write}, 50'000);
  check_all(env, rig.driver, {write});
  const auto first = treq.of(page, 0);
  env.check(!first.empty() && first.front().no_write, "the WRITE's source was not requested with no_write set");

  env.agent().protect(kPasid, page, true, true);
  const uint64_t upgraded = env.cycle();
  // each READ fills its own half of the page, so that no byte is written twice
  auto half = [&](unsigned drive, uint64_t slba, uint64_t va, uint16_t tag) {
    const unsigned id =
        rig.driver.post(kRing, read_descriptor(drive, 1, slba, 3, va, rig.buffers.completion(), tag, kPasid, true));
    rig.driver.doorbell(kRing);
    rig.driver.wait({id}, 50'000);
    check_all(env, rig.driver, {id});
  };
  half(4, 0x300, page, 2);
  const auto again = treq.of(page, upgraded);
  env.check(again.size() == 1 && !again.front().no_write,
            std::to_string(again.size()) + " translation requests for the page after the upgrade, want one with "
                                           "no_write clear");
  env.check(prq.sent.empty(), std::to_string(prq.sent.size()) + " page requests, want none");

  const uint64_t replaced = env.cycle();
  half(5, 0x400, page + 2048, 3);
  env.check(treq.of(page, replaced).empty(), "the second READ asked for the page again");
}

}  // namespace vgd
