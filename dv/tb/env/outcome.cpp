#include "outcome.h"

#include <algorithm>

#include "drive.h"
#include "driver.h"
#include "env.h"
#include "hex.h"
#include "mem.h"
#include "scoreboard.h"

namespace vgd {

namespace {

constexpr unsigned kGenerations = 64;

}  // namespace

Outcomes::Outcomes(Env& env, Driver& driver) : env_(env), driver_(driver) {
  env_.detach_scoreboard();
  for (unsigned d = 0; d < kNumDrives; ++d) {
    Drive& drive = env_.drive(d);
    drive.on_fetch = [this, d](const Sqe& sqe, uint64_t cycle) { fetched(d, sqe, cycle); };
    drive.on_cqe = [this, d](const Cqe& cqe) { cqe_taken(d, cqe.cid, cqe.status); };
    drive.on_admin_fetch = [this, d](const Sqe& sqe, uint64_t cycle) { abort_fetched(d, sqe, cycle); };
  }
  env_.on_memory_ack = [this](Port port, const MemWrite& write) { memory_ack(port, write); };
}

Outcomes::~Outcomes() {
  env_.on_memory_ack = nullptr;
  for (unsigned d = 0; d < kNumDrives; ++d) {
    env_.drive(d).on_fetch = nullptr;
    env_.drive(d).on_cqe = nullptr;
    env_.drive(d).on_admin_fetch = nullptr;
  }
}

void Outcomes::fail(const std::string& what) { env_.fail(what); }

unsigned Outcomes::post(unsigned ring, const Descriptor& descriptor) {
  unsigned id = driver_.post(ring, descriptor);
  const Prediction& p = env_.scoreboard().prediction(id);
  Tracked& t = tracked_[id];
  t.ring = ring;
  t.drive = descriptor.drive;
  t.commands.resize(p.commands.size());
  // offsets run to the extent, because Bit Buckets of a list leave gaps
  t.landed.assign(std::max<uint64_t>(p.bytes, p.extent), 0);
  for (size_t i = 0; i < p.commands.size(); ++i) {
    const Command& c = p.commands[i];
    by_lba_[{c.drive, c.nsid, c.slba}].push_back({id, i});
  }
  // a replay writes its bytes again, so the memories allow it and finish() counts them instead
  for (const Placement& placement : p.placements) {
    frames_[placement.pa] = Frame{id, placement.request_offset, placement.bytes, placement.port};
    (placement.port == Port::kMem ? env_.hbm() : env_.host()).allow_rewrite(placement.pa, placement.bytes);
  }
  if (p.record) records_[p.record_pa] = id;
  ids_.push_back(id);
  return id;
}

unsigned Outcomes::submit(unsigned ring, const Descriptor& descriptor) {
  unsigned id = post(ring, descriptor);
  driver_.doorbell(ring);
  return id;
}

Record Outcomes::record_with(unsigned id, uint8_t status, uint16_t nvme_status) const {
  Record record = env_.scoreboard().prediction(id).expected;
  record.status = status;
  record.nvme_status = nvme_status;
  record.detail = 0;
  return record;
}

void Outcomes::expect(unsigned id, uint8_t status, uint16_t nvme_status) {
  tracked_.at(id).allowed = {record_with(id, status, nvme_status)};
}

void Outcomes::allow(unsigned id, uint8_t status, uint16_t nvme_status) {
  tracked_.at(id).allowed.push_back(record_with(id, status, nvme_status));
}

unsigned Outcomes::aborts_of(unsigned drive) const {
  return static_cast<unsigned>(
      std::count_if(aborts_.begin(), aborts_.end(), [drive](const Abort& a) { return a.drive == drive; }));
}

bool Outcomes::locate(unsigned drive, const Sqe& sqe, unsigned& id, size_t& command, unsigned& attempt) const {
  auto bucket = by_lba_.find({drive, sqe.nsid(), sqe.slba()});
  if (bucket == by_lba_.end()) return false;
  unsigned tag = sqe.cid() % kNumTags;
  unsigned generation = sqe.cid() / kNumTags;
  for (const auto& [request, index] : bucket->second) {
    const auto& log = tracked_.at(request).commands[index];
    for (size_t n = 0; n < log.size(); ++n) {
      if (log[n].tag == tag && log[n].generation == generation) {
        id = request;
        command = index;
        attempt = static_cast<unsigned>(n);
        return true;
      }
    }
  }
  return false;
}

void Outcomes::fetched(unsigned drive, const Sqe& sqe, uint64_t cycle) {
  const unsigned tag = sqe.cid() % kNumTags;
  const unsigned generation = sqe.cid() / kNumTags;
  const std::string where = "drive " + std::to_string(drive) + " SQE tag " + std::to_string(tag) + ": ";
  auto bucket = by_lba_.find({drive, sqe.nsid(), sqe.slba()});
  if (bucket == by_lba_.end()) fail(where + "slba " + hex(sqe.slba()) + " matches no command of a tracked request");

  // a replay keeps its tag; a first submission takes the oldest command not yet seen
  std::pair<unsigned, size_t> chosen{~0u, 0};
  for (const auto& entry : bucket->second) {
    const auto& log = tracked_.at(entry.first).commands[entry.second];
    if (!log.empty() && log.back().tag == tag) {
      chosen = entry;
      break;
    }
  }
  if (chosen.first == ~0u) {
    for (const auto& entry : bucket->second) {
      if (tracked_.at(entry.first).commands[entry.second].empty()) {
        chosen = entry;
        break;
      }
    }
  }
  if (chosen.first == ~0u) fail(where + "slba " + hex(sqe.slba()) + " submitted again on another tag");

  Tracked& t = tracked_.at(chosen.first);
  const Prediction& p = env_.scoreboard().prediction(chosen.first);
  const Command& c = p.commands[chosen.second];
  auto& log = t.commands[chosen.second];
  const BridgeSetup& setup = env_.ref().setup();
  const std::string at = where + "request " + std::to_string(chosen.first) + " command " +
                         std::to_string(chosen.second) + " submission " + std::to_string(log.size()) + ": ";

  env_.check(sqe.opcode() == kNvmeRead && (sqe.dword(0) & 0xff00) == 0, at + "dword 0 " + hex(sqe.dword(0)));
  env_.check(sqe.nlb() + 1 == c.blocks, at + "blocks " + std::to_string(sqe.nlb() + 1) + ", want " +
                                            std::to_string(c.blocks));
  env_.check(sqe.prp1() == c.prp1(setup, tag), at + "PRP1 " + hex(sqe.prp1()) + ", want " + hex(c.prp1(setup, tag)));
  env_.check(sqe.prp2() == c.prp2(setup, tag), at + "PRP2 " + hex(sqe.prp2()) + ", want " + hex(c.prp2(setup, tag)));
  if (!log.empty()) {
    const Attempt& last = log.back();
    env_.check(last.cqe, at + "submitted again before its completion entry was taken");
    env_.check(generation == (last.generation + 1) % kGenerations,
               at + "generation " + std::to_string(generation) + " after " + std::to_string(last.generation) +
                   ", want the next one");
  }
  if (!log.empty()) {
    unsigned replays = 1;
    for (const auto& other : t.commands) replays += other.empty() ? 0 : static_cast<unsigned>(other.size() - 1);
    env_.check(replays <= replay_limit_, at + "request replayed " + std::to_string(replays) +
                                             " times, more than REPLAY_LIMIT " + std::to_string(replay_limit_));
  }

  Attempt attempt;
  attempt.tag = tag;
  attempt.generation = generation;
  attempt.fetch_cycle = cycle;
  log.push_back(attempt);
  by_cid_[{drive, sqe.cid()}] = Live{chosen.first, chosen.second};
  if (on_submission)
    on_submission(drive, sqe, chosen.first, chosen.second, static_cast<unsigned>(log.size() - 1));
}

void Outcomes::cqe_taken(unsigned drive, uint16_t cid, uint16_t status) {
  auto live = by_cid_.find({drive, cid});
  if (live == by_cid_.end()) return;
  Attempt& attempt = tracked_.at(live->second.request).commands[live->second.command].back();
  if (attempt.tag != cid % kNumTags || attempt.generation != cid / kNumTags || attempt.cqe) return;
  attempt.cqe = true;
  attempt.status = status;
  attempt.cqe_cycle = env_.cycle();
}

void Outcomes::abort_fetched(unsigned drive, const Sqe& sqe, uint64_t cycle) {
  const std::string where = "drive " + std::to_string(drive) + " admin SQE " + hex(sqe.cid()) + ": ";
  if (sqe.opcode() != kAdminAbort) return;
  Abort abort;
  abort.drive = drive;
  abort.cid = sqe.cid();
  abort.target = static_cast<uint16_t>(sqe.dword(10) >> 16);
  abort.cycle = cycle;

  // CID 0x4000 | tag, CDW10 {CID, SQID}, every other field zero
  env_.check(abort.cid == (0x4000 | (abort.target % kNumTags)),
             where + "Abort CID is not 0x4000 | tag of its target " + hex(abort.target));
  env_.check((sqe.dword(10) & 0xffff) == env_.drive(drive).config().io_queue_id,
             where + "Abort SQID " + std::to_string(sqe.dword(10) & 0xffff));
  env_.check((sqe.dword(0) & 0xff00) == 0, where + "Abort dword 0 " + hex(sqe.dword(0)));
  for (unsigned n = 1; n < 16; ++n)
    if (n != 10) env_.check(sqe.dword(n) == 0, where + "Abort dword " + std::to_string(n) + " " + hex(sqe.dword(n)));

  auto live = by_cid_.find({drive, abort.target});
  env_.check(live != by_cid_.end(), where + "Abort names CID " + hex(abort.target) + ", never submitted to the drive");
  // an Abort may race the completion of its command and name a submission already replayed
  auto& log = tracked_.at(live->second.request).commands[live->second.command];
  auto match = std::find_if(log.begin(), log.end(), [&](const Attempt& a) {
    return a.tag == abort.target % kNumTags && a.generation == abort.target / kNumTags;
  });
  env_.check(match != log.end(), where + "Abort names CID " + hex(abort.target) + " of no submission");
  Attempt& attempt = *match;
  env_.check(!attempt.aborted, where + "second Abort for CID " + hex(abort.target));
  attempt.aborted = true;
  attempt.abort_cycle = cycle;
  abort.request = live->second.request;
  abort.command = live->second.command;
  aborts_.push_back(abort);
}

void Outcomes::memory_ack(Port port, const MemWrite& write) {
  if (write.resp != kRespOkay) return;
  if (port == Port::kUp && write.user == 0) return;
  std::vector<uint8_t> data;
  std::vector<uint8_t> enables;
  write.flatten(data, enables);
  const std::string where = std::string(port_name(port)) + " write " + hex(write.address) + ": ";

  for (unsigned i = 0; i < data.size(); i += 16) {
    auto record = records_.find(write.address + i);
    if (enables[i] == 0 || record == records_.end()) continue;
    env_.check(data.size() - i >= 16 && std::all_of(enables.begin() + i, enables.begin() + i + 16,
                                                    [](uint8_t e) { return e != 0; }),
               where + "record not written as 16 whole bytes");
    record_written(record->second, data.data() + i, write.b_cycle);
    return;
  }

  for (unsigned i = 0; i < data.size(); ++i) {
    if (enables[i] == 0) continue;
    uint64_t pa = write.address + i;
    auto it = frames_.upper_bound(pa);
    if (it == frames_.begin() || pa - std::prev(it)->first >= std::prev(it)->second.bytes) {
      ++stray_writes_;
      fail(where + "byte at " + hex(pa) + " belongs to no tracked request");
    }
    const Frame& frame = std::prev(it)->second;
    uint64_t offset = frame.request_offset + (pa - std::prev(it)->first);
    Tracked& t = tracked_.at(frame.request);
    const Prediction& p = env_.scoreboard().prediction(frame.request);
    const std::string at = where + "request " + std::to_string(frame.request) + " offset " + hex(offset) + ": ";
    env_.check(frame.port == port, at + "sent to the wrong port");
    env_.check(t.records == 0, at + "data acknowledged after the request's record");
    env_.check(data[i] == p.value(offset), at + "value " + hex(data[i]) + ", want " + hex(p.value(offset)));
    if (t.landed[offset] < 255) ++t.landed[offset];
  }
}

void Outcomes::record_written(unsigned id, const uint8_t* bytes, uint64_t cycle) {
  Tracked& t = tracked_.at(id);
  Record record = Record::parse(bytes);
  env_.check(t.records == 0, "request " + std::to_string(id) + " record written a second time: " + record.text() +
                                 " after " + t.record.text());
  ++t.records;
  t.record = record;
  t.record_cycle = cycle;
}

std::string Outcomes::summary(unsigned id) const {
  const Tracked& t = tracked_.at(id);
  std::string text = "request " + std::to_string(id) + ": " + (t.records ? "record " + t.record.text() : "no record") +
                     ", submissions";
  for (const auto& log : t.commands) {
    text += " " + std::to_string(log.size());
    if (!log.empty() && log.back().cqe) text += "/" + hex(log.back().status);
  }
  return text;
}

void Outcomes::wait(const std::vector<unsigned>& ids, uint64_t max_cycles) {
  uint64_t start = env_.cycle();
  for (;;) {
    std::vector<unsigned> open;
    for (unsigned id : ids)
      if (!done(id)) open.push_back(id);
    if (open.empty()) return;
    if (env_.cycle() - start >= max_cycles) {
      std::string list;
      for (size_t n = 0; n < open.size() && n < 8; ++n) {
        const Tracked& t = tracked_.at(open[n]);
        unsigned submissions = 0;
        for (const auto& log : t.commands) submissions += static_cast<unsigned>(log.size());
        list += " " + std::to_string(open[n]) + " (drive " + std::to_string(t.drive) + ", " +
                std::to_string(submissions) + " submissions)";
      }
      fail("watchdog: " + std::to_string(open.size()) + " of " + std::to_string(ids.size()) +
           " tracked requests open after " + std::to_string(max_cycles) + " cycles:" + list);
    }
    env_.step();
  }
}

void Outcomes::finish(uint64_t max_cycles) {
  env_.run_until(
      [&] {
        for (unsigned id : ids_)
          if (!done(id)) return false;
        return true;
      },
      max_cycles, "every tracked request to complete");
  env_.run_while_busy(max_cycles, "outside models to go idle");
  env_.step(2'000);

  for (unsigned id : ids_) {
    const Tracked& t = tracked_.at(id);
    const Prediction& p = env_.scoreboard().prediction(id);
    const std::string what = "request " + std::to_string(id) + " (drive " + std::to_string(t.drive) + ")";
    env_.check(t.records == 1, what + " has " + std::to_string(t.records) + " records");

    std::vector<Record> allowed = t.allowed;
    if (allowed.empty()) allowed.push_back(p.expected);
    bool match = std::find(allowed.begin(), allowed.end(), t.record) != allowed.end();
    std::string want;
    for (const Record& r : allowed) want += (want.empty() ? "" : " or ") + r.text();
    env_.check(match, what + " record " + t.record.text() + ", want " + want);

    if (t.record.status == kSuccess) {
      for (size_t c = 0; c < t.commands.size(); ++c)
        env_.check(!t.commands[c].empty() && t.commands[c].back().cqe && t.commands[c].back().status == 0,
                   what + " SUCCESS without a clean completion entry for command " + std::to_string(c));
      uint64_t missing = 0;
      for (const Command& command : p.commands)
        missing += std::count(t.landed.begin() + command.request_offset,
                              t.landed.begin() + command.request_offset + command.length, 0);
      env_.check(missing == 0, what + " SUCCESS with " + std::to_string(missing) + " bytes never landed");
      for (size_t c = 0; c < t.commands.size(); ++c) {
        if (t.commands[c].size() != 1) continue;
        const Command& command = p.commands[c];
        for (uint64_t o = command.request_offset; o < command.request_offset + command.length; ++o)
          if (t.landed[o] != 1) {
            env_.check(false, what + " byte " + hex(o) + " of a command submitted once landed " +
                                  std::to_string(t.landed[o]) + " times");
            break;
          }
      }
      driver_.check_data(id, false);
    }
    unsigned replays = 0;
    for (const auto& log : t.commands) replays += log.empty() ? 0 : static_cast<unsigned>(log.size() - 1);
    env_.check(replays <= replay_limit_, what + " replayed " + std::to_string(replays) + " times");
  }
}

}  // namespace vgd
