#include <array>
#include <functional>

#include "containment.h"
#include "sgl_builder.h"

namespace vgd {

namespace {

constexpr unsigned kDrive = 2;
constexpr unsigned kOther = 5;
constexpr uint64_t kWatch = 10'000;
constexpr uint64_t kAnswerWatch = 8'000;

// page requests, page responses and translation traffic at the agent's ports
class AgentPorts : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;

  struct PageRequest {
    uint64_t cycle = 0;
    unsigned index = 0;
    uint32_t pasid = 0;
    uint64_t vpn = 0;
    bool write = false;
  };
  std::vector<PageRequest> page_requests;
  std::vector<std::pair<uint64_t, unsigned>> page_responses;  // cycle, group index
  std::vector<std::pair<uint64_t, uint64_t>> translation_requests;  // cycle, vpn
  std::vector<std::pair<uint64_t, uint64_t>> translation_completions;  // cycle, vpn

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (dut.ats_prq_valid && dut.ats_prq_ready)
      page_requests.push_back({cycle, dut.ats_prq_prg_index, dut.ats_prq_pasid, dut.ats_prq_vpn, dut.ats_prq_write != 0});
    if (dut.ats_prgrsp_valid && dut.ats_prgrsp_ready) page_responses.push_back({cycle, dut.ats_prgrsp_prg_index});
    if (dut.ats_treq_valid && dut.ats_treq_ready) {
      asked_[dut.ats_treq_id & 31] = dut.ats_treq_vpn;
      translation_requests.push_back({cycle, dut.ats_treq_vpn});
    }
    if (dut.ats_tcpl_valid && dut.ats_tcpl_ready) translation_completions.push_back({cycle, asked_[dut.ats_tcpl_id & 31]});
  }
  void reset() override {
    page_requests.clear();
    page_responses.clear();
    translation_requests.clear();
    translation_completions.clear();
  }

  const PageRequest* page_request(uint64_t va) const {
    for (const PageRequest& request : page_requests)
      if (request.vpn == va >> 12) return &request;
    return nullptr;
  }
  uint64_t response_cycle(unsigned index) const {
    for (const auto& response : page_responses)
      if (response.second == index) return response.first;
    return kNever;
  }
  bool translation_asked(uint64_t va) const {
    for (const auto& request : translation_requests)
      if (request.second == va >> 12) return true;
    return false;
  }
  uint64_t completion_cycle(uint64_t va) const {
    for (const auto& completion : translation_completions)
      if (completion.second == va >> 12) return completion.first;
    return kNever;
  }

 private:
  std::array<uint64_t, 32> asked_{};
};

enum class Held { kPageResponse, kTranslation };

// a request whose only page waits for an answer the agent holds back
struct Waiter {
  unsigned id = 0;
  uint64_t va = 0;
  uint64_t pa = 0;
  uint64_t answered = kNever;  // handshake of the held answer
};

std::vector<unsigned> waiter_ids(const std::vector<Waiter>& waiters) {
  std::vector<unsigned> ids;
  for (const Waiter& waiter : waiters) ids.push_back(waiter.id);
  return ids;
}

DriverConfig two_drives() {
  DriverConfig config;
  config.drive_mask = (1u << kDrive) | (1u << kOther);
  return config;
}

// drive 2 fetches every command and drops it, and leaves its Aborts unanswered
void hang_drive(Bench& b, uint32_t timeout) {
  b.tune(kDrive, {128, 0, timeout});
  DriveConfig& config = b.env.drive(kDrive).config();
  config.answer_aborts = false;
  config.abort_victim = false;
  config.refusals_expected = true;
  b.faults(kDrive, [](unsigned, size_t, unsigned, Fault& fault) {
    fault.hang = true;
    return true;
  });
}

std::vector<unsigned> post_doomed(Bench& b) {
  std::vector<unsigned> doomed;
  for (unsigned i = 0; i < 4; ++i) {
    doomed.push_back(b.outcomes.post(0, b.read(kDrive, 0x200 + 0x40 * i, 8 + 8 * i)));
    b.outcomes.expect(doomed.back(), kDriveContained);
  }
  return doomed;
}

std::vector<unsigned> post_others(Bench& b) {
  std::vector<unsigned> others;
  for (unsigned i = 0; i < 8; ++i) others.push_back(b.outcomes.post(1, b.read(kOther, 0x4000 + 0x80 * i, 16)));
  b.driver.doorbell(1);
  return others;
}

// the page is taken away after the prediction was made, so a submission still
// matches the predicted command; the held response maps it back at its frame
void absent_until_answered(Env& env, uint64_t va) {
  FaultPlan plan;
  plan.respond = false;
  plan.pa = env.agent().translate(kRecoveryPasid, va).physical(va & ~uint64_t{0xfff});
  env.check(env.agent().unmap(kRecoveryPasid, va), "destination page was not mapped");
  env.agent().pages().plan_fault(kRecoveryPasid, va, plan);
}

void answer_page(Env& env, const AgentPorts& ports, const std::string& name, uint64_t va, uint64_t pa) {
  const AgentPorts::PageRequest* request = ports.page_request(va);
  env.check(request != nullptr, name + "no page request for " + hex(va));
  env.agent().map(kRecoveryPasid, va & ~uint64_t{0xfff}, pa, PageSize::k4K);
  env.agent().send_page_response(request->index, request->pasid, 0);
}

unsigned in_flight(Env& env, unsigned ring) { return (env.reg_read(ring_status_reg(ring)) >> 16) & 0x7ff; }

void wait_contained(Bench& b, uint32_t timeout, const std::string& name) {
  Env& env = b.env;
  env.run_until([&] { return b.contained(kDrive); }, 8 * timeout + 10'000, name + "drive 2 to be contained");
  env.check(env.reg_read(kContainedRegister) == 1u << kDrive, name + "CONTAINED is not drive 2 alone");
  env.check(env.reg_read(kRegEventStatus) & kEventDriveContained, name + "EVENT_STATUS[7] not set");
}

// steps until every request has a record or the watch runs out; true if all did
bool wait_records(Bench& b, const std::vector<unsigned>& ids, uint64_t cycles) {
  const uint64_t end = b.env.cycle() + cycles;
  for (;;) {
    bool all = true;
    for (unsigned id : ids) all = all && b.outcomes.done(id);
    if (all) return true;
    if (b.env.cycle() >= end) return false;
    b.env.step();
  }
}

struct Point {
  Held held = Held::kPageResponse;
  bool enable_again = true;
  uint32_t timeout = 1'500;
  unsigned waiting = 1;
  unsigned delay = 10;  // cycles from the CTRL write, or the release when left disabled, to the answers
};

std::string point_name(const Point& point) {
  return std::string(point.held == Held::kPageResponse ? "page response" : "translation") + " held, " +
         std::to_string(point.waiting) + " waiting, TIMEOUT " + std::to_string(point.timeout) + ", answers " +
         std::to_string(point.delay) + " cycles after " +
         (point.enable_again ? "the enable: " : "the release, drive left disabled: ");
}

// Drive 2 is contained with four commands hung and one to three one-page
// requests waiting for an answer the agent holds back. The drive is reset and
// disabled, the bit must clear within the bound, and the answers come after
// it. The waiting requests must then end DRIVE_CONTAINED without a command.
void waiting_point(Env& env, AgentPorts& ports, const Point& point, unsigned region) {
  const std::string name = point_name(point);
  Bench b(env, two_drives(), region);
  hang_drive(b, point.timeout);
  const std::vector<unsigned> doomed = post_doomed(b);

  std::vector<Waiter> waiters;
  for (unsigned n = 0; n < point.waiting; ++n) {
    const Descriptor d = b.read(kDrive, 0x1000 + 0x40 * n, 8);
    Waiter waiter;
    waiter.id = b.outcomes.post(0, d);
    waiter.va = d.dst_va;
    waiter.pa = env.agent().translate(kRecoveryPasid, d.dst_va).physical(d.dst_va);
    b.outcomes.expect(waiter.id, kDriveContained);
    if (point.held == Held::kPageResponse)
      absent_until_answered(env, d.dst_va);
    else
      env.agent().hold_translation(kRecoveryPasid, d.dst_va, 0, 4, kNever);
    waiters.push_back(waiter);
  }
  b.driver.doorbell(0);
  const std::vector<unsigned> others = post_others(b);

  env.run_until(
      [&] {
        for (const Waiter& waiter : waiters)
          if (point.held == Held::kPageResponse ? !ports.page_request(waiter.va) : !ports.translation_asked(waiter.va))
            return false;
        return true;
      },
      20'000, name + "the waiting requests to ask the agent");
  wait_contained(b, point.timeout, name);
  const uint64_t fetched = env.drive(kDrive).commands_fetched;
  b.outcomes.wait(doomed, 40'000);
  for (const Waiter& waiter : waiters)
    env.check(!b.outcomes.done(waiter.id), name + "request " + std::to_string(waiter.id) +
                                               " ended before its answer was sent; " + b.outcomes.summary(waiter.id));

  // release
  const uint64_t t = disable(b, kDrive);
  const Release release = poll_release(env, kDrive, t + kWatch);
  env.check(release.cleared, name + "CONTAINED[2] still set at " + after(release.last_set, t));
  env.check(release.last_set < t + kReleaseBound, name + "CONTAINED[2] read set at " + after(release.last_set, t) +
                                                      ", clear from the read at " + after(release.first_clear, t));
  if (point.enable_again) b.driver.enable_drive(kDrive);
  env.step(point.delay);

  // the held answers
  for (Waiter& waiter : waiters) {
    env.check(!b.outcomes.done(waiter.id), name + "request " + std::to_string(waiter.id) +
                                               " ended before its answer was sent; " + b.outcomes.summary(waiter.id));
    if (point.held == Held::kPageResponse)
      answer_page(env, ports, name, waiter.va, waiter.pa);
    else
      env.check(env.agent().release_translations(kRecoveryPasid, waiter.va, env.cycle()) == 1,
                name + "no held translation request for " + hex(waiter.va));
  }
  const uint64_t sent = env.cycle();
  const bool ended = wait_records(b, waiter_ids(waiters), kAnswerWatch);
  for (Waiter& waiter : waiters) {
    waiter.answered = point.held == Held::kPageResponse
                          ? ports.response_cycle(ports.page_request(waiter.va)->index)
                          : ports.completion_cycle(waiter.va);
    env.check(waiter.answered != kNever, name + "the answer for " + hex(waiter.va) + " was not taken");
  }
  if (!ended) {
    std::string open;
    for (const Waiter& waiter : waiters)
      if (!b.outcomes.done(waiter.id)) open += "; " + b.outcomes.summary(waiter.id);
    env.fail(name + "a waiting request has no record " + std::to_string(kAnswerWatch) +
             " cycles after the answers" + open);
  }

  for (const Waiter& waiter : waiters) {
    const Outcomes::Tracked& tracked = b.outcomes.request(waiter.id);
    const std::string who = name + "request " + std::to_string(waiter.id) + " ";
    env.check(tracked.record.status == kDriveContained, who + "ended " + tracked.record.text());
    env.check(b.outcomes.attempts(waiter.id) == 0, who + "was sent to the drive; " + b.outcomes.summary(waiter.id));
    env.check(tracked.record_cycle > waiter.answered, who + "record in cycle " + std::to_string(tracked.record_cycle) +
                                                          ", before its answer in cycle " +
                                                          std::to_string(waiter.answered));
    env.note(who + "answered in cycle " + std::to_string(waiter.answered) + ", record " + tracked.record.text() +
             " " + std::to_string(tracked.record_cycle - waiter.answered) + " cycles later");
  }
  env.step(2'000);
  env.check(env.drive(kDrive).commands_fetched == fetched,
            name + "drive 2 fetched " + std::to_string(env.drive(kDrive).commands_fetched - fetched) +
                " commands after the containment");
  if (!point.enable_again)
    env.check(env.drive(kDrive).sq_tail() == 0, name + "the I/O SQ doorbell of disabled drive 2 moved to " +
                                                    std::to_string(env.drive(kDrive).sq_tail()));
  env.check(in_flight(env, 0) == 0, name + "ring 0 holds " + std::to_string(in_flight(env, 0)) +
                                        " requests in flight after every record");
  if (point.held == Held::kPageResponse)
    env.check((env.reg_read(kRegEventStatus) & kEventPrgDrop) == 0,
              name + "EVENT_STATUS[5] set, so a held response found its group closed");
  env.note(name + "release at " + after(release.first_clear, t) + ", answers sent at " + after(sent, t));

  if (!point.enable_again) b.driver.enable_drive(kDrive);
  use_again(b, {kDrive});
  b.outcomes.wait(others, 40'000);
  b.outcomes.finish();
}

void sweep(Env& env, Held held, bool enable_again) {
  AgentPorts& ports = env.own<AgentPorts>();
  const std::vector<unsigned> delays = {10, 10 + random_below(env, 130), 140 + random_below(env, 130), 400};
  for (size_t n = 0; n < delays.size(); ++n) {
    Point point;
    point.held = held;
    point.enable_again = enable_again;
    point.timeout = 1'200 + random_below(env, 801);
    point.waiting = 1 + random_below(env, 3);
    point.delay = delays[n];
    waiting_point(env, ports, point, static_cast<unsigned>(n));
  }
}

// Drive 2 writes into a page taken away after its command's pre-translation,
// so the command is marked for replay, and the replay's page request is held.
// Hung commands then contain the drive. The pending replay keeps the bit set
// after the disable until its response arrives, and the bit must clear within
// the bound after that response.
void replay_wait_point(Env& env, AgentPorts& ports, uint64_t hold, unsigned region) {
  const uint32_t timeout = 1'200 + random_below(env, 801);
  const std::string name = "replay waiting, TIMEOUT " + std::to_string(timeout) + ", response at t + " +
                           std::to_string(hold) + ": ";
  Bench b(env, two_drives(), region);
  hang_drive(b, timeout);
  DriveConfig& config = env.drive(kDrive).config();
  // the data comes well after the invalidation and well before TIMEOUT, so
  // the command is marked by its writes and not found timed out
  config.latency = 600;
  config.latency_jitter = 0;

  const Descriptor d = b.read(kDrive, 0x100, 8);
  const uint64_t pa = env.agent().translate(kRecoveryPasid, d.dst_va).physical(d.dst_va);
  const unsigned marked = b.outcomes.post(0, d);
  b.outcomes.expect(marked, kDriveContained);
  b.faults(kDrive, [marked](unsigned id, size_t, unsigned attempt, Fault& fault) {
    fault.hang = id != marked || attempt != 0;
    return fault.hang;
  });
  b.driver.doorbell(0);
  env.run_until([&] { return b.outcomes.attempts(marked) == 1; }, 20'000, name + "the command to be fetched");
  absent_until_answered(env, d.dst_va);
  env.check(env.agent().invalidate_range(kRecoveryPasid, d.dst_va, 12), name + "invalidation not queued");
  env.run_until([&] { return ports.page_request(d.dst_va) != nullptr; }, 40'000, name + "the replay's page request");
  env.check(b.outcomes.request(marked).commands[0][0].cqe, name + "page request before the completion entry");
  const uint32_t replays = env.reg_read(kRegReplayCount);
  env.check(replays == 1, name + "REPLAY_COUNT " + std::to_string(replays) + ", want 1");
  env.check((env.reg_read(kRegEventStatus) & kEventTimedOut) == 0, name + "a command timed out before the others were posted");

  const std::vector<unsigned> doomed = post_doomed(b);
  b.driver.doorbell(0);
  const std::vector<unsigned> others = post_others(b);
  wait_contained(b, timeout, name);
  b.outcomes.wait(doomed, 40'000);
  env.check(!b.outcomes.done(marked), name + "the marked request ended before its page response; " +
                                          b.outcomes.summary(marked));

  // the pending replay holds the bit
  const uint64_t t = disable(b, kDrive);
  while (env.cycle() < t + hold) {
    const ContainedRead read = read_contained(env, kDrive);
    env.check(read.set, name + "CONTAINED[2] read clear at " + after(read.address_cycle, t) +
                            " with the replay still waiting for its page response");
  }
  answer_page(env, ports, name, d.dst_va, pa);
  env.run_until([&] { return ports.response_cycle(ports.page_request(d.dst_va)->index) != kNever; }, 1'000,
                name + "the page response to be taken");
  const uint64_t answered = ports.response_cycle(ports.page_request(d.dst_va)->index);
  const Release release = poll_release(env, kDrive, answered + kWatch);
  env.check(release.cleared, name + "CONTAINED[2] still set at " + after(release.last_set, t) +
                                 ", response at " + after(answered, t));
  env.check(release.last_set < answered + kReleaseBound,
            name + "CONTAINED[2] read set " + std::to_string(release.last_set - answered) +
                " cycles after the page response, clear from " + std::to_string(release.first_clear - answered));

  env.check(wait_records(b, {marked}, kAnswerWatch),
            name + "no record " + std::to_string(kAnswerWatch) + " cycles after the response; " +
                b.outcomes.summary(marked));
  const Outcomes::Tracked& tracked = b.outcomes.request(marked);
  env.check(tracked.record.status == kDriveContained, name + "the marked request ended " + tracked.record.text());
  env.check(b.outcomes.attempts(marked) == 1, name + "the replay was sent; " + b.outcomes.summary(marked));
  env.check(tracked.record_cycle > answered, name + "record before the page response");
  env.note(name + "response at " + after(answered, t) + ", CONTAINED[2] clear from " +
           after(release.first_clear, t) + ", record " + std::to_string(tracked.record_cycle - answered) +
           " cycles after the response");

  b.driver.enable_drive(kDrive);
  use_again(b, {kDrive});
  b.outcomes.wait(others, 40'000);
  b.outcomes.finish();
}

// A list request on drive 2 whose first segment holds only a Last Segment
// descriptor, so no command is cut before the next segment. That segment's
// page is absent and its page response is held over the containment and the
// release. The request must end DRIVE_CONTAINED with nothing sent.
void segment_wait_point(Env& env, AgentPorts& ports, bool enable_again, unsigned region) {
  const uint32_t timeout = 1'200 + random_below(env, 801);
  const unsigned blocks = 1 + random_below(env, 4);
  const unsigned delay = 10 + random_below(env, 391);
  const std::string name = "next segment waiting, " + std::to_string(blocks) + " Data Blocks, TIMEOUT " +
                           std::to_string(timeout) + ", response " + std::to_string(delay) + " cycles after " +
                           (enable_again ? "the enable: " : "the release, drive left disabled: ");
  Bench b(env, two_drives(), region);
  SglBuilder lists(env, b.driver, kRecoveryPasid, 1 + region);
  hang_drive(b, timeout);
  const std::vector<unsigned> doomed = post_doomed(b);

  std::vector<SglEntry> data;
  for (unsigned n = 0; n < blocks; ++n) data.push_back(SglEntry::data_block(lists.buffer(4096), 4096));
  const uint64_t first = lists.list_page();
  const uint64_t next = lists.list_page();
  lists.write(next, data);
  lists.write(first, {SglEntry::last_segment(next, 16 * blocks)});
  const Descriptor d = lists.descriptor(lists.at(first, 1), kDrive, 1, 0x3000, static_cast<uint16_t>(8 * blocks - 1),
                                        b.buffers.completion(), 0x3000, false);
  const unsigned id = b.outcomes.post(0, d);
  b.outcomes.expect(id, kDriveContained);
  env.check(env.scoreboard().prediction(id).commands.size() == blocks,
            name + "the reference model does not cut one command per Data Block");
  const uint64_t pa = env.agent().translate(kRecoveryPasid, next).physical(next);
  absent_until_answered(env, next);
  b.driver.doorbell(0);
  const std::vector<unsigned> others = post_others(b);

  env.run_until([&] { return ports.page_request(next) != nullptr; }, 20'000, name + "the next segment's page request");
  env.check(!ports.page_request(next)->write, name + "the segment page was requested with write set");
  wait_contained(b, timeout, name);
  const uint64_t fetched = env.drive(kDrive).commands_fetched;
  b.outcomes.wait(doomed, 40'000);
  env.note(name + (b.outcomes.done(id) ? "the list request had its record before the release"
                                       : "the list request was open at the release"));

  const uint64_t t = disable(b, kDrive);
  const Release release = poll_release(env, kDrive, t + kWatch);
  env.check(release.cleared, name + "CONTAINED[2] still set at " + after(release.last_set, t));
  env.check(release.last_set < t + kReleaseBound, name + "CONTAINED[2] read set at " + after(release.last_set, t) +
                                                      ", clear from the read at " + after(release.first_clear, t));
  if (enable_again) b.driver.enable_drive(kDrive);
  env.step(delay);
  answer_page(env, ports, name, next, pa);
  env.check(wait_records(b, {id}, kAnswerWatch),
            name + "no record " + std::to_string(kAnswerWatch) + " cycles after the response; " + b.outcomes.summary(id));
  env.step(2'000);
  const uint64_t answered = ports.response_cycle(ports.page_request(next)->index);
  env.check(answered != kNever, name + "the page response was not taken");

  const Outcomes::Tracked& tracked = b.outcomes.request(id);
  env.check(tracked.record.status == kDriveContained, name + "the list request ended " + tracked.record.text());
  for (size_t c = 0; c < tracked.commands.size(); ++c)
    env.check(tracked.commands[c].empty(), name + "command " + std::to_string(c) + " was sent; " + b.outcomes.summary(id));
  env.check(env.drive(kDrive).commands_fetched == fetched,
            name + "drive 2 fetched " + std::to_string(env.drive(kDrive).commands_fetched - fetched) +
                " commands after the containment");
  env.check((env.reg_read(kRegEventStatus) & kEventPrgDrop) == 0,
            name + "EVENT_STATUS[5] set, so the held response found its group closed");
  env.check(in_flight(env, 0) == 0, name + "ring 0 holds " + std::to_string(in_flight(env, 0)) +
                                        " requests in flight after every record");
  env.note(name + "response in cycle " + std::to_string(answered) + ", record in cycle " +
           std::to_string(tracked.record_cycle));

  if (!enable_again) b.driver.enable_drive(kDrive);
  use_again(b, {kDrive});
  b.outcomes.wait(others, 40'000);
  b.outcomes.finish();
}

}  // namespace

VGD_TEST(contained_page_wait_reenabled) { sweep(env, Held::kPageResponse, true); }
VGD_TEST(contained_page_wait_disabled) { sweep(env, Held::kPageResponse, false); }
VGD_TEST(contained_translation_wait_reenabled) { sweep(env, Held::kTranslation, true); }
VGD_TEST(contained_translation_wait_disabled) { sweep(env, Held::kTranslation, false); }

VGD_TEST(contained_replay_wait) {
  AgentPorts& ports = env.own<AgentPorts>();
  replay_wait_point(env, ports, 1'500 + random_below(env, 1'000), 0);
  replay_wait_point(env, ports, 3'000 + random_below(env, 1'000), 1);
}

VGD_TEST(contained_segment_wait) {
  AgentPorts& ports = env.own<AgentPorts>();
  segment_wait_point(env, ports, true, 0);
  segment_wait_point(env, ports, false, 1);
}

}  // namespace vgd
