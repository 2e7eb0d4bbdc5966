#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_cpl_top.h"
#include "verilated.h"

namespace {

// values from the package and the specification
constexpr unsigned kStatusSuccess = 0x00, kStatusInvalid = 0x01, kStatusDriveError = 0x02;
constexpr unsigned kStatusTranslationFault = 0x03, kStatusReplayExhausted = 0x06;
constexpr unsigned kStatusTimeout = 0x04, kStatusContained = 0x05, kStatusSglError = 0x07;
constexpr unsigned kDetailSglFormat = 0x09, kDetailSglLength = 0x0a;
constexpr unsigned kAbortCidBase = 0x4000, kDnr = 0x4000;
constexpr unsigned kAbortHold = 64;  // cycles a fence_done waits after an abort event is taken
constexpr unsigned kHaltCplFault = 0x03, kHaltRecordFault = 0x04, kHaltRecordError = 0x05;
constexpr unsigned kHit = 0, kNotPresent = 2, kFault = 3;
constexpr unsigned kMailboxCid = 0x8000;
constexpr uint64_t kDoorbellBase = 0xfe000000ULL;
constexpr uint64_t kHbmBase = 0x100000, kHbmLimit = 0x200000;  // pages
constexpr uint64_t kNever = ~0ULL;
constexpr unsigned kSlack = 24;
constexpr long kDupQueued = -2;  // entry waiting in the drive, not yet posted
constexpr long kNotQueued = -1;

struct Rng {
  uint64_t s;
  explicit Rng(uint64_t seed) : s(seed * 0x9e3779b97f4a7c15ULL + 7) {}
  uint64_t next() {
    s ^= s << 13;
    s ^= s >> 7;
    s ^= s << 17;
    return s;
  }
  unsigned below(unsigned n) { return static_cast<unsigned>(next() % n); }
  bool chance(unsigned percent) { return below(100) < percent; }
};

template <typename W>
void put_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) wide[bit / 32] |= mask;
    else wide[bit / 32] &= ~mask;
  }
}

template <typename W>
uint64_t get_bits(const W& wide, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    v |= static_cast<uint64_t>((wide[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return v;
}

struct Failure {
  uint64_t lo, hi;
  unsigned status, nvme;
  bool dropped = false;  // the entry that carried it lost to a cancel
  unsigned detail = 0;   // with INVALID from a cut
};

// ListEnd: the commands, then a cut without a command that ends the request, as a walk's end does
enum class Kind { Normal, Fault, Halt, Immediate, ListEnd };

struct Request {
  unsigned rid, ring, cpl_tag, pasid;
  uint64_t cpl_va;
  bool irq;
  Kind kind;
  unsigned detail = 0;
  unsigned planned = 0;  // commands to cut
  unsigned end_status = 0, end_detail = 0;  // ListEnd: the final cut
  unsigned cut = 0;
  unsigned done = 0;
  bool last_cut = false;
  bool opened = false;
  std::vector<Failure> failures;
  bool xlate_sent = false, answered = false, hit = false;
  bool page_wanted = false, page_sent = false, fresh_expected = false;
  unsigned epoch = 0;
  uint64_t pa = 0;
  bool record_seen = false, b_seen = false, b_ok = false;
  bool release_record_seen = false, irq_expected = false, irq_seen = false;
  unsigned halt_expected = 0;
  bool halt_seen = false;
  unsigned replays = 0;
  bool exhausted = false;      // a command ended with a replay cause
  std::vector<unsigned> cmds;  // tags of commands not yet ended
};

// command life on a tag: issued, fenced (decision pending), replaying (waiting for the
// splitter), ending (replay_end taken, tag_free pending)
enum class Phase { Idle, Issued, Fenced, Replaying, Ending };

struct Tag {
  bool busy = false;
  unsigned generation = 0;
  unsigned rid = 0, drive = 0, slot = 0;
  bool pinned = false;
  bool posted = false, armed = false, fenced = false;
  long dup_ordinal = -1;
  Phase phase = Phase::Idle;
  long cqe_ordinal = kNotQueued;
  bool seen = false, aborted = false, cancelled = false, mark = false, decided = false;
  bool orphan = false;  // its request was released before the tag_free was seen
  unsigned retry = 0, end_status = 0;
  long failure = -1;
  uint64_t fence_cycle = 0, abort_hold = 0;

  void issue() {
    busy = true;
    phase = Phase::Issued;
    posted = armed = fenced = false;
    dup_ordinal = -1;
    cqe_ordinal = kNotQueued;
    seen = aborted = cancelled = mark = decided = orphan = false;
    retry = end_status = 0;
    failure = -1;
    abort_hold = 0;
  }
};

struct Post {
  bool admin;
  unsigned cid, status, sqhd;
  uint32_t dw0, dw1;
  int kind;  // 0 normal, 1 stale, 2 duplicate, 3 mailbox, 4 other admin, 5 abort
  unsigned tag;
  uint64_t ready_cycle;
};

struct Queue {
  unsigned depth = 0, tail = 0, phase = 1, db_head = 0;
  bool db_busy = false;
  uint64_t posted_count = 0;
  std::deque<Post> pending;
};

struct Drive {
  Queue io, admin;
  std::deque<std::pair<bool, unsigned>> sq_expect;  // admin, sqhd
  std::deque<std::pair<bool, unsigned>> sq_expect_admin;
  std::deque<std::vector<uint32_t>> admin_expect;
  std::deque<std::vector<uint32_t>> abort_expect;
  uint64_t io_ordinal_posted = 0, io_ordinal_seen = 0;
  std::map<uint64_t, std::pair<unsigned, size_t>> failing;  // io ordinal -> rid, failure index
};

struct Answer {
  uint64_t cycle;
  unsigned id, result, page_size, epoch;
  uint64_t ppn;
};

struct Write {
  bool have_aw = false;
  uint64_t addr = 0;
  unsigned id = 0, size = 0, user = 0, len = 0;
  std::deque<std::pair<std::vector<uint32_t>, std::vector<uint32_t>>> w;
  std::deque<std::tuple<uint64_t, unsigned, unsigned, unsigned>> aw;  // addr, id, size, user
  std::deque<std::tuple<uint64_t, unsigned, unsigned>> b;             // cycle, id, resp
};

struct Options {
  uint64_t seed = 1;
  unsigned requests = 300;
  unsigned max_live = 48;
  unsigned max_commands = 4;
  unsigned drives = 8;
  unsigned depth_lo = 2, depth_hi = 128;
  unsigned error_percent = 10;
  unsigned stale_percent = 4, dup_percent = 4;
  unsigned ready_percent = 70;
  unsigned immediate_percent = 10, fault_percent = 5, halt_percent = 3, list_end_percent = 0;
  unsigned xlate_fault_percent = 6, b_error_percent = 5, replay_percent = 4;
  unsigned page_success_percent = 70, page_latency = 80;
  unsigned admin_percent = 2;
  unsigned resets = 0;
  bool reenable = false;
  unsigned max_latency = 200;
  uint64_t watchdog = 400000;
  unsigned replay_limit = 0;
  unsigned abort_percent = 0, cancel_percent = 0;  // recovery events per cycle
  unsigned stale_event_percent = 30;               // share of events for no current command
  unsigned end_percent = 0;                        // replays the splitter ends with replay_end
  unsigned abort_admin_percent = 0;                // share of admin entries carrying an Abort CID
  int seen_ready = -1, replay_ready = -1;           // percent, -1 follows ready_percent
  uint64_t replay_stall = 0;                       // replay ready held low until this cycle
};

class Bench {
 public:
  Options o;
  Rng rng;
  std::unique_ptr<Vtb_cpl_top> top;
  uint64_t cycle = 0;
  std::string error;
  // rst_n as sampled at the last edges, newest in bit 0. The unit registers rst_n, so it is
  // quiet while bit 1 is low, and a cycle with bit 0 low is forgotten at the next edge.
  unsigned rst_history = 0;
  unsigned edges = 0;

  std::map<unsigned, Request> live;  // by rid
  std::vector<unsigned> free_rids;
  std::vector<Tag> tags = std::vector<Tag>(1024);
  std::vector<unsigned> free_tags;
  std::vector<Drive> drives = std::vector<Drive>(8);
  unsigned created = 0, completed = 0, records = 0;
  std::map<unsigned, unsigned> list_end_records;  // record status -> count, ListEnd requests
  unsigned list_end_alone = 0;                     // ListEnd with no command, completed SUCCESS
  uint64_t stale_expect = 0, dup_expect = 0, stale_seen = 0, dup_seen = 0;
  uint64_t next_page = 0x7f0000000ULL;
  unsigned enabled_mask = 0;
  std::vector<bool> ring_irq = std::vector<bool>(64);

  // stream offers held until accepted
  bool open_offer = false;
  unsigned open_rid = 0;
  bool cut_offer = false;
  unsigned cut_rid = 0;
  bool cut_command = false, cut_last = false, cut_halt = false;
  unsigned cut_status = 0, cut_detail = 0;
  bool tw_pending = false;
  unsigned tw_tag = 0;
  std::deque<std::pair<uint64_t, unsigned>> to_drive;  // cycle, tag
  bool cqe_offer = false;
  unsigned cqe_drive = 0;
  bool cqe_admin = false;
  Post cqe_post{};
  unsigned cqe_slot = 0, cqe_phase = 0;
  std::vector<std::pair<uint64_t, unsigned>> fence_wait;  // cycle, tag
  bool fence_offer = false;
  unsigned fence_tag = 0;
  bool fence_replay = false;
  std::vector<unsigned> unpin_expect;
  bool tw_reissue = false;
  std::deque<std::pair<uint64_t, unsigned>> reissue;  // cycle, tag
  struct End {
    uint64_t cycle;
    unsigned tag, status;
  };
  std::deque<End> end_queue;
  bool end_offer = false;
  End end_data{};
  bool rec_offer = false;
  unsigned rec_tag = 0, rec_generation = 0;
  bool rec_cancel = false;
  std::vector<std::deque<unsigned>> seen_due = std::vector<std::deque<unsigned>>(1024);  // generations
  uint64_t replays_seen = 0, ends_taken = 0, aborts_applied = 0, cancels_applied = 0, contained_ends = 0;
  uint64_t exhausted_commands = 0;
  uint64_t events_ignored = 0, abort_cqes = 0, consumed_in_stall = 0, races = 0;
  std::map<unsigned, unsigned> xlate_out;  // id -> rid
  std::vector<Answer> answers;
  struct PageAnswer {
    uint64_t cycle;
    unsigned rid;
    bool success;
  };
  std::vector<PageAnswer> page_answers;
  uint64_t page_requests = 0, page_successes = 0, page_failures = 0;
  std::vector<unsigned> epoch_count = std::vector<unsigned>(4);
  Write mem, up;
  std::map<unsigned, std::pair<bool, unsigned>> doorbell_ids;  // not used for matching
  uint64_t last_progress = 0;

  explicit Bench(const Options& options) : o(options), rng(options.seed) {
    top = std::make_unique<Vtb_cpl_top>();
    for (unsigned r = 0; r < 1024; r++) free_rids.push_back(r);
    for (unsigned t = 0; t < 1024; t++) free_tags.push_back(t);
    for (unsigned r = 0; r < 64; r++) ring_irq[r] = rng.chance(80);
    enabled_mask = (1u << o.drives) - 1;
    if (o.seen_ready < 0) o.seen_ready = static_cast<int>(o.ready_percent);
    if (o.replay_ready < 0) o.replay_ready = static_cast<int>(o.ready_percent);
    configure();
  }

  void fail(const std::string& text) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + text;
  }

  void configure() {
    auto& t = *top;
    t.drive_depth_m1 = 0;
    for (unsigned d = 0; d < 8; d++) {
      unsigned depth = o.depth_lo + rng.below(o.depth_hi - o.depth_lo + 1);
      drives[d].io.depth = depth;
      drives[d].admin.depth = 8;
      t.drive_depth_m1 |= static_cast<uint64_t>(depth - 1) << (d * 7);
    }
    t.hbm_base = kHbmBase;
    t.hbm_limit = kHbmLimit;
    t.ring_irq_enable = 0;
    for (unsigned r = 0; r < 64; r++) t.ring_irq_enable |= static_cast<uint64_t>(ring_irq[r]) << r;
    t.doorbell_base = kDoorbellBase;
    t.drive_enable = enabled_mask;
    t.replay_limit = o.replay_limit;
  }

  void restart_drive(unsigned d) {
    Drive& dr = drives[d];
    for (Queue* q : {&dr.io, &dr.admin}) {
      q->tail = 0;
      q->phase = 1;
      q->db_head = 0;
      q->db_busy = false;
      q->pending.clear();
    }
    dr.sq_expect.clear();
    dr.sq_expect_admin.clear();
    dr.admin_expect.clear();
    dr.abort_expect.clear();
    dr.failing.clear();
    dr.io_ordinal_posted = dr.io_ordinal_seen = 0;
  }

  void reset_models() {
    live.clear();
    free_rids.clear();
    for (unsigned r = 0; r < 1024; r++) free_rids.push_back(r);
    free_tags.clear();
    for (unsigned t = 0; t < 1024; t++) {
      if (tags[t].busy) tags[t].generation = (tags[t].generation + 1) % 64;
      unsigned g = tags[t].generation;
      tags[t] = Tag();
      tags[t].generation = g;
      free_tags.push_back(t);
    }
    for (unsigned d = 0; d < 8; d++) restart_drive(d);
    open_offer = cut_offer = tw_pending = cqe_offer = fence_offer = false;
    rec_offer = end_offer = tw_reissue = false;
    reissue.clear();
    end_queue.clear();
    for (auto& due : seen_due) due.clear();
    to_drive.clear();
    fence_wait.clear();
    unpin_expect.clear();
    xlate_out.clear();
    answers.clear();
    page_answers.clear();
    std::fill(epoch_count.begin(), epoch_count.end(), 0);
    std::fill(rr_unclaimed.begin(), rr_unclaimed.end(), 0);
    std::fill(irq_unclaimed.begin(), irq_unclaimed.end(), 0);
    halt_unclaimed.clear();
    pending_b.clear();
    mem = Write();
    up = Write();
    stale_expect = dup_expect = stale_seen = dup_seen = 0;
  }

  // ring side: open a new request
  void make_open() {
    if (open_offer || created >= o.requests || live.size() >= o.max_live || !rng.chance(30)) return;
    unsigned pick = rng.below(free_rids.size());
    unsigned rid = free_rids[pick];
    free_rids.erase(free_rids.begin() + pick);
    Request r;
    r.rid = rid;
    r.ring = rng.below(64);
    r.cpl_tag = rng.below(65536);
    r.pasid = rng.below(1 << 20);
    r.cpl_va = (next_page++ << 12) | (rng.below(256) << 4);
    r.irq = rng.chance(70);
    unsigned roll = rng.below(100);
    if (roll < o.immediate_percent) {
      r.kind = Kind::Immediate;
      r.detail = 1 + rng.below(7);
    } else if (roll < o.immediate_percent + o.fault_percent) {
      r.kind = Kind::Fault;
      r.planned = rng.below(o.max_commands);
    } else if (roll < o.immediate_percent + o.fault_percent + o.halt_percent) {
      r.kind = Kind::Halt;
    } else if (roll < o.immediate_percent + o.fault_percent + o.halt_percent + o.list_end_percent) {
      r.kind = Kind::ListEnd;
      r.planned = rng.below(o.max_commands);
      unsigned end = rng.below(10);
      r.end_status = end < 4 ? kStatusSuccess : end < 7 ? kStatusInvalid : kStatusSglError;
      if (r.end_status == kStatusInvalid) r.end_detail = rng.chance(50) ? kDetailSglFormat : kDetailSglLength;
    } else {
      r.kind = Kind::Normal;
      r.planned = 1 + rng.below(o.max_commands);
    }
    if (r.kind == Kind::Halt) r.halt_expected = kHaltCplFault;
    live[rid] = r;
    open_offer = true;
    open_rid = rid;
    created++;
  }

  // splitter: tag writes and cuts, one action at a time
  void make_cut() {
    if (cut_offer || tw_pending) return;
    if (!reissue.empty() && reissue.front().first <= cycle) {
      // a replayed command on its own tag with the next generation, no cut
      unsigned t = reissue.front().second;
      reissue.pop_front();
      Tag& tag = tags[t];
      tag.generation = (tag.generation + 1) % 64;
      tag.issue();
      tag.slot = rng.below(2048);
      tag.pinned = rng.chance(70);
      tw_pending = true;
      tw_reissue = true;
      tw_tag = t;
      return;
    }
    if (!rng.chance(40)) return;
    std::vector<unsigned> ready;
    for (auto& [rid, r] : live) {
      if (r.opened && !r.last_cut && r.kind != Kind::Immediate) ready.push_back(rid);
    }
    if (ready.empty()) return;
    Request& r = live[ready[rng.below(ready.size())]];
    // the detail of a cut that is not INVALID must not reach the record, so it is random there
    if (r.kind == Kind::Halt || (r.cut == r.planned && (r.kind == Kind::Fault || r.kind == Kind::ListEnd))) {
      cut_offer = true;
      cut_rid = r.rid;
      cut_command = false;
      cut_last = true;
      cut_halt = (r.kind == Kind::Halt);
      cut_status = (r.kind == Kind::Fault) ? kStatusTranslationFault : (r.kind == Kind::ListEnd) ? r.end_status : 0;
      cut_detail = cut_status == kStatusInvalid ? r.end_detail : rng.below(256);
      return;
    }
    if (free_tags.empty()) return;
    unsigned pick = rng.below(free_tags.size());
    unsigned t = free_tags[pick];
    free_tags.erase(free_tags.begin() + pick);
    unsigned drive;
    do drive = rng.below(8);
    while (!((enabled_mask >> drive) & 1));
    Tag& tag = tags[t];
    tag.issue();
    tag.rid = r.rid;
    tag.drive = drive;
    tag.slot = rng.below(2048);
    tag.pinned = rng.chance(70);
    r.cmds.push_back(t);
    tw_pending = true;
    tw_reissue = false;
    tw_tag = t;
    cut_offer = true;
    cut_rid = r.rid;
    cut_command = true;
    cut_last = (r.kind == Kind::Normal && r.cut + 1 == r.planned);
    cut_halt = false;
    cut_status = 0;
    cut_detail = rng.below(256);
  }

  // drives: post completion entries in queue order when there is room
  void queue_post(unsigned d, bool admin, Post p) {
    (admin ? drives[d].admin : drives[d].io).pending.push_back(p);
  }

  void make_cqe() {
    if (cqe_offer) return;
    unsigned start = rng.below(16);
    for (unsigned k = 0; k < 16; k++) {
      unsigned q = (start + k) % 16;
      unsigned d = q % 8;
      bool admin = q >= 8;
      if (!((enabled_mask >> d) & 1)) continue;
      Queue& queue = admin ? drives[d].admin : drives[d].io;
      if (queue.pending.empty() || queue.pending.front().ready_cycle > cycle) continue;
      unsigned used = (queue.tail + queue.depth - queue.db_head) % queue.depth;
      if (used >= queue.depth - 1) continue;
      cqe_offer = true;
      cqe_drive = d;
      cqe_admin = admin;
      cqe_post = queue.pending.front();
      queue.pending.pop_front();
      cqe_slot = queue.tail;
      cqe_phase = queue.phase;
      queue.tail++;
      if (queue.tail == queue.depth) {
        queue.tail = 0;
        queue.phase ^= 1;
      }
      return;
    }
  }

  void cqe_accepted() {
    Drive& dr = drives[cqe_drive];
    const Post& p = cqe_post;
    (cqe_admin ? dr.sq_expect_admin : dr.sq_expect).push_back({cqe_admin, p.sqhd});
    if (cqe_admin) {
      if (p.kind == 3) dr.admin_expect.push_back(entry_words());
      else if (p.kind == 5) dr.abort_expect.push_back(entry_words());
      else stale_expect++;
      return;
    }
    uint64_t ordinal = dr.io_ordinal_posted++;
    if (p.kind == 1) stale_expect++;
    if (p.kind == 2) dup_expect++;
    if (p.kind == 0) {
      Tag& tag = tags[p.tag];
      tag.posted = true;
      tag.cqe_ordinal = static_cast<long>(ordinal);
      seen_due[p.tag].push_back(p.cid >> 10);
      if (p.status & kDnr) {
        // not retryable, recorded when the entry is taken
        Request& r = live[tag.rid];
        r.failures.push_back({cycle, kNever, kStatusDriveError, p.status});
        dr.failing[ordinal] = {tag.rid, r.failures.size() - 1};
        tag.failure = static_cast<long>(r.failures.size() - 1);
      } else {
        tag.retry = p.status;
      }
    }
    if (p.kind == 2) tags[p.tag].dup_ordinal = static_cast<long>(ordinal);
  }

  std::vector<uint32_t> entry_words() const {
    const Post& p = cqe_post;
    return {p.dw0, p.dw1, p.sqhd, (p.status << 17) | (cqe_phase << 16) | p.cid};
  }

  void schedule_drive_work() {
    while (!to_drive.empty() && to_drive.front().first <= cycle) {
      unsigned t = to_drive.front().second;
      to_drive.pop_front();
      Tag& tag = tags[t];
      Post p{};
      p.admin = false;
      p.kind = 0;
      p.tag = t;
      p.cid = (tag.generation << 10) | t;
      p.status = rng.chance(o.error_percent) ? 1 + rng.below(0x7fff) : 0;
      p.sqhd = rng.below(128);
      p.dw0 = static_cast<uint32_t>(rng.next());
      p.dw1 = static_cast<uint32_t>(rng.next());
      p.ready_cycle = cycle + rng.below(o.max_latency);
      queue_post(tag.drive, false, p);
      tag.cqe_ordinal = kDupQueued;
      if (rng.chance(o.dup_percent)) {
        Post dup = p;
        dup.kind = 2;
        dup.status = rng.chance(50) ? 0x1234 : 0;
        dup.sqhd = rng.below(128);
        queue_post(tag.drive, false, dup);
        tag.dup_ordinal = kDupQueued;
      }
    }
    if (rng.chance(o.stale_percent)) {
      unsigned d = rng.below(8);
      if ((enabled_mask >> d) & 1) {
        unsigned t = rng.below(1024);
        Post p{};
        p.kind = 1;
        p.tag = t;
        // a generation that never matches the tag's current command
        p.cid = (((tags[t].generation + 32) % 64) << 10) | t;
        p.status = rng.chance(50) ? 0x55 : 0;
        p.sqhd = rng.below(128);
        p.dw0 = static_cast<uint32_t>(rng.next());
        p.dw1 = 0;
        p.ready_cycle = cycle;
        queue_post(d, false, p);
      }
    }
    if (rng.chance(o.admin_percent)) {
      unsigned d = rng.below(8);
      if ((enabled_mask >> d) & 1) {
        Post p{};
        p.admin = true;
        p.kind = rng.chance(o.abort_admin_percent) ? 5 : rng.chance(70) ? 3 : 4;
        if (p.kind == 3) p.cid = kMailboxCid;
        else if (p.kind == 5) p.cid = kAbortCidBase | rng.below(1024);
        else do p.cid = rng.below(0x10000);
          while (p.cid == kMailboxCid || (p.cid & 0xfc00) == kAbortCidBase);
        p.status = rng.below(4);
        p.sqhd = rng.below(8);
        p.dw0 = static_cast<uint32_t>(rng.next());
        p.dw1 = static_cast<uint32_t>(rng.next());
        p.ready_cycle = cycle;
        queue_post(d, true, p);
      }
    }
  }

  void make_fence() {
    if (fence_offer || fence_wait.empty()) return;
    size_t i = rng.below(fence_wait.size());
    auto [when, t] = fence_wait[i];
    if (when > cycle) return;
    const Tag& tag = tags[t];
    if (tag.dup_ordinal == kDupQueued) return;
    if (tag.dup_ordinal >= 0 && static_cast<long>(drives[tag.drive].io_ordinal_seen) <= tag.dup_ordinal) return;
    if (cycle < tag.abort_hold) return;
    // a cancelled command is fenced only after its own entry was consumed, so that entry
    // is a duplicate and the cqe_seen of an entry that won is already in
    if (tag.cancelled && (tag.cqe_ordinal < 0 ||
                          static_cast<long>(drives[tag.drive].io_ordinal_seen) <= tag.cqe_ordinal)) {
      return;
    }
    fence_wait.erase(fence_wait.begin() + i);
    fence_offer = true;
    fence_tag = t;
    fence_replay = rng.chance(o.replay_percent);
  }

  uint64_t page_mask(unsigned size) const {
    if (size == 1) return ~0xfULL;
    if (size == 2) return ~0x1ffULL;
    return ~0ULL;
  }

  bool request_finished(const Request& r) const {
    if (r.kind == Kind::Immediate) return true;
    if (!r.last_cut) return false;
    for (unsigned t : r.cmds) {
      if (tags[t].phase != Phase::Fenced && tags[t].phase != Phase::Ending) return false;
    }
    return true;
  }

  // outcome of a command whose fence came back or whose replay was ended; the status lands in
  // the request table between lo and the cycle the outcome is seen
  void decide(unsigned t, uint64_t hi) {
    Tag& tag = tags[t];
    if (tag.decided) return;
    tag.decided = true;
    Request& r = live[tag.rid];
    if (tag.phase == Phase::Ending) {
      if (tag.end_status) r.failures.push_back({tag.fence_cycle, hi, tag.end_status, 0});
      return;
    }
    bool contained = tag.cancelled && !tag.seen;
    if (contained) {
      contained_ends++;
      if (tag.failure >= 0) r.failures[tag.failure].dropped = true;
      auto& due = seen_due[t];
      auto it = std::find(due.begin(), due.end(), tag.generation);
      if (it == due.end()) fail("cancelled command without its entry");
      else due.erase(it);
      // its own entry and any repeat of it came after the cancel, so both are stale
      stale_expect++;
      if (tag.dup_ordinal >= 0) {
        dup_expect--;
        stale_expect++;
      }
      r.failures.push_back({tag.fence_cycle, hi, kStatusContained, 0});
      return;
    }
    if (tag.aborted) r.failures.push_back({tag.fence_cycle, hi, kStatusTimeout, 0});
    else if (tag.retry) r.failures.push_back({tag.fence_cycle, hi, kStatusDriveError, tag.retry});
    else if (tag.mark) r.failures.push_back({tag.fence_cycle, hi, kStatusReplayExhausted, 0});
    if (tag.aborted || tag.retry || tag.mark) {
      r.exhausted = true;
      exhausted_commands++;
    }
  }

  void end_command(unsigned t) {
    Tag& tag = tags[t];
    if (!tag.orphan) {
      decide(t, cycle);
      Request& r = live[tag.rid];
      auto it = std::find(r.cmds.begin(), r.cmds.end(), t);
      if (it == r.cmds.end()) fail("ended command not in its request");
      else r.cmds.erase(it);
      r.done++;
    }
    tag.busy = false;
    tag.phase = Phase::Idle;
    tag.generation = (tag.generation + 1) % 64;
    free_tags.push_back(t);
  }

  void replay_taken(unsigned t, unsigned rid) {
    Tag& tag = tags[t];
    replays_seen++;
    if (tag.phase != Phase::Fenced || tag.decided || tag.rid != rid) {
      fail("replay of tag " + std::to_string(t) + " that is not waiting for its outcome");
      return;
    }
    Request& r = live[rid];
    bool contained = tag.cancelled && !tag.seen;
    if (r.xlate_sent) fail("replay after the request finished");
    if (contained) fail("replay of a contained command");
    if (!(tag.aborted || tag.retry || tag.mark)) {
      fail("replay of tag " + std::to_string(t) + " without a cause, generation " + std::to_string(tag.generation));
    }
    if (r.replays >= o.replay_limit) fail("replay beyond the limit");
    r.replays++;
    tag.phase = Phase::Replaying;
    uint64_t when = cycle + 1 + rng.below(60);
    if (rng.chance(o.end_percent)) {
      end_queue.push_back({when, t, rng.chance(50) ? kStatusTranslationFault : kStatusContained});
    } else {
      reissue.push_back({when, t});
    }
  }

  // recovery: aborts and cancels for live commands, and some for no current command
  void make_recovery() {
    if (rec_offer || !rng.chance(o.abort_percent + o.cancel_percent)) return;
    bool cancel = rng.below(o.abort_percent + o.cancel_percent) >= o.abort_percent;
    unsigned t = rng.below(1024);
    unsigned generation = tags[t].generation;
    if (rng.chance(o.stale_event_percent)) {
      // a generation that is not the tag's current command, or the command already ended
      // a free tag already holds the generation of its next command, so it gets the last one
      unsigned roll = rng.below(3);
      if (roll == 0) generation = (generation + 32) % 64;
      else if (roll == 1 || tags[t].phase == Phase::Idle || tags[t].phase == Phase::Issued) {
        generation = (generation + 63) % 64;
      }
    } else {
      std::vector<unsigned> issued;
      for (unsigned k = 0; k < 1024; k++) {
        if (tags[k].phase == Phase::Issued && !(fence_offer && fence_tag == k)) issued.push_back(k);
      }
      if (issued.empty()) return;
      t = issued[rng.below(issued.size())];
      generation = tags[t].generation;
      if (!cancel) tags[t].abort_hold = kNever;
    }
    rec_offer = true;
    rec_tag = t;
    rec_generation = generation;
    rec_cancel = cancel;
  }

  void recovery_taken() {
    Tag& tag = tags[rec_tag];
    bool current = tag.phase == Phase::Issued && rec_generation == tag.generation;
    if (!rec_cancel && tag.abort_hold == kNever) tag.abort_hold = cycle + kAbortHold;
    if (!current) {
      events_ignored++;
    } else if (rec_cancel) {
      if (!tag.cancelled) cancels_applied++;
      if (tag.posted && !tag.seen) races++;
      tag.cancelled = true;
    } else {
      aborts_applied++;
      tag.aborted = true;
    }
  }

  void make_end() {
    if (end_offer || end_queue.empty() || end_queue.front().cycle > cycle) return;
    end_data = end_queue.front();
    end_queue.pop_front();
    end_offer = true;
  }

  void check_status(const Request& r, unsigned status, unsigned nvme, unsigned detail) {
    if (r.kind == Kind::Immediate) {
      if (status != kStatusInvalid || detail != r.detail || nvme != 0) fail("immediate record fields differ");
      return;
    }
    if (detail != 0 && status != kStatusInvalid) fail("detail set on a non-immediate record");
    if (r.kind == Kind::ListEnd) list_end_records[status]++;
    if (r.kind == Kind::ListEnd && r.planned == 0 && status == kStatusSuccess) list_end_alone++;
    if (r.failures.empty()) {
      if (status != kStatusSuccess || nvme != 0) fail("record fails a request with no failure, status " +
                                                      std::to_string(status));
      return;
    }
    bool ok = false;
    bool any = false;
    for (const Failure& x : r.failures) any = any || !x.dropped;
    if (!any) {
      if (status != kStatusSuccess || nvme != 0) fail("record fails a request whose failures were all dropped");
      return;
    }
    for (const Failure& x : r.failures) {
      if (x.dropped) continue;
      if (x.status != status || (status == kStatusDriveError ? x.nvme != nvme : nvme != 0)) continue;
      if (x.detail != detail) continue;
      bool beaten = false;
      for (const Failure& y : r.failures) {
        if (!y.dropped && y.hi != kNever && y.hi < x.lo) beaten = true;
      }
      if (!beaten) ok = true;
    }
    if (!ok) fail("record status " + std::to_string(status) + " nvme " + std::to_string(nvme) +
                  " is not the first failure of rid " + std::to_string(r.rid));
  }

  // records and doorbells leaving on the write masters
  void match_writes(Write& m, bool is_up) {
    while (!m.aw.empty() && !m.w.empty()) {
      auto [addr, id, size, user] = m.aw.front();
      auto [data, strb] = m.w.front();
      m.aw.pop_front();
      m.w.pop_front();
      bool doorbell = is_up && size == 2;
      if (doorbell) {
        if (user != 0) fail("doorbell not untranslated");
        uint64_t off = addr - kDoorbellBase;
        unsigned d = static_cast<unsigned>(off / 16);
        bool admin = (off % 16) == 8;
        if (off >= 128 || (off % 8) != 0) {
          fail("doorbell to unknown address");
          return;
        }
        unsigned lane = static_cast<unsigned>(addr & 127);
        for (unsigned byte = 0; byte < 128; byte++) {
          bool on = (strb[byte / 32] >> (byte % 32)) & 1;
          if (on != (byte >= lane && byte < lane + 4)) fail("doorbell strobes wrong");
        }
        uint32_t value = data[lane / 4];
        Queue& q = admin ? drives[d].admin : drives[d].io;
        if (q.db_busy) fail("second doorbell outstanding on one queue");
        unsigned used = (q.tail + q.depth - q.db_head) % q.depth;
        unsigned delta = (value + q.depth - q.db_head) % q.depth;
        if (value >= q.depth || delta == 0 || delta > used) {
          fail("doorbell value " + std::to_string(value) + " beyond posted entries, drive " + std::to_string(d));
        }
        q.db_head = value;
        q.db_busy = true;
        m.b.push_back({cycle + 1 + rng.below(20), id, 0});
        continue;
      }
      if (size != 7) fail("record AxSIZE is not 7");
      if (is_up && user != 2) fail("upstream record not translated");
      Request* found = nullptr;
      for (auto& [rid, r] : live) {
        if (r.answered && r.hit && !r.record_seen && r.pa == addr) found = &r;
      }
      if (!found) {
        fail("record write to an unexpected address");
        return;
      }
      Request& r = *found;
      bool mem_route = ((r.pa >> 12) >= kHbmBase && (r.pa >> 12) < kHbmLimit);
      if (mem_route == is_up) fail("record on the wrong port");
      if (!request_finished(r)) fail("record written before every command is done");
      // the request is done, so every command still in flight ended rather than replayed
      for (unsigned tag : r.cmds) decide(tag, cycle);
      if (r.exhausted && r.replays != o.replay_limit) {
        fail("rid " + std::to_string(r.rid) + " exhausted after " + std::to_string(r.replays) + " replays");
      }
      r.record_seen = true;
      records++;
      unsigned lane = static_cast<unsigned>(addr & 127);
      for (unsigned byte = 0; byte < 128; byte++) {
        bool on = (strb[byte / 32] >> (byte % 32)) & 1;
        if (on != (byte >= lane && byte < lane + 16)) fail("record strobes wrong");
      }
      auto byte_at = [&](unsigned b) { return (data[(lane + b) / 4] >> (((lane + b) % 4) * 8)) & 0xff; };
      unsigned tag = byte_at(0) | (byte_at(1) << 8);
      unsigned status = byte_at(2), done = byte_at(3), nvme = byte_at(4) | (byte_at(5) << 8);
      unsigned ring = byte_at(6), detail = byte_at(7);
      for (unsigned b = 8; b < 16; b++) {
        if (byte_at(b) != 0) fail("record reserved bytes not zero");
      }
      if (tag != r.cpl_tag || done != 1 || ring != r.ring) fail("record tag, done or ring differ");
      check_status(r, status, nvme, detail);
      unsigned resp = rng.chance(o.b_error_percent) ? 2 : 0;
      m.b.push_back({cycle + 1 + rng.below(30), id, resp});
      if (!m.b.empty()) {
        std::sort(m.b.begin(), m.b.end());
      }
      pending_b[{is_up, id}] = r.rid;
      pending_resp[{is_up, id}] = resp;
    }
  }

  std::map<std::pair<bool, unsigned>, unsigned> pending_b;
  std::vector<unsigned> rr_unclaimed = std::vector<unsigned>(4);
  std::vector<unsigned> irq_unclaimed = std::vector<unsigned>(64);
  std::map<std::pair<unsigned, unsigned>, unsigned> halt_unclaimed;
  std::map<std::pair<bool, unsigned>, unsigned> pending_resp;

  void b_delivered(bool is_up, unsigned id, unsigned resp) {
    if (is_up && (id & 32)) {
      unsigned q = id & 15;
      Queue& queue = q >= 8 ? drives[q % 8].admin : drives[q % 8].io;
      queue.db_busy = false;
      return;
    }
    auto it = pending_b.find({is_up, id});
    if (it == pending_b.end()) return;
    Request& r = live[it->second];
    pending_b.erase(it);
    r.b_seen = true;
    r.b_ok = (resp == 0);
    r.irq_expected = r.b_ok && r.irq && ring_irq[r.ring];
    if (!r.b_ok) r.halt_expected = kHaltRecordError;
  }

  void step(bool reset) {
    auto& t = *top;
    t.rst_n = !reset;
    bool quiet = edges >= 2 && !(rst_history & 2);
    bool running = !reset && edges >= 2 && (rst_history & 3) == 3;

    if (running) {
      make_open();
      make_cut();
      schedule_drive_work();
      make_cqe();
      make_fence();
      make_recovery();
      make_end();
    }

    // drive the inputs
    t.open_valid = open_offer;
    if (open_offer) {
      Request& r = live[open_rid];
      t.open_rid = r.rid;
      t.open_ring = r.ring;
      t.open_cpl_tag = r.cpl_tag;
      t.open_cpl_va = r.cpl_va;
      t.open_pasid = r.pasid;
      t.open_irq = r.irq;
      t.open_immediate = r.kind == Kind::Immediate;
      t.open_status = r.kind == Kind::Immediate ? kStatusInvalid : rng.below(256);
      t.open_detail = r.kind == Kind::Immediate ? r.detail : rng.below(256);
    }
    t.cut_valid = cut_offer;
    t.cut_rid = cut_rid;
    t.cut_command = cut_command;
    t.cut_last = cut_last;
    t.cut_halt = cut_halt;
    t.cut_status = cut_status;
    t.cut_detail = cut_detail;
    t.tw_valid = tw_pending;
    if (tw_pending) {
      const Tag& tag = tags[tw_tag];
      t.tw_tag = tw_tag;
      t.tw_rid = tag.rid;
      t.tw_drive = tag.drive;
      t.tw_generation = tag.generation;
      t.tw_slot = tag.slot;
      t.tw_pinned = tag.pinned;
    }
    t.cqe_valid = cqe_offer;
    if (cqe_offer) {
      t.cqe_drive = cqe_drive;
      t.cqe_admin = cqe_admin;
      t.cqe_slot = cqe_slot;
      std::vector<uint32_t> words = entry_words();
      for (int i = 0; i < 4; i++) t.cqe_entry[i] = words[i];
    }
    t.end_valid = end_offer;
    t.end_tag = end_data.tag;
    t.end_rid = tags[end_data.tag].rid;
    t.end_status = end_data.status;
    t.recovery_valid = rec_offer;
    t.recovery_tag = rec_tag;
    t.recovery_generation = rec_generation;
    t.recovery_cancel = rec_cancel;
    t.seen_ready = rng.chance(o.seen_ready);
    t.replay_ready = cycle >= o.replay_stall && rng.chance(o.replay_ready);
    t.fence_done_valid = fence_offer;
    t.fence_done_tag = fence_tag;
    t.fence_done_replay = fence_replay;
    unsigned rp = o.ready_percent;
    t.fence_arm_ready = rng.chance(rp);
    t.tag_free_ready = rng.chance(rp);
    t.unpin_ready = rng.chance(rp);
    t.xreq_ready = rng.chance(rp);
    t.release_record_ready = rng.chance(rp);
    t.sq_head_ready = rng.chance(rp);
    t.admin_cqe_ready = rng.chance(rp);
    t.abort_cqe_ready = rng.chance(rp);
    t.irq_ready = rng.chance(rp);
    t.release_rid_ready = rng.chance(rp);
    t.halt_ready = rng.chance(rp);
    t.mem_aw_ready = rng.chance(rp);
    t.mem_w_ready = rng.chance(rp);
    t.up_aw_ready = rng.chance(rp);
    t.up_w_ready = rng.chance(rp);
    t.xrsp_valid = 0;
    for (size_t i = 0; i < answers.size(); i++) {
      if (answers[i].cycle <= cycle) {
        const Answer& a = answers[i];
        t.xrsp_valid = 1;
        t.xrsp_id = a.id;
        t.xrsp_result = a.result;
        t.xrsp_ppn = a.ppn;
        t.xrsp_page_size = a.page_size;
        t.xrsp_epoch = a.epoch;
        break;
      }
    }
    // drawn only with a page request offered, so runs without one keep their random sequence
    t.page_req_ready = t.page_req_valid ? rng.chance(rp) : 1;
    t.page_rsp_valid = 0;
    for (const PageAnswer& a : page_answers) {
      if (a.cycle <= cycle) {
        t.page_rsp_valid = 1;
        t.page_rsp_waiter = a.rid;
        t.page_rsp_success = a.success;
        break;
      }
    }
    t.mem_b_valid = 0;
    if (!mem.b.empty() && std::get<0>(mem.b.front()) <= cycle) {
      t.mem_b_valid = 1;
      t.mem_b_id = std::get<1>(mem.b.front());
      t.mem_b_resp = std::get<2>(mem.b.front());
    }
    t.up_b_valid = 0;
    if (!up.b.empty() && std::get<0>(up.b.front()) <= cycle) {
      t.up_b_valid = 1;
      t.up_b_id = std::get<1>(up.b.front());
      t.up_b_resp = std::get<2>(up.b.front());
    }

    t.clk = 0;
    t.eval();

    if (quiet) {
      if (t.open_ready || t.cut_ready || t.cqe_ready || t.fence_done_ready || t.fence_arm_valid ||
          t.tag_free_valid || t.unpin_valid || t.xreq_valid || t.release_record_valid || t.sq_head_valid ||
          t.admin_cqe_valid || t.irq_valid || t.release_rid_valid || t.halt_valid || t.mem_aw_valid ||
          t.mem_w_valid || t.up_aw_valid || t.up_w_valid || t.replay_valid || t.end_ready || t.recovery_ready ||
          t.seen_valid || t.abort_cqe_valid || t.page_req_valid || t.page_rsp_ready) {
        fail("valid or ready high in reset");
      }
    }
    if (running) sample();

    t.clk = 1;
    t.eval();
    cycle++;
    rst_history = (rst_history << 1) | (reset ? 0u : 1u);
    edges++;
    if (reset) reset_models();
  }

  void sample() {
    auto& t = *top;
    if (open_offer && t.open_ready) {
      live[open_rid].opened = true;
      open_offer = false;
    }
    if (tw_pending) {
      // tag writes are always taken, a replayed command goes to its drive at once
      if (tw_reissue) to_drive.push_back({cycle + 1 + rng.below(o.max_latency), tw_tag});
      tw_pending = false;
    }
    if (rec_offer && t.recovery_ready) {
      recovery_taken();
      rec_offer = false;
    }
    if (end_offer && t.end_ready) {
      Tag& tag = tags[end_data.tag];
      if (tag.phase != Phase::Replaying) fail("harness ended a command that is not replaying");
      tag.phase = Phase::Ending;
      tag.end_status = end_data.status;
      tag.fence_cycle = cycle;
      ends_taken++;
      end_offer = false;
    }
    if (cut_offer && t.cut_ready) {
      Request& r = live[cut_rid];
      if (getenv("TB_TRACE")) printf("%lu cut rid %u cmd %d last %d tag %u\n", cycle, cut_rid, cut_command, cut_last, tw_tag);
      if (cut_command) {
        r.cut++;
        to_drive.push_back({cycle + 1 + rng.below(o.max_latency), tw_tag});
      }
      if (cut_last) r.last_cut = true;
      if (cut_status) {
        r.failures.push_back({cycle, cycle + kSlack, cut_status, 0});
        if (cut_status == kStatusInvalid) r.failures.back().detail = cut_detail;
      }
      cut_offer = false;
    }
    if (cqe_offer && t.cqe_ready) {
      cqe_accepted();
      cqe_offer = false;
    }
    if (fence_offer && t.fence_done_ready) {
      Tag& tag = tags[fence_tag];
      Request& r = live[tag.rid];
      if (getenv("TB_TRACE")) printf("%lu fence_done tag %u rid %u\n", cycle, fence_tag, tag.rid);
      if (tag.phase != Phase::Issued || r.rid != tag.rid) fail("harness fenced a tag that is not issued");
      tag.fenced = true;
      tag.phase = Phase::Fenced;
      tag.fence_cycle = cycle;
      tag.mark = fence_replay;
      if (tag.pinned) unpin_expect.push_back(tag.slot);
      fence_offer = false;
      last_progress = cycle;
    }
    if (t.fence_arm_valid && t.fence_arm_ready) {
      Tag& tag = tags[t.fence_arm_tag];
      if (getenv("TB_TRACE")) printf("%lu fence_arm tag %u rid %u\n", cycle, t.fence_arm_tag, tag.rid);
      if (!tag.busy || tag.phase != Phase::Issued || !(tag.posted || tag.cancelled) || tag.armed) {
        fail("fence_arm for tag " + std::to_string(t.fence_arm_tag) + " without a fresh completion or cancel");
      }
      tag.armed = true;
      fence_wait.push_back({cycle + rng.below(30), t.fence_arm_tag});
    }
    if (t.tag_free_valid && t.tag_free_ready) {
      unsigned n = t.tag_free_tag;
      Tag& tag = tags[n];
      if (!tag.busy || (tag.phase != Phase::Fenced && tag.phase != Phase::Ending)) {
        fail("tag_free for a tag that is not done");
      } else {
        end_command(n);
      }
    }
    if (t.replay_valid && t.replay_ready) replay_taken(t.replay_tag, t.replay_rid);
    if (t.seen_valid && t.seen_ready) {
      auto& due = seen_due[t.seen_tag];
      if (due.empty()) {
        fail("cqe_seen for tag " + std::to_string(t.seen_tag) + " without an accepted entry");
      } else {
        Tag& tag = tags[t.seen_tag];
        if (tag.busy && due.front() == tag.generation) tag.seen = true;
        due.pop_front();
      }
    }
    if (t.abort_cqe_valid && t.abort_cqe_ready) {
      Drive& dr = drives[t.abort_cqe_drive];
      abort_cqes++;
      if (dr.abort_expect.empty()) {
        fail("unexpected abort_cqe");
      } else {
        for (int i = 0; i < 4; i++) {
          if (t.abort_cqe_entry[i] != dr.abort_expect.front()[i]) fail("abort_cqe entry differs");
        }
        dr.abort_expect.pop_front();
      }
    }
    if (t.unpin_valid && t.unpin_ready) {
      auto it = std::find(unpin_expect.begin(), unpin_expect.end(), t.unpin_slot);
      if (it == unpin_expect.end()) fail("unexpected unpin");
      else unpin_expect.erase(it);
    }
    if (t.sq_head_valid && t.sq_head_ready) {
      Drive& dr = drives[t.sq_head_drive];
      auto& expect = t.sq_head_admin ? dr.sq_expect_admin : dr.sq_expect;
      if (expect.empty()) {
        fail("sq_head with no completion consumed");
      } else {
        auto [admin, sqhd] = expect.front();
        expect.pop_front();
        if (admin != static_cast<bool>(t.sq_head_admin) || sqhd != t.sq_head_head) fail("sq_head differs");
        if (cycle < o.replay_stall) consumed_in_stall++;
        if (!admin) {
          uint64_t ordinal = dr.io_ordinal_seen++;
          auto it = dr.failing.find(ordinal);
          if (it != dr.failing.end()) {
            live[it->second.first].failures[it->second.second].hi = cycle + kSlack;
            dr.failing.erase(it);
          }
        }
      }
    }
    if (t.admin_cqe_valid && t.admin_cqe_ready) {
      Drive& dr = drives[t.admin_cqe_drive];
      if (dr.admin_expect.empty()) {
        fail("unexpected admin_cqe");
      } else {
        for (int i = 0; i < 4; i++) {
          if (t.admin_cqe_entry[i] != dr.admin_expect.front()[i]) fail("admin_cqe entry differs");
        }
        dr.admin_expect.pop_front();
      }
    }
    if (t.stale_cqe) stale_seen++;
    if (t.duplicate_cqe) dup_seen++;

    // translation of the record address
    if (t.xreq_valid && t.xreq_ready) {
      Request* found = nullptr;
      for (auto& [rid, r] : live) {
        if ((r.cpl_va >> 12) == t.xreq_vpn && r.pasid == t.xreq_pasid && !r.xlate_sent) found = &r;
      }
      if (!found) {
        fail("record translation for no finished request");
      } else if (xlate_out.count(t.xreq_id)) {
        fail("translation id reused while outstanding");
      } else {
        Request& r = *found;
        if (!request_finished(r)) {
          fail("record translated before rid " + std::to_string(r.rid) + " is done: cut " + std::to_string(r.cut) +
               " done " + std::to_string(r.done) + " last " + std::to_string(r.last_cut) + " kind " +
               std::to_string(static_cast<int>(r.kind)));
        }
        if (r.kind == Kind::Halt) fail("translation for a dropped request");
        if (!t.xreq_need_write || t.xreq_pin) fail("record translation flags wrong");
        if (t.xreq_fresh != r.fresh_expected) {
          fail(r.fresh_expected ? "record translation after a page response without fresh"
                                : "fresh record translation without a page response");
        }
        r.fresh_expected = false;
        r.xlate_sent = true;
        xlate_out[t.xreq_id] = r.rid;
        Answer a{};
        a.cycle = cycle + 1 + rng.below(40);
        a.id = t.xreq_id;
        unsigned roll = rng.below(100);
        a.result = roll < o.xlate_fault_percent / 2 ? kNotPresent : roll < o.xlate_fault_percent ? kFault : kHit;
        a.page_size = rng.below(3);
        a.ppn = (0x80000 + rng.below(0x200000)) & page_mask(a.page_size);
        a.epoch = rng.below(4);
        answers.push_back(a);
      }
    }
    if (t.xrsp_valid) {
      for (size_t i = 0; i < answers.size(); i++) {
        if (answers[i].cycle <= cycle) {
          Answer a = answers[i];
          answers.erase(answers.begin() + i);
          Request& r = live[xlate_out[a.id]];
          xlate_out.erase(a.id);
          r.epoch = a.epoch;
          if (a.result == kNotPresent) {
            r.page_wanted = true;
            break;
          }
          r.answered = true;
          r.hit = a.result == kHit;
          if (r.hit) {
            uint64_t page = (a.ppn & page_mask(a.page_size)) | ((r.cpl_va >> 12) & ~page_mask(a.page_size));
            r.pa = (page << 12) | (r.cpl_va & 0xfff);
            epoch_count[a.epoch]++;
          } else {
            r.halt_expected = kHaltRecordFault;
          }
          break;
        }
      }
    }

    // page requests of records whose page was not present
    if (t.page_req_valid && t.page_req_ready) {
      unsigned rid = t.page_req_waiter & 0x3ff;
      auto it = live.find(rid);
      if ((t.page_req_waiter >> 10) != 0 || it == live.end()) {
        fail("page request for waiter " + std::to_string(t.page_req_waiter) + " with no open request");
      } else {
        Request& r = it->second;
        if (!r.page_wanted || r.page_sent) fail("page request for rid " + std::to_string(rid) + " that needs none");
        if (t.page_req_vpn != (r.cpl_va >> 12) || t.page_req_pasid != r.pasid || !t.page_req_write) {
          fail("page request fields differ from the record address of rid " + std::to_string(rid));
        }
        r.page_sent = true;
        page_requests++;
        page_answers.push_back({cycle + 1 + rng.below(o.page_latency), rid, rng.chance(o.page_success_percent)});
      }
    }
    if (t.page_rsp_valid && t.page_rsp_ready) {
      for (size_t i = 0; i < page_answers.size(); i++) {
        if (page_answers[i].cycle <= cycle) {
          PageAnswer a = page_answers[i];
          page_answers.erase(page_answers.begin() + i);
          Request& r = live[a.rid];
          r.page_wanted = r.page_sent = false;
          if (a.success) {
            r.xlate_sent = false;
            r.fresh_expected = true;
            page_successes++;
          } else {
            r.answered = true;
            r.hit = false;
            r.halt_expected = kHaltRecordFault;
            page_failures++;
          }
          break;
        }
      }
    }

    if (getenv("TB_TRACE") && (t.mem_b_valid || t.up_b_valid)) {
      printf("%lu B mem %d id %u up %d id %u\n", cycle, t.mem_b_valid, t.mem_b_id, t.up_b_valid, t.up_b_id);
    }
    if (t.mem_b_valid) {
      b_delivered(false, t.mem_b_id, t.mem_b_resp);
      mem.b.pop_front();
    }
    if (t.up_b_valid) {
      b_delivered(true, t.up_b_id, t.up_b_resp);
      up.b.pop_front();
    }

    // write masters
    for (auto [m, is_up] : {std::make_pair(&mem, false), std::make_pair(&up, true)}) {
      bool awv = is_up ? t.up_aw_valid : t.mem_aw_valid;
      bool awr = is_up ? t.up_aw_ready : t.mem_aw_ready;
      bool wv = is_up ? t.up_w_valid : t.mem_w_valid;
      bool wr = is_up ? t.up_w_ready : t.mem_w_ready;
      if (awv && awr && getenv("TB_TRACE")) {
        printf("%lu AW %s id %u addr %lx size %u\n", cycle, is_up ? "up" : "mem", is_up ? t.up_aw_id : t.mem_aw_id,
               is_up ? t.up_aw_addr : t.mem_aw_addr, is_up ? t.up_aw_size : t.mem_aw_size);
      }
      if (awv && awr) {
        unsigned len = is_up ? t.up_aw_len : t.mem_aw_len;
        if (len != 0) fail("write longer than one beat");
        m->aw.push_back({is_up ? t.up_aw_addr : t.mem_aw_addr, is_up ? t.up_aw_id : t.mem_aw_id,
                         is_up ? t.up_aw_size : t.mem_aw_size, is_up ? t.up_aw_user : 0u});
      }
      if (wv && wr) {
        std::vector<uint32_t> data(32), strb(4);
        for (int i = 0; i < 32; i++) data[i] = is_up ? t.up_w_data[i] : t.mem_w_data[i];
        for (int i = 0; i < 4; i++) strb[i] = is_up ? t.up_w_strb[i] : t.mem_w_strb[i];
        if (!(is_up ? t.up_w_last : t.mem_w_last)) fail("single beat without w_last");
        m->w.push_back({data, strb});
      }
      match_writes(*m, is_up);
    }

    // retirement
    if (t.release_record_valid && t.release_record_ready) {
      unsigned e = t.release_record_epoch, owed = 0;
      for (auto& [rid, r] : live) owed += r.b_seen && r.hit && r.epoch == e;
      if (epoch_count[e] == 0 || ++rr_unclaimed[e] > owed) fail("release_record not owed");
      else epoch_count[e]--;
    }
    if (t.irq_valid && t.irq_ready) {
      unsigned owed = 0;
      for (auto& [rid, r] : live) owed += r.irq_expected && r.ring == t.irq_ring;
      if (++irq_unclaimed[t.irq_ring] > owed) fail("irq for ring " + std::to_string(t.irq_ring) + " not owed");
    }
    if (t.halt_valid && t.halt_ready) {
      unsigned owed = 0;
      for (auto& [rid, r] : live) {
        bool reached = (r.kind == Kind::Halt && r.last_cut) || (r.answered && !r.hit) || (r.b_seen && !r.b_ok);
        owed += reached && r.halt_expected == t.halt_cause && r.ring == t.halt_ring;
      }
      if (++halt_unclaimed[{t.halt_ring, t.halt_cause}] > owed) {
        fail("halt ring " + std::to_string(t.halt_ring) + " cause " + std::to_string(t.halt_cause) + " not owed");
      }
    }
    if (t.release_rid_valid && t.release_rid_ready) {
      auto it = live.find(t.release_rid_rid);
      if (it == live.end()) {
        fail("release of rid " + std::to_string(t.release_rid_rid) + " that is not open");
      } else {
        Request& r = it->second;
        auto claim = [](unsigned& counter) {
          if (counter == 0) return false;
          counter--;
          return true;
        };
        if (r.hit && r.b_seen) r.release_record_seen = claim(rr_unclaimed[r.epoch]);
        if (r.irq_expected) r.irq_seen = claim(irq_unclaimed[r.ring]);
        if (r.halt_expected) r.halt_seen = claim(halt_unclaimed[{r.ring, r.halt_expected}]);
        bool ok = r.ring == t.release_rid_ring;
        if (r.kind == Kind::Halt) ok = ok && r.halt_seen && !r.xlate_sent;
        else if (r.answered && !r.hit) ok = ok && r.halt_seen && !r.record_seen;
        else ok = ok && r.b_seen && r.release_record_seen && (!r.irq_expected || r.irq_seen) &&
                  (r.b_ok ? !r.halt_expected : r.halt_seen);
        if (!ok) {
          char text[200];
          snprintf(text, sizeof text, "release of rid %u before its completion steps (kind %d b %d ok %d rr %d irq %d/%d halt %u/%d)",
                   r.rid, static_cast<int>(r.kind), r.b_seen, r.b_ok, r.release_record_seen, r.irq_expected, r.irq_seen,
                   r.halt_expected, r.halt_seen);
          fail(text);
        }
        for (unsigned tag : r.cmds) {
          decide(tag, cycle);
          tags[tag].orphan = true;
        }
        free_rids.push_back(r.rid);
        live.erase(it);
        completed++;
        last_progress = cycle;
      }
    }
  }

  bool quiet() const {
    if (!live.empty() || open_offer || cut_offer || cqe_offer || fence_offer) return false;
    if (rec_offer || end_offer || !reissue.empty() || !end_queue.empty()) return false;
    for (const Tag& tag : tags) {
      if (tag.busy) return false;
    }
    for (unsigned d = 0; d < 8; d++) {
      if (!((enabled_mask >> d) & 1)) continue;
      for (const Queue* q : {&drives[d].io, &drives[d].admin}) {
        if (!q->pending.empty() || q->db_busy || q->db_head != q->tail) return false;
      }
      if (!drives[d].sq_expect.empty() || !drives[d].sq_expect_admin.empty() || !drives[d].admin_expect.empty() ||
          !drives[d].abort_expect.empty()) {
        return false;
      }
    }
    return true;
  }

  void final_checks() {
    if (!error.empty()) return;
    for (const Tag& tag : tags) {
      if (tag.busy) fail("tag still busy at the end");
    }
    if (!unpin_expect.empty()) fail("unpins missing");
    for (unsigned k = 0; k < 1024; k++) {
      if (!seen_due[k].empty()) fail("cqe_seen missing for tag " + std::to_string(k));
    }
    for (unsigned e = 0; e < 4; e++) {
      if (rr_unclaimed[e]) fail("release_record without a request");
    }
    for (unsigned r = 0; r < 64; r++) {
      if (irq_unclaimed[r]) fail("irq without a request");
    }
    for (auto& [key, n] : halt_unclaimed) {
      if (n) fail("halt without a request");
    }
    for (unsigned e = 0; e < 4; e++) {
      if (epoch_count[e]) fail("record accesses not released in epoch " + std::to_string(e));
    }
    if (stale_seen != stale_expect) fail("stale count " + std::to_string(stale_seen) + " expected " +
                                         std::to_string(stale_expect));
    if (dup_seen != dup_expect) fail("duplicate count " + std::to_string(dup_seen) + " expected " +
                                     std::to_string(dup_expect));
  }

  // run until every request has completed and the queues have drained
  void run() {
    for (int i = 0; i < 3; i++) step(true);
    unsigned resets_left = o.resets;
    uint64_t next_reset = o.resets ? 3000 + rng.below(5000) : kNever;
    uint64_t next_toggle = o.reenable ? 4000 : kNever;
    last_progress = cycle;
    while (error.empty()) {
      if (created >= o.requests && quiet()) break;
      if (cycle - last_progress > 20000 || cycle > o.watchdog) {
        fail("watchdog: no progress, " + std::to_string(live.size()) + " requests open");
        break;
      }
      if (cycle == next_reset) {
        unsigned hold = 1 + rng.below(3);
        for (unsigned i = 0; i < hold; i++) step(true);
        first_cycle_after_reset();
        resets_left--;
        next_reset = resets_left ? cycle + 3000 + rng.below(5000) : kNever;
        continue;
      }
      if (cycle >= next_toggle) {
        next_toggle = toggle_drive() ? cycle + 4000 : cycle + 50;
      }
      step(false);
    }
    final_checks();
  }

  // an open and a mailbox completion offered in the very first cycle out of reset, which
  // follows the second edge with rst_n high
  void first_cycle_after_reset() {
    for (int i = 0; i < 2; i++) step(false);
    unsigned rid = free_rids.back();
    free_rids.pop_back();
    Request r;
    r.rid = rid;
    r.ring = 1;
    r.cpl_tag = 0xabcd;
    r.pasid = 5;
    r.cpl_va = (next_page++ << 12) | 0x40;
    r.irq = true;
    r.kind = Kind::Immediate;
    r.detail = 3;
    live[rid] = r;
    open_offer = true;
    open_rid = rid;
    created++;
    unsigned d = 0;
    while (!((enabled_mask >> d) & 1)) d++;
    Post p{};
    p.admin = true;
    p.kind = 3;
    p.cid = kMailboxCid;
    p.sqhd = 1;
    p.dw0 = 0x11111111;
    p.dw1 = 0x22222222;
    Queue& q = drives[d].admin;
    cqe_offer = true;
    cqe_drive = d;
    cqe_admin = true;
    cqe_post = p;
    cqe_slot = q.tail;
    cqe_phase = q.phase;
    q.tail++;
    step(false);
    if (open_offer) fail("open not accepted in the first cycles after reset");
  }

  // take one idle drive down and bring it back, its queues restart empty
  bool toggle_drive() {
    unsigned d = rng.below(8);
    if (!((enabled_mask >> d) & 1)) return false;
    for (const Tag& tag : tags) {
      if (tag.busy && tag.drive == d) return false;
    }
    for (const Queue* q : {&drives[d].io, &drives[d].admin}) {
      if (!q->pending.empty() || q->db_busy || q->db_head != q->tail) return false;
    }
    if (cqe_offer || !drives[d].sq_expect.empty() || !drives[d].sq_expect_admin.empty() ||
        !drives[d].admin_expect.empty() || !drives[d].abort_expect.empty()) {
      return false;
    }
    enabled_mask &= ~(1u << d);
    top->drive_enable = enabled_mask;
    for (int i = 0; i < 5; i++) step(false);
    restart_drive(d);
    enabled_mask |= 1u << d;
    top->drive_enable = enabled_mask;
    toggles++;
    return true;
  }
  unsigned toggles = 0;
};

std::string run(const Options& o, unsigned min_records = 1) {
  Bench b(o);
  b.run();
  if (b.error.empty() && b.records < min_records) b.fail("only " + std::to_string(b.records) + " records written");
  if (b.error.empty() && o.reenable && b.toggles == 0) b.fail("no drive was re-enabled");
  return b.error;
}

// a run whose counters must show that the case under test happened
std::string run_counted(const Options& o, unsigned min_records,
                        const std::function<std::string(const Bench&)>& counted) {
  Bench b(o);
  b.run();
  if (b.error.empty() && b.records < min_records) b.fail("only " + std::to_string(b.records) + " records written");
  if (b.error.empty()) {
    std::string missing = counted(b);
    if (!missing.empty()) b.fail(missing);
  }
  if (b.error.empty()) {
    printf("  replays %lu ends %lu exhausted %lu aborts %lu cancels %lu contained %lu races %lu ignored %lu"
           " abort_cqe %lu\n",
           b.replays_seen, b.ends_taken, b.exhausted_commands, b.aborts_applied, b.cancels_applied,
           b.contained_ends, b.races, b.events_ignored, b.abort_cqes);
  }
  return b.error;
}

std::string need(bool ok, const char* what) { return ok ? std::string() : std::string("never seen: ") + what; }

std::string run_rate() {
  Options o;
  o.seed = 77;
  o.requests = 400;
  o.max_live = 64;
  o.immediate_percent = 100;
  o.ready_percent = 100;
  o.xlate_fault_percent = 0;
  o.b_error_percent = 0;
  o.stale_percent = o.dup_percent = o.admin_percent = 0;
  Bench b(o);
  for (int i = 0; i < 3; i++) b.step(true);
  // open everything first, then measure how fast the records drain
  uint64_t start = 0;
  unsigned start_completed = 0;
  while (b.error.empty() && !(b.created >= o.requests && b.quiet())) {
    if (start == 0 && b.completed >= 50) {
      start = b.cycle;
      start_completed = b.completed;
    }
    if (b.cycle > 100000) {
      b.fail("watchdog");
      break;
    }
    b.step(false);
  }
  b.final_checks();
  if (b.error.empty()) {
    double per = static_cast<double>(b.cycle - start) / (b.completed - start_completed);
    printf("  rate: %.2f cycles per completed request\n", per);
    if (per > 4.0) b.fail("completion rate below one request every four cycles");
  }
  return b.error;
}

// directed runs: one drive, every ready high, the harness steps each transfer by hand
class Directed {
 public:
  std::unique_ptr<Vtb_cpl_top> top = std::make_unique<Vtb_cpl_top>();
  uint64_t cycle = 0;
  std::string error;
  unsigned stale = 0, duplicate = 0, seen = 0, meets = 0;
  std::map<unsigned, unsigned> records;  // rid -> record status
  std::map<unsigned, unsigned> details;  // rid -> record detail
  std::deque<std::pair<unsigned, bool>> b_owed;  // id, upstream
  bool xrsp_owed = false;
  unsigned xrsp_id = 0, io_slot = 0;
  // record translations: results to give in turn (a hit once empty), and what was asked
  std::deque<unsigned> results;
  uint64_t hit_ppn = kHbmBase + 5;
  unsigned xrsp_result = kHit;
  struct Lookup {
    uint64_t vpn;
    bool fresh;
  };
  std::vector<Lookup> lookups;
  struct PageRequest {
    uint64_t cycle;
    unsigned waiter, pasid;
    uint64_t vpn;
    bool write;
  };
  std::vector<PageRequest> page_requests;
  std::map<unsigned, uint64_t> addresses;            // cpl_tag -> record address
  std::vector<std::pair<unsigned, unsigned>> halts;  // ring, cause
  std::vector<std::pair<uint64_t, unsigned>> releases;  // cycle, rid
  bool page_answer = false, page_success = false;
  unsigned page_waiter = 0;
  bool idle_seen = false;

  void fail(const std::string& text) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + text;
  }

  void idle_inputs() {
    auto& t = *top;
    t.open_valid = t.cut_valid = t.tw_valid = t.cqe_valid = t.fence_done_valid = 0;
    t.end_valid = t.recovery_valid = t.xrsp_valid = t.mem_b_valid = t.up_b_valid = 0;
    t.fence_arm_ready = t.tag_free_ready = t.unpin_ready = t.xreq_ready = t.release_record_ready = 1;
    t.sq_head_ready = t.admin_cqe_ready = t.abort_cqe_ready = t.irq_ready = t.release_rid_ready = 1;
    t.halt_ready = t.mem_aw_ready = t.mem_w_ready = t.up_aw_ready = t.up_w_ready = 1;
    t.replay_ready = t.seen_ready = 1;
    t.page_req_ready = 1;
    t.page_rsp_valid = 0;
  }

  void start(unsigned replay_limit) {
    auto& t = *top;
    t.drive_enable = 1;
    t.drive_depth_m1 = 7;
    t.hbm_base = kHbmBase;
    t.hbm_limit = kHbmLimit;
    t.ring_irq_enable = 0;
    t.doorbell_base = kDoorbellBase;
    t.replay_limit = replay_limit;
    idle_inputs();
    t.rst_n = 0;
    for (int i = 0; i < 4; i++) {
      t.clk = 0;
      t.eval();
      t.clk = 1;
      t.eval();
    }
    t.rst_n = 1;
    // the unit leaves reset at the second edge with rst_n high
    for (int i = 0; i < 3; i++) step();
  }

  // one clock; the inputs set before the call are seen at this edge
  void step() {
    auto& t = *top;
    if (page_answer) {
      t.page_rsp_valid = 1;
      t.page_rsp_waiter = page_waiter;
      t.page_rsp_success = page_success;
      page_answer = false;
    }
    if (xrsp_owed) {
      t.xrsp_valid = 1;
      t.xrsp_id = xrsp_id;
      t.xrsp_result = xrsp_result;
      t.xrsp_ppn = hit_ppn;
      t.xrsp_page_size = 0;
      t.xrsp_epoch = 0;
      xrsp_owed = false;
    }
    if (!b_owed.empty()) {
      auto [id, is_up] = b_owed.front();
      b_owed.pop_front();
      if (is_up) {
        t.up_b_valid = 1;
        t.up_b_id = id;
        t.up_b_resp = 0;
      } else {
        t.mem_b_valid = 1;
        t.mem_b_id = id;
        t.mem_b_resp = 0;
      }
    }
    t.clk = 0;
    t.eval();
    if (t.stale_cqe) stale++;
    if (t.duplicate_cqe) duplicate++;
    if (t.seen_valid) seen++;
    if (t.probe_abort_meets) meets++;
    if (t.xreq_valid) {
      xrsp_owed = true;
      xrsp_id = t.xreq_id;
      xrsp_result = kHit;
      if (!results.empty()) {
        xrsp_result = results.front();
        results.pop_front();
      }
      lookups.push_back({t.xreq_vpn, static_cast<bool>(t.xreq_fresh)});
    }
    if (t.page_rsp_valid && !t.page_rsp_ready) fail("record page response not taken");
    if (t.page_req_valid && t.page_req_ready) {
      page_requests.push_back({cycle, t.page_req_waiter, t.page_req_pasid, t.page_req_vpn,
                               static_cast<bool>(t.page_req_write)});
    }
    if (t.halt_valid) halts.push_back({t.halt_ring, t.halt_cause});
    if (t.release_rid_valid) releases.push_back({cycle, t.release_rid_rid});
    if (t.idle) idle_seen = true;
    if (t.mem_aw_valid) addresses[t.mem_w_data[0] & 0xffff] = t.mem_aw_addr;
    if (t.mem_aw_valid) b_owed.push_back({t.mem_aw_id, false});
    if (t.up_aw_valid) b_owed.push_back({t.up_aw_id, true});
    if (t.mem_w_valid) {
      unsigned status = (t.mem_w_data[0] >> 16) & 0xff;
      unsigned cpl_tag = t.mem_w_data[0] & 0xffff;
      records[cpl_tag] = status;
      details[cpl_tag] = t.mem_w_data[1] >> 24;
    }
    if (t.replay_valid) fail("replay with REPLAY_LIMIT 0");
    t.clk = 1;
    t.eval();
    cycle++;
    idle_inputs();
  }

  void run(unsigned n) {
    for (unsigned i = 0; i < n; i++) step();
  }

  void open_request(unsigned rid) {
    auto& t = *top;
    t.open_valid = 1;
    t.open_rid = rid;
    t.open_ring = 1;
    t.open_cpl_tag = rid;
    t.open_cpl_va = 0x7f0000000ULL << 12 | (rid << 4);
    t.open_pasid = 7;
    t.open_irq = 0;
    t.open_immediate = 0;
    t.open_status = 0;
    t.open_detail = 0;
    if (!t.open_ready) fail("open not ready");
    step();
  }

  // a command that does not end its request
  void command_cut(unsigned rid, unsigned tag, unsigned generation) {
    auto& t = *top;
    t.tw_valid = 1;
    t.tw_tag = tag;
    t.tw_rid = rid;
    t.tw_drive = 0;
    t.tw_generation = generation;
    t.tw_slot = 0;
    t.tw_pinned = 0;
    t.cut_valid = 1;
    t.cut_rid = rid;
    t.cut_command = 1;
    t.cut_last = 0;
    t.cut_halt = 0;
    t.cut_status = 0;
    t.cut_detail = 0;
    if (!t.cut_ready) fail("cut not ready");
    step();
    run(8);
  }

  // the end of a request without a command, as the splitter sends at the end of a walk
  void end_cut(unsigned rid, unsigned status, unsigned detail) {
    auto& t = *top;
    t.cut_valid = 1;
    t.cut_rid = rid;
    t.cut_command = 0;
    t.cut_last = 1;
    t.cut_halt = 0;
    t.cut_status = status;
    t.cut_detail = detail;
    if (!t.cut_ready) fail("cut not ready");
    step();
  }

  // a request of one command on tag, cut and written to the drive
  void open_command(unsigned rid, unsigned tag, unsigned generation) {
    auto& t = *top;
    t.open_valid = 1;
    t.open_rid = rid;
    t.open_ring = 1;
    t.open_cpl_tag = rid;
    t.open_cpl_va = 0x7f0000000ULL << 12 | (rid << 4);
    t.open_pasid = 7;
    t.open_irq = 0;
    t.open_immediate = 0;
    t.open_status = 0;
    t.open_detail = 0;
    if (!t.open_ready) fail("open not ready");
    step();
    t.tw_valid = 1;
    t.tw_tag = tag;
    t.tw_rid = rid;
    t.tw_drive = 0;
    t.tw_generation = generation;
    t.tw_slot = 0;
    t.tw_pinned = 0;
    t.cut_valid = 1;
    t.cut_rid = rid;
    t.cut_command = 1;
    t.cut_last = 1;
    t.cut_halt = 0;
    t.cut_status = 0;
    t.cut_detail = 0;
    if (!t.cut_ready) fail("cut not ready");
    step();
    run(8);
  }

  void post(unsigned tag, unsigned generation) {
    auto& t = *top;
    t.cqe_valid = 1;
    t.cqe_drive = 0;
    t.cqe_admin = 0;
    t.cqe_slot = io_slot;
    unsigned cid = (generation << 10) | tag;
    t.cqe_entry[0] = 0;
    t.cqe_entry[1] = 0;
    t.cqe_entry[2] = io_slot;
    t.cqe_entry[3] = (1u << 16) | cid;
    io_slot++;
    step();
  }

  void recovery(unsigned tag, unsigned generation, bool cancel) {
    auto& t = *top;
    t.recovery_valid = 1;
    t.recovery_tag = tag;
    t.recovery_generation = generation;
    t.recovery_cancel = cancel;
    if (!t.recovery_ready) fail("recovery not ready");
  }

  void fence(unsigned tag, bool replay) {
    auto& t = *top;
    t.fence_done_valid = 1;
    t.fence_done_tag = tag;
    t.fence_done_replay = replay;
    if (!t.fence_done_ready) fail("fence_done not ready");
  }
};

// an abort taken `offset` cycles after the fence completion that the inbound router marked; with
// REPLAY_LIMIT 0 the record tells whether the abort counted
std::string run_abort_meets(int offset, unsigned expect_status, bool expect_meet) {
  Directed d;
  d.start(0);
  d.open_command(5, 9, 3);
  d.post(9, 3);
  d.run(30);
  for (int k = -4; k <= 4; k++) {
    if (k == offset) d.recovery(9, 3, false);
    if (k == 0) d.fence(9, true);
    d.step();
  }
  d.run(200);
  if (d.error.empty() && !d.records.count(5)) d.fail("no record written");
  if (d.error.empty() && d.records[5] != expect_status) {
    d.fail("record status " + std::to_string(d.records[5]) + ", expected " + std::to_string(expect_status));
  }
  if (d.error.empty() && (d.meets != 0) != expect_meet) {
    d.fail(expect_meet ? "the abort did not meet the fence completion" : "unexpected meeting");
  }
  return d.error;
}

std::string run_abort_meets_all() {
  // the event reaches the check stage two cycles after its handshake, the fence retires one after
  struct Case {
    int offset;
    unsigned status;
    bool meet;
  };
  for (Case c : {Case{-3, kStatusTimeout, false}, Case{-2, kStatusTimeout, false}, Case{-1, kStatusTimeout, true},
                 Case{0, kStatusReplayExhausted, false}, Case{1, kStatusReplayExhausted, false}}) {
    std::string error = run_abort_meets(c.offset, c.status, c.meet);
    if (!error.empty()) return "abort at offset " + std::to_string(c.offset) + ": " + error;
  }
  return "";
}

// an entry for a command ended by its drive's containment is stale; a second entry for a command
// that completed normally stays a duplicate
std::string run_contained_entry() {
  Directed d;
  d.start(0);
  d.open_command(6, 12, 2);
  d.recovery(12, 2, true);
  d.step();
  d.run(20);
  d.post(12, 2);
  d.run(20);
  if (d.stale != 1 || d.duplicate != 0) {
    d.fail("entry of a contained command: stale " + std::to_string(d.stale) + " duplicate " +
           std::to_string(d.duplicate));
  }
  if (d.seen != 0) d.fail("cqe_seen for an entry of a contained command");
  d.fence(12, false);
  d.step();
  d.run(100);
  if (d.error.empty() && d.records[6] != kStatusContained) d.fail("record of the contained command not DRIVE_CONTAINED");

  d.open_command(7, 13, 4);
  d.post(13, 4);
  d.post(13, 4);
  d.run(20);
  if (d.stale != 1 || d.duplicate != 1) d.fail("second entry of a normal command not a duplicate");
  d.fence(13, false);
  d.step();
  d.run(100);
  if (d.error.empty() && d.records[7] != kStatusSuccess) d.fail("normal command did not succeed");
  return d.error;
}

// requests ended by a cut without a command: alone, after commands still in flight, and with
// each status; the detail is taken only with INVALID and only from the first failure
std::string run_list_end() {
  Directed d;
  d.start(0);
  auto expect = [&](unsigned rid, unsigned status, unsigned detail) {
    if (!d.error.empty()) return;
    if (!d.records.count(rid)) {
      d.fail("no record for rid " + std::to_string(rid));
    } else if (d.records[rid] != status || d.details[rid] != detail) {
      d.fail("rid " + std::to_string(rid) + " record status " + std::to_string(d.records[rid]) + " detail " +
             std::to_string(d.details[rid]) + ", expected " + std::to_string(status) + " " + std::to_string(detail));
    }
  };

  d.open_request(20);
  d.end_cut(20, kStatusSuccess, 0x5a);
  d.open_request(21);
  d.end_cut(21, kStatusInvalid, kDetailSglFormat);
  d.open_request(22);
  d.end_cut(22, kStatusSglError, 0x33);
  d.open_request(23);
  d.end_cut(23, kStatusInvalid, kDetailSglLength);
  d.run(100);
  expect(20, kStatusSuccess, 0);
  expect(21, kStatusInvalid, kDetailSglFormat);
  expect(22, kStatusSglError, 0);
  expect(23, kStatusInvalid, kDetailSglLength);

  // the record waits for the command cut before the end
  d.open_request(24);
  d.command_cut(24, 11, 1);
  d.end_cut(24, kStatusSuccess, 0);
  d.open_request(25);
  d.command_cut(25, 12, 1);
  d.end_cut(25, kStatusInvalid, kDetailSglFormat);
  d.post(11, 1);
  d.post(12, 1);
  d.run(100);
  if (d.error.empty() && (d.records.count(24) || d.records.count(25))) d.fail("record before its command was done");
  d.fence(11, false);
  d.step();
  d.run(100);
  expect(24, kStatusSuccess, 0);
  if (d.error.empty() && d.records.count(25)) d.fail("record before its command was done");
  d.fence(12, false);
  d.step();
  d.run(100);
  expect(25, kStatusInvalid, kDetailSglFormat);

  // a failure before the end cut keeps its status and a zero detail
  d.open_request(26);
  d.command_cut(26, 13, 1);
  d.post(13, 1);
  d.run(20);
  d.fence(13, true);
  d.step();
  d.run(20);
  d.end_cut(26, kStatusInvalid, kDetailSglLength);
  d.run(100);
  expect(26, kStatusReplayExhausted, 0);
  return d.error;
}

}  // namespace

// a record whose page is not present when it is translated: a page request for it, then a fresh
// translation and the record at the new page, or RECORD_FAULT when the response fails
std::string run_record_page() {
  Directed d;
  d.start(0);
  const uint64_t new_ppn = kHbmBase + 9;
  auto cpl_va = [](unsigned rid) { return 0x7f0000000ULL << 12 | (rid << 4); };
  auto released = [&](unsigned rid) {
    for (auto& [when, r] : d.releases) {
      if (r == rid) return true;
    }
    return false;
  };
  auto wait_page = [&](size_t count) {
    for (int i = 0; i < 200 && d.page_requests.size() < count; i++) d.step();
    if (d.page_requests.size() < count) {
      d.fail("no page request for the record (" + std::to_string(d.halts.size()) + " halts)");
      return;
    }
    const auto& request = d.page_requests.back();
    if ((request.waiter >> 10) != 0 || request.pasid != 7 || !request.write) {
      d.fail("page request fields wrong");
    }
  };
  auto answer = [&](unsigned rid, bool success) {
    d.page_answer = true;
    d.page_waiter = rid;
    d.page_success = success;
    d.step();
  };

  // the page comes in, and another record is written while the first one waits
  d.hit_ppn = new_ppn;
  d.results = {kNotPresent};
  d.open_request(5);
  d.end_cut(5, kStatusSuccess, 0);
  wait_page(1);
  if (!d.error.empty()) return d.error;
  if (d.page_requests[0].waiter != 5 || d.page_requests[0].vpn != (cpl_va(5) >> 12)) {
    d.fail("page request not for the record page of rid 5");
  }
  d.idle_seen = false;
  d.open_request(6);
  d.end_cut(6, kStatusSuccess, 0);
  d.run(80);
  if (!d.records.count(6) || !released(6)) d.fail("record of rid 6 held back behind a page request");
  if (d.records.count(5) || released(5) || !d.halts.empty()) d.fail("record of rid 5 ended before its page response");
  if (d.idle_seen) d.fail("unit idle while a record waits for its page response");
  size_t before = d.lookups.size();
  answer(5, true);
  d.run(80);
  if (d.lookups.size() != before + 1 || !d.lookups.back().fresh || d.lookups.back().vpn != (cpl_va(5) >> 12)) {
    d.fail("no fresh translation of the record page after a successful page response");
  }
  if (!d.records.count(5) || d.records[5] != kStatusSuccess) d.fail("record of rid 5 not written after its page came in");
  if (d.addresses[5] != ((new_ppn << 12) | (cpl_va(5) & 0xfff))) d.fail("record of rid 5 not at its new page");
  if (!released(5) || !d.halts.empty()) d.fail("rid 5 not released, or a halt");

  // a failed response ends the record with RECORD_FAULT
  d.results = {kNotPresent};
  d.open_request(7);
  d.end_cut(7, kStatusSuccess, 0);
  wait_page(2);
  if (!d.error.empty()) return d.error;
  d.run(40);
  if (!d.halts.empty() || released(7)) d.fail("rid 7 ended before its page response");
  before = d.lookups.size();
  answer(7, false);
  d.run(80);
  if (d.halts.size() != 1 || d.halts[0].second != kHaltRecordFault || d.records.count(7) || !released(7)) {
    d.fail("failed page response did not end rid 7 with RECORD_FAULT and no record");
  }
  if (d.lookups.size() != before) d.fail("translation after a failed page response");

  // the page is still not present after the first response, so a second request follows
  d.results = {kNotPresent, kNotPresent};
  d.open_request(8);
  d.end_cut(8, kStatusSuccess, 0);
  wait_page(3);
  answer(8, true);
  wait_page(4);
  if (!d.error.empty()) return d.error;
  if (!d.lookups.back().fresh) d.fail("second translation of rid 8 not fresh");
  answer(8, true);
  d.run(80);
  if (!d.records.count(8) || d.addresses[8] != ((new_ppn << 12) | (cpl_va(8) & 0xfff)) || d.halts.size() != 1) {
    d.fail("record of rid 8 not written after its second page request");
  }

  // an error completion still faults at once
  d.results = {kFault};
  size_t pages = d.page_requests.size();
  d.open_request(9);
  d.end_cut(9, kStatusSuccess, 0);
  d.run(80);
  if (d.halts.size() != 2 || d.halts[1].second != kHaltRecordFault || d.records.count(9) || !released(9)) {
    d.fail("translation fault of rid 9 did not end with RECORD_FAULT");
  }
  if (d.page_requests.size() != pages) d.fail("page request after a translation fault");
  d.run(40);
  if (!d.idle_seen) d.fail("unit never idle at the end");
  return d.error;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Entry {
    const char* name;
    std::function<std::string()> test;
  };
  std::vector<Entry> tests;
  tests.push_back({"directed_one_drive", [] {
                     Options o;
                     o.seed = 1;
                     o.requests = 40;
                     o.drives = 1;
                     o.ready_percent = 100;
                     o.error_percent = o.stale_percent = o.dup_percent = 0;
                     o.immediate_percent = o.fault_percent = o.halt_percent = 0;
                     o.xlate_fault_percent = o.b_error_percent = o.replay_percent = o.admin_percent = 0;
                     return run(o, 40);
                   }});
  tests.push_back({"random_traffic", [] {
                     Options o;
                     o.seed = 2;
                     o.requests = 1500;
                     return run(o, 1000);
                   }});
  tests.push_back({"small_queues_wrap", [] {
                     Options o;
                     o.seed = 3;
                     o.requests = 1200;
                     o.depth_lo = 2;
                     o.depth_hi = 4;
                     o.max_latency = 40;
                     return run(o, 800);
                   }});
  tests.push_back({"errors_and_halts", [] {
                     Options o;
                     o.seed = 4;
                     o.requests = 1000;
                     o.error_percent = 30;
                     o.immediate_percent = 20;
                     o.fault_percent = 15;
                     o.halt_percent = 10;
                     o.xlate_fault_percent = 20;
                     o.b_error_percent = 20;
                     o.replay_percent = 20;
                     o.stale_percent = 10;
                     o.dup_percent = 15;
                     return run(o, 300);
                   }});
  tests.push_back({"backpressure", [] {
                     Options o;
                     o.seed = 5;
                     o.requests = 800;
                     o.ready_percent = 25;
                     return run(o, 500);
                   }});
  tests.push_back({"reset_mid_traffic", [] {
                     Options o;
                     o.seed = 6;
                     o.requests = 1500;
                     o.resets = 4;
                     return run(o, 500);
                   }});
  tests.push_back({"drive_reenable", [] {
                     Options o;
                     o.seed = 7;
                     o.requests = 1200;
                     o.drives = 4;
                     o.depth_lo = 3;
                     o.depth_hi = 9;
                     o.max_live = 8;
                     o.reenable = true;
                     return run(o, 500);
                   }});
  tests.push_back({"completion_rate", [] { return run_rate(); }});
  tests.push_back({"replay_causes", [] {
                     Options o;
                     o.seed = 11;
                     o.requests = 1200;
                     o.replay_limit = 4;
                     o.error_percent = 30;
                     o.replay_percent = 15;
                     o.abort_percent = 2;
                     o.stale_event_percent = 20;
                     return run_counted(o, 800, [](const Bench& b) {
                       return need(b.replays_seen > 100, "replays") + need(b.aborts_applied > 20, "aborts");
                     });
                   }});
  tests.push_back({"replay_limit_reached", [] {
                     Options o;
                     o.seed = 12;
                     o.requests = 1000;
                     o.replay_limit = 1;
                     o.error_percent = 60;
                     o.replay_percent = 40;
                     o.abort_percent = 3;
                     return run_counted(o, 600, [](const Bench& b) {
                       return need(b.replays_seen > 100, "replays") + need(b.exhausted_commands > 50, "exhausted");
                     });
                   }});
  tests.push_back({"replay_limit_zero", [] {
                     Options o;
                     o.seed = 13;
                     o.requests = 800;
                     o.replay_limit = 0;
                     o.error_percent = 30;
                     o.replay_percent = 20;
                     o.abort_percent = 2;
                     return run_counted(o, 500, [](const Bench& b) {
                       return need(b.exhausted_commands > 50, "exhausted") + need(b.replays_seen == 0, "no replay");
                     });
                   }});
  tests.push_back({"replay_end", [] {
                     Options o;
                     o.seed = 14;
                     o.requests = 1000;
                     o.replay_limit = 15;
                     o.error_percent = 30;
                     o.replay_percent = 20;
                     o.end_percent = 40;
                     return run_counted(o, 600, [](const Bench& b) {
                       return need(b.ends_taken > 50, "replay_end") + need(b.replays_seen > 100, "replays");
                     });
                   }});
  tests.push_back({"abort_and_cancel", [] {
                     Options o;
                     o.seed = 15;
                     o.requests = 1200;
                     o.replay_limit = 2;
                     o.replay_percent = 5;
                     o.abort_percent = 3;
                     o.cancel_percent = 3;
                     o.stale_event_percent = 40;
                     o.seen_ready = 100;
                     return run_counted(o, 700, [](const Bench& b) {
                       return need(b.aborts_applied > 20, "aborts") + need(b.cancels_applied > 20, "cancels") +
                              need(b.contained_ends > 10, "contained") + need(b.events_ignored > 50, "stale events");
                     });
                   }});
  tests.push_back({"cancel_races", [] {
                     Options o;
                     o.seed = 16;
                     o.requests = 1500;
                     o.replay_limit = 3;
                     o.error_percent = 20;
                     o.max_latency = 12;
                     o.cancel_percent = 8;
                     o.abort_percent = 2;
                     o.stale_event_percent = 10;
                     o.seen_ready = 100;
                     o.ready_percent = 90;
                     return run_counted(o, 900, [](const Bench& b) {
                       return need(b.races > 20, "cancel after the entry was posted") +
                              need(b.contained_ends > 20, "contained");
                     });
                   }});
  tests.push_back({"abort_completions", [] {
                     Options o;
                     o.seed = 17;
                     o.requests = 600;
                     o.admin_percent = 20;
                     o.abort_admin_percent = 50;
                     return run_counted(o, 300, [](const Bench& b) { return need(b.abort_cqes > 50, "abort_cqe"); });
                   }});
  tests.push_back({"replay_stall", [] {
                     Options o;
                     o.seed = 18;
                     o.requests = 1200;
                     o.replay_limit = 4;
                     o.error_percent = 30;
                     o.replay_percent = 20;
                     o.replay_stall = 8000;
                     return run_counted(o, 600, [](const Bench& b) {
                       return need(b.consumed_in_stall > 500, "entries consumed while replay is stalled") +
                              need(b.replays_seen > 100, "replays");
                     });
                   }});
  tests.push_back({"abort_meets_fence", run_abort_meets_all});
  tests.push_back({"contained_entry_stale", run_contained_entry});
  tests.push_back({"list_end_directed", run_list_end});
  tests.push_back({"list_end_random", [] {
                     Options o;
                     o.seed = 31;
                     o.requests = 1000;
                     o.list_end_percent = 40;
                     o.error_percent = 20;
                     o.replay_percent = 10;
                     return run_counted(o, 600, [](const Bench& b) {
                       auto count = [&](unsigned status) {
                         auto it = b.list_end_records.find(status);
                         return it == b.list_end_records.end() ? 0u : it->second;
                       };
                       std::string missing = need(count(kStatusSuccess) > 0, "list end SUCCESS");
                       if (missing.empty()) missing = need(count(kStatusInvalid) > 0, "list end INVALID");
                       if (missing.empty()) missing = need(count(kStatusSglError) > 0, "list end SGL_ERROR");
                       if (missing.empty()) missing = need(count(kStatusDriveError) > 0, "list end beaten by a drive error");
                       if (missing.empty()) missing = need(b.list_end_alone > 0, "list end alone, SUCCESS");
                       return missing;
                     });
                   }});
  tests.push_back({"record_page_directed", run_record_page});
  tests.push_back({"record_page_random", [] {
                     Options o;
                     o.seed = 32;
                     o.requests = 1000;
                     o.xlate_fault_percent = 50;
                     o.page_success_percent = 75;
                     o.page_latency = 300;
                     return run_counted(o, 300, [](const Bench& b) {
                       std::string missing = need(b.page_successes > 100, "successful record page responses");
                       if (missing.empty()) missing = need(b.page_failures > 30, "failed record page responses");
                       return missing;
                     });
                   }});
  unsigned passed = 0, failed = 0;
  const char* only = getenv("TB_TEST");
  for (auto& t : tests) {
    if (only && std::string(only) != t.name) continue;
    std::string error = t.test();
    if (error.empty()) {
      printf("PASS %s\n", t.name);
      passed++;
    } else {
      printf("FAIL %s %s\n", t.name, error.c_str());
      failed++;
    }
  }
  printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
