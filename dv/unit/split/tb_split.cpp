#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_split_top.h"

namespace {

constexpr int kDrives = 8;
constexpr int kTags = 1024;
constexpr int kRids = 1024;
constexpr uint64_t kWindow = 128 * 1024;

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

uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x9e3779b97f4a7c15ull;
  x ^= x >> 29;
  return x;
}

struct Cmd {
  uint64_t va, length, slba;
  int page_size;
};

// walker model: elements of a list in list order, each revealed by the read of one segment
enum ElemKind { ELEM_DATA = 0, ELEM_BUCKET = 1, ELEM_SEGMENT = 2, ELEM_NOT_PRESENT = 3, ELEM_ERROR = 4 };
enum WalkEnd { END_NONE, END_DATA, END_BUCKET, END_ERROR, END_PAGE_FAIL, END_FAULT };

struct Desc {
  int kind = ELEM_DATA;
  uint64_t addr = 0, length = 0;
  bool last = false;
  int status = 0, detail = 0;
  // a not-present element whose page request succeeds
  bool success = true;
  int seg = 0, target = -1;
};

// outcome of a segment's pre-translation: 0 hit, 1 not present then found, 2 not present and failing, 3 fault
struct Seg {
  uint64_t va, bytes;
  bool last;
  int outcome;
};

struct Request {
  int rid, drive, pasid;
  int opcode = 2;
  uint32_t nsid;
  uint64_t slba, dst_va, cpl_va, bytes;
  int nlb;
  bool cpl_fault = false;
  uint64_t fault_vpn = ~0ull;
  // pages that are not present until a page request succeeds
  bool cpl_absent = false;
  uint64_t absent_vpn = ~0ull;
  int fresh_owed = 0;
  int page_requests = 0;
  // retired once the last cut is taken and every tag has come back
  bool cut_done = false;
  int outstanding = 0;
  int replay_faults_given = 0, replay_faults_seen = 0;
  std::vector<Cmd> expect;
  bool ends_in_fault = false;
  // scatter-gather list and its walk
  bool sgl = false;
  uint64_t sgl_bytes = 0;
  std::vector<Desc> stream;
  std::vector<Seg> segs;
  int end = END_NONE, err_status = 0, err_detail = 0;
  bool fault_given = false, prefix_end = false, started = false, walk_finished = false, exhausted = false;
  bool seg_hit = false, resume_owed = false;
  int slot = -1, seg_wait = -1;
  size_t cut_commands = 0, tag_writes = 0;
  bool done = false;
  // phase of the drive at validation, and whether a containment of the drive came after it
  int contain_phase = 0;
  bool cancelled = false;
  uint64_t cancel_from = 0;
  int end_status = -1;
  // answers from this lookup on and page responses are held by the testbench until let go
  int hold_lookup = -1, lookups = 0;
  bool hold_pages = false, absent_fail = false;
  int serial = 0;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed), seed_(seed) {
    ctx_.randReset(0);
    top_ = new Vtb_split_top(&ctx_);
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  std::mt19937_64 rng_;
  uint32_t seed_;
  std::string failure;
  uint64_t cycle = 0, since_reset = 0;
  Vtb_split_top* top_;
  VerilatedContext ctx_;

  // knobs
  double p_nopin = 0.05, p_reserve = 0.7, p_command_ready = 0.8, p_cut_ready = 0.8, p_xlate_ready = 0.8;
  double p_unpin_ready = 0.8, p_free_ready = 1.0;
  int atc_latency_max = 30, free_delay_max = 300;
  int lba_shift[kDrives], mdts[kDrives];
  // drives whose commands carry an SGL data pointer
  uint32_t drive_sgl = 0;
  int page_salt = 0;
  bool small_pages = false;
  int stalled_drive = -1;
  // share of WRITE requests, whose data pages need read permission only in the read-write build
  double p_write = 0;
  uint64_t read_only_lookups = 0, read_only_page_requests = 0, write_commands = 0;

  // requests and outstanding state
  std::map<int, Request> live;  // by rid
  std::deque<Request> pending_requests;
  bool request_busy = false;
  Request current;
  std::vector<int> free_rids;
  uint64_t requests_done = 0, commands_done = 0;
  uint64_t done_by_drive[kDrives] = {};
  std::map<int, int> pasid_rid;
  // requests are kept after they retire, by serial, for tests that check how each ended
  bool keep_finished = false, source_held = false;
  // no failure comes before a containment in the release tests, so every cancelled request must end contained
  bool strict_cancel = false;
  int next_serial = 0;
  std::map<int, Request> finished;

  struct Answer {
    uint64_t at;
    int id, result, page_size, slot, rid;
    uint64_t vpn;
    bool page_success;
    int write = 1;
    bool held = false;
  };
  struct Absent {
    int rid;
    uint64_t vpn;
    bool success;
    int write;
    bool walker = false;
  };
  struct PageResponse {
    uint64_t at;
    int waiter, success;
    bool walker = false;
    int rid = -1;
    bool held = false;
  };
  std::deque<PageResponse> page_responses;
  std::deque<Absent> page_order;  // not-present answers in the order they were given
  double p_page_ready = 0.8;
  int page_credits = 16, page_delay_max = 200, pages_outstanding = 0, pages_max = 0;
  uint64_t page_requests = 0, page_failures = 0, fresh_lookups = 0;
  std::vector<Answer> answers;
  std::map<int, int> pins;  // slot -> count
  int next_slot = 0;
  bool tag_used[kTags] = {};
  int tag_gen[kTags] = {};
  int tag_slot[kTags] = {};
  // completion model: tag | kind << 16 with kind 0 free, 1 replay
  std::deque<std::pair<uint64_t, int>> frees;
  struct TagInfo {
    int rid, drive, page_size, command_index;
    uint64_t va, length, slba;
    bool pinned, replay_pending, replay;
    int replays;
  };
  TagInfo tag_info[kTags] = {};
  std::deque<std::pair<int, int>> replay_queue;  // tag, rid
  double p_replay = 0, p_replay_fault = 0, p_replay_absent = 0, p_replay_absent_fail = 0;
  double p_replay_end_ready = 0.8;
  int replay_max = 2;
  bool replay_sizes = false, replay_any_time = false;
  uint64_t replays_during = 0;
  uint64_t replays_sent = 0, replays_issued = 0, replay_ends = 0, replays_shrunk = 0, replays_kept = 0;
  uint64_t contained_ends = 0, contain_cycle = 0;
  uint64_t reserve_offers[kDrives] = {};
  uint32_t contained = 0, contained_last = 0, phase = 0;
  std::deque<std::vector<uint64_t>> tag_write_fifo;  // tag, gen, drive, va, length
  int control_tags_used = 0;
  int outstanding_xlate = 0;

  // walker model
  struct Item {
    Desc d;
    uint64_t ready;
  };
  struct Slot {
    bool busy = false, finished = false, blocked = false, has_seg = false;
    int rid = -1, drive = 0;
    uint64_t free_at = 0;
    std::deque<Item> pending;
    Item seg;
  };
  static constexpr int kSlots = 32;
  static constexpr int kUnpinnedSlot = 2047;
  Slot slots[kSlots];
  uint32_t walk_free_mask = 0, walk_ready_mask = 0;
  int walk_count[kDrives] = {};
  bool elem_out = false;
  Desc elem_desc;
  int elem_slot = 0;
  // page requests are matched by request rather than in answer order once walks take part
  bool sgl_mode = false;
  int walk_delay_max = 6, walk_first_delay = 20, drain_max = 40;
  uint64_t slow_delay = 0;
  uint32_t slow_drives = 0xff;
  double p_sgl_data_fault = 0;
  uint64_t walks_started = 0, walks_finished = 0, elements_taken = 0, segment_pulses = 0, resumes = 0;
  uint64_t cap_cycles = 0, sgl_done = 0, bucket_ends = 0, error_ends = 0;
  int walks_max = 0;

  // recovery unit: the phase toggles in the cycle the contained bit rises and stays at the release
  void contain_drive(int d) {
    if (contained >> d & 1) return;
    contained |= 1u << d;
    phase ^= 1u << d;
    auto cancel = [&](Request& r) {
      if (r.drive != d || r.cancelled) return;
      r.cancelled = true;
      r.cancel_from = cycle;
    };
    for (auto& e : live) cancel(e.second);
    for (auto& r : pending_requests) cancel(r);
    if (request_busy) cancel(current);
  }
  void release_drive(int d) { contained &= ~(1u << d); }

  // let go of the answers and page responses held for a request
  void let_go(int serial) {
    for (auto& e : live) {
      if (e.second.serial != serial) continue;
      e.second.hold_lookup = -1;
      e.second.hold_pages = false;
      for (auto& a : answers)
        if (a.rid == e.first) a.held = false;
      for (auto& p : page_responses)
        if (p.rid == e.first) p.held = false;
    }
  }
  bool answer_held(int serial) {
    for (auto& e : live)
      if (e.second.serial == serial)
        for (auto& a : answers)
          if (a.rid == e.first && a.held) return true;
    return false;
  }
  bool page_response_held(int serial) {
    for (auto& e : live)
      if (e.second.serial == serial)
        for (auto& p : page_responses)
          if (p.rid == e.first && p.held) return true;
    return false;
  }
  Request* find_live(int serial) {
    for (auto& e : live)
      if (e.second.serial == serial) return &e.second;
    return nullptr;
  }

  bool fail(const std::string& why) {
    if (failure.empty()) failure = "cycle " + std::to_string(cycle) + ": " + why;
    return false;
  }
  int rnd(int n) { return int(rng_() % uint64_t(n)); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  // page size the translation agent reports for an address: 0 4 KiB, 1 64 KiB, 2 2 MiB
  int page_size_of(uint64_t va) const {
    if (small_pages) return 0;
    uint64_t h = mix((va >> 21) ^ uint64_t(page_salt));
    return int(h % 3);
  }
  static uint64_t page_bytes(int size) { return size == 0 ? 4096 : size == 1 ? 65536 : 2097152; }

  void configure() {
    for (int d = 0; d < kDrives; d++) {
      lba_shift[d] = 9 + rnd(4);
      mdts[d] = rnd(3) == 0 ? 1 + rnd(6) : 0;
    }
    // drawn apart from rng_, so the stimulus of each seed stays as it was before the setting existed
    drive_sgl = uint32_t(mix(seed_ ^ 0x5367u) & 0xff);
    apply_config();
  }
  void apply_config() {
    for (int d = 0; d < kDrives; d++) {
      top_->drive_lba_shift[d] = lba_shift[d];
      top_->drive_mdts[d] = mdts[d];
    }
    top_->drive_sgl = drive_sgl;
  }

  // independent cutting model
  void plan(Request& r) {
    uint64_t va = r.dst_va, end = r.dst_va + r.bytes, slba = r.slba;
    uint64_t limit = mdts[r.drive] == 0 ? kWindow : std::min<uint64_t>(kWindow, uint64_t(4096) << mdts[r.drive]);
    r.expect.clear();
    while (va < end) {
      if ((va >> 12) >= r.fault_vpn) {
        r.ends_in_fault = true;
        break;
      }
      int ps = page_size_of(va);
      uint64_t pb = page_bytes(ps);
      uint64_t n = end - va;
      n = std::min(n, pb - (va % pb));
      n = std::min(n, kWindow - (va % kWindow));
      n = std::min(n, limit);
      r.expect.push_back({va, n, slba, ps});
      slba += n >> lba_shift[r.drive];
      va += n;
    }
  }

  Request make_request(int drive, uint64_t bytes_hint, double p_fault, double p_cpl_fault, double p_absent = 0,
                       double p_cpl_absent = 0) {
    Request r{};
    r.serial = next_serial++;
    r.rid = free_rids.back();
    free_rids.pop_back();
    r.drive = drive;
    r.pasid = (r.rid | (rnd(1024) << 10)) & 0xfffff;
    r.nsid = 1 + rnd(4);
    r.slba = rng_() >> 20;
    int shift = lba_shift[drive];
    uint64_t blocks = std::max<uint64_t>(1, bytes_hint >> shift);
    if (blocks > 65536) blocks = 65536;
    r.nlb = int(blocks - 1);
    r.bytes = blocks << shift;
    r.dst_va = ((rng_() & 0x7fffffffull) << 20) + (uint64_t(rnd(1 << 20)) & ~((uint64_t(1) << shift) - 1));
    r.cpl_va = (rng_() & 0xffffffffffull) << 4;
    r.cpl_fault = chance(p_cpl_fault);
    if (chance(p_fault)) r.fault_vpn = (r.dst_va + (rng_() % r.bytes)) >> 12;
    if (chance(p_absent)) r.absent_vpn = (r.dst_va + (rng_() % r.bytes)) >> 12;
    r.cpl_absent = !r.cpl_fault && chance(p_cpl_absent);
    if (p_write > 0 && chance(p_write)) r.opcode = 1;
    r.contain_phase = int(phase >> drive & 1);
    plan(r);
    return r;
  }

  void put_request(const Request& r) {
    auto& w = top_->request_data;
    put_bits(w, 0, 64, r.cpl_va);
    put_bits(w, 64, 20, uint64_t(r.pasid));
    put_bits(w, 84, 64, r.dst_va);
    put_bits(w, 148, 16, uint64_t(r.nlb));
    put_bits(w, 164, 64, r.slba);
    put_bits(w, 228, 32, r.nsid);
    put_bits(w, 260, 3, uint64_t(r.drive));
    put_bits(w, 263, 8, uint64_t(r.opcode));
    put_bits(w, 271, 6, uint64_t(r.rid % 64));
    put_bits(w, 277, 10, uint64_t(r.rid));
    put_bits(w, 287, 13, r.sgl ? r.sgl_bytes : 0);
    put_bits(w, 300, 1, r.sgl ? 1 : 0);
    put_bits(w, 301, 1, uint64_t(r.contain_phase));
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    top_->request_valid = 0;
    top_->xlate_req_ready = 0;
    top_->xlate_rsp_valid = 0;
    top_->unpin_ready = 0;
    top_->reserve_ready = 0;
    top_->command_ready = 0;
    top_->cut_ready = 0;
    top_->tag_free_valid = 0;
    top_->page_req_ready = 0;
    top_->page_rsp_valid = 0;
    top_->replay_valid = 0;
    top_->replay_end_ready = 0;
    top_->contained = 0;
    top_->phase = 0;
    top_->walk_slot_free = 0xffffffffu;
    top_->walk_drive_full = 0;
    top_->walk_elem_ready = 0;
    top_->walk_elem_valid = 0;
    // the unit registers rst_n, so its reset ends two edges after rst_n rises
    for (int i = 0; i < cycles + 2; i++) {
      top_->rst_n = i >= cycles;
      top_->clk = 0;
      top_->eval();
      top_->clk = 1;
      top_->eval();
      cycle++;
    }
    live.clear();
    pasid_rid.clear();
    request_busy = false;
    answers.clear();
    pins.clear();
    frees.clear();
    tag_write_fifo.clear();
    outstanding_xlate = 0;
    page_responses.clear();
    page_order.clear();
    pages_outstanding = 0;
    replay_queue.clear();
    contained = 0;
    phase = 0;
    for (auto& sl : slots) sl = Slot{};
    elem_out = false;
    for (int t = 0; t < kTags; t++) {
      tag_used[t] = false;
      tag_gen[t] = 0;
      tag_info[t] = TagInfo{};
    }
    free_rids.clear();
    for (int i = kRids - 1; i >= 0; i--) free_rids.push_back(i);
    since_reset = 0;
  }

  bool cycle_once() {
    if (!failure.empty()) return false;
    since_reset++;

    // request source
    if (!request_busy && !pending_requests.empty() && !source_held) {
      current = pending_requests.front();
      pending_requests.pop_front();
      request_busy = true;
    }
    top_->request_valid = request_busy;
    if (request_busy) put_request(current);

    // translation agent and cache model
    top_->xlate_req_ready = chance(p_xlate_ready);
    top_->xlate_rsp_valid = 0;
    int answer_index = -1;
    for (size_t i = 0; i < answers.size(); i++) {
      if (answers[i].at <= cycle && !answers[i].held) {
        answer_index = int(i);
        break;
      }
    }
    if (answer_index >= 0) {
      const Answer& a = answers[answer_index];
      top_->xlate_rsp_valid = 1;
      auto& w = top_->xlate_rsp;
      put_bits(w, 0, 2, 0);
      put_bits(w, 2, 11, uint64_t(a.slot));
      put_bits(w, 13, 2, uint64_t(a.page_size));
      put_bits(w, 15, 52, 0x1234);
      put_bits(w, 67, 2, uint64_t(a.result));
      put_bits(w, 69, 5, uint64_t(a.id));
    }

    top_->unpin_ready = chance(p_unpin_ready);
    int reserve_drive = int(top_->reserve_drive);
    top_->command_ready = chance(p_command_ready);
    top_->cut_ready = chance(p_cut_ready);

    // completion engine returns tags after a delay, or replays a command
    while (!frees.empty() && frees.front().first <= cycle && (frees.front().second >> 16)) {
      int tag = frees.front().second & 0xffff;
      TagInfo& t = tag_info[tag];
      frees.pop_front();
      if (!live.count(t.rid) || (!live[t.rid].cut_done && !replay_any_time)) {
        // replays are sent once the request is cut, so every later lookup of it is a replay's
        frees.push_back({cycle + 100, tag | (1 << 16)});
        std::sort(frees.begin(), frees.end());
        break;
      }
      if (pins[tag_slot[tag]] <= 0) return fail("replayed command without a pin");
      pins[tag_slot[tag]]--;
      t.pinned = false;
      t.replay_pending = true;
      t.replays++;
      replay_queue.push_back({tag, t.rid});
      replays_sent++;
    }
    top_->tag_free_valid = 0;
    if (!frees.empty() && frees.front().first <= cycle && chance(p_free_ready)) {
      top_->tag_free_valid = 1;
      top_->tag_free_data = frees.front().second;
    }
    top_->replay_valid = !replay_queue.empty();
    if (!replay_queue.empty()) top_->replay_data = uint32_t(replay_queue.front().second) | (uint32_t(replay_queue.front().first) << 10);
    top_->replay_end_ready = chance(p_replay_end_ready);
    contained_last = uint32_t(top_->contained);
    top_->contained = contained;
    top_->phase = phase;

    // page requests: a credit limit as in the ATS engine, then a delayed response
    top_->page_req_ready = pages_outstanding < page_credits && chance(p_page_ready);
    top_->page_rsp_valid = 0;
    int page_index = -1;
    for (size_t i = 0; i < page_responses.size() && page_responses[i].at <= cycle; i++)
      if (!page_responses[i].held) {
        page_index = int(i);
        break;
      }
    if (page_index >= 0) {
      const PageResponse& p = page_responses[size_t(page_index)];
      top_->page_rsp_valid = 1;
      top_->page_rsp_data = uint32_t(p.success) | (uint32_t(p.waiter) << 1);
    }

    walker_inputs();

    top_->clk = 0;
    top_->eval();
    reserve_drive = int(top_->reserve_drive);
    top_->reserve_ready = top_->reserve_valid && reserve_drive != stalled_drive && chance(p_reserve);
    top_->eval();
    if (top_->reserve_valid) reserve_offers[reserve_drive & 7]++;

    bool request_fire = top_->request_valid && top_->request_ready;
    bool xlate_fire = top_->xlate_req_valid && top_->xlate_req_ready;
    bool unpin_fire = top_->unpin_valid && top_->unpin_ready;
    bool command_fire = top_->command_valid && top_->command_ready;
    bool cut_fire = top_->cut_valid && top_->cut_ready;
    bool free_fire = top_->tag_free_valid && top_->tag_free_ready;
    if (top_->tag_free_valid && !top_->tag_free_ready && since_reset > 1100) return fail("tag_free refused after init");
    if (!top_->page_rsp_ready && since_reset > 1) return fail("page_rsp not ready out of reset");
    bool page_req_fire = top_->page_req_valid && top_->page_req_ready;
    bool replay_fire = top_->replay_valid && top_->replay_ready;
    bool replay_end_fire = top_->replay_end_valid && top_->replay_end_ready;
    uint64_t replay_end_word = replay_end_fire ? uint64_t(top_->replay_end_data) : 0;
    bool page_rsp_fire = top_->page_rsp_valid && top_->page_rsp_ready;
    uint64_t preq_waiter = 0, preq_pasid = 0, preq_vpn = 0, preq_write = 0;
    if (page_req_fire) {
      auto& w = top_->page_req_data;
      preq_write = get_bits(w, 0, 1);
      preq_vpn = get_bits(w, 1, 52);
      preq_pasid = get_bits(w, 53, 20);
      preq_waiter = get_bits(w, 73, 11);
    }

    uint64_t xreq_vpn = 0;
    int xreq_id = 0, xreq_pasid = 0, xreq_pin = 0, xreq_write = 0, xreq_fresh = 0;
    if (xlate_fire) {
      xreq_fresh = int(get_bits(top_->xlate_req, 0, 1));
      xreq_pin = int(get_bits(top_->xlate_req, 1, 1));
      xreq_write = int(get_bits(top_->xlate_req, 2, 1));
      xreq_vpn = get_bits(top_->xlate_req, 3, 52);
      xreq_pasid = int(get_bits(top_->xlate_req, 55, 20));
      xreq_id = int(get_bits(top_->xlate_req, 75, 5));
    }
    int unpin_slot = unpin_fire ? int(top_->unpin_data) : 0;
    std::vector<uint64_t> tw;
    if (top_->tag_write_valid) {
      auto& w = top_->tag_write_data;
      tw = {get_bits(w, 144, 10), get_bits(w, 12, 6), get_bits(w, 130, 3), get_bits(w, 58, 64), get_bits(w, 40, 18),
            get_bits(w, 133, 10), get_bits(w, 122, 8), get_bits(w, 20, 20), get_bits(w, 18, 2), get_bits(w, 1, 11),
            get_bits(w, 0, 1), get_bits(w, 143, 1)};
    }
    std::vector<uint64_t> cm;
    if (command_fire) {
      auto& w = top_->command_data;
      cm = {get_bits(w, 164, 10), get_bits(w, 158, 6), get_bits(w, 155, 3), get_bits(w, 147, 8), get_bits(w, 115, 32),
            get_bits(w, 51, 64), get_bits(w, 35, 16), get_bits(w, 18, 17), get_bits(w, 0, 18), get_bits(w, 174, 1)};
    }
    uint64_t cut_word = cut_fire ? uint64_t(top_->cut_data) : 0;
    int free_tag = free_fire ? int(top_->tag_free_data) : 0;
    WalkPulses wp = walker_outputs();

    top_->clk = 1;
    top_->eval();
    cycle++;

    if (answer_index >= 0) {
      const Answer& a = answers[answer_index];
      if (a.result == 2) page_order.push_back({a.rid, a.vpn, a.page_success, a.write});
      answers.erase(answers.begin() + answer_index);
      outstanding_xlate--;
    }
    if (page_rsp_fire) {
      PageResponse p = page_responses[size_t(page_index)];
      page_responses.erase(page_responses.begin() + page_index);
      pages_outstanding--;
      int rid = p.waiter & 1023;
      if (!(p.waiter >> 10) && !live.count(rid)) return fail("page response for a request not live");
      if (p.waiter >> 10) rid = tag_info[p.waiter & 1023].rid;
      if (!live.count(rid)) return fail("page response for a replay not live");
      if (p.success && p.walker) live[rid].resume_owed = true;
      else if (p.success) live[rid].fresh_owed++;
    }
    if (replay_fire) replay_queue.pop_front();
    if (!on_walker(wp)) return false;
    if (replay_end_fire && !on_replay_end(replay_end_word)) return false;
    if (page_req_fire && !on_page_request(preq_waiter, preq_pasid, preq_vpn, preq_write)) return false;
    if (request_fire) {
      if (live.count(current.rid)) return fail("rid reused while live");
      live[current.rid] = current;
      pasid_rid[current.pasid] = current.rid;
      request_busy = false;
    }
    if (xlate_fire && !on_xlate(xreq_id, xreq_pasid, xreq_vpn, xreq_pin, xreq_write, xreq_fresh)) return false;
    if (unpin_fire) {
      if (pins[unpin_slot] <= 0) return fail("unpin of a slot with no pin");
      pins[unpin_slot]--;
    }
    if (!tw.empty() && !on_tag_write(tw)) return false;
    if (!cm.empty() && !on_command(cm)) return false;
    if (cut_fire && !on_cut(cut_word)) return false;
    if (free_fire) {
      frees.pop_front();
      tag_used[free_tag] = false;
      tag_gen[free_tag] = (tag_gen[free_tag] + 1) & 63;
      TagInfo& t = tag_info[free_tag];
      if (t.pinned) {
        if (pins[tag_slot[free_tag]] <= 0) return fail("completion unpin with no pin");
        pins[tag_slot[free_tag]]--;
      }
      t.pinned = false;
      if (!live.count(t.rid)) return fail("tag freed for a request not live");
      live[t.rid].outstanding--;
      retire(t.rid);
    }
    return true;
  }

  bool on_page_request(uint64_t waiter, uint64_t pasid, uint64_t vpn, uint64_t write) {
    int rid = int(waiter & 1023);
    if (waiter >> 10) {
      TagInfo& t = tag_info[waiter & 1023];
      if (!t.replay_pending) return fail("page request for a tag with no replay");
      if (vpn != (t.va >> 12)) return fail("page request of a replay not for its first page");
      rid = t.rid;
    }
    // entries of a contained drive leave the page list without a page request
    while (!page_order.empty() && (!live.count(page_order.front().rid) || live[page_order.front().rid].cancelled) &&
           page_order.front().rid != rid)
      page_order.pop_front();
    if (page_order.empty()) return fail("page request without a not-present answer");
    Absent want = page_order.front();
    if (sgl_mode) {
      // walker pages join the page list as their elements are handled, not in answer order
      auto it = std::find_if(page_order.begin(), page_order.end(), [&](const Absent& a) { return a.rid == rid; });
      if (it == page_order.end()) return fail("page request without a not-present answer or element");
      want = *it;
      page_order.erase(it);
    } else {
      page_order.pop_front();
    }
    if (want.rid != rid) return fail("page request out of order");
    if (!live.count(rid)) return fail("page request for a request not live");
    Request& r = live[rid];
    if (int(write) != want.write) return fail("page request write " + std::to_string(write) + " for opcode " +
                                              std::to_string(r.opcode));
    if (int(pasid) != r.pasid || vpn != want.vpn) return fail("page request fields");
    if (!write) read_only_page_requests++;
    page_requests++;
    r.page_requests++;
    if (++pages_outstanding > pages_max) pages_max = pages_outstanding;
    if (!want.success) page_failures++;
    if (!want.success && r.sgl && !(waiter >> 10)) {
      r.fault_given = true;
      if (!want.walker) r.prefix_end = true;
    }
    if (!want.success && (waiter >> 10)) r.replay_faults_given++;
    page_responses.push_back({cycle + 1 + uint64_t(rnd(page_delay_max)), int(waiter), want.success ? 1 : 0, want.walker,
                              rid, r.hold_pages});
    std::stable_sort(page_responses.begin(), page_responses.end(),
                     [](const PageResponse& a, const PageResponse& b) { return a.at < b.at; });
    return true;
  }

  // a not-present answer; the page request that follows succeeds only outside a fault
  void absent(Request&, Answer& a, uint64_t vpn, bool success) {
    a.result = 2;
    a.vpn = vpn;
    a.page_success = success;
  }

  int replay_size_of(uint64_t vpn) const {
    if (!replay_sizes) return page_size_of(vpn << 12);
    return int(mix(vpn ^ 0x5bd1e995ull) % 3);
  }

  // every lookup of a request that is fully cut belongs to a replay
  bool replay_lookup(Request& r, Answer& a, uint64_t vpn, int fresh) {
    bool found = false;
    for (int t = 0; t < kTags && !found; t++)
      found = tag_info[t].replay_pending && tag_info[t].rid == r.rid && (tag_info[t].va >> 12) == vpn;
    if (!found) return fail("lookup of a cut request for no replay");
    double x = std::uniform_real_distribution<double>(0, 1)(rng_);
    if (!fresh && x < p_replay_fault) {
      a.result = 3;
      r.replay_faults_given++;
    } else if (!fresh && x < p_replay_fault + p_replay_absent) {
      absent(r, a, vpn, true);
    } else if (!fresh && x < p_replay_fault + p_replay_absent + p_replay_absent_fail) {
      absent(r, a, vpn, false);
    } else if (chance(p_nopin)) {
      a.result = 1;
    } else {
      a.result = 0;
      a.page_size = replay_size_of(vpn);
      a.slot = next_slot;
      next_slot = (next_slot + 1) % 2000;
      pins[a.slot]++;
    }
    answers.push_back(a);
    return true;
  }

  bool on_xlate(int id, int pasid, uint64_t vpn, int pin, int need_write, int fresh) {
    if (++outstanding_xlate > 32) return fail("more than 32 translations outstanding");
    for (auto& a : answers)
      if (a.id == id) return fail("translation id reused while outstanding");
    auto it = pasid_rid.find(pasid);
    if (it == pasid_rid.end() || !live.count(it->second)) return fail("translation for unknown pasid");
    Request& r = live[it->second];
    if (fresh && r.fresh_owed == 0) return fail("fresh lookup without a page response");
    if (!fresh && r.fresh_owed && !r.cut_done) return fail("lookup after a page response not fresh");
    if (fresh) {
      fresh_lookups++;
      r.fresh_owed--;
    }
    Answer a{cycle + 1 + uint64_t(rnd(atc_latency_max)), id, 0, 0, 0, r.rid, 0, false};
    a.held = r.hold_lookup >= 0 && r.lookups >= r.hold_lookup;
    r.lookups++;
    if (r.sgl && !r.cut_done && (pin || !need_write)) return sgl_xlate(r, a, vpn, pin, need_write, fresh);
    // only the completion-address check, the one unpinned lookup, needs write permission for a WRITE
    a.write = pin && r.opcode == 1 && top_->write_path ? 0 : 1;
    if (need_write != a.write) return fail("need_write " + std::to_string(need_write) + " for opcode " +
                                           std::to_string(r.opcode) + (pin ? ", pinned" : ", unpinned"));
    if (!need_write) read_only_lookups++;
    if (r.cut_done) {
      if (!pin) return fail("unpinned lookup of a replay");
      return replay_lookup(r, a, vpn, fresh);
    }
    if (!pin) {
      if (vpn != (r.cpl_va >> 12)) return fail("unpinned lookup not of cpl_va");
      if (r.cpl_fault) {
        if (rnd(2)) absent(r, a, vpn, false);
        else a.result = 3;
      } else if (r.cpl_absent && !fresh) {
        absent(r, a, vpn, !r.absent_fail);
      } else {
        a.result = chance(0.2) ? 1 : 0;
      }
    } else {
      uint64_t va = vpn << 12;
      if (va < (r.dst_va & ~0xfffull) || va >= r.dst_va + r.bytes) return fail("pinned lookup outside the request");
      if (vpn >= r.fault_vpn) {
        if (rnd(2)) absent(r, a, vpn, false);
        else a.result = 3;
      } else if (vpn >= r.absent_vpn && !fresh) {
        absent(r, a, vpn, !r.absent_fail);
        r.absent_vpn = ~0ull;
      } else if (chance(p_nopin)) a.result = 1;
      else {
        a.result = 0;
        a.page_size = page_size_of(va);
        a.slot = next_slot;
        next_slot = (next_slot + 1) % 2000;
        pins[a.slot]++;
      }
    }
    answers.push_back(a);
    return true;
  }

  bool on_replay_write(const std::vector<uint64_t>& tw) {
    int tag = int(tw[0]);
    TagInfo& t = tag_info[tag];
    if (!t.replay_pending) return fail("tag " + std::to_string(tag) + " given twice");
    tag_gen[tag] = (tag_gen[tag] + 1) & 63;
    if (int(tw[1]) != tag_gen[tag]) return fail("replay generation");
    if (contained_last >> t.drive & 1) return fail("replay committed on a contained drive");
    if (live.count(t.rid) && live[t.rid].cancelled && live[t.rid].cancel_from + 2 <= cycle)
      return fail("replay of rid " + std::to_string(t.rid) + " committed after its drive was contained");
    if (int(tw[5]) != t.rid || tw[3] != t.va || tw[4] != t.length || int(tw[2]) != t.drive ||
        int(tw[6]) != live[t.rid].opcode)
      return fail("replay tag entry range");
    Request& r = live[t.rid];
    if (int(tw[7]) != r.pasid || tw[10] != 1 || tw[11] != (drive_sgl >> t.drive & 1)) return fail("replay tag entry fields");
    int size = replay_size_of(t.va >> 12);
    uint64_t pb = page_bytes(size);
    int expect = (t.va % pb) + t.length > pb ? 0 : size;
    if (int(tw[8]) != expect) return fail("replay page size");
    if (expect != size) replays_shrunk++;
    else replays_kept++;
    if (pins[int(tw[9])] <= 0) return fail("replay tag entry slot not pinned");
    t.replay_pending = false;
    t.replay = true;
    t.pinned = true;
    t.page_size = expect;
    tag_slot[tag] = int(tw[9]);
    replays_issued++;
    if (!r.cut_done) replays_during++;
    tag_write_fifo.push_back({tw[0], tw[1], tw[2], tw[3], tw[4], tw[5], t.slba, r.nsid, uint64_t(lba_shift[r.drive]),
                              uint64_t(t.command_index), 1});
    return true;
  }

  bool on_replay_end(uint64_t word) {
    int status = int(word & 0xff), rid = int((word >> 8) & 1023), tag = int((word >> 18) & 1023);
    TagInfo& t = tag_info[tag];
    if (!t.replay_pending || t.rid != rid) return fail("replay_end for no pending replay");
    if (!live.count(rid)) return fail("replay_end for a request not live");
    Request& r = live[rid];
    if (status == 5) {
      if (!r.cancelled) return fail("replay_end contained for a request whose drive was not contained");
      contained_ends++;
    } else if (status == 3) {
      if (++r.replay_faults_seen > r.replay_faults_given) return fail("replay_end fault without a fault");
    } else {
      return fail("replay_end status");
    }
    t.replay_pending = false;
    replay_ends++;
    // the completion engine frees the tag
    frees.push_back({cycle + 10, tag});
    std::sort(frees.begin(), frees.end());
    return true;
  }

  // WRITE requests went through, and read-only lookups and page requests were seen exactly in the read-write build
  bool write_exercised() const {
    printf("  info: %llu WRITE commands, %llu read-only lookups, %llu read-only page requests\n",
           (unsigned long long)write_commands, (unsigned long long)read_only_lookups,
           (unsigned long long)read_only_page_requests);
    if (write_commands == 0) return false;
    if (top_->write_path) return read_only_lookups > 0 && read_only_page_requests > 0;
    return read_only_lookups == 0 && read_only_page_requests == 0;
  }
  std::string write_shortfall() const {
    if (write_commands == 0) return "no WRITE command was issued";
    return top_->write_path ? "no read-only lookup or page request" : "read-only lookup in the read-only build";
  }

  void retire(int rid) {
    Request& r = live[rid];
    if (!r.cut_done || r.outstanding) return;
    if (r.started && !r.walk_finished) return;
    if (r.sgl) sgl_done++;
    if (r.fresh_owed && !r.cancelled) fail("page response success without a fresh lookup");
    if (r.replay_faults_seen != r.replay_faults_given && !r.cancelled) fail("replay fault without replay_end");
    done_by_drive[r.drive]++;
    requests_done++;
    if (keep_finished) finished[r.serial] = r;
    pasid_rid.erase(r.pasid);
    free_rids.push_back(rid);
    live.erase(rid);
  }

  bool on_tag_write(const std::vector<uint64_t>& tw) {
    int tag = int(tw[0]);
    if (tag_used[tag]) return on_replay_write(tw);
    if (contained_last >> tw[2] & 1) return fail("command committed on a contained drive");
    tag_used[tag] = true;
    if (int(tw[1]) != tag_gen[tag]) return fail("tag generation");
    int rid = int(tw[5]);
    if (!live.count(rid)) return fail("tag_write for a request not live");
    Request& r = live[rid];
    if (r.cancelled && r.cancel_from + 2 <= cycle)
      return fail("command committed for rid " + std::to_string(rid) + " after its drive was contained");
    size_t k = r.tag_writes++;
    if (k >= r.expect.size()) return fail("more commands than the cutting model");
    const Cmd& c = r.expect[k];
    if (tw[3] != c.va || tw[4] != c.length) {
      char m[200];
      snprintf(m, sizeof m, "cut %zu of rid %d: va %llx len %llu, model va %llx len %llu", k, rid, (unsigned long long)tw[3],
               (unsigned long long)tw[4], (unsigned long long)c.va, (unsigned long long)c.length);
      return fail(m);
    }
    if (int(tw[2]) != r.drive || int(tw[6]) != r.opcode || int(tw[7]) != r.pasid || int(tw[8]) != c.page_size || tw[10] != 1 ||
        tw[11] != (drive_sgl >> r.drive & 1))
      return fail("tag entry fields");
    if (pins[int(tw[9])] <= 0) return fail("tag entry slot not pinned");
    if (r.sgl && !in_one_block(r, c.va, c.length)) return fail("command outside one Data Block");
    if (tag >= 1016) {
      control_tags_used++;
      if ((c.va % kWindow) + c.length > kWindow / 2) return fail("control tag given a command in the upper half");
    }
    tag_slot[tag] = int(tw[9]);
    tag_info[tag] = TagInfo{rid, r.drive, c.page_size, int(k), c.va, c.length, c.slba, true, false, false, 0};
    r.outstanding++;
    tag_write_fifo.push_back({tw[0], tw[1], tw[2], tw[3], tw[4], tw[5], c.slba, r.nsid, uint64_t(lba_shift[r.drive]),
                              uint64_t(k), 0});
    return true;
  }

  bool on_command(const std::vector<uint64_t>& cm) {
    if (tag_write_fifo.empty()) return fail("command without tag_write");
    auto w = tag_write_fifo.front();
    tag_write_fifo.pop_front();
    if (cm[0] != w[0] || cm[1] != w[1] || cm[2] != w[2]) return fail("command tag, generation or drive");
    int shift = int(w[8]);
    if (!live.count(int(w[5]))) return fail("command for a request not live");
    if (int(cm[3]) != live[int(w[5])].opcode || cm[4] != w[7]) return fail("command opcode or nsid");
    if (cm[3] == 1) write_commands++;
    if (cm[9] != (drive_sgl >> cm[2] & 1)) return fail("command sgl bit");
    if (cm[5] != w[6]) return fail("command slba");
    if (cm[6] != (w[4] >> shift) - 1) return fail("command nlb");
    if (cm[7] != (w[3] % kWindow) || cm[8] != w[4]) return fail("command offset or length");
    if (!w[10] && live[int(w[5])].cut_commands <= w[9]) return fail("command offered before its cut was taken");
    // the drive sees the command only now, so its tag comes back after this
    int tag = int(cm[0]);
    bool again = p_replay > 0 && tag_info[tag].replays < replay_max && chance(p_replay);
    frees.push_back({cycle + 10 + uint64_t(rnd(free_delay_max)), tag | (again ? 1 << 16 : 0)});
    std::sort(frees.begin(), frees.end());
    commands_done++;
    return true;
  }

  bool on_cut(uint64_t word) {
    int status = int(word & 0xff), halt = int((word >> 8) & 1), last = int((word >> 9) & 1), command = int((word >> 10) & 1);
    int rid = int((word >> 11) & 1023), detail = int((word >> 21) & 0xff);
    if (!live.count(rid)) return fail("cut for a request not live");
    Request& r = live[rid];
    if (r.cut_done) return fail("cut after the last cut");
    if (strict_cancel && r.cancelled && last && status != 5)
      return fail("rid " + std::to_string(rid) + " ended with status " + std::to_string(status) +
                  " after its drive was contained, not DRIVE_CONTAINED");
    if (detail != 0 && !(r.sgl && !command && r.end == END_ERROR && status == 1))
      return fail("cut detail " + std::to_string(detail) + " without a list error");
    if (r.sgl && status != 5 && !r.cpl_fault && !halt) {
      if (!on_sgl_cut(r, status, detail, last, command)) return false;
    } else if (status == 5) {
      if (!r.cancelled || command || !last || halt) return fail("contained cut");
      contained_ends++;
    } else if (r.cpl_fault) {
      if (!halt || command || !last || r.tag_writes) return fail("cpl fault cut");
    } else if (halt) {
      return fail("halt cut for a good cpl_va");
    } else if (command) {
      r.cut_commands++;
      if (r.cut_commands > r.tag_writes) return fail("cut before its tag_write");
      bool final_one = !r.ends_in_fault && r.cut_commands == r.expect.size();
      if (last != final_one || status != 0) return fail("command cut last or status");
    } else {
      if (!r.ends_in_fault || !last || status != 3 || r.cut_commands != r.expect.size()) return fail("fault cut");
    }
    if (last) {
      r.end_status = status;
      r.done = true;
      r.cut_done = true;
      retire(rid);
    }
    return true;
  }

  // walker model
  struct WalkPulses {
    bool start = false, segment = false, take = false, resume = false, finish = false;
    uint64_t start_word = 0;
    int segment_slot = 0, take_slot = 0, resume_slot = 0, finish_slot = 0;
    uint64_t segment_va = 0, segment_bytes = 0;
    bool segment_last = false;
  };

  // a Segment element goes ahead of the elements before it once decoded, but never past a
  // page that is not present, which holds back the beats after it
  bool seg_presentable(const Slot& sl) const {
    if (!sl.has_seg || sl.blocked || sl.seg.ready > cycle) return false;
    for (auto& it : sl.pending)
      if (it.d.kind == ELEM_NOT_PRESENT || it.d.kind == ELEM_ERROR) return false;
    return true;
  }
  bool front_presentable(const Slot& sl) const {
    return !sl.blocked && !sl.pending.empty() && sl.pending.front().ready <= cycle;
  }

  // slot_free, drive_full and elem_ready from the state after the pulses of the cycle before
  void walker_inputs() {
    walk_free_mask = 0;
    walk_ready_mask = 0;
    for (int d = 0; d < kDrives; d++) walk_count[d] = 0;
    int busy = 0;
    for (int s = 0; s < kSlots; s++) {
      Slot& sl = slots[s];
      if (sl.busy && sl.finished && cycle >= sl.free_at) sl.busy = false;
      if (!sl.busy) {
        walk_free_mask |= 1u << s;
        continue;
      }
      busy++;
      walk_count[sl.drive]++;
      if (!sl.finished && (seg_presentable(sl) || front_presentable(sl))) walk_ready_mask |= 1u << s;
    }
    walks_max = std::max(walks_max, busy);
    uint32_t full = 0;
    for (int d = 0; d < kDrives; d++)
      if (walk_count[d] >= 4) full |= 1u << d;
    if (full) cap_cycles++;
    top_->walk_slot_free = walk_free_mask;
    top_->walk_drive_full = full;
    top_->walk_elem_ready = walk_ready_mask;
    top_->walk_elem_valid = elem_out;
    if (elem_out) {
      auto& w = top_->walk_elem;
      put_bits(w, 0, 8, uint64_t(elem_desc.detail));
      put_bits(w, 8, 8, uint64_t(elem_desc.status));
      put_bits(w, 16, 1, elem_desc.last ? 1 : 0);
      put_bits(w, 17, 32, elem_desc.length);
      put_bits(w, 49, 64, elem_desc.addr);
      put_bits(w, 113, 3, uint64_t(elem_desc.kind));
      put_bits(w, 116, 5, uint64_t(elem_slot));
    }
  }

  WalkPulses walker_outputs() {
    WalkPulses p;
    p.start = top_->walk_start_valid;
    p.start_word = uint64_t(top_->walk_start);
    p.segment = top_->walk_segment_valid;
    if (p.segment) {
      auto& w = top_->walk_segment;
      p.segment_last = get_bits(w, 0, 1);
      p.segment_bytes = get_bits(w, 1, 13);
      p.segment_va = get_bits(w, 14, 64);
      p.segment_slot = int(get_bits(w, 78, 5));
    }
    p.take = top_->walk_take_valid;
    p.take_slot = int(top_->walk_take_slot);
    p.resume = top_->walk_resume_valid;
    p.resume_slot = int(top_->walk_resume_slot);
    p.finish = top_->walk_finish_valid;
    p.finish_slot = int(top_->walk_finish_slot);
    return p;
  }

  uint64_t element_delay() { return 1 + uint64_t(rnd(walk_delay_max)); }

  bool on_walker(const WalkPulses& p) {
    elem_out = false;
    if (int(p.start) + int(p.segment) + int(p.take) + int(p.resume) + int(p.finish) > 1)
      return fail("two walker pulses in one cycle");
    if (p.start) {
      int slot = int(p.start_word >> 57 & 31), drive = int(p.start_word >> 54 & 7);
      int pasid = int(p.start_word >> 34 & 0xfffff), shift = int(p.start_word >> 1 & 15), write = int(p.start_word & 1);
      uint64_t length = p.start_word >> 5 & ((1ull << 29) - 1);
      if (!(walk_free_mask >> slot & 1)) return fail("walk started on a busy slot");
      if (walk_count[drive] >= 4) return fail("walk started on a drive at its cap");
      auto it = pasid_rid.find(pasid);
      if (it == pasid_rid.end() || !live.count(it->second)) return fail("walk for an unknown request");
      Request& r = live[it->second];
      if (!r.sgl || r.started || r.cpl_fault) return fail("walk started for a request without a list or twice");
      if (drive != r.drive || length != r.bytes || shift != lba_shift[r.drive] || write != (r.opcode == 1 ? 1 : 0))
        return fail("walk start fields");
      Slot& sl = slots[slot];
      sl = Slot{};
      sl.busy = true;
      sl.rid = r.rid;
      sl.drive = drive;
      r.started = true;
      r.slot = slot;
      r.seg_wait = 0;
      walks_started++;
    }
    if (p.segment) {
      Slot& sl = slots[p.segment_slot];
      if (!sl.busy || sl.finished) return fail("segment for a slot not walking");
      Request& r = live[sl.rid];
      if (r.seg_wait < 0 || r.seg_wait >= int(r.segs.size())) return fail("segment pulse with no segment due");
      const Seg& g = r.segs[size_t(r.seg_wait)];
      if (p.segment_va != g.va || p.segment_bytes != g.bytes || p.segment_last != (r.seg_wait > 0 && g.last))
        return fail("segment pulse fields");
      if (!r.seg_hit || g.outcome >= 2) return fail("segment pulse without a hit of its page");
      r.seg_hit = false;
      uint64_t at = cycle + uint64_t(walk_first_delay) + ((slow_drives >> sl.drive & 1) ? slow_delay : 0) +
          uint64_t(rnd(walk_first_delay + 1));
      for (auto& d : r.stream) {
        if (d.seg != r.seg_wait) continue;
        at += element_delay();
        if (d.kind == ELEM_SEGMENT) {
          sl.has_seg = true;
          sl.seg = Item{d, at};
        } else {
          sl.pending.push_back(Item{d, at});
        }
      }
      r.seg_wait = -1;
      segment_pulses++;
    }
    if (p.take) {
      Slot& sl = slots[p.take_slot];
      if (!sl.busy || sl.finished) return fail("take on a slot not walking");
      if (!(walk_ready_mask >> p.take_slot & 1)) return fail("take without elem_ready");
      Item it;
      if (seg_presentable(sl)) {
        it = sl.seg;
        sl.has_seg = false;
      } else {
        it = sl.pending.front();
        sl.pending.pop_front();
      }
      Request& r = live[sl.rid];
      switch (it.d.kind) {
        case ELEM_SEGMENT:
          r.seg_wait = it.d.target;
          break;
        case ELEM_NOT_PRESENT:
          sl.blocked = true;
          page_order.push_back({r.rid, it.d.addr >> 12, it.d.success, 0, true});
          break;
        case ELEM_ERROR:
          r.exhausted = true;
          break;
        default:
          if (it.d.last) r.exhausted = true;
      }
      elem_out = true;
      elem_desc = it.d;
      elem_slot = p.take_slot;
      elements_taken++;
    }
    if (p.resume) {
      Slot& sl = slots[p.resume_slot];
      if (!sl.busy || sl.finished || !sl.blocked) return fail("resume of a walk not waiting for a page");
      Request& r = live[sl.rid];
      if (!r.resume_owed) return fail("resume without a successful page response");
      r.resume_owed = false;
      sl.blocked = false;
      uint64_t at = cycle + uint64_t(walk_first_delay);
      for (auto& it : sl.pending) it.ready = std::max(it.ready, at += element_delay());
      if (sl.has_seg) sl.seg.ready = std::max(sl.seg.ready, at + element_delay());
      resumes++;
    }
    if (p.finish) {
      Slot& sl = slots[p.finish_slot];
      if (!sl.busy || sl.finished) return fail("finish of a slot not walking");
      Request& r = live[sl.rid];
      if (!r.exhausted && !r.fault_given && !r.cancelled) return fail("walk finished before its end");
      sl.finished = true;
      sl.free_at = cycle + 1 + uint64_t(rnd(drain_max));
      r.walk_finished = true;
      walks_finished++;
      retire(r.rid);
    }
    return true;
  }

  bool in_one_block(const Request& r, uint64_t va, uint64_t length) const {
    for (auto& d : r.stream)
      if (d.kind == ELEM_DATA && va >= d.addr && va + length <= d.addr + d.length) return true;
    return false;
  }

  // lookups of a request with a list before it is fully cut: segment pages and data pages
  bool sgl_xlate(Request& r, Answer& a, uint64_t vpn, int pin, int need_write, int fresh) {
    if (!pin) {
      // a segment page is looked up for reading, unpinned
      if (need_write) return fail("segment lookup asks for write permission");
      if (r.seg_wait < 0 || r.seg_wait >= int(r.segs.size())) return fail("segment lookup with no segment due");
      const Seg& g = r.segs[size_t(r.seg_wait)];
      if (vpn != (g.va >> 12)) return fail("segment lookup of another page");
      a.write = 0;
      if (g.outcome == 3) {
        a.result = 3;
        r.fault_given = true;
        r.prefix_end = true;
      } else if (g.outcome == 2) {
        absent(r, a, vpn, false);
      } else if (g.outcome == 1 && !fresh) {
        absent(r, a, vpn, true);
      } else {
        a.result = 0;
        a.slot = kUnpinnedSlot;
        r.seg_hit = true;
      }
      answers.push_back(a);
      return true;
    }
    a.write = r.opcode == 1 && top_->write_path ? 0 : 1;
    if (need_write != a.write) return fail("need_write of a data page of a list");
    if (!need_write) read_only_lookups++;
    bool found = false;
    for (auto& d : r.stream)
      found = found || (d.kind == ELEM_DATA && vpn >= (d.addr >> 12) && vpn <= ((d.addr + d.length - 1) >> 12));
    if (!found) return fail("pinned lookup outside every Data Block");
    if (!fresh && chance(p_sgl_data_fault)) {
      a.result = 3;
      r.fault_given = true;
      r.prefix_end = true;
    } else if (chance(p_nopin)) {
      a.result = 1;
    } else {
      a.result = 0;
      a.page_size = page_size_of(vpn << 12);
      a.slot = next_slot;
      next_slot = (next_slot + 1) % 2000;
      pins[a.slot]++;
    }
    answers.push_back(a);
    return true;
  }

  bool on_sgl_cut(Request& r, int status, int detail, int last, int command) {
    if (command) {
      r.cut_commands++;
      if (r.cut_commands > r.tag_writes) return fail("cut before its tag_write");
      bool final_one = r.end == END_DATA && r.cut_commands == r.expect.size();
      if (last != final_one || status != 0) return fail("command cut of a list, last or status");
      return true;
    }
    if (!last) return fail("cut without command not last");
    bool all = r.cut_commands == r.expect.size();
    if (status == 3 && r.prefix_end && r.cut_commands <= r.expect.size()) return true;
    if (r.end == END_BUCKET && status == 0 && detail == 0 && all) {
      bucket_ends++;
      return true;
    }
    if (r.end == END_ERROR && status == r.err_status && detail == r.err_detail && all) {
      error_ends++;
      return true;
    }
    if (r.end == END_PAGE_FAIL && status == 3 && all) return true;
    char m[160];
    snprintf(m, sizeof m, "list end cut status %d detail %d after %zu of %zu commands, expected end %d", status, detail,
             r.cut_commands, r.expect.size(), r.end);
    return fail(m);
  }

  // list shapes
  struct Shape {
    double p_bucket = 0.15, p_all_bucket = 0, p_error = 0, p_absent = 0, p_absent_fail = 0;
    double p_seg_absent = 0, p_seg_fail = 0, p_seg_fault = 0;
    int seg_max = 8, seg_fixed = 0;
    bool page_blocks = false;
  };

  Seg new_seg(int descriptors, const Shape& sh) {
    uint64_t bytes = 16ull * uint64_t(descriptors);
    uint64_t offset = 16ull * uint64_t(rnd(int((4096 - bytes) / 16) + 1));
    double x = std::uniform_real_distribution<double>(0, 1)(rng_);
    int outcome = x < sh.p_seg_fault ? 3 : x < sh.p_seg_fault + sh.p_seg_fail ? 2
        : x < sh.p_seg_fault + sh.p_seg_fail + sh.p_seg_absent ? 1 : 0;
    return Seg{((rng_() & 0x7fffffffull) << 12) | offset, bytes, false, outcome};
  }

  Request make_sgl_request(int drive, uint64_t bytes_hint, const Shape& sh, double p_cpl_fault = 0) {
    Request r = make_request(drive, bytes_hint, 0, p_cpl_fault);
    r.sgl = true;
    uint64_t lba = 1ull << lba_shift[drive];
    bool all_bucket = r.opcode != 1 && chance(sh.p_all_bucket);
    auto pick_n = [&] { return sh.seg_fixed ? sh.seg_fixed : 1 + rnd(sh.seg_max); };
    int n = pick_n();
    r.segs.push_back(new_seg(n + 1, sh));
    uint64_t total = 0;
    for (int k = 0;; k++) {
      bool done = false;
      for (int i = 0; i < n && !done; i++) {
        Desc d;
        d.seg = k;
        d.kind = r.opcode != 1 && (all_bucket || chance(sh.p_bucket)) ? ELEM_BUCKET : ELEM_DATA;
        uint64_t len;
        int c = rnd(3);
        if (sh.page_blocks) len = 4096;
        else if (c == 0) len = lba * uint64_t(1 + rnd(16));
        else if (c == 1) len = 4096ull * uint64_t(1 + rnd(4));
        else len = 4096ull * uint64_t(1 + rnd(64));
        len = std::max(lba, len / lba * lba);
        if (d.kind == ELEM_DATA)
          d.addr = sh.page_blocks ? (rng_() & 0x3ffffffull) << 12 : (rng_() & 0x7fffffffffull) & ~(lba - 1);
        d.length = len;
        if (total + len >= r.bytes) {
          d.length = r.bytes - total;
          d.last = true;
          done = true;
        }
        total += d.length;
        r.stream.push_back(d);
      }
      if (done) break;
      int next = pick_n();
      Seg g = new_seg(next + 1, sh);
      Desc sd;
      sd.kind = ELEM_SEGMENT;
      sd.addr = g.va;
      sd.length = g.bytes;
      sd.seg = k;
      sd.target = k + 1;
      r.stream.push_back(sd);
      r.segs.push_back(g);
      n = next;
    }
    // the last Segment descriptor of the walk is a Last Segment one
    for (size_t i = r.stream.size(); i-- > 0;)
      if (r.stream[i].kind == ELEM_SEGMENT) {
        r.stream[i].last = true;
        r.segs[size_t(r.stream[i].target)].last = true;
        break;
      }
    r.dst_va = r.segs[0].va;
    r.sgl_bytes = r.segs[0].bytes;
    r.end = r.stream.back().kind == ELEM_DATA ? END_DATA : END_BUCKET;
    // a segment whose page fails ends the walk before its own elements
    for (size_t k = 0; k < r.segs.size(); k++)
      if (r.segs[k].outcome >= 2) {
        size_t i = 0;
        while (i < r.stream.size() && r.stream[i].seg < int(k)) i++;
        r.stream.resize(i);
        r.end = END_FAULT;
        break;
      }
    if (!r.stream.empty() && chance(sh.p_error)) {
      size_t i = size_t(rnd(int(r.stream.size())));
      Desc e;
      e.kind = ELEM_ERROR;
      e.seg = r.stream[i].seg;
      static const int kErrors[4][2] = {{1, 9}, {1, 10}, {7, 0}, {3, 0}};
      int pick = rnd(4);
      e.status = kErrors[pick][0];
      e.detail = kErrors[pick][1];
      r.stream.resize(i);
      r.stream.push_back(e);
      r.end = END_ERROR;
      r.err_status = e.status;
      r.err_detail = e.detail;
    } else if (!r.stream.empty() && chance(sh.p_absent)) {
      size_t i = size_t(rnd(int(r.stream.size())));
      Desc e;
      e.kind = ELEM_NOT_PRESENT;
      e.seg = r.stream[i].seg;
      e.addr = r.segs[size_t(e.seg)].va + 128;
      e.success = !chance(sh.p_absent_fail);
      r.stream.insert(r.stream.begin() + long(i), e);
      if (!e.success) {
        r.stream.resize(i + 1);
        r.end = END_PAGE_FAIL;
      }
    }
    plan_sgl(r);
    return r;
  }

  // independent cutting model of a list: every Data Block cut at page, window and MDTS limits,
  // Bit Buckets skipping their blocks
  void plan_sgl(Request& r) {
    uint64_t slba = r.slba;
    uint64_t limit = mdts[r.drive] == 0 ? kWindow : std::min<uint64_t>(kWindow, uint64_t(4096) << mdts[r.drive]);
    r.expect.clear();
    for (auto& d : r.stream) {
      if (d.kind == ELEM_BUCKET) slba += d.length >> lba_shift[r.drive];
      if (d.kind != ELEM_DATA) continue;
      uint64_t va = d.addr, end = d.addr + d.length;
      while (va < end) {
        int ps = page_size_of(va);
        uint64_t pb = page_bytes(ps);
        uint64_t n = end - va;
        n = std::min(n, pb - (va % pb));
        n = std::min(n, kWindow - (va % kWindow));
        n = std::min(n, limit);
        r.expect.push_back({va, n, slba, ps});
        slba += n >> lba_shift[r.drive];
        va += n;
      }
    }
  }

  bool run_until(std::function<bool()> done, uint64_t limit) {
    for (uint64_t i = 0; i < limit; i++) {
      if (!cycle_once()) return false;
      if (done()) return true;
    }
    return fail("watchdog: not finished after " + std::to_string(limit) + " cycles (live " + std::to_string(live.size()) + ")");
  }

  bool quiet() const {
    for (auto& sl : slots)
      if (sl.busy) return false;
    return live.empty() && pending_requests.empty() && !request_busy && frees.empty() && page_responses.empty() &&
           tag_write_fifo.empty() && replay_queue.empty();
  }

  bool final_checks() {
    for (int i = 0; i < 64; i++)
      if (!cycle_once()) return false;
    for (auto& p : pins)
      if (p.second != 0) return fail("pin left on slot " + std::to_string(p.first));
    if (!answers.empty()) return fail("translations still outstanding");
    return true;
  }
};

struct Result {
  bool pass;
  std::string why;
};

Result verdict(Bench& b, bool ok, const std::string& extra = "") {
  if (ok && b.failure.empty() && extra.empty()) return {true, ""};
  return {false, !b.failure.empty() ? b.failure : extra.empty() ? "failed" : extra};
}

uint64_t random_size(Bench& b) {
  int k = b.rnd(4);
  if (k == 0) return 512 * (1 + b.rnd(16));
  if (k == 1) return 4096 * (1 + b.rnd(8));
  if (k == 2) return 4096 * (1 + b.rnd(100));
  return 65536 * (1 + b.rnd(16));
}

Result test_random(uint32_t seed, double backpressure, int count) {
  Bench b(seed);
  b.configure();
  b.p_command_ready = b.p_cut_ready = b.p_xlate_ready = b.p_unpin_ready = backpressure;
  b.reset(4);
  bool ok = true;
  for (int i = 0; i < count && ok; i++) {
    while (b.free_rids.size() < 2 && ok) ok = b.cycle_once();
    b.pending_requests.push_back(b.make_request(b.rnd(kDrives), random_size(b), 0.08, 0.04));
    for (int k = 0; k < 20 && ok; k++) ok = b.cycle_once();
  }
  ok = ok && b.run_until([&] { return b.quiet(); }, 2000000) && b.final_checks();
  if (ok && b.control_tags_used == 0) return {false, "control tags never used"};
  return verdict(b, ok);
}

Result test_large(uint32_t seed) {
  Bench b(seed);
  b.configure();
  for (int d = 0; d < kDrives; d++) b.mdts[d] = 0;
  b.lba_shift[3] = 12;
  b.small_pages = true;
  b.apply_config();
  b.reset(4);
  b.atc_latency_max = 8;
  b.free_delay_max = 100;
  Request r = b.make_request(3, 1500ull * 4096, 0, 0);
  size_t n = r.expect.size();
  b.pending_requests.push_back(r);
  bool ok = b.run_until([&] { return b.quiet(); }, 3000000) && b.final_checks();
  if (ok && n <= 1024) return {false, "request had only " + std::to_string(n) + " commands"};
  return verdict(b, ok);
}

Result test_concurrent(uint32_t seed) {
  Bench b(seed);
  b.configure();
  b.reset(4);
  b.p_nopin = 0.02;
  b.atc_latency_max = 40;
  b.free_delay_max = 2000;
  for (int i = 0; i < 32; i++) b.pending_requests.push_back(b.make_request(i % kDrives, 4096ull * (300 + b.rnd(200)), 0, 0));
  uint64_t start = b.cycle;
  bool ok = b.run_until([&] { return b.quiet(); }, 5000000) && b.final_checks();
  if (ok) printf("  info: %llu commands in %llu cycles\n", (unsigned long long)b.commands_done, (unsigned long long)(b.cycle - start));
  return verdict(b, ok);
}

Result test_stalled_drive(uint32_t seed) {
  Bench b(seed);
  b.configure();
  b.reset(4);
  b.stalled_drive = 0;
  bool ok = true;
  // drive 0 takes no reservation while other drives keep completing requests
  for (int i = 0; i < 40; i++) b.pending_requests.push_back(b.make_request(0, 4096ull * (1 + b.rnd(40)), 0, 0));
  for (int i = 0; i < 200; i++) b.pending_requests.push_back(b.make_request(1 + b.rnd(7), random_size(b), 0, 0));
  uint64_t others = 0;
  ok = b.run_until([&] {
    others = 0;
    for (int d = 1; d < kDrives; d++) others += b.done_by_drive[d];
    return others == 200;
  }, 2000000);
  if (ok && b.done_by_drive[0] != 0) ok = b.fail("stalled drive completed a request");
  b.stalled_drive = -1;
  ok = ok && b.run_until([&] { return b.quiet(); }, 2000000) && b.final_checks();
  return verdict(b, ok);
}

Result test_reset(uint32_t seed) {
  Bench b(seed);
  b.configure();
  b.reset(4);
  bool ok = true;
  for (int round = 0; round < 3 && ok; round++) {
    for (int i = 0; i < 60; i++) b.pending_requests.push_back(b.make_request(b.rnd(kDrives), random_size(b), 0.05, 0.02));
    for (int i = 0; i < 4000 + 1000 * round && ok; i++) ok = b.cycle_once();
    b.pending_requests.clear();
    b.reset(1 + round);
    // a request offered in the first cycle after reset is held until the tag list is filled
    b.pending_requests.push_back(b.make_request(b.rnd(kDrives), 65536, 0, 0));
    uint64_t first_accept = 0;
    ok = ok && b.run_until([&] {
      if (!first_accept && !b.request_busy && b.live.size()) first_accept = b.since_reset;
      return b.quiet();
    }, 400000);
    if (ok && first_accept < 1000) ok = b.fail("request accepted before the tag list was filled");
  }
  ok = ok && b.final_checks();
  return verdict(b, ok);
}

// page requests: absent pages, failures, credit back-pressure and the cpl_va check
Result test_pages(uint32_t seed, int count, double p_fault, double p_cpl_fault, double p_absent, double p_cpl_absent,
                  int credits, double p_ready, double p_write = 0) {
  Bench b(seed);
  b.configure();
  b.reset(4);
  b.p_write = p_write;
  b.page_credits = credits;
  b.p_page_ready = p_ready;
  bool ok = true;
  for (int i = 0; i < count && ok; i++) {
    while (b.free_rids.size() < 2 && ok) ok = b.cycle_once();
    b.pending_requests.push_back(
        b.make_request(b.rnd(kDrives), random_size(b), p_fault, p_cpl_fault, p_absent, p_cpl_absent));
    for (int k = 0; k < 10 && ok; k++) ok = b.cycle_once();
  }
  ok = ok && b.run_until([&] { return b.quiet(); }, 2000000) && b.final_checks();
  if (ok) {
    printf("  info: %llu page requests, %llu failed, %llu fresh lookups, at most %d outstanding\n",
           (unsigned long long)b.page_requests, (unsigned long long)b.page_failures,
           (unsigned long long)b.fresh_lookups, b.pages_max);
    if (b.page_requests == 0) return {false, "no page request was made"};
    if (b.fresh_lookups != b.page_requests - b.page_failures) return {false, "fresh lookups do not match successes"};
    if ((p_fault > 0 || p_cpl_fault > 0) && b.page_failures == 0) return {false, "no page request failed"};
    if (b.pages_max > credits) return {false, "more page requests outstanding than credits"};
    if (credits < 4 && b.pages_max < credits) return {false, "credit limit never reached"};
    if (p_write > 0 && !b.write_exercised()) return {false, b.write_shortfall()};
  }
  return verdict(b, ok);
}

// replays: re-issue on the same tag, page requests and faults of replays, page size of a replay
Result test_replay(uint32_t seed, double p_fault, double p_absent, double p_absent_fail, bool sizes,
                   double p_write = 0) {
  Bench b(seed);
  b.configure();
  b.reset(4);
  b.p_write = p_write;
  b.p_replay = 0.4;
  b.p_replay_fault = p_fault;
  b.p_replay_absent = p_absent;
  b.p_replay_absent_fail = p_absent_fail;
  b.replay_sizes = sizes;
  b.free_delay_max = 150;
  bool ok = true;
  for (int i = 0; i < 250 && ok; i++) {
    while (b.free_rids.size() < 2 && ok) ok = b.cycle_once();
    b.pending_requests.push_back(b.make_request(b.rnd(kDrives), random_size(b), 0.05, 0.02, 0.05, 0.02));
    for (int k = 0; k < 20 && ok; k++) ok = b.cycle_once();
  }
  ok = ok && b.run_until([&] { return b.quiet(); }, 3000000) && b.final_checks();
  if (ok) {
    printf("  info: %llu replays, %llu re-issued (%llu as 4 KiB), %llu ended, %llu page requests\n",
           (unsigned long long)b.replays_sent, (unsigned long long)b.replays_issued,
           (unsigned long long)b.replays_shrunk, (unsigned long long)b.replay_ends,
           (unsigned long long)b.page_requests);
    if (b.replays_issued == 0) return {false, "no replay was re-issued"};
    if (b.replays_sent != b.replays_issued + b.replay_ends) return {false, "replays neither re-issued nor ended"};
    if (p_fault + p_absent_fail > 0 && b.replay_ends == 0) return {false, "no replay ended"};
    if (sizes && (b.replays_shrunk == 0 || b.replays_kept == 0)) return {false, "page size rule not exercised both ways"};
    if (p_write > 0 && !b.write_exercised()) return {false, b.write_shortfall()};
  }
  return verdict(b, ok);
}

// containment of a stalled drive holding requests in every wait list and replays
Result test_contain(uint32_t seed) {
  Bench b(seed);
  b.configure();
  b.reset(4);
  b.stalled_drive = 0;
  b.p_replay = 0.5;
  b.p_replay_absent = 0.2;
  b.p_nopin = 0.1;
  b.page_delay_max = 2000;
  b.free_delay_max = 200;
  bool ok = true;
  // drive 0 first runs free so that it has replays, then stalls with requests in its lists
  b.stalled_drive = -1;
  for (int i = 0; i < 30; i++) b.pending_requests.push_back(b.make_request(0, 4096ull * (1 + b.rnd(8)), 0, 0, 0.2, 0.1));
  ok = b.run_until([&] { return b.replays_sent > 5; }, 200000);
  b.stalled_drive = 0;
  for (int i = 0; i < 60; i++) b.pending_requests.push_back(b.make_request(0, 4096ull * (1 + b.rnd(40)), 0.05, 0.02, 0.3, 0.2));
  for (int i = 0; i < 120; i++) b.pending_requests.push_back(b.make_request(1 + b.rnd(7), random_size(b), 0, 0, 0.1, 0.05));
  for (int i = 0; i < 3000 && ok; i++) ok = b.cycle_once();
  uint64_t waiting = 0;
  for (auto& e : b.live) waiting += e.second.drive == 0;
  b.contain_drive(0);
  b.contain_cycle = b.cycle;
  // drive 0 ends everything within the bound; the other drives carry on
  ok = ok && b.run_until([&] {
    for (auto& e : b.live)
      if (e.second.drive == 0) return false;
    return b.pending_requests.empty() && !b.request_busy;
  }, 20000);
  uint64_t took = b.cycle - b.contain_cycle;
  b.stalled_drive = -1;
  ok = ok && b.run_until([&] { return b.quiet(); }, 2000000) && b.final_checks();
  if (ok) {
    printf("  info: %llu drive 0 requests live at containment, %llu ended contained, all within %llu cycles\n",
           (unsigned long long)waiting, (unsigned long long)b.contained_ends, (unsigned long long)took);
    if (waiting == 0 || b.contained_ends == 0) return {false, "nothing waited on the contained drive"};
  }
  return verdict(b, ok);
}

// commands are offered only after their cuts, with the cut channel mostly stalled
Result test_cut_order(uint32_t seed) {
  Bench b(seed);
  b.configure();
  b.reset(4);
  b.p_cut_ready = 0.05;
  b.p_command_ready = 1.0;
  bool ok = true;
  for (int i = 0; i < 100 && ok; i++) {
    while (b.free_rids.size() < 2 && ok) ok = b.cycle_once();
    b.pending_requests.push_back(b.make_request(b.rnd(kDrives), random_size(b), 0.05, 0.02));
    for (int k = 0; k < 20 && ok; k++) ok = b.cycle_once();
  }
  ok = ok && b.run_until([&] { return b.quiet(); }, 2000000) && b.final_checks();
  return verdict(b, ok);
}

// containment while every tag is held, so only the sweep of the tag list can reach its entries
Result test_contain_tag_list(uint32_t seed) {
  Bench b(seed);
  b.configure();
  b.reset(4);
  b.p_free_ready = 0;
  b.p_nopin = 0.02;
  bool ok = true;
  for (int i = 0; i < 80; i++)
    b.pending_requests.push_back(b.make_request(i % 2 ? 0 : 1 + b.rnd(7), 65536ull * (4 + b.rnd(8)), 0, 0));
  ok = b.run_until([&] { return b.pending_requests.empty() && !b.request_busy && b.tag_write_fifo.empty() && b.cycle > 20000; },
                   400000);
  uint64_t waiting = 0;
  for (auto& e : b.live) waiting += e.second.drive == 0 && !e.second.cut_done;
  b.contain_drive(0);
  b.contain_cycle = b.cycle;
  ok = ok && b.run_until([&] {
    for (auto& e : b.live)
      if (e.second.drive == 0 && !e.second.cut_done) return false;
    return true;
  }, 20000);
  uint64_t took = b.cycle - b.contain_cycle;
  b.p_free_ready = 1.0;
  ok = ok && b.run_until([&] { return b.quiet(); }, 2000000) && b.final_checks();
  if (ok) {
    printf("  info: %llu drive 0 requests waiting for tags at containment, all ended within %llu cycles\n",
           (unsigned long long)waiting, (unsigned long long)took);
    if (waiting == 0) return {false, "no request of the contained drive waited for a tag"};
  }
  return verdict(b, ok);
}

// replays while their request is still being cut; every lookup is answered by the page model
Result test_replay_during_cut(uint32_t seed) {
  Bench b(seed);
  b.configure();
  b.reset(4);
  b.p_replay = 0.4;
  b.replay_any_time = true;
  b.free_delay_max = 100;
  bool ok = true;
  for (int i = 0; i < 40 && ok; i++) {
    while (b.free_rids.size() < 2 && ok) ok = b.cycle_once();
    b.pending_requests.push_back(b.make_request(b.rnd(kDrives), 4096ull * (64 + b.rnd(256)), 0, 0));
    for (int k = 0; k < 50 && ok; k++) ok = b.cycle_once();
  }
  ok = ok && b.run_until([&] { return b.quiet(); }, 3000000) && b.final_checks();
  if (ok) {
    printf("  info: %llu replays re-issued, %llu before their request was fully cut\n",
           (unsigned long long)b.replays_issued, (unsigned long long)b.replays_during);
    if (b.replays_during == 0 || b.replays_sent != b.replays_issued) return {false, "replays not all re-issued during cutting"};
  }
  return verdict(b, ok);
}

// scatter-gather lists: requests with a list mixed with requests without
struct SglRun {
  int count = 300;
  double p_list = 0.75, backpressure = 0.8, p_write = 0, p_replay = 0, p_cpl_fault = 0, p_data_fault = 0;
  Bench::Shape shape;
  int drives = kDrives;
};

bool sgl_traffic(Bench& b, const SglRun& run) {
  bool ok = true;
  for (int i = 0; i < run.count && ok; i++) {
    while (b.free_rids.size() < 2 && ok) ok = b.cycle_once();
    int drive = b.rnd(run.drives);
    if (b.chance(run.p_list))
      b.pending_requests.push_back(b.make_sgl_request(drive, random_size(b), run.shape, run.p_cpl_fault));
    else
      b.pending_requests.push_back(b.make_request(drive, random_size(b), 0, run.p_cpl_fault));
    for (int k = 0; k < 20 && ok; k++) ok = b.cycle_once();
  }
  return ok && b.run_until([&] { return b.quiet(); }, 3000000) && b.final_checks();
}

void sgl_setup(Bench& b, const SglRun& run) {
  b.configure();
  b.reset(4);
  b.sgl_mode = true;
  b.p_write = run.p_write;
  b.p_sgl_data_fault = run.p_data_fault;
  b.p_command_ready = b.p_cut_ready = b.p_xlate_ready = b.p_unpin_ready = run.backpressure;
  if (run.p_replay > 0) {
    b.p_replay = run.p_replay;
    b.free_delay_max = 150;
  }
}

void sgl_info(const Bench& b) {
  printf("  info: %llu walks, %llu elements, %llu segment pulses, %llu resumes, %llu list requests done, "
         "%llu Bit Bucket ends, %llu list error ends, %d walks at most, %llu cycles with a drive at its cap\n",
         (unsigned long long)b.walks_started, (unsigned long long)b.elements_taken,
         (unsigned long long)b.segment_pulses, (unsigned long long)b.resumes, (unsigned long long)b.sgl_done,
         (unsigned long long)b.bucket_ends, (unsigned long long)b.error_ends, b.walks_max,
         (unsigned long long)b.cap_cycles);
}

Result sgl_common(Bench& b, bool ok) {
  if (ok) {
    sgl_info(b);
    if (b.walks_started == 0 || b.elements_taken == 0) return {false, "no walk"};
    if (b.walks_started != b.walks_finished) return {false, "walks started and finished differ"};
  }
  return verdict(b, ok);
}

Result test_sgl_lists(uint32_t seed) {
  Bench b(seed);
  SglRun run;
  run.p_write = 0.3;
  run.shape.p_all_bucket = 0.05;
  sgl_setup(b, run);
  bool ok = sgl_traffic(b, run);
  if (ok && b.write_commands == 0) return {false, "no WRITE command of a list"};
  if (ok && b.bucket_ends == 0) return {false, "no list ended on a Bit Bucket"};
  return sgl_common(b, ok);
}

Result test_sgl_errors(uint32_t seed) {
  Bench b(seed);
  SglRun run;
  run.p_list = 0.8;
  run.p_cpl_fault = 0.05;
  run.p_data_fault = 0.02;
  run.shape.p_error = 0.2;
  run.shape.p_absent = 0.25;
  run.shape.p_absent_fail = 0.3;
  run.shape.p_seg_absent = 0.1;
  run.shape.p_seg_fail = 0.04;
  run.shape.p_seg_fault = 0.04;
  sgl_setup(b, run);
  bool ok = sgl_traffic(b, run);
  if (ok && (b.error_ends == 0 || b.resumes == 0 || b.page_failures == 0 || b.fresh_lookups == 0))
    return {false, "errors, resumes, failed or fresh page requests not all seen"};
  return sgl_common(b, ok);
}

Result test_sgl_buckets(uint32_t seed) {
  Bench b(seed);
  SglRun run;
  run.shape.p_bucket = 0.5;
  run.shape.p_all_bucket = 0.2;
  sgl_setup(b, run);
  bool ok = sgl_traffic(b, run);
  if (ok && b.bucket_ends < 20) return {false, "too few lists ended on a Bit Bucket"};
  return sgl_common(b, ok);
}

// more lists than walk slots on two drives, with slow walks, beside requests without lists
Result test_sgl_slot_cap(uint32_t seed) {
  Bench b(seed);
  SglRun run;
  sgl_setup(b, run);
  b.walk_delay_max = 80;
  b.drain_max = 200;
  bool ok = true;
  for (int i = 0; i < 120; i++) b.pending_requests.push_back(b.make_sgl_request(b.rnd(2), random_size(b), run.shape));
  for (int i = 0; i < 100; i++) b.pending_requests.push_back(b.make_request(2 + b.rnd(6), random_size(b), 0, 0));
  std::shuffle(b.pending_requests.begin(), b.pending_requests.end(), b.rng_);
  ok = b.run_until([&] { return b.quiet(); }, 3000000) && b.final_checks();
  if (ok && (b.cap_cycles == 0 || b.walks_max > 8)) return {false, "drive cap not reached or passed"};
  return sgl_common(b, ok);
}

// walks waiting for their elements hold no translation slot: requests without lists complete while
// every walk slot is parked
Result test_sgl_parked(uint32_t seed) {
  Bench b(seed);
  SglRun run;
  sgl_setup(b, run);
  b.slow_delay = 40000;
  for (int i = 0; i < 40; i++) b.pending_requests.push_back(b.make_sgl_request(i % kDrives, 65536, run.shape));
  bool ok = b.run_until([&] { return b.walks_started == 32 && b.pending_requests.empty() && !b.request_busy; }, 20000);
  uint64_t start = b.cycle;
  for (int i = 0; i < 150; i++) b.pending_requests.push_back(b.make_request(b.rnd(kDrives), random_size(b), 0, 0));
  uint64_t plain = 0;
  ok = ok && b.run_until([&] {
    plain = 0;
    for (int d = 0; d < kDrives; d++) plain += b.done_by_drive[d];
    return plain == 150;
  }, 35000);
  uint64_t took = b.cycle - start;
  if (ok && (b.sgl_done != 0 || b.elements_taken != 0)) ok = b.fail("a list request moved before its elements were ready");
  ok = ok && b.run_until([&] { return b.quiet(); }, 3000000) && b.final_checks();
  if (ok) printf("  info: 150 requests without lists done in %llu cycles beside 32 parked walks\n", (unsigned long long)took);
  return sgl_common(b, ok);
}

Result test_sgl_replay(uint32_t seed) {
  Bench b(seed);
  SglRun run;
  run.count = 250;
  run.p_replay = 0.4;
  sgl_setup(b, run);
  bool ok = sgl_traffic(b, run);
  if (ok) {
    printf("  info: %llu replays, %llu re-issued\n", (unsigned long long)b.replays_sent,
           (unsigned long long)b.replays_issued);
    if (b.replays_issued == 0 || b.replays_sent != b.replays_issued) return {false, "replays not all re-issued"};
  }
  return sgl_common(b, ok);
}

// containment of a drive with walks parked on their slots and lists waiting for a slot
Result test_sgl_contain(uint32_t seed) {
  Bench b(seed);
  SglRun run;
  sgl_setup(b, run);
  // the elements come long after the containment bound, so only the containment wakes can end the walks
  b.slow_delay = 60000;
  b.slow_drives = 1;
  bool ok = true;
  for (int i = 0; i < 20; i++) b.pending_requests.push_back(b.make_sgl_request(0, 65536ull * (1 + b.rnd(4)), run.shape));
  for (int i = 0; i < 100; i++) {
    int drive = 1 + b.rnd(7);
    if (b.chance(0.5)) b.pending_requests.push_back(b.make_sgl_request(drive, random_size(b), run.shape));
    else b.pending_requests.push_back(b.make_request(drive, random_size(b), 0, 0));
  }
  for (int i = 0; i < 2500 && ok; i++) ok = b.cycle_once();
  uint64_t waiting = 0, parked = 0;
  for (auto& e : b.live) {
    waiting += e.second.drive == 0 && e.second.sgl && !e.second.cut_done;
    parked += e.second.drive == 0 && e.second.started;
  }
  b.contain_drive(0);
  b.contain_cycle = b.cycle;
  ok = ok && b.run_until([&] {
    for (auto& e : b.live)
      if (e.second.drive == 0) return false;
    return true;
  }, 20000);
  uint64_t took = b.cycle - b.contain_cycle;
  ok = ok && b.run_until([&] { return b.quiet(); }, 3000000) && b.final_checks();
  if (ok) {
    printf("  info: %llu drive 0 list requests live at containment, %llu of them walking, %llu ended contained, "
           "all within %llu cycles\n",
           (unsigned long long)waiting, (unsigned long long)parked, (unsigned long long)b.contained_ends,
           (unsigned long long)took);
    if (parked == 0 || waiting <= parked || b.contained_ends == 0)
      return {false, "no list request parked and waiting at containment"};
  }
  return sgl_common(b, ok);
}

// 4 KiB Data Blocks on separate pages, segments of 32 descriptors, eight drives, hits in the ATC
Result test_sgl_throughput(uint32_t seed) {
  Bench b(seed);
  b.configure();
  for (int d = 0; d < kDrives; d++) {
    b.lba_shift[d] = 12;
    b.mdts[d] = 0;
  }
  b.small_pages = true;
  b.apply_config();
  b.reset(4);
  b.sgl_mode = true;
  b.p_nopin = 0;
  b.p_reserve = 1;
  b.p_command_ready = b.p_cut_ready = b.p_xlate_ready = b.p_unpin_ready = 1;
  b.atc_latency_max = 8;
  b.free_delay_max = 400;
  b.walk_delay_max = 2;
  Bench::Shape sh;
  sh.p_bucket = 0;
  sh.page_blocks = true;
  sh.seg_fixed = 31;
  for (int i = 0; i < 64; i++) b.pending_requests.push_back(b.make_sgl_request(i % kDrives, 128ull * 4096, sh));
  uint64_t start = b.cycle;
  bool ok = b.run_until([&] { return b.quiet(); }, 3000000) && b.final_checks();
  if (ok) {
    double per = double(b.cycle - start) / double(b.elements_taken);
    printf("  info: %llu elements (%llu commands) in %llu cycles, %.1f cycles per element\n",
           (unsigned long long)b.elements_taken, (unsigned long long)b.commands_done,
           (unsigned long long)(b.cycle - start), per);
    if (per > 49) return {false, "slower than one element per 49 cycles"};
  }
  return sgl_common(b, ok);
}


// containment and release while parts of drive 0 wait; every answer after the release must end its request
bool run_for(Bench& b, int cycles) {
  for (int i = 0; i < cycles; i++)
    if (!b.cycle_once()) return false;
  return true;
}

void release_setup(Bench& b) {
  b.configure();
  b.reset(4);
  b.keep_finished = true;
  b.strict_cancel = true;
  b.p_nopin = 0;
}

// requests on the other drives, all of which must complete as usual
std::vector<int> others(Bench& b, int count) {
  std::vector<int> serials;
  for (int i = 0; i < count; i++) {
    Request r = b.make_request(1 + b.rnd(kDrives - 1), random_size(b), 0, 0);
    serials.push_back(r.serial);
    b.pending_requests.push_back(r);
  }
  return serials;
}

bool ended_contained(Bench& b, const std::vector<int>& serials) {
  for (int s : serials) {
    auto it = b.finished.find(s);
    if (it == b.finished.end()) return b.fail("request " + std::to_string(s) + " never ended");
    const Request& r = it->second;
    if (!r.cancelled || r.end_status != 5)
      return b.fail("request " + std::to_string(s) + " of drive " + std::to_string(r.drive) + " ended with status " +
                    std::to_string(r.end_status) + ", not DRIVE_CONTAINED");
  }
  return true;
}

bool ended_normally(Bench& b, const std::vector<int>& serials) {
  for (int s : serials) {
    auto it = b.finished.find(s);
    if (it == b.finished.end()) return b.fail("request " + std::to_string(s) + " never ended");
    const Request& r = it->second;
    if (r.cancelled || r.end_status != 0 || r.cut_commands != r.expect.size())
      return b.fail("request " + std::to_string(s) + " of drive " + std::to_string(r.drive) + " ended with status " +
                    std::to_string(r.end_status) + " after " + std::to_string(r.cut_commands) + " of " +
                    std::to_string(r.expect.size()) + " commands");
  }
  return true;
}

// contain drive 0 for a while and release it; returns the reservations of drive 0 counted after the rise
uint64_t contain_pulse(Bench& b, int cycles, bool& ok) {
  b.contain_drive(0);
  ok = ok && b.cycle_once();
  uint64_t offers = b.reserve_offers[0];
  ok = ok && run_for(b, cycles - 1);
  b.release_drive(0);
  return offers;
}

bool no_reservation(Bench& b, uint64_t offers_at_rise) {
  if (b.reserve_offers[0] != offers_at_rise)
    return b.fail(std::to_string(b.reserve_offers[0] - offers_at_rise) +
                  " SQ reservations offered for drive 0 after its containment");
  return true;
}

// a fresh request on drive 0, validated after the release, goes through
bool fresh_request(Bench& b, std::vector<int>& serials) {
  Request r = b.make_request(0, 65536ull * (1 + b.rnd(4)), 0, 0);
  serials.push_back(r.serial);
  b.pending_requests.push_back(r);
  return b.run_until([&] { return b.quiet(); }, 400000) && b.final_checks();
}

bool all_finished(Bench& b, const std::vector<int>& serials) {
  for (int s : serials)
    if (!b.finished.count(s)) return false;
  return true;
}

// the cancelled requests end once let go, then a fresh request of drive 0 and the others complete
bool release_ends(Bench& b, uint64_t offers, const std::vector<int>& cancelled, std::vector<int>& fresh,
                  const std::vector<int>& background, int limit = 20000) {
  bool ok = b.run_until([&] { return all_finished(b, cancelled); }, limit);
  ok = ok && no_reservation(b, offers) && ended_contained(b, cancelled);
  return ok && fresh_request(b, fresh) && ended_normally(b, fresh) && ended_normally(b, background);
}

Result test_release_translation(uint32_t seed) {
  Bench b(seed);
  release_setup(b);
  b.small_pages = true;
  // a refused reservation would repeat a lookup and move the hold to an earlier command
  b.p_reserve = 1;
  std::vector<int> background = others(b, 40), targets, fresh;
  // cpl_va check, first data page, and a data page after two commands were sent
  for (int hold : {0, 1, 3}) {
    Request r = b.make_request(0, 65536ull * 4, 0, 0);
    r.hold_lookup = hold;
    targets.push_back(r.serial);
    b.pending_requests.push_back(r);
  }
  bool ok = b.run_until([&] {
    for (int s : targets)
      if (!b.answer_held(s)) return false;
    return true;
  }, 20000);
  Request* third = ok ? b.find_live(targets[2]) : nullptr;
  if (ok && (!third || third->tag_writes != 2))
    ok = b.fail("third request sent " + std::to_string(third ? third->tag_writes : 0) + " commands before its hold, not 2");
  uint64_t offers = contain_pulse(b, 40, ok);
  ok = ok && run_for(b, 300);
  for (int s : targets) b.let_go(s);
  ok = ok && release_ends(b, offers, targets, fresh, background);
  return verdict(b, ok);
}

Result test_release_page(uint32_t seed, bool success) {
  Bench b(seed);
  release_setup(b);
  std::vector<int> background = others(b, 40), targets, fresh;
  // a data page and the cpl_va page, each not present, with the page response held
  for (int kind = 0; kind < 2; kind++) {
    Request r = b.make_request(0, 65536ull * 2, 0, 0);
    if (kind == 0) r.absent_vpn = r.dst_va >> 12;
    else r.cpl_absent = true;
    r.absent_fail = !success;
    r.hold_pages = true;
    targets.push_back(r.serial);
    b.pending_requests.push_back(r);
  }
  bool ok = b.run_until([&] {
    for (int s : targets)
      if (!b.page_response_held(s)) return false;
    return true;
  }, 20000);
  uint64_t offers = contain_pulse(b, 40, ok);
  ok = ok && run_for(b, 300);
  for (int s : targets) b.let_go(s);
  ok = ok && release_ends(b, offers, targets, fresh, background);
  return verdict(b, ok);
}

Result test_release_sq_wait(uint32_t seed) {
  Bench b(seed);
  release_setup(b);
  b.stalled_drive = 0;
  std::vector<int> background = others(b, 40), targets, fresh;
  for (int i = 0; i < 8; i++) {
    Request r = b.make_request(0, 4096ull * (1 + b.rnd(16)), 0, 0);
    targets.push_back(r.serial);
    b.pending_requests.push_back(r);
  }
  uint64_t refused = 0;
  bool ok = b.run_until([&] { return b.reserve_offers[0] >= 16 && b.since_reset > 3000; }, 40000);
  refused = b.reserve_offers[0];
  // two cycles are too few for the sweep of the SQ list to reach every entry, so most are woken after the release
  uint64_t offers = contain_pulse(b, 2, ok);
  size_t waiting = 0;
  for (int s : targets) waiting += b.find_live(s) && !b.find_live(s)->cut_done;
  ok = ok && run_for(b, 600);
  b.stalled_drive = -1;
  ok = ok && release_ends(b, offers, targets, fresh, background);
  if (ok) printf("  info: %llu reservations refused before the containment, %zu of 8 requests waiting at the release\n",
                 (unsigned long long)refused, waiting);
  if (ok && waiting == 0) return {false, "no request waited for SQ space at the release"};
  return verdict(b, ok);
}

Result test_release_tag_wait(uint32_t seed) {
  Bench b(seed);
  release_setup(b);
  b.p_free_ready = 0;
  std::vector<int> targets, background, fresh;
  for (int i = 0; i < 80; i++) {
    Request r = b.make_request(i % 2 ? 0 : 1 + b.rnd(7), 65536ull * (4 + b.rnd(8)), 0, 0);
    (r.drive == 0 ? targets : background).push_back(r.serial);
    b.pending_requests.push_back(r);
  }
  bool ok = b.run_until([&] { return b.pending_requests.empty() && !b.request_busy && b.tag_write_fifo.empty() && b.cycle > 20000; },
                        400000);
  // only the requests of drive 0 still being cut wait for tags; the others have ended before the containment
  std::vector<int> waiting;
  for (int s : targets) {
    Request* r = b.find_live(s);
    if (r && !r->cut_done) waiting.push_back(s);
  }
  uint64_t offers = contain_pulse(b, 2, ok);
  ok = ok && run_for(b, 600);
  b.p_free_ready = 1.0;
  ok = ok && release_ends(b, offers, waiting, fresh, background, 400000);
  if (ok) printf("  info: %zu requests of drive 0 waiting for tags at the containment\n", waiting.size());
  if (ok && waiting.empty()) return {false, "no request of drive 0 waited for a tag"};
  return verdict(b, ok);
}

Result test_release_queued(uint32_t seed) {
  Bench b(seed);
  release_setup(b);
  bool ok = run_for(b, 1200);
  std::vector<int> background = others(b, 20), targets, fresh;
  // validated before the containment, held between the ring front end and the splitter until after the release
  b.source_held = true;
  for (int i = 0; i < 3; i++) {
    Request r = b.make_request(0, 65536ull * (1 + b.rnd(4)), 0, 0);
    targets.push_back(r.serial);
    b.pending_requests.push_back(r);
  }
  uint64_t offers = contain_pulse(b, 40, ok);
  ok = ok && run_for(b, 40);
  if (ok && !b.live.empty()) ok = b.fail("request taken while the source was held");
  b.source_held = false;
  ok = ok && release_ends(b, offers, targets, fresh, background);
  return verdict(b, ok);
}

Result test_release_twice(uint32_t seed) {
  Bench b(seed);
  release_setup(b);
  std::vector<int> background = others(b, 40), targets, fresh;
  Request waiter = b.make_request(0, 65536ull * 2, 0, 0);
  waiter.absent_vpn = waiter.dst_va >> 12;
  waiter.hold_pages = true;
  targets.push_back(waiter.serial);
  b.pending_requests.push_back(waiter);
  bool ok = b.run_until([&] { return b.page_response_held(waiter.serial); }, 20000);
  uint64_t offers = contain_pulse(b, 40, ok);
  ok = ok && run_for(b, 200);
  // validated between the two containments, so it carries the phase of the first and is taken after the second
  b.source_held = true;
  Request between = b.make_request(0, 65536, 0, 0);
  targets.push_back(between.serial);
  b.pending_requests.push_back(between);
  contain_pulse(b, 40, ok);
  ok = ok && run_for(b, 200);
  b.source_held = false;
  b.let_go(waiter.serial);
  // the fresh request carries the same phase as the waiter had
  ok = ok && release_ends(b, offers, targets, fresh, background);
  return verdict(b, ok);
}

Result test_release_sgl(uint32_t seed) {
  Bench b(seed);
  SglRun run;
  run.shape.p_bucket = 0;
  sgl_setup(b, run);
  b.keep_finished = true;
  b.strict_cancel = true;
  b.p_nopin = 0;
  b.slow_delay = 3000;
  b.slow_drives = 1;
  std::vector<int> targets, background, fresh;
  // the first segment's lookup held, and walks parked on their slots until their elements come
  Request seg = b.make_sgl_request(0, 65536ull * 2, run.shape);
  seg.hold_lookup = 1;
  targets.push_back(seg.serial);
  b.pending_requests.push_back(seg);
  for (int i = 0; i < 3; i++) {
    Request r = b.make_sgl_request(0, 65536ull * (1 + b.rnd(3)), run.shape);
    targets.push_back(r.serial);
    b.pending_requests.push_back(r);
  }
  for (int i = 0; i < 30; i++) {
    int drive = 1 + b.rnd(7);
    Request r = b.chance(0.5) ? b.make_sgl_request(drive, random_size(b), run.shape) : b.make_request(drive, random_size(b), 0, 0);
    background.push_back(r.serial);
    b.pending_requests.push_back(r);
  }
  bool ok = b.run_until([&] {
    if (!b.answer_held(seg.serial)) return false;
    for (size_t i = 1; i < targets.size(); i++) {
      Request* r = b.find_live(targets[i]);
      if (!r || !r->started || r->seg_wait >= 0) return false;
    }
    return true;
  }, 20000);
  uint64_t offers = contain_pulse(b, 2, ok);
  size_t parked = 0;
  for (size_t i = 1; i < targets.size(); i++) parked += b.find_live(targets[i]) && !b.find_live(targets[i])->walk_finished;
  ok = ok && run_for(b, 300);
  b.let_go(seg.serial);
  ok = ok && b.run_until([&] { return all_finished(b, targets); }, 20000);
  ok = ok && no_reservation(b, offers) && ended_contained(b, targets);
  if (ok) {
    Request r = b.make_sgl_request(0, 65536ull * 2, run.shape);
    fresh.push_back(r.serial);
    b.pending_requests.push_back(r);
    ok = b.run_until([&] { return b.quiet(); }, 400000) && b.final_checks();
  }
  ok = ok && ended_normally(b, fresh) && ended_normally(b, background);
  if (ok) printf("  info: %zu of 3 walks still parked at the release\n", parked);
  if (ok && parked == 0) return {false, "no walk was parked at the release"};
  return sgl_common(b, ok);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Case {
    const char* name;
    std::function<Result()> fn;
  };
  std::vector<Case> cases = {
      {"split_random_light_backpressure", [] { return test_random(21, 0.9, 400); }},
      {"split_random_heavy_backpressure", [] { return test_random(22, 0.3, 300); }},
      {"split_request_over_1024_commands", [] { return test_large(23); }},
      {"split_32_concurrent_large_requests", [] { return test_concurrent(24); }},
      {"split_stalled_drive_wait_list", [] { return test_stalled_drive(25); }},
      {"split_reset_mid_traffic", [] { return test_reset(26); }},
      {"split_page_request_success", [] { return test_pages(27, 200, 0, 0, 0.6, 0.2, 16, 0.8); }},
      {"split_page_request_failure", [] { return test_pages(28, 200, 0.5, 0.2, 0.3, 0, 16, 0.8); }},
      {"split_page_request_credits", [] { return test_pages(29, 200, 0.1, 0, 0.8, 0.3, 2, 0.3); }},
      {"split_cpl_va_page_request", [] { return test_pages(30, 200, 0, 0.4, 0, 0.5, 16, 0.8); }},
      {"split_replay_reissue", [] { return test_replay(31, 0, 0, 0, false); }},
      {"split_replay_page_request_and_fault", [] { return test_replay(32, 0.15, 0.2, 0.1, false); }},
      {"split_replay_page_size", [] { return test_replay(33, 0, 0, 0, true); }},
      {"split_contain_drive", [] { return test_contain(34); }},
      {"split_cut_before_command", [] { return test_cut_order(35); }},
      {"split_contain_tag_list", [] { return test_contain_tag_list(36); }},
      {"split_replay_during_cut", [] { return test_replay_during_cut(37); }},
      {"split_write_read_permission", [] { return test_pages(38, 200, 0.1, 0.1, 0.5, 0.2, 16, 0.8, 0.5); }},
      {"split_write_replay", [] { return test_replay(39, 0.1, 0.2, 0.1, false, 0.5); }},
      {"split_sgl_lists", [] { return test_sgl_lists(40); }},
      {"split_sgl_errors", [] { return test_sgl_errors(41); }},
      {"split_sgl_bit_buckets", [] { return test_sgl_buckets(42); }},
      {"split_sgl_slot_cap", [] { return test_sgl_slot_cap(43); }},
      {"split_sgl_parked_holds_no_slot", [] { return test_sgl_parked(44); }},
      {"split_sgl_replay", [] { return test_sgl_replay(45); }},
      {"split_sgl_contain", [] { return test_sgl_contain(46); }},
      {"split_sgl_throughput", [] { return test_sgl_throughput(47); }},
      {"split_release_translation_answer", [] { return test_release_translation(48); }},
      {"split_release_page_response_success", [] { return test_release_page(49, true); }},
      {"split_release_page_response_failure", [] { return test_release_page(50, false); }},
      {"split_release_sq_wait", [] { return test_release_sq_wait(51); }},
      {"split_release_tag_wait", [] { return test_release_tag_wait(52); }},
      {"split_release_queued_request", [] { return test_release_queued(53); }},
      {"split_release_twice_page_wait", [] { return test_release_twice(54); }},
      {"split_release_sgl_walk", [] { return test_release_sgl(55); }},
  };
  // the read-write build runs the same cases under names of their own
  std::string suffix, only;
  for (int i = 1; i + 1 < argc; i++) {
    if (std::string(argv[i]) == "--suffix") suffix = argv[i + 1];
    if (std::string(argv[i]) == "--only") only = argv[i + 1];
  }
  int passed = 0, failed = 0;
  for (auto& c : cases) {
    if (!only.empty() && only != c.name) continue;
    Result r = c.fn();
    if (r.pass) {
      printf("PASS %s%s\n", c.name, suffix.c_str());
      passed++;
    } else {
      printf("FAIL %s%s %s\n", c.name, suffix.c_str(), r.why.c_str());
      failed++;
    }
    fflush(stdout);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
