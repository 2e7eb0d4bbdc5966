#include <algorithm>
#include <cstdio>
#include <set>

#include "recovery.h"
#include "reset_probes.h"
#include "sgl_common.h"

namespace vgd {

namespace {

constexpr double kClockHz = 333e6;

// every list read seen on m_mem and m_up, with its AR and last R cycles
class ListReads {
 public:
  struct Read {
    uint64_t pa = 0;
    uint64_t issued = 0;
    uint64_t returned = kNever;
    uint8_t resp = kRespOkay;
  };

  explicit ListReads(Env& env) : env_(env) {
    hook(env.hbm());
    hook(env.host());
  }

  std::vector<Read> reads;

  std::vector<Read> of_page(uint64_t page_pa) const {
    std::vector<Read> found;
    for (const Read& read : reads)
      if ((read.pa >> 12) == (page_pa >> 12)) found.push_back(read);
    return found;
  }

  unsigned outstanding() const {
    unsigned count = 0;
    for (const Read& read : reads) count += read.returned == kNever;
    return count;
  }

 private:
  void hook(MemModel& memory) {
    auto issued = memory.on_read;
    auto done = memory.on_read_done;
    memory.on_read = [this, issued](const MemRead& r) {
      if (issued) issued(r);
      if (env_.lists().holds(r.address)) reads.push_back({r.address, env_.cycle()});
    };
    memory.on_read_done = [this, done](const MemRead& r, uint8_t resp) {
      if (done) done(r, resp);
      for (Read& read : reads)
        if (read.pa == r.address && read.returned == kNever) {
          read.returned = env_.cycle();
          read.resp = resp;
          break;
        }
    };
  }

  Env& env_;
};

uint64_t frame_of(Env& env, uint64_t va, uint32_t pasid = kSglPasid) { return env.agent().translate(pasid, va).physical(va); }

// Data Blocks of bytes each on pages of their own, in shuffled address order
std::vector<SglEntry> scattered_blocks(Env& env, SglBuilder& lists, unsigned count, uint32_t bytes, bool host = false) {
  std::vector<SglEntry> entries;
  for (unsigned n = 0; n < count; ++n) entries.push_back(SglEntry::data_block(lists.buffer(bytes, PageSize::k4K, host), bytes));
  std::shuffle(entries.begin(), entries.end(), env.rng());
  return entries;
}

// a fresh list page with the entries from its first byte
SglList page_list(SglBuilder& lists, const std::vector<SglEntry>& entries, bool host) {
  const uint64_t va = lists.list_page(host);
  lists.write(va, entries);
  return lists.at(va, entries.size());
}

Descriptor sgl_read(SglBuilder& lists, Buffers& buffers, const SglList& list, unsigned drive, uint64_t slba,
                    uint64_t bytes, uint16_t tag) {
  return lists.descriptor(list, drive, 1, slba, static_cast<uint16_t>(bytes / 512 - 1), buffers.completion(), tag,
                          false);
}

// Bit Buckets over beats - 1 beats and one Data Block at the end: a walk that
// reads one slow beat after another and cuts a single command
std::vector<SglEntry> slow_list(SglBuilder& lists, unsigned beats) {
  std::vector<SglEntry> entries(8 * beats - 1, SglEntry::bit_bucket(512));
  entries.push_back(SglEntry::data_block(lists.buffer(512), 512));
  return entries;
}

struct Answer {
  bool accepted = false;
  bool denied = false;
  uint64_t cycle = 0;
};

// the Q-channel controller: qreqn as asked, and the answers seen
class QController : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  bool qreqn = true;

  void drive(Vvgd_top& dut) override { dut.qreqn = qreqn; }
  void sample(Vvgd_top& dut) override {
    qacceptn = dut.qacceptn;
    qdeny = dut.qdeny;
  }
  void reset() override { qreqn = true; }

  bool qacceptn = true;
  bool qdeny = false;
};

Answer request_stop(Env& env, QController& q, uint64_t max_cycles) {
  env.check(q.qreqn && q.qacceptn && !q.qdeny, "Q-channel not in the run state before a request");
  q.qreqn = false;
  const uint64_t start = env.cycle();
  env.run_until([&] { return !q.qacceptn || q.qdeny; }, max_cycles, "an answer to qreqn");
  Answer answer;
  answer.accepted = !q.qacceptn;
  answer.denied = q.qdeny;
  answer.cycle = env.cycle() - start;
  env.check(!(answer.accepted && answer.denied), "qacceptn low and qdeny high together");
  return answer;
}

void leave_stop(Env& env, QController& q) {
  q.qreqn = true;
  env.run_until([&] { return q.qacceptn && !q.qdeny; }, 4, "run state after qreqn rose");
}

// S1: walks end with a list beat still in flight on slow memory

enum class WalkStop { kLength, kListError, kReadError, kContainment };

constexpr unsigned kSlowRead = 4'000;
constexpr unsigned kLateDrive = 2;
constexpr unsigned kHolderBeats = 16;
constexpr uint32_t kContainTimeout = 2'500;

// Every walk place is taken: four walks on each drive, the last of the 32
// being the walk that ends. The next walk, on the same drive, can only start
// on the place that ending frees, which the specification gives back once
// every list read of the ended walk has returned. The beats the ended walk
// has not used name decoy buffers that no request owns, so if a late beat
// were fed to the new walk its commands would write there.
void late_beat(Env& env, WalkStop stop) {
  DriverConfig config;
  Bench b(env, config);
  SglBuilder lists(env, b.driver, kRecoveryPasid, 1);
  ListReads reads(env);
  follow_list_moves(env);
  env.host().config().read_latency = kSlowRead;
  env.host().config().latency_jitter = stop == WalkStop::kContainment ? 600 : 0;
  RingConfig ring;
  ring.pasid = kRecoveryPasid;
  ring.credit = 64;
  for (unsigned r = 4; r < 10; ++r) b.driver.setup_ring(r, ring);
  if (stop == WalkStop::kContainment) {
    b.tune(kLateDrive, {128, 3, kContainTimeout});
    env.drive(kLateDrive).config().answer_aborts = false;
    env.drive(kLateDrive).config().refusals_expected = true;
  }

  // holders, four per drive, one short on the drive of the ending walk
  std::vector<unsigned> holders;
  std::vector<uint64_t> holder_pages;
  std::vector<unsigned> late_walks;
  std::vector<uint64_t> late_pages;
  uint64_t slba = 0x10000;
  for (unsigned d = 0; d < 8; ++d)
    for (unsigned n = 0; n < (d == kLateDrive ? 3u : 4u); ++n) {
      const SglList list = page_list(lists, slow_list(lists, kHolderBeats), true);
      unsigned id = b.outcomes.post(d, sgl_read(lists, b.buffers, list, d, slba, kHolderBeats * 8 * 512, 0));
      slba += 0x1000;
      holders.push_back(id);
      holder_pages.push_back(list.first);
      if (d == kLateDrive) {
        late_walks.push_back(id);
        late_pages.push_back(list.first);
      }
    }
  for (unsigned d = 0; d < 8; ++d) b.driver.doorbell(d);
  auto started = [&](uint64_t page_va) { return !reads.of_page(frame_of(env, page_va, kRecoveryPasid)).empty(); };
  env.run_until([&] { return std::all_of(holder_pages.begin(), holder_pages.end(), started); }, 60'000,
                "31 walks to read their lists");

  // the ending walk and the walk that waits for its place
  std::vector<SglEntry> ending;
  uint64_t ending_bytes = 24 * 512;
  std::vector<SglEntry> blocks = scattered_blocks(env, lists, 8, 512);
  switch (stop) {
    case WalkStop::kLength:
      ending.assign(blocks.begin(), blocks.begin() + 6);
      ending_bytes = 6 * 512;
      break;
    case WalkStop::kListError:
      ending.assign(blocks.begin(), blocks.begin() + 7);
      ending.push_back(SglEntry::make(7, 0, 512));
      break;
    case WalkStop::kReadError:
    case WalkStop::kContainment:
      ending = blocks;
      break;
  }
  if (stop == WalkStop::kContainment) {
    ending = slow_list(lists, kHolderBeats);
    ending_bytes = kHolderBeats * 8 * 512;
  }
  while (ending.size() < 24) ending.push_back(SglEntry::data_block(lists.buffer(512), 512));
  const SglList ending_list = page_list(lists, ending, true);
  if (stop == WalkStop::kReadError) env.lists().fail_beat(kRecoveryPasid, ending_list.first + 128);
  const unsigned ending_id =
      b.outcomes.post(9, sgl_read(lists, b.buffers, ending_list, kLateDrive, 0x900, ending_bytes, 1));
  late_walks.push_back(ending_id);
  late_pages.push_back(ending_list.first);

  const SglList next_list = page_list(lists, scattered_blocks(env, lists, 16, 4096), true);
  const Descriptor next = sgl_read(lists, b.buffers, next_list, kLateDrive, 0x2000, 16 * 4096, 2);
  unsigned next_id = 0;

  if (stop != WalkStop::kContainment) {
    next_id = b.outcomes.post(9, next);
    b.driver.doorbell(9);
  } else {
    b.driver.doorbell(9);
    for (unsigned id : late_walks) b.outcomes.expect(id, kDriveContained);
    env.run_until([&] { return started(ending_list.first); }, 60'000, "the 32nd walk to read its list");
    const unsigned hung = b.outcomes.submit(2, b.read(kLateDrive, 0x100, 8));
    b.outcomes.expect(hung, kDriveContained);
    b.faults(kLateDrive, [hung](unsigned id, size_t, unsigned, Fault& fault) {
      fault.hang = id == hung;
      return fault.hang;
    });
    env.run_until([&] { return b.contained(kLateDrive); }, 12 * kContainTimeout, "drive 2 to be contained");
  }

  // what was in flight when the walk ended, as far as the ports show it
  std::vector<size_t> pending;
  if (stop == WalkStop::kContainment) {
    const uint64_t contained_at = env.cycle();
    for (size_t n = 0; n < reads.reads.size(); ++n) {
      const ListReads::Read& read = reads.reads[n];
      for (uint64_t page : late_pages)
        if ((read.pa >> 12) == (frame_of(env, page, kRecoveryPasid) >> 12) &&
            (read.returned == kNever || read.returned > contained_at))
          pending.push_back(n);
    }
    env.note(std::to_string(pending.size()) + " list reads of the four walks on drive 2 in flight at containment");

    // the driver resets and re-enables the drive, then starts the next walk on it
    env.drive(kLateDrive).controller_reset();
    b.driver.disable_drive(kLateDrive);
    env.run_until([&] { return !b.contained(kLateDrive); }, 20'000, "CONTAINED[2] to clear");
    env.drive(kLateDrive).config().refusals_expected = false;
    env.drive(kLateDrive).config().answer_aborts = true;
    b.driver.enable_drive(kLateDrive);
    next_id = b.outcomes.submit(9, next);
  }
  b.outcomes.wait({ending_id, next_id}, 400'000);

  const std::vector<ListReads::Read> next_reads = reads.of_page(frame_of(env, next_list.first, kRecoveryPasid));
  env.check(!next_reads.empty(), "the next walk read no list beat");
  const uint64_t next_first = next_reads.front().issued;

  // every holder still walks, so the next walk had only the freed place
  for (size_t n = 0; n < holders.size(); ++n) {
    if (std::find(late_walks.begin(), late_walks.end(), holders[n]) != late_walks.end()) continue;
    const auto holder_reads = reads.of_page(frame_of(env, holder_pages[n], kRecoveryPasid));
    env.check(holder_reads.size() < kHolderBeats || holder_reads.back().issued > next_first,
              "holder " + std::to_string(holders[n]) + " finished its list before the next walk started, so the " +
                  "walk places were not all taken");
  }

  if (stop == WalkStop::kContainment) {
    uint64_t first_back = kNever;
    std::set<uint64_t> waiting;
    for (size_t n : pending) {
      first_back = std::min(first_back, reads.reads[n].returned);
      waiting.insert(reads.reads[n].pa >> 12);
    }
    if (waiting.size() == late_walks.size())
      env.check(next_first > first_back, "the next walk read its list in cycle " + std::to_string(next_first) +
                                             ", before any walk of the contained drive had its reads back (first in " +
                                             std::to_string(first_back) + ")");
    else
      env.note("not every walk of drive 2 had a read in flight at containment, so a place was free at once");
  } else {
    const auto ending_reads = reads.of_page(frame_of(env, ending_list.first, kRecoveryPasid));
    uint64_t last_back = 0;
    for (const ListReads::Read& read : ending_reads) last_back = std::max(last_back, read.returned);
    env.check(next_first > last_back, "the next walk read its list in cycle " + std::to_string(next_first) +
                                          ", before the ended walk's last list read returned in cycle " +
                                          std::to_string(last_back));
    const uint64_t record = b.outcomes.request(ending_id).record_cycle;
    env.note("ended walk read " + std::to_string(ending_reads.size()) + " beats, last back in cycle " +
             std::to_string(last_back) + ", its record in cycle " + std::to_string(record) + "; late beat after the " +
             "record: " + (last_back > record ? "yes" : "no"));
  }
  b.outcomes.finish(600'000);
}

// S3: drive 3 stops fetching its SQ under list and PRP traffic

constexpr unsigned kStallDrive = 3;
constexpr double kStallMargin = 0.05;

struct PhaseResult {
  double others_gbps = 0;
  uint64_t cycles = 0;
};

PhaseResult stall_phase(Env& env, bool stall, unsigned region) {
  if (region != 0) env.restart_scoreboard();
  Driver driver(env);
  driver.bring_up();
  for (unsigned d = 0; d < 8; ++d) {
    RingConfig ring;
    ring.pasid = kSglPasid;
    ring.credit = 64;
    driver.setup_ring(d, ring);
  }
  set_drive_latency(env, 2'000, 0);
  env.drive(kStallDrive).fetch_paused = stall;
  const uint64_t fetched_before = env.drive(kStallDrive).commands_fetched;
  Buffers buffers(driver, kSglPasid, region + 2);
  SglBuilder lists(env, driver, kSglPasid, region + 2);

  std::vector<unsigned> others;
  std::vector<unsigned> stalled;
  uint64_t others_bytes = 0;
  for (unsigned d = 0; d < 8; ++d) {
    const unsigned count = d == kStallDrive ? 24 : 16;
    for (unsigned n = 0; n < count; ++n) {
      const uint64_t slba = 0x10'0000ULL * d + 0x100 * n;
      unsigned id = 0;
      if (n % 2 == 0) {
        const SglList list = page_list(lists, scattered_blocks(env, lists, 8, 4096, n % 4 == 2), n % 4 == 0);
        id = driver.post(d, sgl_read(lists, buffers, list, d, slba, 8 * 4096, static_cast<uint16_t>(n)));
      } else {
        const uint64_t dst = buffers.destination(8 * 4096, PageSize::k4K, n % 4 == 1);
        id = driver.post(d, read_descriptor(d, 1, slba, 63, dst, buffers.completion(), static_cast<uint16_t>(n),
                                            kSglPasid));
      }
      (d == kStallDrive ? stalled : others).push_back(id);
      if (d != kStallDrive) others_bytes += 8 * 4096;
    }
  }
  const uint64_t start = env.cycle();
  for (unsigned d = 0; d < 8; ++d) driver.doorbell(d);
  driver.wait(others, 600'000);
  PhaseResult result;
  result.cycles = env.cycle() - start;
  result.others_gbps = static_cast<double>(others_bytes) / result.cycles * kClockHz / 1e9;

  if (stall) {
    env.check(env.drive(kStallDrive).commands_fetched == fetched_before, "the stalled drive fetched commands");
    env.drive(kStallDrive).fetch_paused = false;
  }
  driver.wait(stalled, 600'000);
  check_all(env, driver, others);
  check_all(env, driver, stalled);
  env.run_while_busy(200'000, "the phase to drain");
  return result;
}

// S4: replays of commands of a list whose Data Blocks are out of address order

constexpr size_t kReplayed = 3;

struct ReplayCase {
  Bench& b;
  SglBuilder lists;
  unsigned id = 0;
  std::vector<std::pair<unsigned, uint64_t>> slbas;  // attempt and SLBA of each submission of the command

  ReplayCase(Env& env, Bench& bench, unsigned drive) : b(bench), lists(env, bench.driver, kRecoveryPasid, 1) {
    std::vector<SglEntry> blocks = scattered_blocks(env, lists, 8, 4096);
    // the replayed block lies below the blocks before it in list order
    std::sort(blocks.begin(), blocks.begin() + kReplayed + 1,
              [](const SglEntry& x, const SglEntry& y) { return x.address > y.address; });
    const std::vector<SglEntry> first(blocks.begin(), blocks.begin() + 5);
    const std::vector<SglEntry> second(blocks.begin() + 5, blocks.end());
    const SglList list = lists.chain({first, second});
    id = b.outcomes.post(0, lists.descriptor(list, drive, 1, 0x7700, 63, b.buffers.completion(), 7, false));
    b.outcomes.on_submission = [this](unsigned, const Sqe& sqe, unsigned request, size_t command, unsigned attempt) {
      if (request == id && command == kReplayed) slbas.push_back({attempt, sqe.slba()});
    };
    expect_cases(env, id, {kCaseOutOfOrder, kCaseLastSegment});
  }

  const Command& command() { return b.env.scoreboard().prediction(id).commands.at(kReplayed); }

  void submit() { b.driver.doorbell(0); }

  void check(Env& env) {
    b.outcomes.wait({id}, 300'000);
    env.check(b.outcomes.attempts(id, kReplayed) == 2, "command not replayed once; " + b.outcomes.summary(id));
    for (size_t c = 0; c < b.outcomes.request(id).commands.size(); ++c)
      if (c != kReplayed) env.check(b.outcomes.attempts(id, c) == 1, "another command of the list replayed");
    env.check(slbas.size() == 2 && slbas[0].second == command().slba && slbas[1].second == command().slba,
              "replay not sent with the command's own SLBA " + hex(command().slba));
    b.outcomes.on_submission = nullptr;
    b.outcomes.finish();
    b.driver.check_data(id, false);
  }
};

// S5 and the invalidation race: a long list page on slow memory

constexpr unsigned kLongEntries = 128;

void segment_not_present(Env& env, bool success) {
  Bench b(env);
  SglBuilder lists(env, b.driver, kRecoveryPasid, 1);
  ListReads reads(env);
  follow_list_moves(env);
  env.host().config().read_latency = 2'000;
  env.host().config().latency_jitter = 0;

  const SglList list = page_list(lists, scattered_blocks(env, lists, kLongEntries, 1024), true);
  const uint64_t old_pa = frame_of(env, list.first, kRecoveryPasid);
  const unsigned id =
      b.outcomes.post(0, sgl_read(lists, b.buffers, list, 4, 0x4000, kLongEntries * 1024, 3));
  if (!success) b.outcomes.expect(id, kTranslationFault);
  const unsigned other = b.submit(1, b.read(5, 0x8000, 64));

  unsigned page_requests = 0;
  env.agent().set_page_fault_handler([&](uint32_t pasid, const std::vector<uint64_t>& vpns) {
    ++page_requests;
    for (uint64_t vpn : vpns)
      env.check(pasid == kRecoveryPasid && (vpn << 12) == list.first, "page request for another page");
    if (!success) return 15u;
    const uint64_t frame = env.agent().fresh_frame(4096, false);
    env.agent().map(kRecoveryPasid, list.first, frame, PageSize::k4K);
    env.lists().moved(kRecoveryPasid, list.first, old_pa, 4096);
    return 0u;
  });
  const uint64_t read_only_before = env.agent().stats().read_only_page_requests;
  b.driver.doorbell(0);

  // taken away after six beats have come back
  env.run_until(
      [&] {
        const auto seen = reads.of_page(old_pa);
        return seen.size() >= 7 && seen[5].returned != kNever;
      },
      100'000, "six list beats back");
  env.check(env.agent().unmap(kRecoveryPasid, list.first), "list page was not mapped");
  env.check(env.agent().invalidate_range(kRecoveryPasid, list.first, 12), "invalidation not queued");
  b.outcomes.wait({id, other}, 400'000);

  env.check(page_requests == 1, std::to_string(page_requests) + " page requests, want 1");
  env.check(env.agent().stats().read_only_page_requests == read_only_before + 1,
            "the page request for the list page did not ask for read only");
  const size_t walked = b.outcomes.request(id).commands.size();
  unsigned submitted = 0;
  for (const auto& log : b.outcomes.request(id).commands) submitted += !log.empty();
  env.note(std::to_string(submitted) + " of " + std::to_string(walked) + " commands submitted, " +
           std::to_string(reads.of_page(old_pa).size()) + " beats read at the old frame");
  if (!success) env.check(submitted < walked, "every command submitted although the list page failed");
  b.outcomes.finish();
}

}  // namespace

VGD_TEST(sgl_late_beat_length) { late_beat(env, WalkStop::kLength); }
VGD_TEST(sgl_late_beat_list_error) { late_beat(env, WalkStop::kListError); }
VGD_TEST(sgl_late_beat_read_error) { late_beat(env, WalkStop::kReadError); }
VGD_TEST(sgl_late_beat_containment) { late_beat(env, WalkStop::kContainment); }

VGD_TEST(sgl_stalled_drive) {
  env.reset();
  const PhaseResult free_run = stall_phase(env, false, 0);
  env.reset();
  const PhaseResult stalled = stall_phase(env, true, 1);
  char line[300];
  std::snprintf(line, sizeof line,
                "FIGURE sgl_stalled_drive: other seven drives %.2f GB/s with drive 3 stalled, %.2f GB/s without "
                "(%llu and %llu cycles), at least %.0f%% of it required",
                stalled.others_gbps, free_run.others_gbps, static_cast<unsigned long long>(stalled.cycles),
                static_cast<unsigned long long>(free_run.cycles), 100 * (1 - kStallMargin));
  std::printf("%s\n", line);
  env.check(stalled.others_gbps >= (1 - kStallMargin) * free_run.others_gbps,
            std::string("the stall slowed the other drives: ") + line);
}

VGD_TEST(sgl_replay_staging_timeout) {
  Bench b(env);
  env.drive(1).config().latency = 4'000;
  env.drive(1).config().latency_jitter = 0;
  ReplayCase replay(env, b, 1);
  replay.submit();
  env.run_until([&] { return b.outcomes.attempts(replay.id, kReplayed) == 1; }, 40'000, "the command to be fetched");
  const uint64_t fetch = b.outcomes.request(replay.id).commands[kReplayed][0].fetch_cycle;

  // cleared about 450 cycles before the data, refilled about 550 cycles after it
  env.agent().options().latency = 1'000;
  env.run_until([&] { return env.cycle() >= fetch + 3'500; }, 10'000, "the invalidation point");
  env.check(env.agent().invalidate_range(kRecoveryPasid, replay.command().va, 12), "invalidation not queued");
  replay.check(env);
  env.check(env.reg_read(kRegReplayCount) == 1, "REPLAY_COUNT is not 1");
}

VGD_TEST(sgl_replay_retryable_status) {
  Bench b(env);
  ReplayCase replay(env, b, 1);
  b.faults(1, [&](unsigned id, size_t command, unsigned attempt, Fault& fault) {
    if (id != replay.id || command != kReplayed || attempt != 0) return false;
    fault.status = kStatusInternal;
    return true;
  });
  replay.submit();
  replay.check(env);
}

VGD_TEST(sgl_replay_timeout_abort) {
  DriverConfig config;
  config.timeout = 4'000;
  Bench b(env, config);
  ReplayCase replay(env, b, 5);
  b.faults(5, [&](unsigned id, size_t command, unsigned attempt, Fault& fault) {
    fault.hang = id == replay.id && command == kReplayed && attempt == 0;
    return fault.hang;
  });
  replay.submit();
  replay.check(env);
  env.check(b.outcomes.aborts_of(5) == 1, "drive 5 got " + std::to_string(b.outcomes.aborts_of(5)) + " Aborts");
  env.check(env.reg_read(kRegTimeoutCount) == 1, "TIMEOUT_COUNT is not 1");
  env.check(env.reg_read(kContainedRegister) == 0, "a drive was contained");
}

VGD_TEST(sgl_segment_not_present_success) { segment_not_present(env, true); }
VGD_TEST(sgl_segment_not_present_fault) { segment_not_present(env, false); }

// list pages moved and invalidated from 0 to 15 cycles after a list read is offered
VGD_TEST(sgl_segment_invalidation_race) {
  SglBench bench(env, {}, {0, 1, 2, 3});
  ListReads reads(env);
  env.host().config().read_latency = 300;
  env.host().config().latency_jitter = 200;

  std::vector<uint64_t> pages;
  std::vector<unsigned> ids;
  for (unsigned n = 0; n < 24; ++n) {
    std::vector<SglEntry> blocks = scattered_blocks(env, bench.lists, 24, 4096, n % 3 == 0);
    const SglList list = bench.lists.chain(SglBuilder::split(blocks, 8), n % 2 == 0, n % 2 == 1);
    for (uint64_t va : list.segments) pages.push_back(va & ~uint64_t{0xfff});
    ids.push_back(bench.driver.post(n % 4, bench.request(list, n % 8, 0x1000 * n, 24 * 4096, static_cast<uint16_t>(n))));
  }
  std::sort(pages.begin(), pages.end());
  pages.erase(std::unique(pages.begin(), pages.end()), pages.end());

  uint64_t offered = 0;
  unsigned delay = 0;
  unsigned moves = 0;
  auto all_done = [&] {
    for (unsigned id : ids)
      if (!env.scoreboard().done(id)) return false;
    return true;
  };
  bench.doorbells();
  const uint64_t deadline = env.cycle() + 800'000;
  while (!all_done()) {
    env.check(env.cycle() < deadline, "requests open after 800,000 cycles under list page moves");
    if (!env.agent().armed() && env.agent().invalidations_open() < 8) {
      env.agent().arm(
          [&](const Vvgd_top& dut) {
            if (dut.m_up_arvalid && env.lists().holds(dut.m_up_araddr)) offered = dut.m_up_araddr;
            else if (dut.m_mem_arvalid && env.lists().holds(dut.m_mem_araddr)) offered = dut.m_mem_araddr;
            else return false;
            return true;
          },
          delay, [&] {
            for (uint64_t va : pages) {
              if ((frame_of(env, va) >> 12) != (offered >> 12)) continue;
              if (env.agent().remap(kSglPasid, va, env.agent().fresh_frame(4096, moves % 2 == 0))) ++moves;
              break;
            }
          });
      delay = (delay + 1) % 16;
    }
    env.step();
  }
  // the trigger captures this test's locals
  env.agent().arm([](const Vvgd_top&) { return false; }, 0, [] {});
  env.note(std::to_string(moves) + " list pages moved, " + std::to_string(reads.reads.size()) + " list reads");
  env.check(moves >= 20, "only " + std::to_string(moves) + " list pages moved");
  bench.check(ids);
  env.run_while_busy(100'000, "invalidations to complete");
  invalidation_figure(env, moves);
}

// reset while walks wait for slow list reads, then an access on every port in
// the first cycle after reset, then clean list traffic
VGD_TEST(sgl_reset_mid_walk) {
  PortOffers offers(env, kSglPasid);
  InputWatch& watch = env.own<InputWatch>(env);
  std::vector<unsigned> abandoned;
  SglBench bench(env, {}, {0, 1});
  ListReads reads(env);
  {
    env.host().config().read_latency = 3'000;
    for (unsigned n = 0; n < 12; ++n) {
      const SglList list =
          bench.lists.chain(SglBuilder::split(scattered_blocks(env, bench.lists, 24, 2048), 8), true, true);
      abandoned.push_back(
          bench.driver.post(n % 2, bench.request(list, n % 8, 0x3000 * n, 24 * 2048, static_cast<uint16_t>(n))));
    }
    bench.doorbells();
    env.run_until([&] { return reads.outstanding() >= 6; }, 100'000, "six list reads in flight");
    env.step(random_below(env, 1'500));
    env.note("reset with " + std::to_string(reads.outstanding()) + " list reads in flight");
    env.assert_reset();
  }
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
  env.check(env.reg_read(kRegPrgTimeout) == 0x4321, "PRG_TIMEOUT write in the first cycle after reset was lost");
  offers.check_counts(env);

  // a clean second phase with new lists
  env.restart_scoreboard();
  env.host().config().read_latency = 120;
  Driver again(env);
  again.bring_up();
  RingConfig ring;
  ring.pasid = kSglPasid;
  again.setup_ring(2, ring);
  Buffers buffers(again, kSglPasid, 3);
  SglBuilder lists(env, again, kSglPasid, 3);
  std::vector<unsigned> ids;
  for (unsigned n = 0; n < 8; ++n) {
    const SglList list = lists.chain(SglBuilder::split(scattered_blocks(env, lists, 12, 4096), 5), n % 2 == 0, n % 2 == 1);
    ids.push_back(again.post(2, sgl_read(lists, buffers, list, n, 0x5000 * n, 12 * 4096, static_cast<uint16_t>(n))));
  }
  again.doorbell(2);
  again.wait(ids, 400'000);
  check_all(env, again, ids);
}

// a stop requested while a walk waits for its list is denied; once idle it is accepted
VGD_TEST(sgl_qchannel_walk) {
  QController& q = env.own<QController>();
  SglBench bench(env, {}, {0});
  ListReads reads(env);
  env.host().config().read_latency = 2'500;
  env.host().config().latency_jitter = 0;
  env.run_until([&] { return env.cycle() > 2'200; }, 10'000, "the free lists to fill");

  const SglList walked = page_list(bench.lists, scattered_blocks(env, bench.lists, 24, 4096), true);
  const unsigned id = bench.driver.submit(0, bench.request(walked, 1, 0x100, 24 * 4096, 1));
  auto page_reads = [&] { return reads.of_page(frame_of(env, walked.first)); };

  // at the first list read, in the middle of it, and as it returns
  env.run_until([&] { return !page_reads().empty(); }, 20'000, "the first list read");
  std::vector<std::string> moments = {"at the first list read"};
  Answer answer = request_stop(env, q, 16);
  env.check(answer.denied, "stop not denied " + moments.back());
  leave_stop(env, q);
  env.step(1'000);
  moments.push_back("while a list read is in flight");
  answer = request_stop(env, q, 16);
  env.check(answer.denied, "stop not denied " + moments.back());
  leave_stop(env, q);
  env.run_until([&] { return page_reads().front().returned != kNever; }, 5'000, "the first list beat");
  moments.push_back("as the first beat returns");
  answer = request_stop(env, q, 16);
  env.check(answer.denied, "stop not denied " + moments.back());
  leave_stop(env, q);

  // a walk ended by a broken descriptor, alone, with its next beat maybe still in flight
  bench.driver.wait({id}, 200'000);
  env.run_while_busy(20'000, "the first request to drain");
  std::vector<SglEntry> broken = scattered_blocks(env, bench.lists, 7, 4096);
  broken.push_back(SglEntry::make(6, 0, 4096));
  for (SglEntry entry : scattered_blocks(env, bench.lists, 8, 4096)) broken.push_back(entry);
  const SglList broken_list = page_list(bench.lists, broken, true);
  const unsigned broken_id = bench.driver.submit(0, bench.request(broken_list, 2, 0x900, 16 * 4096, 2));
  bench.driver.wait({broken_id}, 100'000);
  env.step(100);
  const auto after = reads.of_page(frame_of(env, broken_list.first));
  if (!after.empty() && after.back().returned == kNever) {
    answer = request_stop(env, q, 16);
    env.check(answer.denied, "stop not denied with a list read of an ended walk in flight");
    leave_stop(env, q);
  } else {
    env.note("no list read of the ended walk in flight after its record");
  }

  // idle: accepted, stopped for a while, then running again
  env.run_while_busy(100'000, "the bridge to go idle");
  env.step(200);
  answer = request_stop(env, q, 64);
  env.check(answer.accepted, "stop not accepted with the bridge idle");
  env.step(50);
  leave_stop(env, q);
  const SglList later = page_list(bench.lists, scattered_blocks(env, bench.lists, 8, 4096), false);
  const unsigned after_stop = bench.driver.submit(0, bench.request(later, 3, 0x4000, 8 * 4096, 3));
  bench.driver.wait({after_stop}, 100'000);
  bench.check({id, broken_id, after_stop});
}

// the throughput target with lists: 4 KiB Data Blocks on pages of their own,
// 32 to a segment, measured as throughput_warm measures PRP requests
namespace {

constexpr unsigned kStreamLatency = 33'300;  // 100 us
constexpr unsigned kWindow = 30'000;
constexpr unsigned kRequestsPerDrive = 6;
constexpr unsigned kBlocksPerRequest = 32;

void sgl_throughput(Env& env, const char* name, bool sgl_pointers) {
  env.reset();
  Driver driver(env);
  DriverConfig config;
  config.sgl_pointer_mask = sgl_pointers ? 0xff : 0;
  driver.bring_up(config);
  for (unsigned d = 0; d < 8; ++d) {
    RingConfig ring;
    ring.pasid = kSglPasid;
    ring.size_log2 = 9;
    ring.credit = 512;
    ring.irq = false;
    driver.setup_ring(d, ring);
    DriveConfig& drive = env.drive(d).config();
    drive.random_split = false;
    drive.reorder = false;
    drive.fetch_batch = 8;
  }
  env.agent().options().latency = 267;
  env.agent().options().latency_jitter = 0;
  Buffers buffers(driver, kSglPasid);
  SglBuilder lists(env, driver, kSglPasid, 1);

  // one segment of 32 Data Blocks per request, pages in shuffled order
  std::vector<SglList> request_lists;
  std::vector<uint64_t> pages;
  for (unsigned r = 0; r < 8 * kRequestsPerDrive; ++r) {
    std::vector<SglEntry> blocks = scattered_blocks(env, lists, kBlocksPerRequest, 4096);
    for (const SglEntry& block : blocks) pages.push_back(block.address);
    request_lists.push_back(page_list(lists, blocks, false));
  }

  // the warm-up writes the first page of every list twice
  const auto [lowest, highest] = std::minmax_element(pages.begin(), pages.end());
  env.hbm().allow_rewrite(frame_of(env, *lowest), frame_of(env, *highest) + 4096 - frame_of(env, *lowest));

  // warm-up: one block of every data page, and one block through every list
  set_drive_latency(env, 50, 50);
  std::vector<unsigned> warm;
  auto flush = [&] {
    for (unsigned r = 0; r < 8; ++r) driver.doorbell(r);
    driver.wait(warm, 200'000);
  };
  for (size_t n = 0; n < pages.size(); ++n) {
    const unsigned ring = n % 8;
    warm.push_back(driver.post(ring, read_descriptor(ring, 2, n, 0, pages[n], buffers.completion(),
                                                     static_cast<uint16_t>(n), kSglPasid)));
    if (warm.size() % 256 == 0) flush();
  }
  for (size_t r = 0; r < request_lists.size(); ++r) {
    const unsigned ring = r % 8;
    warm.push_back(driver.post(ring, lists.descriptor(request_lists[r], ring, 2, 0x8000 + r, 0, buffers.completion(),
                                                      static_cast<uint16_t>(r), false)));
  }
  flush();
  // the measured pass starts with a fresh scoreboard, so every SQ is brought back to index zero
  unsigned per_drive[8] = {};
  for (unsigned id : warm) per_drive[env.scoreboard().prediction(id).descriptor.drive] +=
      static_cast<unsigned>(env.scoreboard().prediction(id).commands.size());
  for (unsigned d = 0; d < 8; ++d)
    for (unsigned n = per_drive[d]; n % 128 != 0; ++n)
      warm.push_back(driver.post(d, read_descriptor(d, 2, 0x10000 + n, 0, buffers.destination(512, PageSize::k4K, true),
                                                    buffers.completion(), static_cast<uint16_t>(n), kSglPasid)));
  flush();
  env.run_while_busy(100'000, "warm-up traffic to drain");
  env.restart_scoreboard();

  // measured pass over the same lists and pages
  set_drive_latency(env, kStreamLatency, 0);
  env.link().bytes_per_cycle = 84.5;
  std::vector<unsigned> ids;
  for (size_t r = 0; r < request_lists.size(); ++r) {
    const unsigned drive = r % 8;
    ids.push_back(driver.post(drive, lists.descriptor(request_lists[r], drive, 1, 0x100000 * r,
                                                      kBlocksPerRequest * 8 - 1, buffers.completion(),
                                                      static_cast<uint16_t>(r), false)));
  }
  for (unsigned r = 0; r < 8; ++r) driver.doorbell(r);

  Link& link = env.link();
  const uint64_t before = link.payload_bytes;
  env.run_until([&] { return link.payload_bytes > before; }, kStreamLatency + 20'000, "first data");
  env.step(4'000);
  const uint64_t start = env.cycle();
  const uint64_t bytes0 = link.payload_bytes;
  const uint64_t blocked0 = link.w_blocked_cycles;
  const uint64_t low0 = link.wready_low_cycles;
  env.step(kWindow);
  const double bytes = static_cast<double>(link.payload_bytes - bytes0);
  const double blocked = static_cast<double>(link.w_blocked_cycles - blocked0) / kWindow;
  const double low = static_cast<double>(link.wready_low_cycles - low0) / kWindow;
  const double gbps = bytes / kWindow * kClockHz / 1e9;
  env.check(bytes < static_cast<double>(ids.size()) * kBlocksPerRequest * 4096 * 0.95,
            "the requests ran out before the window closed");

  char line[400];
  std::snprintf(line, sizeof line,
                "FIGURE %s: %.2f GB/s of SGL READs, 4 KiB Data Blocks, 32 per segment (target 28 GB/s), WREADY low "
                "while WVALID high on %.2f%% of cycles (target under 1%%), WREADY low on %.2f%% of all cycles; window "
                "%u cycles from cycle %llu, drive latency %u cycles, %s data pointers, warm ATC",
                name, gbps, 100 * blocked, 100 * low, kWindow, static_cast<unsigned long long>(start), kStreamLatency,
                sgl_pointers ? "SGL" : "PRP");
  std::printf("%s\n", line);
  env.check(gbps >= 28.0, std::string(name) + " below target: " + line);
  env.check(blocked < 0.01, std::string(name) + " WREADY target missed: " + line);

  driver.wait(ids, 400'000);
  for (unsigned id : ids) {
    driver.check_data(id, false);
    driver.check_record(id);
  }
}

}  // namespace

VGD_TEST(sgl_throughput_prp) { sgl_throughput(env, "sgl_throughput_prp", false); }
VGD_TEST(sgl_throughput_sgl_pointers) { sgl_throughput(env, "sgl_throughput_sgl_pointers", true); }

}  // namespace vgd
