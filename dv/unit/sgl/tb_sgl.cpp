#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_sgl_top.h"
#include "verilated.h"

namespace {

constexpr int SLOTS = 32;
constexpr int DRIVES = 8;
constexpr int DRIVE_SLOTS = 4;
constexpr int EPOCHS = 4;
constexpr uint64_t HBM_BASE = 0x100000;
constexpr uint64_t HBM_LIMIT = 0x200000;
constexpr uint64_t FAR_BASE = 0x400000;

constexpr int KIND_DATA = 0;
constexpr int KIND_BUCKET = 1;
constexpr int KIND_SEGMENT = 2;
constexpr int KIND_NOT_PRESENT = 3;
constexpr int KIND_ERROR = 4;

constexpr int STATUS_SUCCESS = 0x00;
constexpr int STATUS_INVALID = 0x01;
constexpr int STATUS_TRANSLATION_FAULT = 0x03;
constexpr int STATUS_SGL_ERROR = 0x07;
constexpr int DETAIL_NONE = 0x00;
constexpr int DETAIL_SGL_FORMAT = 0x09;
constexpr int DETAIL_SGL_LENGTH = 0x0a;

constexpr int XLATE_HIT = 0;
constexpr int XLATE_NOT_PRESENT = 2;
constexpr int XLATE_FAULT = 3;

// added to every test's seed by --seed-offset, for runs beyond the fixed seeds
uint32_t seed_offset = 0;

// cycles allowed from the last return of a finished walk to its slot_free
constexpr int FREE_LIMIT = 12;

void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) words[bit / 32] |= mask;
    else words[bit / 32] &= ~mask;
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((words[bit / 32] >> (bit % 32)) & 1) value |= uint64_t(1) << i;
  }
  return value;
}

// lsb of each field of a packed struct given MSB first
std::vector<int> layout(const std::vector<int>& widths) {
  int total = 0;
  for (int w : widths) total += w;
  std::vector<int> lsb;
  int top = total;
  for (int w : widths) {
    top -= w;
    lsb.push_back(top);
  }
  return lsb;
}

// sgl_start_t: slot, drive, pasid, length, lba_shift, write
const std::vector<int> START_W = {5, 3, 20, 29, 4, 1};
// sgl_segment_t: slot, va, bytes, last
const std::vector<int> SEGMENT_W = {5, 64, 13, 1};
// sgl_elem_t: slot, kind, addr, length, last, status, detail
const std::vector<int> ELEM_W = {5, 3, 64, 32, 1, 8, 8};
// xlate_req_t: id, pasid, vpn, need_write, pin, fresh
const std::vector<int> REQ_W = {5, 20, 52, 1, 1, 1};
// xlate_rsp_t: id, result, ppn, page_size, slot, epoch
const std::vector<int> RSP_W = {5, 2, 52, 2, 11, 2};

struct Element {
  int kind = 0;
  uint64_t addr = 0;
  uint32_t length = 0;
  bool last = false;
  int status = 0;
  int detail = 0;
  // the list's beat that holds the descriptor
  int beat = 0;
  bool presented = false;
};

std::string describe(const Element& e) {
  char text[160];
  snprintf(text, sizeof text, "kind %d addr %llx length %u last %d status %02x detail %02x", e.kind,
           (unsigned long long)e.addr, e.length, e.last ? 1 : 0, e.status, e.detail);
  return text;
}

// one 128-byte beat of the list in list order
struct Beat {
  uint64_t va = 0;
  // running total of the descriptors before the beat, uncut
  uint64_t total_before = 0;
};

struct RawDesc {
  uint64_t addr = 0;
  uint32_t length = 0;
  int type = 0;
  int subtype = 0;
};

enum PageState { PAGE_PRESENT, PAGE_ABSENT, PAGE_FAULT };

struct Page {
  uint64_t ppn = 0;
  PageState state = PAGE_PRESENT;
};

enum WalkState { WALK_START, WALK_RUN, WALK_WAIT_PAGE, WALK_END, WALK_DRAIN };

struct Walk {
  bool active = false;
  WalkState state = WALK_START;
  int id = 0;
  int drive = 0;
  uint32_t pasid = 0;
  uint64_t length = 0;
  int lba_shift = 9;
  bool write = false;
  uint64_t first_va = 0;
  int first_bytes = 0;
  std::vector<Element> expect;
  std::vector<Beat> beats;
  size_t cursor = 0;
  int next_read = 0;
  int received = 0;
  int error_beat = -1;
  int lookups_open = 0;
  bool fresh_due = false;
  bool lookup_answered_np = false;
  bool lookup_answered_fault = false;
  int answered_beat = -1;
  uint64_t hit_ppn = 0;
  int hit_epoch = 0;
  bool hit_waiting = false;
  int reads_open = 0;
  int64_t timer = 0;
  uint64_t pending_segment_va = 0;
  int pending_segment_bytes = 0;
  bool pending_segment_last = false;
  bool segment_due = false;
  bool ended_by_last = false;
  uint64_t quiet_since = 0;
  uint64_t taken = 0;
  // cycle at which the beat holding the next Segment descriptor returned
  int64_t ahead_beat_cycle = -1;
  bool reused_from_drain = false;
  bool ended_by_element = false;
  int last_beat_presented = -1;
};

struct Lookup {
  int slot = 0;
  uint64_t vpn = 0;
  uint64_t due = 0;
};

struct Read {
  int id = 0;
  uint64_t addr = 0;
  uint64_t due = 0;
  int resp = 0;
  bool up = false;
};

struct Result {
  bool ok = true;
  std::string why;
  std::string note;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed + seed_offset) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(int(seed));
    top_ = std::make_unique<Vtb_sgl_top>(context_.get());
    top_->hbm_base = HBM_BASE;
    top_->hbm_limit = HBM_LIMIT;
    clear_inputs();
  }

  // stimulus settings
  int start_percent = 30;
  int take_percent = 60;
  int ar_ready_percent = 70;
  int req_ready_percent = 80;
  int release_ready_percent = 80;
  int xlate_min = 1, xlate_max = 12;
  int mem_min = 4, mem_max = 40;
  int up_min = 20, up_max = 120;
  int error_percent = 0;
  int absent_percent = 0;
  int fault_percent = 0;
  int page_fail_percent = 20;
  int segment_fault_percent = 0;
  int early_finish_permille = 0;
  int corrupt_percent = 0;
  int short_percent = 0;
  int up_page_percent = 30;
  int bucket_percent = 15;
  int zero_percent = 10;
  int write_percent = 20;
  int max_blocks = 64;
  int max_segment_descs = 12;
  int finish_delay_max = 6;
  bool reuse_at_once = false;
  // cycles the splitter spends after a take before its next one
  int take_gap = 0;
  int walks_limit = 100;
  bool fixed_drive = false;
  int drive_choice = 0;

  // results
  std::string error;
  uint64_t cycle = 0;
  int walks_started = 0;
  int walks_done = 0;
  uint64_t elements = 0;
  uint64_t segments_ahead = 0;
  uint64_t not_present_seen = 0;
  uint64_t read_errors_seen = 0;
  uint64_t format_errors = 0;
  uint64_t length_errors = 0;
  uint64_t faults_seen = 0;
  uint64_t discarded_returns = 0;
  uint64_t drive_full_cycles = 0;
  uint64_t reads = 0;
  uint64_t reuse_after_drain = 0;
  int peak_per_drive = 0;

  void fail(const std::string& message) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + message;
  }

  int uniform(int low, int high) { return low + int(rng_() % unsigned(high - low + 1)); }
  bool chance(int percent) { return percent > 0 && int(rng_() % 100) < percent; }

  void reset(int cycles = 16) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; i++) {
      clear_inputs();
      edge();
      if (i >= 3) check_quiet();
    }
    top_->rst_n = 1;
    forget();
    // the registered reset leaves the unit in reset for two more edges
    for (int i = 0; i < 3; i++) {
      clear_inputs();
      edge();
    }
  }

  // one cycle of traffic
  void step() {
    clear_inputs();
    observe();
    if (!error.empty()) return;
    drive_memory();
    drive_xlate();
    drive_walks();
    edge();
  }

  bool run_until(const std::function<bool()>& done, uint64_t limit) {
    for (uint64_t i = 0; i < limit && error.empty(); i++) {
      if (done()) return true;
      step();
    }
    if (error.empty() && !done()) fail("time-out");
    return error.empty();
  }

  bool quiet() const {
    for (const Walk& w : walks_)
      if (w.active) return false;
    return lookups_.empty() && mem_reads_.empty() && up_reads_.empty();
  }

  // every slot free, every epoch released, idle up
  void drain_and_check(uint64_t limit = 200000) {
    walks_limit = walks_started;
    run_until([&] { return quiet(); }, limit);
    if (!error.empty()) return;
    for (int i = 0; i < 8; i++) step();
    if (!error.empty()) return;
    if (top_->slot_free != 0xffffffffu) fail("slots not free after the drain");
    if (top_->drive_full != 0) fail("drive_full set after the drain");
    if (!top_->idle) fail("idle low after the drain");
    for (int e = 0; e < EPOCHS; e++) {
      if (released_[e] != hits_[e])
        fail("epoch " + std::to_string(e) + ": " + std::to_string(hits_[e]) + " hits, " +
             std::to_string(released_[e]) + " releases");
    }
  }

  Vtb_sgl_top* top() { return top_.get(); }

  // a directed list for one walk: descriptors per segment, segments placed on pages of the walk
  struct Plan {
    std::vector<std::vector<RawDesc>> segments;
    std::vector<int> offsets;
    bool write = false;
    int lba_shift = 9;
    uint64_t length = 0;
    std::vector<PageState> page_states;
    std::vector<bool> page_up;
    bool corrupt = false;
  };

  std::deque<Plan> plans;

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_sgl_top> top_;

  std::map<uint64_t, std::array<uint8_t, 4096>> memory_;
  std::map<uint64_t, Page> pages_;
  int next_walk_id_ = 0;

  std::array<Walk, SLOTS> walks_{};
  std::array<int, SLOTS> slot_drive_{};
  std::vector<Lookup> lookups_;
  std::vector<Read> mem_reads_;
  std::vector<Read> up_reads_;
  std::array<uint64_t, EPOCHS> hits_{};
  std::array<uint64_t, EPOCHS> released_{};
  std::array<uint64_t, EPOCHS> in_flight_{};
  std::array<int, SLOTS> read_epoch_{};
  int epoch_ = 0;
  int take_pending_ = -1;
  uint32_t elem_ready_last_ = 0;
  uint32_t slot_free_last_ = 0;
  uint64_t activity_cycle_ = 0;
  uint64_t next_take_ = 0;

  void clear_inputs() {
    top_->start_valid = 0;
    top_->segment_valid = 0;
    top_->take_valid = 0;
    top_->resume_valid = 0;
    top_->finish_valid = 0;
    top_->xlate_rsp_valid = 0;
    top_->mem_r_valid = 0;
    top_->up_r_valid = 0;
    top_->mem_ar_ready = 0;
    top_->up_ar_ready = 0;
    top_->xlate_req_ready = 0;
    top_->release_mem_ready = 0;
    top_->release_up_ready = 0;
  }

  void edge() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    cycle++;
  }

  void check_quiet() {
    if (top_->elem_valid || top_->xlate_req_valid || top_->release_mem_valid || top_->release_up_valid ||
        top_->mem_ar_valid || top_->up_ar_valid)
      fail("a valid is high in reset");
    if (top_->slot_free != 0 || top_->elem_ready != 0 || top_->drive_full != 0) fail("walker state shown in reset");
  }

  void forget() {
    for (Walk& w : walks_) w = Walk{};
    lookups_.clear();
    mem_reads_.clear();
    up_reads_.clear();
    hits_.fill(0);
    released_.fill(0);
    in_flight_.fill(0);
    take_pending_ = -1;
    activity_cycle_ = cycle;
  }

  // memory and pages
  uint8_t* byte_at_va(uint64_t va) {
    auto page = pages_.find(va >> 12);
    if (page == pages_.end()) return nullptr;
    return &memory_[page->second.ppn][va & 0xfff];
  }

  // each walk maps into a 2 MiB region of its own on each side, at the virtual page's offset, so
  // that an answer of any page size holds it
  uint64_t new_page(int walk, uint64_t vpn, bool up) {
    uint64_t region = uint64_t(walk % 1024) * 512;
    uint64_t ppn = (up ? FAR_BASE : HBM_BASE) + region + (vpn & 0x1ff);
    auto& frame = memory_[ppn];
    for (auto& b : frame) b = uint8_t(rng_());
    return ppn;
  }

  void write_desc(uint64_t va, const RawDesc& d) {
    uint8_t bytes[16];
    for (int i = 0; i < 8; i++) bytes[i] = uint8_t(d.addr >> (8 * i));
    for (int i = 0; i < 4; i++) bytes[8 + i] = uint8_t(d.length >> (8 * i));
    for (int i = 12; i < 15; i++) bytes[i] = uint8_t(rng_());
    bytes[15] = uint8_t((d.type << 4) | d.subtype);
    for (int i = 0; i < 16; i++) *byte_at_va(va + uint64_t(i)) = bytes[i];
  }

  RawDesc read_desc(uint64_t va) {
    RawDesc d;
    uint8_t bytes[16];
    for (int i = 0; i < 16; i++) {
      uint8_t* b = byte_at_va(va + uint64_t(i));
      bytes[i] = b ? *b : 0;
    }
    for (int i = 0; i < 8; i++) d.addr |= uint64_t(bytes[i]) << (8 * i);
    for (int i = 0; i < 4; i++) d.length |= uint32_t(bytes[8 + i]) << (8 * i);
    d.type = bytes[15] >> 4;
    d.subtype = bytes[15] & 0xf;
    return d;
  }

  // the rules of the interface specification, section List format
  static bool rule_ok(const RawDesc& d, bool write, int lba_shift, bool closes, bool in_last_segment) {
    uint64_t lba = uint64_t(1) << lba_shift;
    if (d.subtype != 0) return false;
    switch (d.type) {
      case 0: {
        if (d.addr % lba != 0 || d.length % lba != 0) return false;
        unsigned __int128 end = (unsigned __int128)d.addr + d.length;
        return end <= ((unsigned __int128)1 << 64);
      }
      case 1:
        return !write && d.length % lba == 0;
      case 2:
      case 3:
        return closes && !in_last_segment && d.addr % 16 == 0 && d.length % 16 == 0 && d.length >= 16 &&
               d.length <= 4096 && (d.addr % 4096) + d.length <= 4096;
      default:
        return false;
    }
  }

  // the elements and readable beats of a walk in list order
  void expect_walk(Walk& w) {
    w.expect.clear();
    w.beats.clear();
    uint64_t seg_va = w.first_va;
    uint64_t seg_bytes = uint64_t(w.first_bytes);
    bool seg_last = false;
    uint64_t total = 0;
    uint64_t typed_total = 0;
    bool elements_done = false;
    bool beats_done = false;
    int beat_index = -1;
    uint64_t beat_va = ~uint64_t(0);
    while (!(elements_done && beats_done)) {
      uint64_t count = seg_bytes / 16;
      bool next_known = false;
      uint64_t next_va = 0, next_bytes = 0;
      bool next_last = false;
      for (uint64_t i = 0; i < count; i++) {
        uint64_t va = seg_va + 16 * i;
        if ((va & ~uint64_t(127)) != beat_va) {
          beat_va = va & ~uint64_t(127);
          if (beats_done) break;
          if (typed_total >= w.length) {
            beats_done = true;
            break;
          }
          w.beats.push_back(Beat{beat_va, typed_total});
          beat_index++;
        }
        RawDesc d = read_desc(va);
        bool closes = i + 1 == count;
        bool ok = rule_ok(d, w.write, w.lba_shift, closes, seg_last);
        if (d.subtype == 0 && (d.type == 0 || d.type == 1)) typed_total += d.length;
        if (!elements_done) {
          Element e;
          e.beat = beat_index;
          if (!ok) {
            e.kind = KIND_ERROR;
            e.status = STATUS_INVALID;
            e.detail = DETAIL_SGL_FORMAT;
            w.expect.push_back(e);
            elements_done = true;
          } else if (d.type == 0 || d.type == 1) {
            if (d.length != 0) {
              uint64_t left = w.length - total;
              e.kind = d.type == 0 ? KIND_DATA : KIND_BUCKET;
              e.addr = d.type == 0 ? d.addr : 0;
              e.length = uint32_t(std::min<uint64_t>(d.length, left));
              e.last = d.length >= left;
              total += e.length;
              w.expect.push_back(e);
              if (e.last) elements_done = true;
            }
          } else {
            e.kind = KIND_SEGMENT;
            e.addr = d.addr;
            e.length = d.length;
            e.last = d.type == 3;
            w.expect.push_back(e);
          }
        }
        if (closes && (d.type == 2 || d.type == 3) && ok) {
          next_known = true;
          next_va = d.addr;
          next_bytes = d.length;
          next_last = d.type == 3;
        }
      }
      if (!elements_done && !next_known) {
        // the list ends before the length, or a Segment descriptor broke a rule above
        bool had_error = !w.expect.empty() && w.expect.back().kind == KIND_ERROR;
        if (!had_error) {
          Element e;
          e.kind = KIND_ERROR;
          e.status = STATUS_INVALID;
          e.detail = DETAIL_SGL_LENGTH;
          e.beat = beat_index;
          w.expect.push_back(e);
        }
        elements_done = true;
      }
      if (!next_known) beats_done = true;
      if (elements_done && beats_done) break;
      if (!next_known) break;
      seg_va = next_va;
      seg_bytes = next_bytes;
      seg_last = next_last;
    }
  }

  // a random list for a new walk
  Plan random_plan() {
    Plan p;
    p.write = chance(write_percent);
    p.lba_shift = chance(50) ? 9 : 12;
    uint64_t lba = uint64_t(1) << p.lba_shift;
    int blocks = uniform(1, max_blocks);
    p.length = uint64_t(blocks) * lba;
    bool short_list = chance(short_percent);
    uint64_t want = short_list ? p.length - lba * uint64_t(uniform(0, blocks - 1)) - 1 : p.length;
    if (short_list && want == 0) want = 1;
    uint64_t total = 0;
    bool extra = chance(40);
    bool last_segment_used = false;
    while (true) {
      int room = max_segment_descs;
      int n = uniform(1, room);
      std::vector<RawDesc> seg;
      for (int i = 0; i < n; i++) {
        RawDesc d;
        if (!p.write && chance(bucket_percent)) d.type = 1;
        else d.type = 0;
        uint64_t units = chance(zero_percent) ? 0 : uint64_t(uniform(1, 8));
        d.length = uint32_t(units * lba);
        d.addr = d.type == 0 ? (uint64_t(rng_()) & 0x0000ffffffff0000ull) | (uint64_t(uniform(0, 15)) * lba) : rng_();
        total += d.length;
        seg.push_back(d);
        if (total >= want && !(extra && i + 1 < n)) break;
      }
      bool more = total < want || (extra && chance(30));
      if (short_list && total >= want) more = false;
      if (last_segment_used) more = false;
      if (more && p.segments.size() < 40) {
        RawDesc link;
        link.type = chance(15) ? 3 : 2;
        if (link.type == 3) last_segment_used = true;
        seg.push_back(link);
        p.segments.push_back(seg);
      } else {
        p.segments.push_back(seg);
        break;
      }
    }
    // the block that reached the length is emptied, so the list ends short of it
    if (short_list && total >= p.length) p.segments.back().back().length = 0;
    for (size_t s = 0; s < p.segments.size(); s++) {
      int bytes = int(p.segments[s].size()) * 16;
      p.offsets.push_back(16 * uniform(0, (4096 - bytes) / 16));
      p.page_states.push_back(chance(fault_percent) ? PAGE_FAULT
                              : chance(absent_percent) ? PAGE_ABSENT
                                                      : PAGE_PRESENT);
      p.page_up.push_back(chance(up_page_percent));
    }
    // the first segment is pre-translated by the splitter, so its page is present here
    p.page_states[0] = PAGE_PRESENT;
    p.corrupt = chance(corrupt_percent);
    return p;
  }

  void corrupt(Plan& p) {
    size_t s = size_t(uniform(0, int(p.segments.size()) - 1));
    size_t i = size_t(uniform(0, int(p.segments[s].size()) - 1));
    RawDesc& d = p.segments[s][i];
    uint64_t lba = uint64_t(1) << p.lba_shift;
    bool link = d.type == 2 || d.type == 3;
    switch (uniform(0, 7)) {
      case 0:
        if (!link) d.addr |= lba / 2;
        else d.addr |= 8;
        break;
      case 1:
        if (!link) d.length += uint32_t(lba / 2);
        else d.length = 4112;
        break;
      case 2:
        d.type = uniform(4, 15);
        break;
      case 3:
        d.subtype = uniform(1, 15);
        break;
      case 4:
        if (!link && i + 1 < p.segments[s].size()) d.type = 2;
        else d.type = 1;
        break;
      case 5:
        if (!link) {
          d.type = 0;
          d.addr = ~uint64_t(0) - lba + 1;
          d.length = uint32_t(2 * lba);
        } else {
          d.length = 0;
        }
        break;
      case 6:
        if (link) d.type = d.type == 2 ? 3 : 2;
        else d.type = 1;
        break;
      default:
        if (link) d.length = 4096;
        else d.length = 0;
        break;
    }
  }

  void place(Walk& w, Plan& p) {
    uint64_t region = (uint64_t(w.id) + 1) << 28;
    std::vector<uint64_t> seg_va;
    for (size_t s = 0; s < p.segments.size(); s++) {
      uint64_t vpn = (region >> 12) + uint64_t(s) * 3 + uint64_t(uniform(0, 2));
      Page page;
      page.ppn = new_page(w.id, vpn, p.page_up[s]);
      page.state = p.page_states[s];
      pages_[vpn] = page;
      seg_va.push_back((vpn << 12) + uint64_t(p.offsets[s]));
    }
    for (size_t s = 0; s + 1 < p.segments.size(); s++) {
      RawDesc& link = p.segments[s].back();
      link.addr = seg_va[s + 1];
      link.length = uint32_t(p.segments[s + 1].size() * 16);
    }
    if (p.corrupt) corrupt(p);
    for (size_t s = 0; s < p.segments.size(); s++) {
      for (size_t i = 0; i < p.segments[s].size(); i++) write_desc(seg_va[s] + 16 * i, p.segments[s][i]);
    }
    w.first_va = seg_va[0];
    w.first_bytes = int(p.segments[0].size() * 16);
    w.length = p.length;
    w.write = p.write;
    w.lba_shift = p.lba_shift;
  }

  // outputs of the last edge and the transfers of this cycle
  void observe() {
    Vtb_sgl_top* t = top_.get();
    uint32_t slot_free = t->slot_free;
    uint32_t elem_ready = t->elem_ready;

    // element of last cycle's take
    if (take_pending_ >= 0) {
      if (!t->elem_valid) fail("no element after a take");
      else check_element(take_pending_);
      take_pending_ = -1;
    } else if (t->elem_valid) {
      fail("element without a take");
    }

    // slot_free and drive_full against the walks
    std::array<int, DRIVES> busy_per_drive{};
    for (int s = 0; s < SLOTS; s++) {
      bool free = (slot_free >> s) & 1;
      Walk& w = walks_[s];
      if (!free && !w.active) fail("slot " + std::to_string(s) + " busy without a walk");
      if (!free) busy_per_drive[size_t(slot_drive_[s])]++;
      if (w.active && w.state != WALK_DRAIN && free) fail("slot " + std::to_string(s) + " free during its walk");
      if (w.active && w.state == WALK_DRAIN) {
        // a HIT that meets the finish may be read or dropped
        bool open = w.lookups_open > 0 || w.reads_open > 0;
        if (open && free) fail("slot " + std::to_string(s) + " free with reads or lookups open");
        if (free && !open) {
          w.active = false;
          w.hit_waiting = false;
          walks_done++;
        } else if (!open && !w.hit_waiting && cycle > w.quiet_since + FREE_LIMIT) {
          fail("slot " + std::to_string(s) + " not freed after its walk drained");
        }
      }
      bool ready = (elem_ready >> s) & 1;
      if (ready && (!w.active || w.state == WALK_DRAIN || (w.state == WALK_END && w.ended_by_element)))
        fail("elem_ready on slot " + std::to_string(s) + " after its walk ended");
    }
    for (int d = 0; d < DRIVES; d++) {
      bool full = (t->drive_full >> d) & 1;
      if (full != (busy_per_drive[size_t(d)] >= DRIVE_SLOTS))
        fail("drive_full[" + std::to_string(d) + "] is " + std::to_string(full) + " with " +
             std::to_string(busy_per_drive[size_t(d)]) + " slots");
      if (full) drive_full_cycles++;
      peak_per_drive = std::max(peak_per_drive, busy_per_drive[size_t(d)]);
      if (busy_per_drive[size_t(d)] > DRIVE_SLOTS) fail("more than four slots on a drive");
    }
    elem_ready_last_ = elem_ready;
    slot_free_last_ = slot_free;

    // releases
    if (t->release_mem_valid && chance(release_ready_percent)) {
      t->release_mem_ready = 1;
      take_release(t->release_mem_epoch);
    }
    if (t->release_up_valid && chance(release_ready_percent)) {
      t->release_up_ready = 1;
      take_release(t->release_up_epoch);
    }

    // lookups
    if (t->xlate_req_valid && chance(req_ready_percent)) {
      t->xlate_req_ready = 1;
      take_lookup();
    }

    // reads
    if (t->mem_ar_valid && chance(ar_ready_percent)) {
      t->mem_ar_ready = 1;
      take_read(false, t->mem_ar_id, t->mem_ar_addr, t->mem_ar_len, t->mem_ar_size, 0);
    }
    if (t->up_ar_valid && chance(ar_ready_percent)) {
      t->up_ar_ready = 1;
      take_read(true, t->up_ar_id, t->up_ar_addr, t->up_ar_len, t->up_ar_size, t->up_ar_user);
    }

    // idle
    bool busy_now = t->xlate_req_valid || t->mem_ar_valid || t->up_ar_valid || t->release_mem_valid ||
                    t->release_up_valid || t->elem_valid || slot_free != 0xffffffffu || !lookups_.empty() ||
                    !mem_reads_.empty() || !up_reads_.empty();
    if (busy_now) activity_cycle_ = cycle;
    if (t->idle && (busy_now || cycle < activity_cycle_ + 2)) fail("idle while the walker works");
  }

  void take_release(int epoch) {
    released_[size_t(epoch)]++;
    if (released_[size_t(epoch)] + in_flight_[size_t(epoch)] > hits_[size_t(epoch)])
      fail("epoch " + std::to_string(epoch) + " released ahead of its reads");
  }

  void take_lookup() {
    Vtb_sgl_top* t = top_.get();
    auto lsb = layout(REQ_W);
    const uint32_t* words = reinterpret_cast<const uint32_t*>(t->xlate_req.data());
    int id = int(get_bits(words, lsb[0], 5));
    uint64_t pasid = get_bits(words, lsb[1], 20);
    uint64_t vpn = get_bits(words, lsb[2], 52);
    bool need_write = get_bits(words, lsb[3], 1);
    bool pin = get_bits(words, lsb[4], 1);
    bool fresh = get_bits(words, lsb[5], 1);
    Walk& w = walks_[size_t(id)];
    if (!w.active) {
      fail("lookup for a slot without a walk");
      return;
    }
    if (need_write || pin) fail("segment lookup with need_write or pin");
    if (pasid != w.pasid) fail("segment lookup in the wrong PASID");
    if (w.lookups_open > 0 || w.reads_open > 0 || w.hit_waiting) fail("second lookup or read open on a slot");
    if (fresh != w.fresh_due) fail(std::string("lookup fresh ") + (fresh ? "set" : "clear") + " against the rule");
    w.fresh_due = false;
    if (w.next_read >= int(w.beats.size())) {
      if (getenv("SGL_LOG")) {
        printf("  walk %d length %llu first %llx bytes %d vpn %llx\n", w.id, (unsigned long long)w.length,
               (unsigned long long)w.first_va, w.first_bytes, (unsigned long long)vpn);
        for (const Beat& b : w.beats) printf("  beat %llx before %llu\n", (unsigned long long)b.va, (unsigned long long)b.total_before);
        for (size_t k = 0; k < w.expect.size(); k++)
          printf("  %zu beat %d %s\n", k, w.expect[k].beat, describe(w.expect[k]).c_str());
      }
      fail("lookup for a beat past the list's readable beats, slot " + std::to_string(id));
      return;
    }
    const Beat& b = w.beats[size_t(w.next_read)];
    if (vpn != b.va >> 12) fail("lookup for another page than the next beat's");
    if (w.received < w.next_read) fail("lookup before every earlier beat was received");
    if (b.total_before >= w.length) fail("lookup of a beat past the length");
    if (w.error_beat >= 0) fail("lookup after a read error");
    w.lookups_open++;
    Lookup l;
    l.slot = id;
    l.vpn = vpn;
    l.due = cycle + uint64_t(uniform(xlate_min, xlate_max));
    lookups_.push_back(l);
  }

  void take_read(bool up, int id, uint64_t addr, int len, int size, int user) {
    int slot = id >> 1;
    Walk& w = walks_[size_t(slot)];
    reads++;
    if (len != 0 || size != 7 || (addr & 127) != 0) fail("read not a single aligned 128-byte beat");
    if (up && user != 2) fail("upstream read without ARUSER translated");
    if (!w.active || !w.hit_waiting) {
      fail("read without a HIT for slot " + std::to_string(slot));
      return;
    }
    w.hit_waiting = false;
    if (addr >> 12 != w.hit_ppn) fail("read of another page than its translation");
    bool local = w.hit_ppn >= HBM_BASE && w.hit_ppn < HBM_LIMIT;
    if (up == local) fail("read on the wrong port");
    if (w.state != WALK_DRAIN) {
      const Beat& b = w.beats[size_t(w.answered_beat)];
      if ((addr & 0xfff) != (b.va & 0xfff)) fail("read of another beat than the next in list order");
    }
    w.reads_open++;
    in_flight_[size_t(w.hit_epoch)]++;
    read_epoch_[size_t(slot)] = w.hit_epoch;
    Read r;
    r.id = id;
    r.addr = addr;
    r.up = up;
    r.due = cycle + uint64_t(up ? uniform(up_min, up_max) : uniform(mem_min, mem_max));
    r.resp = chance(error_percent) ? (chance(50) ? 2 : 3) : 0;
    (up ? up_reads_ : mem_reads_).push_back(r);
  }

  void drive_xlate() {
    Vtb_sgl_top* t = top_.get();
    if (cycle % 97 == 0) epoch_ = (epoch_ + 1) % EPOCHS;
    // one response per cycle, any order among those due
    for (size_t i = 0; i < lookups_.size(); i++) {
      if (lookups_[i].due > cycle) continue;
      Lookup l = lookups_[i];
      lookups_.erase(lookups_.begin() + long(i));
      Walk& w = walks_[size_t(l.slot)];
      auto page = pages_.find(l.vpn);
      int result = XLATE_FAULT;
      uint64_t ppn = 0;
      if (page != pages_.end()) {
        if (page->second.state == PAGE_PRESENT) result = XLATE_HIT;
        else if (page->second.state == PAGE_ABSENT) result = XLATE_NOT_PRESENT;
        ppn = page->second.ppn;
      }
      auto lsb = layout(RSP_W);
      uint32_t* words = reinterpret_cast<uint32_t*>(t->xlate_rsp.data());
      put_bits(words, lsb[0], 5, uint64_t(l.slot));
      put_bits(words, lsb[1], 2, uint64_t(result));
      // a larger page answers with its base, and the bits below it are left to the walker
      int size = chance(60) ? 0 : chance(50) ? 1 : 2;
      uint64_t below = size == 0 ? 0 : size == 1 ? 0xf : 0x1ff;
      uint64_t answer = result == XLATE_HIT ? (ppn & ~below) | (uint64_t(rng_()) & below) : uint64_t(rng_());
      put_bits(words, lsb[2], 52, answer);
      put_bits(words, lsb[3], 2, uint64_t(size));
      put_bits(words, lsb[4], 11, uint64_t(rng_()));
      put_bits(words, lsb[5], 2, uint64_t(epoch_));
      t->xlate_rsp_valid = 1;
      w.lookups_open--;
      if (result == XLATE_HIT) {
        hits_[size_t(epoch_)]++;
        w.hit_waiting = true;
        w.hit_ppn = ppn;
        w.hit_epoch = epoch_;
        w.answered_beat = w.next_read;
        if (w.state != WALK_DRAIN) w.next_read++;
      } else {
        w.lookup_answered_np = result == XLATE_NOT_PRESENT;
        w.lookup_answered_fault = result == XLATE_FAULT;
        w.answered_beat = w.next_read;
      }
      w.quiet_since = cycle;
      break;
    }
  }

  void drive_memory() {
    Vtb_sgl_top* t = top_.get();
    for (int port = 0; port < 2; port++) {
      auto& queue = port ? up_reads_ : mem_reads_;
      for (size_t i = 0; i < queue.size(); i++) {
        if (queue[i].due > cycle) continue;
        Read r = queue[i];
        queue.erase(queue.begin() + long(i));
        int slot = r.id >> 1;
        Walk& w = walks_[size_t(slot)];
        uint32_t* words = reinterpret_cast<uint32_t*>(port ? t->up_r_data.data() : t->mem_r_data.data());
        auto frame = memory_.find(r.addr >> 12);
        for (int k = 0; k < 32; k++) {
          uint32_t v = 0;
          for (int b = 0; b < 4; b++) {
            uint8_t byte = frame != memory_.end() ? frame->second[(r.addr & 0xfff) + uint64_t(4 * k + b)] : 0;
            v |= uint32_t(byte) << (8 * b);
          }
          words[k] = v;
        }
        if (port) {
          t->up_r_valid = 1;
          t->up_r_id = uint8_t(r.id);
          t->up_r_resp = uint8_t(r.resp);
        } else {
          t->mem_r_valid = 1;
          t->mem_r_id = uint8_t(r.id);
          t->mem_r_resp = uint8_t(r.resp);
        }
        in_flight_[size_t(read_epoch_[size_t(slot)])]--;
        w.reads_open--;
        w.quiet_since = cycle;
        if (w.state == WALK_DRAIN) {
          discarded_returns++;
        } else if (r.resp != 0) {
          w.error_beat = w.answered_beat;
        } else {
          w.received = w.answered_beat + 1;
          if (w.next_read < int(w.beats.size()) && w.ahead_beat_cycle < 0) note_ahead(w);
        }
        break;
      }
    }
  }

  // the cycle at which a valid Segment descriptor after the cursor became readable
  void note_ahead(Walk& w) {
    for (size_t i = w.cursor; i < w.expect.size(); i++) {
      const Element& e = w.expect[i];
      if (e.kind == KIND_ERROR) return;
      if (e.kind == KIND_SEGMENT && !e.presented) {
        if (e.beat < w.received) w.ahead_beat_cycle = int64_t(cycle);
        return;
      }
    }
  }

  void check_element(int slot) {
    Walk& w = walks_[size_t(slot)];
    Vtb_sgl_top* t = top_.get();
    auto lsb = layout(ELEM_W);
    const uint32_t* words = reinterpret_cast<const uint32_t*>(t->elem.data());
    Element got;
    int got_slot = int(get_bits(words, lsb[0], 5));
    got.kind = int(get_bits(words, lsb[1], 3));
    got.addr = get_bits(words, lsb[2], 64);
    got.length = uint32_t(get_bits(words, lsb[3], 32));
    got.last = get_bits(words, lsb[4], 1);
    got.status = int(get_bits(words, lsb[5], 8));
    got.detail = int(get_bits(words, lsb[6], 8));
    elements++;
    w.taken++;
    if (got_slot != slot) fail("element for another slot");
    while (w.cursor < w.expect.size() && w.expect[w.cursor].presented) w.cursor++;
    std::string where = "slot " + std::to_string(slot) + " walk " + std::to_string(w.id) + " element " +
                        std::to_string(w.taken) + ": ";

    // the first beat not yet consumed in list order
    int consumed_to = w.cursor < w.expect.size() ? w.expect[w.cursor].beat : int(w.beats.size());

    if (got.kind == KIND_SEGMENT) {
      size_t i = w.cursor;
      while (i < w.expect.size() && (w.expect[i].kind == KIND_DATA || w.expect[i].kind == KIND_BUCKET ||
                                     (w.expect[i].kind == KIND_SEGMENT && w.expect[i].presented)))
        i++;
      if (i >= w.expect.size() || w.expect[i].kind != KIND_SEGMENT || w.expect[i].presented) {
        if (getenv("SGL_LOG")) {
          for (size_t k = 0; k < w.expect.size(); k++)
            printf("  %zu beat %d %s%s\n", k, w.expect[k].beat, describe(w.expect[k]).c_str(),
                   k == w.cursor ? " <" : "");
        }
        fail(where + "SEGMENT not expected: " + describe(got));
        return;
      }
      Element& e = w.expect[i];
      if (got.addr != e.addr || got.length != e.length || got.last != e.last)
        fail(where + "SEGMENT " + describe(got) + ", expected " + describe(e));
      if (e.beat >= w.received) fail(where + "SEGMENT before its beat was received");
      e.presented = true;
      if (i != w.cursor) segments_ahead++;
      w.ahead_beat_cycle = -1;
      w.pending_segment_va = e.addr;
      w.pending_segment_bytes = int(e.length);
      w.pending_segment_last = e.last;
      w.segment_due = true;
      w.timer = int64_t(cycle) + uniform(1, 8);
      return;
    }

    // a Segment descriptor readable for a while goes ahead of the rest
    if (w.ahead_beat_cycle >= 0 && int64_t(cycle) > w.ahead_beat_cycle + 12)
      fail(where + "a decoded Segment descriptor was not given priority");

    if (got.kind == KIND_NOT_PRESENT || (got.kind == KIND_ERROR && got.status == STATUS_TRANSLATION_FAULT)) {
      bool np = got.kind == KIND_NOT_PRESENT;
      if (np ? !w.lookup_answered_np : !w.lookup_answered_fault) {
        fail(where + "unexpected " + describe(got));
        return;
      }
      if (consumed_to < w.answered_beat) fail(where + describe(got) + " ahead of elements of earlier beats");
      if (np && got.addr >> 12 != w.beats[size_t(w.answered_beat)].va >> 12)
        fail(where + "NOT_PRESENT on another page");
      if (np) {
        not_present_seen++;
        w.lookup_answered_np = false;
        w.state = WALK_WAIT_PAGE;
        w.timer = int64_t(cycle) + uniform(1, 30);
      } else {
        faults_seen++;
        end_walk(w);
      }
      return;
    }

    if (got.kind == KIND_ERROR && got.status == STATUS_SGL_ERROR) {
      if (w.error_beat < 0) {
        fail(where + "unexpected SGL_ERROR");
        return;
      }
      if (consumed_to < w.error_beat) fail(where + "SGL_ERROR ahead of elements of earlier beats");
      if (w.last_beat_presented >= w.error_beat) fail(where + "SGL_ERROR after elements of its own beat");
      read_errors_seen++;
      end_walk(w);
      return;
    }

    if (w.cursor >= w.expect.size()) {
      fail(where + "element after the walk's last: " + describe(got));
      return;
    }
    Element& e = w.expect[w.cursor];
    if (e.kind == KIND_SEGMENT) {
      fail(where + "got " + describe(got) + " where a SEGMENT was due");
      return;
    }
    if (w.error_beat >= 0 && e.beat >= w.error_beat) fail(where + "element from a beat answered with an error");
    if (got.kind != e.kind || got.addr != e.addr || got.length != e.length || got.last != e.last ||
        got.status != e.status || got.detail != e.detail) {
      fail(where + describe(got) + ", expected " + describe(e));
      return;
    }
    e.presented = true;
    w.cursor++;
    w.last_beat_presented = std::max(w.last_beat_presented, e.beat);
    if (got.kind == KIND_ERROR) {
      if (got.detail == DETAIL_SGL_FORMAT) format_errors++;
      else length_errors++;
      end_walk(w);
    } else if (got.last) {
      w.ended_by_last = true;
      end_walk(w);
    }
  }

  void end_walk(Walk& w, bool after_element = true) {
    w.state = WALK_END;
    w.ended_by_element = after_element;
    w.timer = int64_t(cycle) + uniform(0, finish_delay_max);
  }

  void drive_walks() {
    Vtb_sgl_top* t = top_.get();
    uint32_t slot_free = slot_free_last_;
    uint32_t elem_ready = elem_ready_last_;
    bool segment_sent = false, take_sent = false, resume_sent = false, finish_sent = false;

    std::vector<int> order(SLOTS);
    for (int s = 0; s < SLOTS; s++) order[size_t(s)] = s;
    std::shuffle(order.begin(), order.end(), rng_);
    for (int s : order) {
      Walk& w = walks_[size_t(s)];
      if (!w.active) continue;
      switch (w.state) {
        case WALK_START:
          if (!segment_sent && int64_t(cycle) >= w.timer) {
            if (chance(segment_fault_percent)) {
              end_walk(w, false);
              break;
            }
            send_segment(s, w.first_va, w.first_bytes, false);
            segment_sent = true;
            w.state = WALK_RUN;
          }
          break;
        case WALK_RUN:
          if (w.segment_due && !segment_sent && int64_t(cycle) >= w.timer) {
            w.segment_due = false;
            if (chance(segment_fault_percent)) {
              end_walk(w, false);
              break;
            }
            send_segment(s, w.pending_segment_va, w.pending_segment_bytes, w.pending_segment_last);
            segment_sent = true;
            break;
          }
          if (early_finish_permille > 0 && int(rng_() % 1000) < early_finish_permille) {
            end_walk(w, false);
            break;
          }
          if (!take_sent && cycle >= next_take_ && ((elem_ready >> s) & 1) && chance(take_percent)) {
            next_take_ = cycle + uint64_t(take_gap);
            t->take_valid = 1;
            t->take_slot = uint8_t(s);
            take_pending_ = s;
            take_sent = true;
          }
          break;
        case WALK_WAIT_PAGE:
          if (!resume_sent && !finish_sent && int64_t(cycle) >= w.timer) {
            if (chance(page_fail_percent)) {
              t->finish_valid = 1;
              t->finish_slot = uint8_t(s);
              finish_sent = true;
              to_drain(w);
            } else {
              pages_[w.beats[size_t(w.answered_beat)].va >> 12].state = PAGE_PRESENT;
              t->resume_valid = 1;
              t->resume_slot = uint8_t(s);
              resume_sent = true;
              w.fresh_due = true;
              w.state = WALK_RUN;
            }
          }
          break;
        case WALK_END:
          if (!finish_sent && int64_t(cycle) >= w.timer) {
            t->finish_valid = 1;
            t->finish_slot = uint8_t(s);
            finish_sent = true;
            to_drain(w);
          }
          break;
        default:
          break;
      }
    }

    // new walks on the lowest free slot whose drive is below its cap
    if (walks_started < walks_limit && chance(start_percent)) {
      int drive = fixed_drive ? drive_choice : uniform(0, DRIVES - 1);
      bool full = (t->drive_full >> drive) & 1;
      int slot = -1;
      for (int s = 0; s < SLOTS; s++) {
        if ((slot_free >> s) & 1) {
          slot = s;
          break;
        }
      }
      if (slot >= 0 && !full && !walks_[size_t(slot)].active) begin_walk(slot, drive);
    }
    if (reuse_at_once) {
      // a freed slot is started again in the cycle it shows free
      for (int s = 0; s < SLOTS; s++) {
        if (((slot_free >> s) & 1) && walks_[size_t(s)].reused_from_drain && !walks_[size_t(s)].active &&
            !t->start_valid && walks_started < walks_limit) {
          int drive = walks_[size_t(s)].drive;
          if (!((t->drive_full >> drive) & 1)) {
            begin_walk(s, drive);
            reuse_after_drain++;
          }
        }
      }
    }
  }

  void to_drain(Walk& w) {
    w.state = WALK_DRAIN;
    w.quiet_since = cycle;
    w.reused_from_drain = w.reads_open > 0;
  }

  void send_segment(int slot, uint64_t va, int bytes, bool last) {
    Vtb_sgl_top* t = top_.get();
    auto lsb = layout(SEGMENT_W);
    uint32_t* words = reinterpret_cast<uint32_t*>(t->segment.data());
    put_bits(words, lsb[0], 5, uint64_t(slot));
    put_bits(words, lsb[1], 64, va);
    put_bits(words, lsb[2], 13, uint64_t(bytes));
    put_bits(words, lsb[3], 1, last ? 1 : 0);
    t->segment_valid = 1;
  }

  void begin_walk(int slot, int drive) {
    Vtb_sgl_top* t = top_.get();
    if (t->start_valid) return;
    Walk& w = walks_[size_t(slot)];
    w = Walk{};
    w.active = true;
    w.state = WALK_START;
    w.id = next_walk_id_++;
    w.drive = drive;
    w.pasid = uint32_t(rng_() & 0xfffff);
    Plan p;
    if (!plans.empty()) {
      p = plans.front();
      plans.pop_front();
    } else {
      p = random_plan();
    }
    place(w, p);
    expect_walk(w);
    w.timer = int64_t(cycle) + uniform(1, 6);
    slot_drive_[size_t(slot)] = drive;
    walks_started++;
    auto lsb = layout(START_W);
    uint64_t value = 0;
    auto put = [&](int index, uint64_t v) { value |= (v & ((uint64_t(1) << START_W[size_t(index)]) - 1)) << lsb[size_t(index)]; };
    put(0, uint64_t(slot));
    put(1, uint64_t(drive));
    put(2, w.pasid);
    put(3, w.length);
    put(4, uint64_t(w.lba_shift));
    put(5, w.write ? 1 : 0);
    t->start = value;
    t->start_valid = 1;
  }
};

}  // namespace

namespace {

RawDesc data_block(uint64_t addr, uint32_t length) {
  RawDesc d;
  d.type = 0;
  d.addr = addr;
  d.length = length;
  return d;
}

RawDesc bit_bucket(uint32_t length) {
  RawDesc d;
  d.type = 1;
  d.length = length;
  return d;
}

RawDesc link(int type) {
  RawDesc d;
  d.type = type;
  return d;
}

Bench::Plan plan_of(std::vector<std::vector<RawDesc>> segments, uint64_t length, int lba_shift = 9,
                    bool write = false) {
  Bench::Plan p;
  p.segments = std::move(segments);
  p.length = length;
  p.lba_shift = lba_shift;
  p.write = write;
  for (size_t s = 0; s < p.segments.size(); s++) {
    p.offsets.push_back(int(16 * (s * 5 % 200)));
    p.page_states.push_back(PAGE_PRESENT);
    p.page_up.push_back(s % 2 == 1);
  }
  return p;
}

Result finish(Bench& b) {
  b.drain_and_check();
  Result r;
  char note[400];
  snprintf(note, sizeof note,
           "walks %d, elements %llu, reads %llu, segments ahead %llu, not present %llu, faults %llu, "
           "read errors %llu, format %llu, length %llu, discarded returns %llu, restarts on drain %llu, "
           "cycles %llu",
           b.walks_done, (unsigned long long)b.elements, (unsigned long long)b.reads,
           (unsigned long long)b.segments_ahead, (unsigned long long)b.not_present_seen,
           (unsigned long long)b.faults_seen, (unsigned long long)b.read_errors_seen,
           (unsigned long long)b.format_errors, (unsigned long long)b.length_errors,
           (unsigned long long)b.discarded_returns, (unsigned long long)b.reuse_after_drain,
           (unsigned long long)b.cycle);
  r.note = note;
  if (!b.error.empty()) {
    r.ok = false;
    r.why = b.error;
  }
  return r;
}

Result expect_counts(Bench& b, const std::function<std::string()>& check) {
  Result r = finish(b);
  if (r.ok) {
    std::string why = check();
    if (!why.empty()) {
      r.ok = false;
      r.why = why;
    }
  }
  return r;
}

void run_walks(Bench& b, int walks, uint64_t limit = 400000) {
  b.walks_limit = walks;
  b.run_until([&] { return b.walks_started >= walks; }, limit);
}

Result test_single(uint32_t seed) {
  Bench b(seed);
  b.reset();
  b.plans.push_back(plan_of({{data_block(0x10000, 4096), data_block(0x40000, 512), data_block(0x80000, 1024)}}, 5632));
  run_walks(b, 1);
  return expect_counts(b, [&]() -> std::string {
    if (b.elements != 3) return "3 elements expected, " + std::to_string(b.elements) + " taken";
    return "";
  });
}

Result test_cut(uint32_t seed) {
  Bench b(seed);
  b.reset();
  // the length ends inside the second Data Block; a broken descriptor after it does not count
  RawDesc broken;
  broken.type = 7;
  b.plans.push_back(
      plan_of({{data_block(0x10000, 2048), data_block(0x20000, 4096), broken, data_block(0x30000, 512)}}, 3072));
  b.plans.push_back(plan_of({{data_block(0x10000, 4096), bit_bucket(1024), data_block(0x30000, 4096)}}, 4096 + 1024));
  run_walks(b, 2);
  return expect_counts(b, [&]() -> std::string {
    if (b.format_errors != 0) return "a descriptor after the length failed the walk";
    if (b.elements != 4) return "4 elements expected, " + std::to_string(b.elements) + " taken";
    return "";
  });
}

Result test_segments(uint32_t seed) {
  Bench b(seed);
  b.reset();
  std::vector<std::vector<RawDesc>> segments;
  for (int s = 0; s < 6; s++) {
    std::vector<RawDesc> seg;
    for (int i = 0; i < 9; i++) seg.push_back(data_block(0x100000 * uint64_t(s + 1) + 0x1000 * uint64_t(i), 512));
    seg.push_back(link(s == 4 ? 3 : 2));
    segments.push_back(seg);
  }
  segments.back().pop_back();
  b.plans.push_back(plan_of(segments, 6 * 9 * 512));
  b.take_percent = 20;
  run_walks(b, 1);
  return expect_counts(b, [&]() -> std::string {
    if (b.segments_ahead == 0) return "no SEGMENT was presented ahead of earlier elements";
    return "";
  });
}

Result test_length_short(uint32_t seed) {
  Bench b(seed);
  b.reset();
  b.plans.push_back(plan_of({{data_block(0x10000, 512), bit_bucket(512)}, {data_block(0x20000, 1024)}}, 4096));
  b.plans.back().segments[0].push_back(link(3));
  run_walks(b, 1);
  return expect_counts(b, [&]() -> std::string {
    if (b.length_errors != 1) return "SGL_LENGTH expected";
    return "";
  });
}

// one broken rule of each kind, each at the start of a later segment
Result test_format(uint32_t seed) {
  Bench b(seed);
  b.reset();
  std::vector<RawDesc> bad;
  RawDesc d = data_block(0x10100, 512);
  bad.push_back(d);
  d = data_block(0x10000, 700);
  bad.push_back(d);
  d = data_block(0x10000, 512);
  d.subtype = 1;
  bad.push_back(d);
  d = data_block(0x10000, 512);
  d.type = 9;
  bad.push_back(d);
  d = data_block(~uint64_t(0) - 511, 1024);
  bad.push_back(d);
  d = bit_bucket(512);
  bad.push_back(d);
  d = link(2);
  d.addr = 0x5000;
  d.length = 64;
  bad.push_back(d);
  int index = 0;
  for (const RawDesc& broken : bad) {
    bool write = index == 5;
    std::vector<std::vector<RawDesc>> segments = {{data_block(0x8000, 512), link(2)}, {data_block(0x9000, 512), broken, data_block(0xa000, 512)}};
    b.plans.push_back(plan_of(segments, 8192, 9, write));
    index++;
  }
  // a Segment descriptor in the segment a Last Segment led to, crossing 4 KiB, not a multiple of 16
  for (int k = 0; k < 3; k++) {
    std::vector<std::vector<RawDesc>> segments = {{data_block(0x8000, 512), link(k == 0 ? 3 : 2)},
                                                  {data_block(0x9000, 512), link(2)},
                                                  {data_block(0xa000, 512)}};
    Bench::Plan p = plan_of(segments, 8192);
    if (k == 1) p.offsets[1] = 4096 - 32;
    b.plans.push_back(p);
  }
  run_walks(b, int(b.plans.size()));
  return expect_counts(b, [&]() -> std::string {
    if (b.format_errors < 8) return "8 SGL_FORMAT walks expected, " + std::to_string(b.format_errors) + " seen";
    return "";
  });
}

Result test_buckets(uint32_t seed) {
  Bench b(seed);
  b.reset();
  b.plans.push_back(plan_of({{bit_bucket(0), data_block(0x1000, 0), bit_bucket(4096), bit_bucket(512)}}, 4608));
  b.plans.push_back(plan_of({{data_block(0x1000, 0), link(2)}, {data_block(0x2000, 0), bit_bucket(1024)}}, 1024));
  run_walks(b, 2);
  return expect_counts(b, [&]() -> std::string {
    if (b.elements != 4) return "4 elements expected, " + std::to_string(b.elements) + " taken";
    return "";
  });
}

Result test_random(uint32_t seed, int walks, const std::function<void(Bench&)>& setup) {
  Bench b(seed);
  setup(b);
  b.reset();
  run_walks(b, walks, 2000000);
  return finish(b);
}

Result test_not_present(uint32_t seed) {
  return test_random(seed, 120, [](Bench& b) {
    b.absent_percent = 40;
    b.page_fail_percent = 15;
    b.fault_percent = 5;
    b.max_segment_descs = 6;
  });
}

Result test_read_errors(uint32_t seed) {
  Bench b(seed);
  b.error_percent = 8;
  b.reset();
  run_walks(b, 150, 2000000);
  return expect_counts(b, [&]() -> std::string {
    if (b.read_errors_seen == 0) return "no SGL_ERROR element seen";
    return "";
  });
}

// finish with reads outstanding under long latency, the slot started again as soon as it is free
Result test_late_beats(uint32_t seed) {
  Bench b(seed);
  b.mem_min = 300;
  b.mem_max = 800;
  b.up_min = 500;
  b.up_max = 1200;
  b.early_finish_permille = 3;
  b.reuse_at_once = true;
  b.finish_delay_max = 0;
  b.reset();
  run_walks(b, 300, 3000000);
  return expect_counts(b, [&]() -> std::string {
    if (b.elements == 0) return "no walk got as far as an element";
    if (b.discarded_returns == 0) return "no read returned after its walk's finish";
    if (b.reuse_after_drain == 0) return "no slot was started again right after a drain";
    return "";
  });
}

Result test_drive_cap(uint32_t seed) {
  Bench b(seed);
  b.fixed_drive = true;
  b.drive_choice = 3;
  b.mem_min = 100;
  b.mem_max = 300;
  b.start_percent = 80;
  b.reset();
  run_walks(b, 60, 2000000);
  return expect_counts(b, [&]() -> std::string {
    if (b.drive_full_cycles == 0) return "drive_full never set";
    if (b.peak_per_drive != 4) return "peak of " + std::to_string(b.peak_per_drive) + " slots on the drive";
    return "";
  });
}

Result test_reset(uint32_t seed) {
  Bench b(seed);
  b.absent_percent = 10;
  b.error_percent = 3;
  b.mem_min = 20;
  b.mem_max = 200;
  b.reset();
  for (int round = 0; round < 4 && b.error.empty(); round++) {
    int target = b.walks_started + 40;
    b.walks_limit = target;
    uint64_t stop = b.cycle + uint64_t(200 + 150 * round);
    b.run_until([&] { return b.cycle >= stop; }, 100000);
    if (!b.error.empty()) break;
    b.reset(16);
  }
  run_walks(b, b.walks_started + 30, 1000000);
  return finish(b);
}

// 32 walks of 4 KiB Data Blocks in segments of 32 descriptors in local memory, eight drives,
// and a splitter that spends eight cycles on each element
Result test_throughput(uint32_t seed) {
  Bench b(seed);
  b.take_percent = 100;
  b.take_gap = 8;
  b.start_percent = 100;
  b.mem_min = 60;
  b.mem_max = 100;
  b.xlate_min = 3;
  b.xlate_max = 6;
  b.ar_ready_percent = 100;
  b.req_ready_percent = 100;
  b.release_ready_percent = 100;
  b.reset();
  for (int w = 0; w < 96; w++) {
    std::vector<std::vector<RawDesc>> segments(4);
    for (int s = 0; s < 4; s++) {
      for (int i = 0; i < 31; i++) segments[size_t(s)].push_back(data_block(0x1000000 * uint64_t(w + 1) + 0x2000 * uint64_t(i), 4096));
      if (s < 3) segments[size_t(s)].push_back(link(2));
      else segments[size_t(s)].push_back(data_block(0x3000000, 4096));
    }
    Bench::Plan p = plan_of(segments, uint64_t(4 * 32 - 3) * 4096, 12);
    for (size_t s = 0; s < p.page_up.size(); s++) p.page_up[s] = false;
    b.plans.push_back(p);
  }
  uint64_t begin = b.cycle;
  run_walks(b, 96, 2000000);
  Result r = finish(b);
  double cycles_per_element = b.elements ? double(b.cycle - begin) / double(b.elements) : 0.0;
  char line[120];
  snprintf(line, sizeof line, ", %.1f cycles per element", cycles_per_element);
  r.note += line;
  if (r.ok && (b.elements == 0 || cycles_per_element > 49.0)) {
    r.ok = false;
    r.why = "more than 49 cycles per element" + std::string(line);
  }
  return r;
}

struct Case {
  const char* name;
  std::function<Result()> run;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string suffix;
  std::string only;
  for (int i = 1; i + 1 < argc; i++) {
    if (std::string(argv[i]) == "--suffix") suffix = argv[i + 1];
    if (std::string(argv[i]) == "--test") only = argv[i + 1];
    if (std::string(argv[i]) == "--seed-offset") seed_offset = uint32_t(std::stoul(argv[i + 1]));
  }
  std::vector<Case> cases = {
      {"single", [] { return test_single(1); }},
      {"length_cut", [] { return test_cut(2); }},
      {"segments_ahead", [] { return test_segments(3); }},
      {"length_short", [] { return test_length_short(4); }},
      {"format_rules", [] { return test_format(5); }},
      {"buckets_and_zero", [] { return test_buckets(6); }},
      {"random_1", [] { return test_random(11, 1000, [](Bench&) {}); }},
      {"random_2", [] { return test_random(12, 800, [](Bench& b) { b.corrupt_percent = 40; b.short_percent = 20; }); }},
      {"random_3", [] {
         return test_random(13, 800, [](Bench& b) {
           b.corrupt_percent = 20;
           b.absent_percent = 10;
           b.error_percent = 2;
           b.early_finish_permille = 5;
           b.segment_fault_percent = 5;
         });
       }},
      {"ar_backpressure", [] {
         return test_random(14, 400, [](Bench& b) {
           b.ar_ready_percent = 15;
           b.req_ready_percent = 30;
           b.release_ready_percent = 30;
           b.up_page_percent = 50;
         });
       }},
      {"not_present", [] { return test_not_present(15); }},
      {"read_errors", [] { return test_read_errors(16); }},
      {"late_beats", [] { return test_late_beats(17); }},
      {"drive_cap", [] { return test_drive_cap(18); }},
      {"reset_mid_walk", [] { return test_reset(19); }},
      {"throughput", [] { return test_throughput(20); }},
  };
  int passed = 0, failed = 0;
  for (const Case& c : cases) {
    if (!only.empty() && only != c.name) continue;
    Result r = c.run();
    if (r.ok) {
      printf("PASS %s%s\n", c.name, suffix.c_str());
      printf("  %s\n", r.note.c_str());
      passed++;
    } else {
      printf("FAIL %s%s %s\n", c.name, suffix.c_str(), r.why.c_str());
      failed++;
    }
    fflush(stdout);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
