#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_rcv_top.h"

namespace {

constexpr int kDrives = 8;
constexpr int kTags = 1024;
constexpr int kAbortsMax = 4;
constexpr uint64_t kWindow = 1100;
constexpr uint32_t kAbortCidBase = 0x4000;
constexpr uint32_t kMailboxCid = 0x8000;

// command_t and admin entry field positions
constexpr int kCmdTag = 164, kCmdGen = 158, kCmdDrive = 155, kCmdOpcode = 147;
constexpr int kSqeDrive = 512, kCqeDrive = 128, kCqeCid = 96;

template <typename W>
void put_bits(W& w, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) w[bit / 32] |= mask;
    else w[bit / 32] &= ~mask;
  }
}

template <typename W>
uint64_t get_bits(const W& w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((w[bit / 32] >> (bit % 32)) & 1) v |= uint64_t(1) << i;
  }
  return v;
}

enum class AbortReply { kPrompt, kLate, kNever };

struct DriveBehaviour {
  double p_answer = 1.0;       // a command is answered at all
  int answer_min = 50, answer_max = 500;
  AbortReply abort_reply = AbortReply::kPrompt;
  int abort_delay = 40;        // prompt or late Abort answer delay
  bool cqe_after_abort = true; // the aborted command's CQE follows the Abort completion
  bool stopped = false;        // answers nothing at all
};

struct TagState {
  bool live = false;
  bool armed = false;
  int drive = 0;
  int generation = 0;
  uint64_t issued = 0;
  bool seen = false;
  uint64_t seen_at = 0;
  bool found = false;
  uint64_t found_at = 0;
  bool timed_out = false;
  uint64_t timed_out_at = 0;
  bool cancelled = false;
  int aborts = 0;
};

struct Outstanding {
  int tag;
  uint64_t placed;
  int generation;
};

class Bench {
 public:
  Bench(uint32_t seed, std::string name) : rng_(seed), name_(std::move(name)) {
    ctx_.randReset(0);
    top_ = new Vtb_rcv_top(&ctx_);
    for (int d = 0; d < kDrives; d++) {
      timeout[d] = 3000;
      acl[d] = 3;
      enable[d] = true;
    }
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  // knobs
  double p_command = 0.05;
  double p_command_ready = 0.7;
  double p_mailbox = 0.0;
  double p_recovery_ready = 1.0, p_mark_ready = 1.0, p_admin_ready = 1.0;
  double p_stale = 0.0;
  bool prompt_events = true;  // recovery events are taken promptly, so a cancel never trails the CQE
  uint64_t mailbox_wait_limit = 0;
  bool traffic = true;
  int free_min = 5, free_max = 40;
  uint32_t timeout[kDrives];
  int acl[kDrives];
  bool enable[kDrives];
  DriveBehaviour behaviour[kDrives];
  std::vector<int> drives{0, 1, 2, 3, 4, 5, 6, 7};

  std::mt19937_64 rng_;
  std::string name_;
  std::string failure;
  uint64_t cycle = 0;

  // observations
  int timeouts = 0, cancels = 0, aborts = 0, stale_sent = 0, stale_seen = 0, mailboxes = 0;
  int drive_mailboxes[kDrives] = {};
  int containments[kDrives] = {};
  int releases[kDrives] = {};
  uint64_t release_delay_max = 0;  // from the later of the disable and the last command end
  int max_outstanding[kDrives] = {};
  std::vector<int> contain_order;

  // model
  TagState tags[kTags];
  std::vector<int> free_tags;
  bool contained[kDrives] = {};
  bool phase[kDrives] = {};
  uint64_t contained_at[kDrives] = {};
  uint64_t unreachable_at[kDrives] = {};  // last cycle the drive was disabled or contained, plus one
  uint64_t released_at[kDrives] = {};
  bool disable_seen[kDrives] = {};       // the enable was low at some cycle since the containment
  uint64_t disable_seen_at[kDrives] = {};
  uint64_t last_end[kDrives] = {};       // cycle the drive's last tag was freed
  uint64_t contain_rises_last = ~uint64_t(0);
  std::vector<Outstanding> outstanding[kDrives];
  std::map<std::pair<int, int>, int> timeout_events;  // (tag, generation)
  std::map<std::pair<int, int>, int> abort_entries;
  int found_count = 0;
  std::deque<std::vector<uint32_t>> mailbox_expect;
  std::multimap<uint64_t, std::function<void()>> pending;
  bool expect_stale_next = false;
  int stat_contained_pulses = 0;

  // stimulus registers
  bool cmd_valid = false;
  int cmd_tag = 0, cmd_drive = 0, cmd_gen = 0;
  bool mailbox_busy = false;
  std::vector<uint32_t> mailbox_words;
  int mailbox_drive = 0;
  std::deque<int> free_queue;
  std::deque<int> seen_queue;
  std::deque<std::pair<int, uint32_t>> abort_cqe_queue;  // drive, cid

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  void fail(const std::string& why) {
    if (failure.empty()) {
      char buf[64];
      std::snprintf(buf, sizeof(buf), " at cycle %llu", (unsigned long long)cycle);
      failure = why + buf;
    }
  }

  void drive_config() {
    for (int d = 0; d < kDrives; d++) {
      top_->drive_timeout[d] = timeout[d];
      top_->drive_acl[d] = acl[d];
      top_->drive_queue_id[d] = 0x10 + d;
    }
    uint32_t en = 0;
    for (int d = 0; d < kDrives; d++) en |= uint32_t(enable[d]) << d;
    top_->drive_enable = en;
  }

  void clear_inputs() {
    top_->command_valid = 0;
    top_->command_ready = 0;
    top_->tag_free_valid = 0;
    top_->tag_free_ready = 0;
    top_->cqe_seen_valid = 0;
    top_->abort_cqe_valid = 0;
    top_->mailbox_valid = 0;
    top_->admin_ready = 0;
    top_->recovery_ready = 0;
    top_->mark_ready = 0;
  }

  void reset_model() {
    for (auto& t : tags) t = TagState{};
    free_tags.clear();
    for (int t = 0; t < kTags; t++) free_tags.push_back(t);
    std::shuffle(free_tags.begin(), free_tags.end(), rng_);
    for (int d = 0; d < kDrives; d++) {
      contained[d] = false;
      phase[d] = false;
      disable_seen[d] = false;
      outstanding[d].clear();
      abort_times[d].clear();
    }
    waiting_marks.clear();
    pending_marks.clear();
    timeout_events.clear();
    abort_entries.clear();
    found_count = 0;
    found_ids.clear();
    sent_ids.clear();
    mailbox_expect.clear();
    pending.clear();
    free_queue.clear();
    seen_queue.clear();
    abort_cqe_queue.clear();
    cmd_valid = false;
    mailbox_busy = false;
    expect_stale_next = false;
  }

  void reset(int cycles = 4) {
    top_->rst_n = 0;
    clear_inputs();
    drive_config();
    // the unit registers rst_n, so its reset ends two edges after rst_n rises
    for (int i = 0; i < cycles + 2; i++) {
      top_->rst_n = i >= cycles;
      top_->clk = 0;
      top_->eval();
      top_->clk = 1;
      top_->eval();
    }
    top_->clk = 0;
    top_->eval();
    reset_model();
  }

  uint64_t age(int tag) const { return cycle - tags[tag].issued; }

  bool drive_live(int d) const {
    for (const TagState& t : tags)
      if (t.live && t.drive == d) return true;
    return false;
  }

  // the cpl side: a CQE reported, then the tag freed a little later
  void report_cqe(int tag, int generation) {
    TagState& t = tags[tag];
    if (!t.live || t.generation != generation || t.seen) return;
    seen_queue.push_back(tag);
  }

  void schedule(uint64_t delay, std::function<void()> action) { pending.emplace(cycle + delay, std::move(action)); }

  void issue_command(int tag, int drive, int generation) {
    TagState& t = tags[tag];
    t = TagState{};
    t.live = true;
    t.armed = true;
    t.drive = drive;
    t.generation = generation;
    t.issued = cycle;
    const DriveBehaviour& b = behaviour[drive];
    if (!b.stopped && chance(b.p_answer)) {
      int gen = t.generation;
      schedule(range(b.answer_min, b.answer_max), [this, tag, gen] { report_cqe(tag, gen); });
    }
  }

  void drive_inputs() {
    drive_config();
    std::vector<int> runnable;
    for (int d : drives)
      if (enable[d] && !contained[d]) runnable.push_back(d);

    // command, held until its handshake like the splitter's
    if (!cmd_valid && traffic && !free_tags.empty() && !runnable.empty() && chance(p_command)) {
      cmd_valid = true;
      cmd_tag = free_tags.back();
      free_tags.pop_back();
      cmd_drive = runnable[range(0, int(runnable.size()) - 1)];
      cmd_gen = (tags[cmd_tag].generation + 1) & 63;
    }
    top_->command_valid = cmd_valid;
    top_->command_ready = cmd_valid && chance(p_command_ready);
    for (int w = 0; w < 6; w++) top_->command_data[w] = uint32_t(rng_());
    put_bits(top_->command_data, kCmdTag, 10, cmd_tag);
    put_bits(top_->command_data, kCmdGen, 6, cmd_gen);
    put_bits(top_->command_data, kCmdDrive, 3, cmd_drive);
    put_bits(top_->command_data, kCmdOpcode, 8, 2);

    // a monitored handshake whose ready is low must not count
    if (free_queue.empty()) {
      top_->tag_free_valid = chance(0.1);
      top_->tag_free_ready = 0;
      top_->tag_free_data = range(0, kTags - 1);
    } else {
      top_->tag_free_valid = 1;
      top_->tag_free_ready = chance(0.8);
      top_->tag_free_data = free_queue.front();
    }

    top_->cqe_seen_valid = !seen_queue.empty();
    top_->cqe_seen_data = seen_queue.empty() ? range(0, kTags - 1) : seen_queue.front();

    // abort completions, real or stale
    top_->abort_cqe_valid = 0;
    for (int w = 0; w < 5; w++) top_->abort_cqe_data[w] = uint32_t(rng_());
    if (!abort_cqe_queue.empty()) {
      top_->abort_cqe_valid = 1;
      put_bits(top_->abort_cqe_data, kCqeDrive, 3, abort_cqe_queue.front().first);
      put_bits(top_->abort_cqe_data, kCqeCid, 16, abort_cqe_queue.front().second);
    } else if (p_stale > 0 && chance(p_stale)) {
      top_->abort_cqe_valid = 1;
      int d = range(0, kDrives - 1);
      uint32_t cid = chance(0.5) ? (kAbortCidBase | range(0, kTags - 1)) : uint32_t(range(0, 0xffff));
      put_bits(top_->abort_cqe_data, kCqeDrive, 3, d);
      put_bits(top_->abort_cqe_data, kCqeCid, 16, cid);
    }

    // mailbox entries
    if (!mailbox_busy && p_mailbox > 0 && chance(p_mailbox)) new_mailbox(range(0, kDrives - 1));
    top_->mailbox_valid = mailbox_busy;
    for (int w = 0; w < 16; w++) top_->mailbox_data[w] = mailbox_words.empty() ? 0 : mailbox_words[w];
    put_bits(top_->mailbox_data, kSqeDrive, 3, mailbox_drive);

    // the submission engine never takes an entry of a disabled drive
    for (int d = 0; d < kDrives; d++)
      if (!enable[d] || contained[d]) unreachable_at[d] = cycle + 1;
    top_->admin_ready = chance(p_admin_ready) && enable[get_bits(top_->admin_data, kSqeDrive, 3)];
    top_->recovery_ready = chance(p_recovery_ready);
    top_->mark_ready = chance(p_mark_ready);
  }

  // a mailbox entry is words 0 to 15, then its drive and the cycle it was taken
  bool droppable(const std::vector<uint32_t>& expect) const { return unreachable_at[expect[16]] > expect[17]; }

  void new_mailbox(int drive) {
    mailbox_busy = true;
    mailbox_drive = drive;
    mailbox_words.assign(16, 0);
    for (auto& w : mailbox_words) w = uint32_t(rng_());
    mailbox_words[0] = (kMailboxCid << 16) | (mailbox_words[0] & 0xffff);
  }

  static bool mailbox_matches(const std::vector<uint32_t>& expect, const std::vector<uint32_t>& words, int drive) {
    return std::equal(words.begin(), words.end(), expect.begin()) && int(expect[16]) == drive;
  }

  void check_mailbox_wait() {
    if (mailbox_wait_limit == 0) return;
    for (auto& expect : mailbox_expect) {
      if (!droppable(expect) && cycle - expect[17] > mailbox_wait_limit)
        return fail("mailbox entry of an enabled drive held back");
    }
  }

  int abort_limit(int d) const { return std::min(acl[d] + 1, kAbortsMax); }

  // a stats.timeout pulse: the command behind it is found, inside the specified window
  void on_found(int tag) {
    TagState& t = tags[tag];
    if (!t.live || !t.armed) return fail("timeout found for a tag with no armed command");
    if (t.found) return fail("timeout found twice for one command");
    if (contained[t.drive] && contained_at[t.drive] < cycle) return fail("timeout found on a contained drive");
    if (t.seen && t.seen_at < cycle) return fail("timeout found after the command's CQE");
    uint64_t a = cycle - t.issued;
    if (a < timeout[t.drive] || a > timeout[t.drive] + kWindow) {
      char buf[96];
      std::snprintf(buf, sizeof(buf), "timeout found at age %llu, timeout %u", (unsigned long long)a,
                    timeout[t.drive]);
      return fail(buf);
    }
    t.found = true;
    t.found_at = cycle;
    found_ids.insert({tag, t.generation});
    found_count++;
  }

  // every armed command past its window must have been found, whatever the event sinks do
  void check_found_bound() {
    for (int tag = 0; tag < kTags; tag++) {
      const TagState& t = tags[tag];
      int d = t.drive;
      if (!t.live || !t.armed || t.found || timeout[d] == 0 || contained[d]) continue;
      if (released_at[d] > t.issued) continue;
      if (cycle - t.issued > timeout[d] + kWindow) {
        char buf[96];
        std::snprintf(buf, sizeof(buf), "timeout of tag %d not found by age %llu, timeout %u", tag,
                      (unsigned long long)(cycle - t.issued), timeout[d]);
        return fail(buf);
      }
    }
  }

  // with slow sinks an event can leave after its command ended; it must still have been found
  std::set<std::pair<int, int>> found_ids, sent_ids;

  void on_timeout_event(int tag, int generation) {
    TagState& t = tags[tag];
    if (!prompt_events && (!t.live || t.generation != generation)) {
      if (!found_ids.count({tag, generation}) || !sent_ids.insert({tag, generation}).second)
        return fail("late timeout event for a command never found or sent twice");
      timeout_events[{tag, generation}]++;
      timeouts++;
      return;
    }
    if (!t.live || t.generation != generation) return fail("timeout for a command that is not current");
    if (t.timed_out) return fail("second timeout for one command");
    if (!t.found) return fail("timeout event for a command that was never found");
    t.timed_out = true;
    t.timed_out_at = cycle;
    sent_ids.insert({tag, generation});
    timeout_events[{tag, generation}]++;
    timeouts++;
  }

  void on_cancel_event(int tag, int generation) {
    TagState& t = tags[tag];
    if (!prompt_events && (!t.live || t.generation != generation)) {
      cancels++;
      return;
    }
    if (!t.live || t.generation != generation) return fail("cancel for a command that is not current");
    if (!contained[t.drive]) return fail("cancel on a drive that is not contained");
    if (t.cancelled) return fail("second cancel for one command");
    if (prompt_events && t.seen && t.seen_at < cycle) return fail("cancel after the command's CQE");
    t.cancelled = true;
    cancels++;
    // the completion engine ends it and frees the tag
    schedule(range(free_min, free_max), [this, tag] {
      if (tags[tag].live && !tags[tag].seen) {
        tags[tag].armed = false;
        free_queue.push_back(tag);
      }
    });
  }

  void on_abort_entry(int drive, const std::vector<uint32_t>& words) {
    uint32_t cid = words[0] >> 16;
    int tag = cid & 0x3ff;
    if ((words[0] & 0xffff) != 0x0008) return fail("Abort dword 0 low half is not opcode 0x08");
    for (int w = 1; w < 16; w++)
      if (w != 10 && words[w] != 0) return fail("Abort has a non-zero dword other than 0 and 10");
    int command_cid = words[10] >> 16;
    if ((words[10] & 0xffff) != uint32_t(0x10 + drive)) return fail("Abort CDW10 queue ID is wrong");
    if ((command_cid & 0x3ff) != tag) return fail("Abort CDW10 names another tag");
    int generation = command_cid >> 10;
    TagState& t = tags[tag];
    if (t.generation != generation || t.drive != drive) return fail("Abort for a command that is not current");
    if (age(tag) < timeout[drive]) return fail("Abort before the command's timeout");
    if (contained[drive]) return fail("Abort placed on a contained drive");
    for (auto& o : outstanding[drive])
      if (o.tag == tag) return fail("second Abort outstanding for one CID");
    t.aborts++;
    if (t.aborts > 1) return fail("two Aborts for one command");
    abort_entries[{tag, generation}]++;
    outstanding[drive].push_back({tag, cycle, generation});
    int n = int(outstanding[drive].size());
    max_outstanding[drive] = std::max(max_outstanding[drive], n);
    if (n > abort_limit(drive)) return fail("more Aborts outstanding than the drive's limit");
    aborts++;

    const DriveBehaviour& b = behaviour[drive];
    if (b.stopped || b.abort_reply == AbortReply::kNever) return;
    int delay = b.abort_reply == AbortReply::kPrompt ? range(5, b.abort_delay) : b.abort_delay + range(0, 50);
    schedule(delay, [this, drive, tag, generation] {
      abort_cqe_queue.push_back({drive, kAbortCidBase | uint32_t(tag)});
      if (behaviour[drive].cqe_after_abort) report_cqe(tag, generation);
    });
  }

  // an Abort completion matching an outstanding Abort of its drive
  bool take_outstanding(int drive, uint32_t cid) {
    if ((cid & 0xfc00) != kAbortCidBase) return false;
    auto& list = outstanding[drive];
    for (auto it = list.begin(); it != list.end(); ++it) {
      if (it->tag == int(cid & 0x3ff)) {
        list.erase(it);
        return true;
      }
    }
    return false;
  }

  // containment may be declared only when a condition has held for TIMEOUT, and must be soon after
  void check_containment(int d, bool rose) {
    uint64_t oldest = 0;
    bool any = false;
    for (auto& o : outstanding[d]) {
      uint64_t a = cycle - o.placed;
      if (!any || a > oldest) oldest = a;
      any = true;
    }
    // found commands without a CQE, timed from the finding: an Abort is placed no earlier, and
    // one dropped for a disabled drive is never seen here
    uint64_t found_oldest = 0;
    bool found_any = false;
    for (int tag = 0; rose && tag < kTags; tag++) {
      const TagState& t = tags[tag];
      if (!t.live || t.seen || t.drive != d || !t.found) continue;
      found_oldest = std::max(found_oldest, cycle - t.found_at);
      found_any = true;
    }
    // aborted commands without a CQE, timed from their Abort
    for (auto& kv : abort_times[d]) {
      const TagState& t = tags[kv.first];
      if (!t.live || t.seen || t.drive != d || t.generation != kv.second.second) continue;
      uint64_t a = cycle - kv.second.first;
      if (!any || a > oldest) oldest = a;
      any = true;
    }
    if (rose) {
      if (found_any && (!any || found_oldest > oldest)) {
        oldest = found_oldest;
        any = true;
      }
      if (!any || oldest + 8 < timeout[d]) return fail("drive contained before any containment condition");
    } else if (!contained[d] && enable[d] && timeout[d] != 0 && any && oldest > timeout[d] + kWindow + 64) {
      fail("drive not contained after its condition held");
    }
  }
  std::map<int, std::pair<uint64_t, int>> abort_times[kDrives];  // tag -> (placed, generation)

  void sample() {
    if (!top_->cqe_seen_ready) fail("cqe_seen not ready out of reset");
    if (!top_->abort_cqe_ready) fail("abort_cqe not ready out of reset");

    // statistics pulses
    if (expect_stale_next != bool(top_->stat_stale_admin)) fail("stale Abort completion pulse mismatch");
    if (top_->stat_stale_admin) stale_seen++;
    expect_stale_next = false;
    if (top_->stat_timeout) on_found(int(top_->probe_found_tag));
    if (top_->stat_contained) stat_contained_pulses++;
    check_found_bound();
    check_mailbox_wait();

    // each containment rises in a cycle of its own
    int rises = 0;
    for (int d = 0; d < kDrives; d++)
      if (((top_->contained >> d) & 1) && !contained[d]) rises++;
    if (rises > 1) fail("two contained bits rose in one cycle");

    // containment phase, toggled only in the cycle its contained bit rises
    for (int d = 0; d < kDrives; d++) {
      bool now = (top_->contained >> d) & 1;
      bool rose = now && !contained[d];
      bool seen = (top_->phase >> d) & 1;
      if (rose) phase[d] = !phase[d];
      if (seen != phase[d]) {
        char buf[128];
        std::snprintf(buf, sizeof(buf), "drive %d phase %d, expected %d (contained %d, was %d)", d, int(seen),
                      int(phase[d]), int(now), int(contained[d]));
        return fail(buf);
      }
    }

    // containment flags
    for (int d = 0; d < kDrives; d++) {
      bool now = (top_->contained >> d) & 1;
      if (contained[d] && !enable[d] && !disable_seen[d]) {
        disable_seen[d] = true;
        disable_seen_at[d] = cycle;
      }
      if (now && !contained[d]) {
        check_containment(d, true);
        contained[d] = true;
        contained_at[d] = cycle;
        disable_seen[d] = !enable[d];
        disable_seen_at[d] = cycle;
        containments[d]++;
        contain_order.push_back(d);
        if (!top_->stat_contained) fail("containment without its statistics pulse");
      } else if (!now && contained[d]) {
        if (!disable_seen[d]) fail("containment released with no disable since it rose");
        for (int tag = 0; tag < kTags; tag++)
          if (tags[tag].live && tags[tag].drive == d) return fail("containment released with a live command");
        contained[d] = false;
        released_at[d] = cycle;
        release_delay_max = std::max(release_delay_max, cycle - std::max(disable_seen_at[d], last_end[d]));
        releases[d]++;
        outstanding[d].clear();
        abort_times[d].clear();
      } else if (!now) {
        check_containment(d, false);
      }
      // the release follows the later of the disable and the drive's last command end
      if (contained[d] && disable_seen[d] && !drive_live(d)) {
        uint64_t quiet = std::max(disable_seen_at[d], last_end[d]);
        if (cycle - quiet > kWindow) {
          char buf[112];
          std::snprintf(buf, sizeof(buf), "drive %d still contained %llu cycles after its disable and last command", d,
                        (unsigned long long)(cycle - quiet));
          return fail(buf);
        }
      }
      // every armed command of a contained drive is cancelled within a lap
      if (contained[d]) {
        for (int tag = 0; tag < kTags; tag++) {
          const TagState& t = tags[tag];
          if (t.live && t.armed && !t.seen && t.drive == d && !t.cancelled &&
              cycle - std::max(contained_at[d], t.issued) > (prompt_events ? kWindow + 64 : 10 * kWindow))
            return fail("armed command of a contained drive not cancelled");
        }
      }
    }

    // outputs
    if (top_->admin_valid && contained[get_bits(top_->admin_data, kSqeDrive, 3)])
      fail("admin entry offered for a contained drive");
    if (top_->recovery_valid && top_->recovery_ready) {
      uint32_t r = top_->recovery_data;
      int tag = (r >> 7) & 0x3ff, gen = (r >> 1) & 63;
      if (r & 1) on_cancel_event(tag, gen);
      else on_timeout_event(tag, gen);
      if (!(r & 1) && pending_marks.count({tag, gen}) == 0) waiting_marks[{tag, gen}]++;
      else if (!(r & 1)) pending_marks.erase(pending_marks.find({tag, gen}));
    }
    if (top_->mark_valid && top_->mark_ready) {
      uint32_t m = top_->mark_data;
      std::pair<int, int> key{int(m & 0x3ff), int(m >> 10)};
      auto it = waiting_marks.find(key);
      if (it != waiting_marks.end()) {
        if (--it->second == 0) waiting_marks.erase(it);
      } else {
        pending_marks.insert(key);
      }
    }
    if (top_->admin_valid && top_->admin_ready) {
      std::vector<uint32_t> words(16);
      for (int w = 0; w < 16; w++) words[w] = top_->admin_data[w];
      int drive = int(get_bits(top_->admin_data, kSqeDrive, 3));
      if ((words[0] >> 16) == kMailboxCid) {
        while (!mailbox_expect.empty() && droppable(mailbox_expect.front()) &&
               !mailbox_matches(mailbox_expect.front(), words, drive))
          mailbox_expect.pop_front();
        if (mailbox_expect.empty()) fail("mailbox entry that was never offered");
        else {
          std::vector<uint32_t> expect = mailbox_expect.front();
          mailbox_expect.pop_front();
          expect.pop_back();
          int expect_drive = int(expect.back());
          expect.pop_back();
          if (expect != words || expect_drive != drive) fail("mailbox entry changed on its way");
          mailboxes++;
          drive_mailboxes[drive]++;
        }
      } else if (((words[0] >> 16) & 0xfc00) == kAbortCidBase) {
        int tag = (words[0] >> 16) & 0x3ff;
        on_abort_entry(drive, words);
        abort_times[drive][tag] = {cycle, int(words[10] >> 26)};
      } else {
        fail("admin entry that is neither a mailbox entry nor an Abort");
      }
    }

    // inputs that take effect at this edge
    if (top_->command_valid && top_->command_ready) {
      issue_command(cmd_tag, cmd_drive, cmd_gen);
      cmd_valid = false;
    }
    if (top_->tag_free_valid && top_->tag_free_ready && !free_queue.empty()) {
      int tag = free_queue.front();
      free_queue.pop_front();
      tags[tag].live = false;
      tags[tag].armed = false;
      last_end[tags[tag].drive] = cycle;
      free_tags.push_back(tag);
    }
    if (top_->cqe_seen_valid && !seen_queue.empty()) {
      int tag = seen_queue.front();
      seen_queue.pop_front();
      tags[tag].seen = true;
      tags[tag].seen_at = cycle;
      tags[tag].armed = false;
      int gen = tags[tag].generation;
      schedule(range(free_min, free_max), [this, tag, gen] {
        if (tags[tag].live && tags[tag].generation == gen) free_queue.push_back(tag);
      });
    }
    if (top_->abort_cqe_valid) {
      int d = int(get_bits(top_->abort_cqe_data, kCqeDrive, 3));
      uint32_t cid = uint32_t(get_bits(top_->abort_cqe_data, kCqeCid, 16));
      bool real = !abort_cqe_queue.empty();
      if (real) abort_cqe_queue.pop_front();
      if (!take_outstanding(d, cid)) {
        expect_stale_next = true;
        if (!real) stale_sent++;
      }
    }
    if (top_->mailbox_valid && top_->mailbox_ready) {
      std::vector<uint32_t> expect = mailbox_words;
      expect.push_back(uint32_t(mailbox_drive));
      expect.push_back(uint32_t(cycle));
      mailbox_expect.push_back(expect);
      mailbox_busy = false;
    }
  }
  std::map<std::pair<int, int>, int> waiting_marks;
  std::multiset<std::pair<int, int>> pending_marks;

  void step() {
    while (!pending.empty() && pending.begin()->first <= cycle) {
      auto action = pending.begin()->second;
      pending.erase(pending.begin());
      action();
    }
    drive_inputs();
    top_->clk = 0;
    top_->eval();
    sample();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle++;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && failure.empty(); i++) step();
  }

  // every timeout has its mark, and every Abort its timeout
  void finish() {
    if (!failure.empty()) return;
    if (!waiting_marks.empty()) fail("timeout without its abort mark");
    if (!pending_marks.empty()) fail("abort mark without its timeout");
    for (auto& kv : abort_entries)
      if (timeout_events.count(kv.first) == 0) fail("Abort for a command that never timed out");
    if (stat_contained_pulses != int(contain_order.size())) fail("containment pulses do not match containments");
    for (int tag = 0; tag < kTags; tag++) {
      const TagState& t = tags[tag];
      if (t.live && t.armed && t.found && !t.timed_out && !contained[t.drive])
        fail("found timeout of an armed command never sent");
    }
    for (auto& expect : mailbox_expect)
      if (!droppable(expect) && cycle - expect[17] > 2000) fail("mailbox entry of an enabled drive never sent");
  }

  Vtb_rcv_top* top_;

 private:
  VerilatedContext ctx_;
};

using Test = std::function<void(Bench&)>;

void require(Bench& b, bool ok, const char* what) {
  if (ok || !b.failure.empty()) return;
  b.fail(std::string("scenario did not happen: ") + what);
}

// commands answered in time or never, drives that answer Aborts promptly with the aborted CQE
void test_timeout_window(Bench& b) {
  for (int d = 0; d < kDrives; d++) {
    b.timeout[d] = 2000 + 500 * d;
    b.behaviour[d].p_answer = 0.7;
    b.behaviour[d].answer_max = 1500 + 500 * d;
  }
  b.timeout[7] = 0;
  b.reset();
  b.run(40000);
  b.traffic = false;
  b.run(12000);
  b.finish();
  require(b, b.timeouts > 50, "timeouts");
  require(b, b.aborts > 0 && b.aborts <= b.timeouts, "Aborts for timeouts");
  for (int d = 0; d < kDrives; d++) require(b, b.containments[d] == 0, "no containment");
  for (int tag = 0; tag < kTags; tag++)
    if (b.tags[tag].live && b.tags[tag].drive == 7 && b.tags[tag].timed_out) b.fail("timeout with TIMEOUT zero");
}

// CQEs spread over the whole detection window, so some land in the cycle their tag is checked
void test_cqe_race(Bench& b) {
  for (int d = 0; d < kDrives; d++) {
    b.timeout[d] = 1000;
    b.behaviour[d].answer_min = 1000;
    b.behaviour[d].answer_max = 2100;
  }
  b.p_command = 0.4;
  b.p_command_ready = 1.0;
  b.reset();
  b.run(60000);
  b.traffic = false;
  b.run(5000);
  b.finish();
  require(b, b.timeouts > 1000, "timeouts near the CQE");
}

// a drive that never answers commands and answers Aborts late fills its Abort slots
void test_abort_limit(Bench& b) {
  for (int d = 0; d < kDrives; d++) {
    b.timeout[d] = 4000;
    b.acl[d] = d;
    b.behaviour[d].p_answer = 0.0;
    b.behaviour[d].abort_reply = AbortReply::kLate;
    b.behaviour[d].abort_delay = 1500;
  }
  b.p_command = 0.3;
  b.reset();
  b.run(300);
  b.traffic = false;
  b.run(40000);
  b.finish();
  for (int d = 0; d < kDrives; d++) {
    require(b, b.max_outstanding[d] == std::min(d + 1, kAbortsMax), "Abort limit reached");
    require(b, b.containments[d] == 0, "no containment");
  }
  for (int tag = 0; tag < kTags; tag++)
    if (b.tags[tag].live && b.tags[tag].timed_out && b.tags[tag].aborts == 0)
      b.fail("timed-out command never got its Abort");
}

// drives that never answer an Abort, or answer it but never the command, are contained
void test_containment(Bench& b) {
  for (int d = 0; d < kDrives; d++) {
    b.timeout[d] = 2500;
    b.behaviour[d].p_answer = 0.9;
    b.behaviour[d].answer_max = 1000;
  }
  b.behaviour[2].p_answer = 0.5;
  b.behaviour[2].abort_reply = AbortReply::kNever;
  b.behaviour[5].p_answer = 0.5;
  b.behaviour[5].cqe_after_abort = false;
  b.behaviour[6].stopped = true;
  b.p_command = 0.2;
  b.reset();
  b.run(30000);
  b.finish();
  require(b, b.containments[2] == 1 && b.containments[5] == 1 && b.containments[6] == 1, "three containments");
  for (int d : {0, 1, 3, 4, 7}) require(b, b.containments[d] == 0, "healthy drive left alone");
  require(b, b.cancels > 10, "cancel events");
}

// contained drives are disabled, drained and enabled again, and then run normally
void test_reenable(Bench& b) {
  for (int d = 0; d < kDrives; d++) {
    b.timeout[d] = 2000;
    b.behaviour[d].answer_max = 800;
  }
  b.behaviour[3].stopped = true;
  b.p_command = 0.2;
  b.reset();
  b.run(12000);
  require(b, b.contained[3], "drive 3 contained");
  b.enable[3] = false;
  b.behaviour[3].stopped = false;
  b.run(8000);
  require(b, b.releases[3] == 1 && !b.contained[3], "drive 3 released");
  b.enable[3] = true;
  b.behaviour[3].p_answer = 0.8;
  b.run(20000);
  b.traffic = false;
  b.run(6000);
  b.finish();
  require(b, b.containments[3] == 1, "no second containment");
  int late = 0;
  for (int tag = 0; tag < kTags; tag++)
    if (b.tags[tag].drive == 3 && b.tags[tag].timed_out && b.tags[tag].issued > 22000) late++;
  require(b, late > 0, "timeouts on the re-enabled drive");
}

// the enable bit alone does not release a drive with commands still live
void test_release_waits(Bench& b) {
  b.behaviour[1].stopped = true;
  b.timeout[1] = 1500;
  b.free_min = 9000;
  b.free_max = 10000;
  b.reset();
  b.run(8000);
  require(b, b.contained[1], "drive 1 contained");
  b.enable[1] = false;
  b.run(3000);
  require(b, b.contained[1], "still contained while commands live");
  b.run(12000);
  require(b, !b.contained[1], "released once every command ended");
  b.finish();
}

// contained drives whose last command ends late, disabled in the cycle after that end; the drives
// are contained at different times, so the disables fall at different points of the scan
void test_release_after_last_end(Bench& b) {
  const std::vector<int> slow = {1, 2, 3};
  for (int d : slow) {
    b.behaviour[d].stopped = true;
    b.timeout[d] = 1200 + 300 * d;
  }
  b.free_min = 2500;
  b.free_max = 3500;
  b.p_command = 0.1;
  b.reset();
  b.run(2000);
  b.traffic = false;
  bool disabled[kDrives] = {};
  for (int i = 0; i < 16000 && b.failure.empty(); i++) {
    for (int d : slow) {
      if (b.contained[d] && !disabled[d] && !b.drive_live(d) && b.last_end[d] + 1 == b.cycle) {
        b.enable[d] = false;
        disabled[d] = true;
      }
    }
    b.run(1);
  }
  b.finish();
  for (int d : slow) {
    require(b, disabled[d], "drive disabled in the cycle after its last command ended");
    require(b, b.releases[d] == 1, "drive released");
  }
}

// contained drives idle for thousands of cycles before their disables
void test_release_idle(Bench& b) {
  const std::vector<int> slow = {4, 5, 6};
  for (int d : slow) {
    b.behaviour[d].stopped = true;
    b.timeout[d] = 1500;
  }
  b.p_command = 0.1;
  b.reset();
  b.run(1000);
  b.traffic = false;
  b.run(5000);
  for (int d : slow) require(b, b.contained[d] && !b.drive_live(d), "drive contained with every command ended");
  b.run(6000);
  uint64_t disabled_at[kDrives] = {};
  for (int d : slow) {
    b.enable[d] = false;
    disabled_at[d] = b.cycle;
    b.run(337);
  }
  b.run(3000);
  b.finish();
  for (int d : slow) {
    require(b, b.last_end[d] + 5000 < disabled_at[d], "drive idle long before its disable");
    require(b, b.releases[d] == 1, "drive released");
  }
}

// the drives answer their Aborts but never the aborted commands, and are contained by the tag scan
void test_release_aborts_answered(Bench& b) {
  for (int d : {2, 5}) {
    b.timeout[d] = 1500;
    b.behaviour[d].p_answer = 0.0;
    b.behaviour[d].cqe_after_abort = false;
  }
  b.free_min = 1500;
  b.free_max = 2500;
  b.drives = {2, 5};
  b.p_command = 0.05;
  b.reset();
  b.run(600);
  b.traffic = false;
  for (int i = 0; i < 8000 && !(b.contained[2] && b.contained[5]) && b.failure.empty(); i++) b.run(1);
  require(b, b.contained[2] && b.contained[5], "both drives contained");
  b.run(100);
  require(b, b.aborts > 0 && b.outstanding[2].empty() && b.outstanding[5].empty(), "every Abort answered");
  require(b, b.drive_live(2), "drive 2 commands live at its disable");
  b.enable[2] = false;
  for (int i = 0; i < 4000 && b.drive_live(5) && b.failure.empty(); i++) b.run(1);
  b.run(1500);
  b.enable[5] = false;
  b.run(4000);
  b.finish();
  for (int d : {2, 5}) require(b, b.releases[d] == 1, "drive released");
}

// enabled again before the contained bit clears: the bit still clears in time, and the drive then
// takes commands, answers them and times out as any other. Drive 3 is enabled again after its
// commands ended, drive 6 while they are still live.
void test_reenable_before_release(Bench& b) {
  for (int d = 0; d < kDrives; d++) {
    b.timeout[d] = 2000;
    b.behaviour[d].answer_max = 800;
  }
  b.behaviour[3].stopped = true;
  b.behaviour[6].stopped = true;
  b.free_min = 200;
  b.free_max = 3000;
  b.p_command = 0.1;
  b.reset();
  const int gap[kDrives] = {0, 0, 0, 200, 0, 0, 100, 0};
  bool disabled[kDrives] = {}, early[kDrives] = {};
  uint64_t disabled_at[kDrives] = {}, reenabled_at[kDrives] = {};
  for (int i = 0; i < 14000 && b.failure.empty(); i++) {
    for (int d : {3, 6}) {
      bool ready = d == 3 ? !b.drive_live(d) : b.drive_live(d);
      if (b.contained[d] && !disabled[d] && ready) {
        b.enable[d] = false;
        disabled[d] = true;
        disabled_at[d] = b.cycle;
      } else if (disabled[d] && reenabled_at[d] == 0 && b.cycle == disabled_at[d] + gap[d]) {
        b.enable[d] = true;
        b.behaviour[d].stopped = false;
        b.behaviour[d].p_answer = 0.8;
        reenabled_at[d] = b.cycle;
        early[d] = b.contained[d];
      }
    }
    b.run(1);
  }
  b.run(16000);
  b.traffic = false;
  b.run(6000);
  b.finish();
  for (int d : {3, 6}) {
    require(b, early[d], "drive enabled again before its release");
    require(b, b.releases[d] == 1 && !b.contained[d], "drive released");
    require(b, b.containments[d] == 1, "no second containment");
    int answered = 0, late = 0;
    for (int tag = 0; tag < kTags; tag++) {
      const TagState& t = b.tags[tag];
      if (t.drive != d || t.issued <= reenabled_at[d]) continue;
      if (t.seen) answered++;
      if (t.timed_out) late++;
    }
    require(b, answered > 0, "commands answered on the drive enabled again");
    require(b, late > 0, "timeouts on the drive enabled again");
  }
}

// Abort completions for nothing outstanding are counted as stale
void test_stale(Bench& b) {
  for (int d = 0; d < kDrives; d++) {
    b.timeout[d] = 1500;
    b.behaviour[d].p_answer = 0.6;
  }
  b.p_stale = 0.01;
  b.reset();
  b.run(30000);
  b.finish();
  require(b, b.stale_sent > 100 && b.stale_seen >= b.stale_sent, "stale completions");
}

// mailbox entries and Aborts share the admin queue output
void test_mailbox_merge(Bench& b) {
  for (int d = 0; d < kDrives; d++) {
    b.timeout[d] = 1000;
    b.behaviour[d].p_answer = 0.3;
  }
  b.p_mailbox = 0.3;
  b.p_admin_ready = 0.5;
  b.p_command = 0.3;
  b.reset();
  b.run(30000);
  b.finish();
  require(b, b.mailboxes > 1000 && b.aborts > 100, "mailbox entries and Aborts");
}

// slow recovery and mark sinks delay events without losing any
void test_backpressure(Bench& b) {
  for (int d = 0; d < kDrives; d++) {
    b.timeout[d] = 1200;
    b.behaviour[d].p_answer = 0.5;
  }
  b.behaviour[4].stopped = true;
  b.prompt_events = false;
  b.free_min = 50;
  b.free_max = 100;
  b.p_recovery_ready = 0.3;
  b.p_mark_ready = 0.3;
  b.p_admin_ready = 0.6;
  b.p_command = 0.3;
  b.reset();
  b.run(30000);
  b.traffic = false;
  b.run(6000);
  b.finish();
  require(b, b.timeouts > 100 && b.containments[4] == 1, "timeouts and a containment");
}

// reset in the middle of recovery, then a command in the first cycle after reset
void test_reset_mid_recovery(Bench& b) {
  b.behaviour[0].stopped = true;
  b.behaviour[1].abort_reply = AbortReply::kNever;
  b.behaviour[1].p_answer = 0.3;
  b.timeout[0] = 1500;
  b.timeout[1] = 1500;
  b.p_command = 0.2;
  b.reset();
  b.run(3500);
  require(b, b.aborts > 0, "Aborts before the reset");
  b.reset(3);
  for (int d = 0; d < kDrives; d++) b.behaviour[d] = DriveBehaviour{};
  b.behaviour[2].p_answer = 0.0;
  b.drives = {2};
  b.p_command = 1.0;
  b.p_command_ready = 1.0;
  uint64_t first = b.cycle;
  b.run(1);
  int first_tag = b.cmd_tag;
  require(b, b.tags[first_tag].live && b.tags[first_tag].issued == first, "command taken in the first cycle");
  b.run(20);
  b.p_command = 0.0;
  b.run(6000);
  b.finish();
  require(b, b.tags[first_tag].issued == first && b.tags[first_tag].timed_out, "first-cycle command timed out");
  for (int d = 0; d < kDrives; d++) require(b, !b.contained[d], "no containment after reset");
}

// the event sinks stall completely for 20,000 cycles; every timeout is still found in its window
void test_detection_stalled(Bench& b) {
  for (int d = 0; d < kDrives; d++) {
    b.timeout[d] = 1500 + 300 * d;
    b.behaviour[d].p_answer = 0.5;
    b.behaviour[d].answer_max = 1200;
  }
  b.p_command = 0.3;
  b.p_recovery_ready = 0.0;
  b.p_mark_ready = 0.0;
  b.prompt_events = false;
  b.reset();
  b.run(20000);
  int found_in_stall = b.found_count;
  require(b, found_in_stall > 1000, "timeouts found with the sinks stalled");
  b.p_recovery_ready = 1.0;
  b.p_mark_ready = 1.0;
  b.traffic = false;
  b.run(10000);
  b.finish();
  require(b, b.timeouts > 100, "events sent once the sinks resumed");
}

// an unanswering drive times out a command, and its Abort waits at the admin output with the
// queue not ready; other traffic stops
void hold_abort_at_output(Bench& b, int drive) {
  for (int d = 0; d < kDrives; d++) b.timeout[d] = 1000;
  b.behaviour[drive].p_answer = 0.0;
  b.drives = {drive};
  b.p_command = 0.01;
  b.p_admin_ready = 0.0;
  b.reset();
  b.run(300);
  b.traffic = false;
  bool waiting = false;
  for (int i = 0; i < 4000 && !waiting && b.failure.empty(); i++) {
    b.run(1);
    waiting = b.top_->admin_valid && get_bits(b.top_->admin_data, kSqeDrive, 3) == static_cast<uint64_t>(drive);
  }
  require(b, waiting, ("an Abort of drive " + std::to_string(drive) + " waiting at the admin output").c_str());
}

// an Abort waits at the admin output when its drive is disabled; other drives' mailbox entries must
// pass it, it never reaches the drive, and the drive is contained as for an unanswered Abort
void test_disabled_drive_abort(Bench& b) {
  hold_abort_at_output(b, 3);
  uint64_t disabled = b.cycle;
  int aborts_before = b.aborts;
  b.enable[3] = false;
  b.drives = {0, 1, 2, 4, 5, 6, 7};
  b.traffic = true;
  b.p_command = 0.05;
  b.p_mailbox = 0.3;
  b.p_admin_ready = 1.0;
  b.mailbox_wait_limit = 64;
  b.run(4000);
  require(b, b.mailboxes > 200, "mailbox entries of other drives while drive 3 is disabled");
  require(b, b.aborts == aborts_before, "no Abort reaches the disabled drive");
  require(b, b.containments[3] == 1, "drive 3 contained after its dropped Abort");
  b.run(4000);
  require(b, b.releases[3] == 1, "drive 3 released");
  b.enable[3] = true;
  b.behaviour[3].p_answer = 1.0;
  b.drives = {0, 1, 2, 3, 4, 5, 6, 7};
  b.run(6000);
  b.traffic = false;
  b.p_mailbox = 0.0;
  b.run(4000);
  b.finish();
  for (int tag = 0; tag < kTags; tag++) {
    const TagState& t = b.tags[tag];
    if (t.drive == 3 && t.aborts > 0 && t.issued < disabled) b.fail("dropped Abort sent after re-enable");
  }
}

// Aborts of drive 2 wait at the admin output until the drive is contained, still enabled; they must be
// dropped there and never offered, and a mailbox entry of drive 5 must then leave at once
void test_contained_abort_drop(Bench& b) {
  hold_abort_at_output(b, 2);
  int aborts_before = b.aborts;
  for (int i = 0; i < 4000 && !b.contained[2] && b.failure.empty(); i++) b.run(1);
  require(b, b.contained[2] && b.enable[2], "drive 2 contained while enabled");
  b.p_admin_ready = 1.0;
  b.mailbox_wait_limit = 16;
  b.new_mailbox(5);
  b.run(100);
  require(b, b.drive_mailboxes[5] == 1, "mailbox entry of drive 5 sent");
  require(b, b.aborts == aborts_before, "no Abort reaches the contained drive");
  b.finish();
}

// drive 2 is contained, disabled for 50 cycles and enabled again while its release waits for tag
// frees; its mailbox entries must be dropped at the admin output and never offered, drive 5's entries
// behind them must leave, and after the release drive 2's entries must leave again
void test_contained_mailbox_drop(Bench& b) {
  for (int d = 0; d < kDrives; d++) b.timeout[d] = 1500;
  b.behaviour[2].stopped = true;
  b.behaviour[5].answer_max = 800;
  b.drives = {2, 5};
  b.free_min = 4000;
  b.free_max = 5000;
  b.p_command = 0.05;
  b.reset();
  b.run(500);
  b.traffic = false;
  for (int i = 0; i < 6000 && !b.contained[2] && b.failure.empty(); i++) b.run(1);
  require(b, b.contained[2], "drive 2 contained");
  b.enable[2] = false;
  b.run(50);
  b.enable[2] = true;
  require(b, b.contained[2] && b.drive_live(2), "drive 2 enabled again while contained with commands live");
  b.mailbox_wait_limit = 16;
  auto send = [&](int drive) {
    b.new_mailbox(drive);
    for (int i = 0; i < 100 && b.mailbox_busy && b.failure.empty(); i++) b.run(1);
    require(b, !b.mailbox_busy, "mailbox entry taken by the unit");
  };
  for (int round = 0; round < 4; round++) {
    send(2);
    send(5);
    b.run(20);
  }
  require(b, b.contained[2], "drive 2 still contained after its mailbox entries");
  require(b, b.drive_mailboxes[2] == 0 && b.drive_mailboxes[5] == 4, "drive 2 entries dropped, drive 5 entries sent");
  for (int i = 0; i < 8000 && b.contained[2] && b.failure.empty(); i++) b.run(1);
  require(b, b.releases[2] == 1, "drive 2 released");
  send(2);
  b.run(20);
  require(b, b.drive_mailboxes[2] == 1, "mailbox entry of drive 2 sent after its release");
  b.finish();
}

// a containment by the slot scan and one by the tag scan in the same cycle; each must be reported
// on its own, lowest drive first. The second drive's tag is moved until the two meet.
struct ContainTrial {
  bool met = false;
  int64_t first[kDrives];
};

ContainTrial contain_trial(Bench& b, int tag_b) {
  ContainTrial r;
  for (auto& f : r.first) f = -1;
  b.reset();
  b.traffic = false;
  b.p_command_ready = 1.0;
  b.free_tags.erase(std::find(b.free_tags.begin(), b.free_tags.end(), 0));
  b.free_tags.erase(std::find(b.free_tags.begin(), b.free_tags.end(), tag_b));
  uint64_t start = b.cycle;
  auto issue = [&](int tag, int drive) {
    b.cmd_valid = true;
    b.cmd_tag = tag;
    b.cmd_drive = drive;
    b.cmd_gen = 1;
    b.run(1);
  };
  // late enough in the lap that drive 2's command can be found before drive 1's
  b.run(300);
  issue(0, 1);
  issue(tag_b, 2);
  while (b.failure.empty() && b.cycle - start < 12000 && (r.first[1] < 0 || r.first[2] < 0)) {
    b.run(1);
    uint32_t raised = b.top_->probe_contain_set;
    for (int d = 0; d < kDrives; d++)
      if (((raised >> d) & 1) && r.first[d] < 0) r.first[d] = int64_t(b.cycle);
    if ((raised & 0x6) == 0x6) r.met = true;
  }
  b.run(50);
  return r;
}

// drives 1 and 2 meet their containment conditions in one cycle; the second drive's tag is moved until
// they do, and the first trial that meets is left running
bool meet_same_cycle(Bench& b) {
  for (int d = 0; d < kDrives; d++) b.timeout[d] = 2000;
  b.behaviour[1].stopped = true;
  b.behaviour[2].p_answer = 0.0;
  b.behaviour[2].cqe_after_abort = false;
  ContainTrial probe = contain_trial(b, 512);
  require(b, probe.first[1] >= 0 && probe.first[2] >= 0, "both drives contained in the calibration trial");
  if (!b.failure.empty()) return false;
  int64_t shift = probe.first[1] - probe.first[2];
  for (int64_t step : {0, 1, -1, 2, -2}) {
    int tag = int((512 + shift + step) % kTags + kTags) % kTags;
    if (tag == 0) continue;
    ContainTrial r = contain_trial(b, tag);
    if (!b.failure.empty()) return false;
    if (r.met) return true;
  }
  return false;
}

void test_contain_same_cycle(Bench& b) {
  bool met = meet_same_cycle(b);
  require(b, met, "two containments requested in one cycle");
  if (met) {
    require(b, b.contain_order.size() >= 2, "two containments");
    if (!b.failure.empty()) return;
    size_t n = b.contain_order.size();
    if (b.contain_order[n - 2] != 1 || b.contain_order[n - 1] != 2) b.fail("drives contained out of order");
    if (b.contained_at[2] != b.contained_at[1] + 1) b.fail("second containment not in the next cycle");
  }
  b.finish();
}

// the phase is checked against the model in every cycle of every test; here drives 1 and 2 are
// contained in consecutive cycles, released, enabled again, and drive 1 is contained a second time
void test_contain_phase(Bench& b) {
  bool met = meet_same_cycle(b);
  require(b, met, "two containments requested in one cycle");
  if (!b.failure.empty()) return;
  require(b, b.contained_at[2] == b.contained_at[1] + 1, "drive 2 contained in the cycle after drive 1");
  require(b, b.top_->phase == 0x6, "phases of drives 1 and 2 set, others clear");
  int containments[kDrives], releases[kDrives];
  for (int d = 0; d < kDrives; d++) {
    containments[d] = b.containments[d];
    releases[d] = b.releases[d];
  }

  // release both
  b.enable[1] = false;
  b.enable[2] = false;
  for (int i = 0; i < 6000 && (b.contained[1] || b.contained[2]) && b.failure.empty(); i++) b.run(1);
  require(b, b.releases[1] == releases[1] + 1 && b.releases[2] == releases[2] + 1, "drives 1 and 2 released");
  require(b, b.top_->phase == 0x6, "phases kept through the release");

  // enable again, with drive 2 answering and drive 1 still stopped
  b.enable[1] = true;
  b.enable[2] = true;
  b.behaviour[2] = DriveBehaviour{};
  b.run(200);
  require(b, b.top_->phase == 0x6, "phases kept when the enables are set again");

  // second containment of drive 1
  b.drives = {1, 2};
  b.traffic = true;
  b.p_command = 0.05;
  for (int i = 0; i < 12000 && !b.contained[1] && b.failure.empty(); i++) b.run(1);
  require(b, b.containments[1] == containments[1] + 1, "drive 1 contained a second time");
  b.traffic = false;
  b.run(50);
  require(b, b.top_->phase == 0x4, "drive 1 phase back to zero, drive 2 phase kept");
  for (int d : {0, 2, 3, 4, 5, 6, 7}) require(b, b.containments[d] == containments[d], "no other containment");
  b.finish();
}

struct Entry {
  const char* name;
  Test test;
  uint32_t seed;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<Entry> tests = {
      {"rcv_timeout_window", test_timeout_window, 11},
      {"rcv_cqe_race", test_cqe_race, 12},
      {"rcv_abort_limit", test_abort_limit, 13},
      {"rcv_containment", test_containment, 14},
      {"rcv_reenable", test_reenable, 15},
      {"rcv_release_waits", test_release_waits, 16},
      {"rcv_release_after_last_end", test_release_after_last_end, 24},
      {"rcv_release_idle", test_release_idle, 25},
      {"rcv_release_aborts_answered", test_release_aborts_answered, 26},
      {"rcv_reenable_before_release", test_reenable_before_release, 27},
      {"rcv_stale", test_stale, 17},
      {"rcv_mailbox_merge", test_mailbox_merge, 18},
      {"rcv_backpressure", test_backpressure, 19},
      {"rcv_reset_mid_recovery", test_reset_mid_recovery, 20},
      {"rcv_detection_stalled", test_detection_stalled, 21},
      {"rcv_disabled_drive_abort", test_disabled_drive_abort, 22},
      {"rcv_contain_same_cycle", test_contain_same_cycle, 23},
      {"rcv_contain_phase", test_contain_phase, 30},
      {"rcv_contained_abort_drop", test_contained_abort_drop, 28},
      {"rcv_contained_mailbox_drop", test_contained_mailbox_drop, 29},
  };
  int passed = 0, failed = 0;
  for (auto& t : tests) {
    Bench b(t.seed, t.name);
    t.test(b);
    if (b.release_delay_max > 0)
      std::printf("release %s: %llu cycles after the later of the disable and the last command end\n", t.name,
                  (unsigned long long)b.release_delay_max);
    if (b.failure.empty()) {
      std::printf("PASS %s\n", t.name);
      passed++;
    } else {
      std::printf("FAIL %s %s\n", t.name, b.failure.c_str());
      failed++;
    }
    std::fflush(stdout);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
