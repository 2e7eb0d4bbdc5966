#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "Vtb_inb_top.h"
#include "verilated.h"

namespace {

constexpr int kDrives = 8;
constexpr uint64_t kAperture = 0x40000000ull;  // 128 MiB aligned
constexpr uint64_t kHbmBase = 0x100000ull;      // pages
constexpr uint64_t kHbmLimit = 0x200000ull;
constexpr int kTimeout = 256;
constexpr int kOkay = 0, kSlverr = 2, kDecerr = 3;
constexpr int kHit = 0, kNotPresent = 2, kFault = 3;
constexpr int kOpcodeWrite = 0x01, kOpcodeRead = 0x02;
#ifdef INB_WRITE_PATH
constexpr bool kWritePath = true;
#else
constexpr bool kWritePath = false;
#endif

struct Rng {
  uint64_t s;
  explicit Rng(uint64_t seed) : s(seed * 0x9e3779b97f4a7c15ull + 1) {}
  uint64_t next() {
    s ^= s << 13;
    s ^= s >> 7;
    s ^= s << 17;
    return s;
  }
  uint32_t below(uint32_t n) { return n ? uint32_t(next() % n) : 0; }
  bool chance(int pct) { return below(100) < uint32_t(pct); }
};

uint8_t pattern(uint64_t serial, int beat, int lane) {
  uint64_t x = serial * 0x100000001b3ull ^ (uint64_t(beat) << 8) ^ uint64_t(lane);
  x ^= x >> 29;
  x *= 0xbf58476d1ce4e5b9ull;
  x ^= x >> 32;
  return uint8_t(x);
}

template <typename W>
void set_byte(W& w, int i, uint8_t v) {
  w[i / 4] = (w[i / 4] & ~(0xffu << (8 * (i % 4)))) | (uint32_t(v) << (8 * (i % 4)));
}
template <typename W>
uint8_t get_byte(const W& w, int i) {
  return uint8_t(w[i / 4] >> (8 * (i % 4)));
}
template <typename W>
void set_bit(W& w, int i, bool v) {
  if (v) w[i / 32] |= 1u << (i % 32);
  else w[i / 32] &= ~(1u << (i % 32));
}
template <typename W>
bool get_bit(const W& w, int i) {
  return (w[i / 32] >> (i % 32)) & 1;
}

struct Beat {
  uint8_t data[128];
  bool strb[128];
};

struct WriteBurst {
  uint64_t serial;
  uint8_t id;
  uint64_t addr;
  uint8_t len, size, burst;
  uint16_t user;
  std::vector<Beat> beats;
};

struct ReadBurst {
  uint8_t id;
  uint64_t addr;
  uint8_t len, size, burst;
  uint16_t user;
};

struct Command {
  uint64_t serial;
  int tag = -1;
  bool live = false;
  bool write = false;  // a WRITE command: the drive reads its data window
  bool sgl = false;    // an SGL data pointer: the command has no PRP list
  int drive;
  uint64_t va;
  uint32_t length;
  uint32_t pasid;
  int page_size;
  bool tainted = false;
  bool armed = false;
  bool done = false;
  int generation = 0;
  uint64_t written = 0;       // cycle of its tag_write
  uint64_t offered = 0;       // first cycle its fence_done was offered
  bool aborted = false;
  uint64_t abort_cycle = 0;   // handshake of the abort mark that took effect
  int replay_seen = -1;
};

struct Expected {
  uint8_t value;
  uint64_t command;
  uint64_t burst;
  bool landed = false;
  bool optional = false;  // write raced its fence: refused or counted
};

struct OutBurst {
  uint8_t id;
  uint64_t addr;
  int len;
  int user;
  std::vector<Beat> beats;
  bool seen_w_last = false;
};

struct PendingB {
  uint64_t due;
  uint8_t id;
  int resp;
  uint64_t command;
};

struct Fill {
  uint64_t due;
  uint64_t miss_cycle;
  uint64_t owner;
  uint16_t ticket;
  int result;
  uint64_t ppn;
  int epoch;
};

struct Policy {
  int hit_pct = 100;
  int fault_pct = 0;  // of misses
  int not_present_pct = 0;
  int fill_min = 5, fill_max = 40;
  int slow_fill_pct = 0;  // fills beyond the timeout
  int miss_ready_pct = 100;
  int aw_ready_pct = 100, w_ready_pct = 100;
  int b_min = 2, b_max = 30;
  int b_error_pct = 0;
  int bready_pct = 100, rready_pct = 100, cqe_ready_pct = 100;
  int read_ready_pct = 100, rdata_pct = 100, fence_ready_pct = 100;
  int miss_tag = -1;  // lookups for this tag always miss, others always hit
  int abort_pct = 0;    // per cycle, an abort mark for a random known tag
  int contain_pct = 0;  // per cycle, one drive's contained bit flips
  // write-path model
  int source_ready_pct = 100, source_data_pct = 100;
  int source_refuse_pct = 0, source_error_pct = 0;  // per read, per beat
  bool check_discard = true;
};

// a data-window read forwarded to the write path, and the beats the write-path model returned
struct SourceRead {
  uint8_t id;
  int stream, tag;
  uint32_t offset;
  int len;
  bool discard;
  bool refused = false;
  std::vector<std::array<uint32_t, 32>> data;
  std::vector<int> resp;
};

struct PendingAbort {
  int tag;
  int generation;
  uint64_t cycle;
};

struct BExpect {
  uint8_t id;
  int resp;
  bool either;
  uint64_t burst;
};

class Bench {
 public:
  std::unique_ptr<Vtb_inb_top> dut;
  Rng rng;
  Policy policy;
  uint64_t cycle = 0;
  // no test needs more cycles than this, so reaching it means a hang
  static constexpr uint64_t kWatchdogCycles = 4000000;
  struct WatchdogExpired {};
  // a test ends at the first cycle after a failed check, so a broken design fails quickly
  struct Stopped {};
  std::vector<std::string> errors;

  // configuration seen by the unit
  bool drive_on[kDrives];
  uint16_t requester[kDrives];
  int depth_m1[kDrives];
  uint64_t aperture = kAperture;

  // model state
  std::map<int, Command> tags;
  std::map<uint64_t, Command*> by_serial;
  std::map<std::pair<uint32_t, uint64_t>, uint64_t> region_owner;  // (pasid, va >> 17) -> serial
  uint64_t next_serial = 1;
  std::map<std::pair<int, uint64_t>, Expected> expect;  // (route, physical byte)
  std::set<uint64_t> bursts_out;                        // input bursts seen at an output
  std::deque<WriteBurst> aw_queue;
  std::deque<std::pair<WriteBurst, int>> w_queue;  // burst, next beat
  std::deque<BExpect> b_expect;
  std::set<uint64_t> refused_racers;
  uint64_t releases = 0;
  int w_bursts_done = 0, b_seen = 0;
  std::deque<ReadBurst> ar_queue;
  std::deque<std::tuple<uint8_t, uint64_t, int>> read_expect;  // id, offset, len for sub
  // id, resp, forwarded to the submission engine, request key, or the write-path read
  std::deque<std::tuple<uint8_t, int, bool, uint64_t, std::shared_ptr<SourceRead>>> r_expect;
  std::deque<std::shared_ptr<SourceRead>> source_expect;   // judged, not yet on wrp_read
  std::deque<std::shared_ptr<SourceRead>> source_pending;  // taken, beats to return
  bool source_offering = false;
  std::deque<std::pair<int, int>> read_mark_queue;  // tag, generation
  std::vector<PendingAbort> waiting_read_marks;  // taken beside an abort mark, handshake cycle
  std::vector<PendingAbort> pending_read_marks;  // cycle of the generation read
  uint64_t source_reads = 0, read_marks_taken = 0;
  std::deque<std::vector<std::array<uint32_t, 32>>> r_data_expect;
  std::deque<std::tuple<uint8_t, uint64_t, int, int>> sub_pending;  // accepted reads: id offset len next
  int r_beat = 0;
  bool sub_offering = false;
  std::deque<std::tuple<int, int, int, std::vector<uint8_t>>> cqe_expect;
  std::deque<std::pair<int, int>> fence_queue;  // tag, bursts that must be written first
  int bursts_sent = 0;
  uint64_t expected_rejects = 0, rejects = 0, replay_marks = 0;
  int64_t epoch_count[4] = {0, 0, 0, 0};
  int current_epoch = 0;
  std::vector<Fill> fills;
  std::map<uint16_t, bool> ticket_open;
  std::deque<OutBurst> out_aw[2];
  std::deque<Beat> out_w[2];
  std::deque<bool> out_w_last[2];
  std::vector<PendingB> pending_b[2];
  std::map<uint8_t, uint64_t> out_id_command[2];
  std::map<uint64_t, int> out_outstanding;  // per command
  uint64_t wready_low = 0, wvalid_cycles = 0;
  bool measuring = false;
  std::function<void()> on_cycle;
  // recovery neighbour
  std::deque<std::pair<int, int>> abort_queue;  // tag, generation
  std::vector<PendingAbort> pending_aborts;
  std::map<int, int> next_generation;
  uint64_t aborts_sent = 0, aborts_taken = 0;
  uint8_t contained = 0, contained_prev = 0;

  explicit Bench(uint64_t seed) : dut(new Vtb_inb_top), rng(seed) {
    for (int d = 0; d < kDrives; d++) {
      drive_on[d] = true;
      requester[d] = uint16_t(0x100 + 3 * d);
      depth_m1[d] = 15 + 16 * d;
    }
  }

  void fail(const std::string& what) {
    if (errors.size() < 8) errors.push_back("cycle " + std::to_string(cycle) + ": " + what);
  }

  // The simulator ignores later assertion failures while gotFinish is set, so both flags are
  // cleared once the failure is recorded. Its own message names the assertion.
  void rising_edge() {
    dut->clk = 1;
    dut->eval();
    VerilatedContext* context = Verilated::threadContextp();
    if (context->gotError()) {
      fail("assertion failed in the checker");
      context->gotError(false);
      context->gotFinish(false);
    }
  }

  // translation agent view: page base of a virtual page
  static uint64_t page_base(uint32_t pasid, uint64_t vpn, int size) {
    int shift = size == 1 ? 4 : size == 2 ? 9 : 0;
    // odd multiplier keeps distinct pages on distinct frames
    uint64_t page = (vpn >> shift) + pasid;
    uint64_t x = (page * 0x9e3779b1ull) & ((1ull << (20 - shift)) - 1);
    bool local = ((page * 0x2545f491ull) >> 7) & 1;
    return (local ? kHbmBase : 0x3000000ull) + (x << shift);
  }
  // the ATC answers with the 4 KiB page that holds the address
  static uint64_t page_4k(uint32_t pasid, uint64_t vpn, int size) {
    return physical(pasid, vpn << 12, size) >> 12;
  }
  static uint64_t physical(uint32_t pasid, uint64_t va, int size) {
    uint64_t mask = size == 1 ? 0xffff : size == 2 ? 0x1fffff : 0xfff;
    return (page_base(pasid, va >> 12, size) << 12) | (va & mask);
  }

  void apply_config() {
    dut->aperture_base = aperture >> 27;
    dut->hbm_base = kHbmBase;
    dut->hbm_limit = kHbmLimit;
    uint32_t en = 0;
    uint64_t depth = 0;
    for (int d = 0; d < kDrives; d++) {
      if (drive_on[d]) en |= 1u << d;
      depth |= uint64_t(depth_m1[d]) << (8 * d);
      dut->drive_requester[d / 2] = (dut->drive_requester[d / 2] & ~(0xffffu << (16 * (d % 2)))) |
                                    (uint32_t(requester[d]) << (16 * (d % 2)));
    }
    dut->drive_enable = en;
    dut->drive_depth_m1 = depth;
  }

  void clear_inputs() {
    dut->s_axi_awvalid = 0;
    dut->s_axi_wvalid = 0;
    dut->s_axi_arvalid = 0;
    dut->tag_write_valid = 0;
    dut->fill_valid = 0;
    dut->fence_arm_valid = 0;
    dut->rdata_valid = 0;
    dut->mem_b_valid = 0;
    dut->up_b_valid = 0;
    dut->abort_mark_valid = 0;
    dut->wrp_read_ready = 0;
    dut->wrp_rdata_valid = 0;
    dut->read_mark_valid = 0;
    dut->tag_write_opcode = kOpcodeRead;
  }

  void forget_traffic() {
    tags.clear();
    by_serial.clear();
    region_owner.clear();
    expect.clear();
    bursts_out.clear();
    aw_queue.clear();
    w_queue.clear();
    b_expect.clear();
    refused_racers.clear();
    ar_queue.clear();
    read_expect.clear();
    r_expect.clear();
    source_expect.clear();
    source_pending.clear();
    source_offering = false;
    read_mark_queue.clear();
    waiting_read_marks.clear();
    pending_read_marks.clear();
    r_data_expect.clear();
    sub_pending.clear();
    r_beat = 0;
    sub_offering = false;
    cqe_expect.clear();
    fence_queue.clear();
    abort_queue.clear();
    pending_aborts.clear();
    fills.clear();
    ticket_open.clear();
    for (int m = 0; m < 2; m++) {
      out_aw[m].clear();
      out_w[m].clear();
      out_w_last[m].clear();
      pending_b[m].clear();
      out_id_command[m].clear();
    }
    out_outstanding.clear();
    w_bursts_done = b_seen = bursts_sent = 0;
    for (auto& e : epoch_count) e = 0;
  }

  void reset(int cycles) {
    forget_traffic();
    clear_inputs();
    apply_config();
    dut->rst_n = 0;
    contained = contained_prev = 0;
    dut->contained = 0;
    // the unit registers rst_n, so it is quiet from the second edge with rst_n low until the
    // second edge with rst_n high, and the next cycle is the first cycle after reset
    for (int i = 0; i < cycles + 2; i++) {
      if (i == cycles) dut->rst_n = 1;
      dut->clk = 0;
      dut->eval();
      if (i > 1) check_quiet();
      rising_edge();
      cycle++;
    }
  }

  void check_quiet() {
    if (dut->s_axi_awready || dut->s_axi_wready || dut->s_axi_bvalid || dut->s_axi_arready ||
        dut->s_axi_rvalid || dut->lookup_valid || dut->miss_valid || dut->release_mem_valid ||
        dut->release_up_valid || dut->fence_arm_ready || dut->fence_done_valid || dut->cqe_valid ||
        dut->read_valid || dut->rdata_ready || dut->mem_aw_valid || dut->mem_w_valid ||
        dut->up_aw_valid || dut->up_w_valid || dut->abort_mark_ready || dut->wrp_read_valid ||
        dut->wrp_rdata_ready || dut->read_mark_ready)
      fail("valid or ready output high during reset");
  }

  // commands
  Command& open_command(int tag, int drive, uint32_t offset, uint32_t length, int page_size,
                        uint32_t pasid = 17, int generation = -1) {
    Command& c = tags[tag];
    c = Command();
    c.generation = generation >= 0 ? generation : next_generation[tag];
    next_generation[tag] = (c.generation + 1) & 63;
    c.written = cycle;
    c.serial = next_serial++;
    c.tag = tag;
    c.live = true;
    c.drive = drive;
    uint64_t region = 0x7f0000000ull + (c.serial << 4) + (page_size == 2 ? 0 : 0);
    c.va = (region << 17) | offset;
    c.length = length;
    c.pasid = pasid;
    c.page_size = page_size;
    c.write = open_write;
    c.sgl = open_sgl;
    by_serial[c.serial] = &c;
    region_owner[{pasid, c.va >> 17}] = c.serial;
    dut->tag_write_valid = 1;
    dut->tag_write_tag = tag;
    dut->tag_write_drive = drive;
    dut->tag_write_va = c.va;
    dut->tag_write_length = length;
    dut->tag_write_pasid = pasid;
    dut->tag_write_page_size = page_size;
    dut->tag_write_generation = c.generation;
    dut->tag_write_opcode = open_write ? kOpcodeWrite : kOpcodeRead;
    dut->tag_write_sgl = open_sgl;
    step();
    dut->tag_write_valid = 0;
    return c;
  }

  bool open_write = false;
  bool open_sgl = false;
  Command& open_sgl_command(int tag, int drive, uint32_t offset, uint32_t length, int page_size) {
    open_sgl = true;
    Command& c = open_command(tag, drive, offset, length, page_size);
    open_sgl = false;
    return c;
  }
  Command& open_write_command(int tag, int drive, uint32_t offset, uint32_t length, int page_size,
                              uint32_t pasid = 17, int generation = -1) {
    open_write = true;
    Command& c = open_command(tag, drive, offset, length, page_size, pasid, generation);
    open_write = false;
    return c;
  }

  WriteBurst make_write(int drive, uint64_t addr, int len, uint64_t strobe_seed = 0) {
    WriteBurst b;
    b.serial = next_serial++;
    b.id = uint8_t(rng.below(256));
    b.addr = addr;
    b.len = uint8_t(len);
    b.size = 7;
    b.burst = 1;
    b.user = drive >= 0 ? requester[drive] : 0x7777;
    for (int k = 0; k <= len; k++) {
      Beat beat;
      for (int j = 0; j < 128; j++) {
        beat.data[j] = pattern(b.serial, k, j);
        beat.strb[j] = strobe_seed ? ((strobe_seed >> ((j + k) % 64)) & 1) : true;
      }
      b.beats.push_back(beat);
    }
    if (len > 15) b.beats.resize(len + 1);
    return b;
  }

  uint64_t data_addr(int tag, uint32_t offset) const {
    return aperture + (uint64_t(tag) << 17) + offset;
  }
  uint64_t chunk_addr(int drive, uint32_t offset) const {
    return aperture + (uint64_t(1016 + drive) << 17) + 0x10000 + offset;
  }

  void send_write(const WriteBurst& b) {
    bursts_sent++;
    aw_queue.push_back(b);
    w_queue.push_back({b, 0});
  }

  // the specified outcome of a write, judged when its AW is accepted
  void judge_write(const WriteBurst& b) {
    int resp = kOkay;
    bool either = false;
    int requester_drive = -1;
    for (int d = kDrives - 1; d >= 0; d--)
      if (drive_on[d] && requester[d] == b.user) requester_drive = d;
    uint64_t off = b.addr - aperture;
    bool legal = b.burst == 1 && b.size == 7 && b.len <= 3 && ((b.addr >> 7) & 31) + b.len <= 31;
    if ((b.addr >> 27) != (aperture >> 27)) {
      resp = kDecerr;
    } else if (requester_drive < 0 || !legal || ((contained_prev >> requester_drive) & 1)) {
      resp = kSlverr;
    } else {
      int tag = int(off >> 17);
      uint32_t woff = uint32_t(off & 0x1ffff);
      if (tag >= 1016 && (woff & 0x10000)) {
        int d = tag - 1016;
        uint32_t co = woff & 0xffff;
        bool cq = (co >= 0x2000 && co < 0x2800) || (co >= 0x4000 && co < 0x4080);
        if (d != requester_drive || !cq) {
          resp = kSlverr;
        } else {
          std::vector<std::tuple<int, int, int, std::vector<uint8_t>>> entries;
          for (int k = 0; k <= b.len && resp == kOkay; k++) {
            uint32_t beat = ((co >> 7) + k) << 7;
            bool io = beat >= 0x2000 && beat < 0x2800, admin = beat == 0x4000;
            for (int e = 0; e < 8; e++) {
              int set = 0;
              for (int j = 0; j < 16; j++) set += b.beats[k].strb[16 * e + j];
              if (set == 0) continue;
              int slot = admin ? e : int((beat - 0x2000) / 16) + e;
              if (set != 16 || (!io && !admin) || (io && slot > depth_m1[d])) {
                resp = kSlverr;
                break;
              }
              std::vector<uint8_t> v(b.beats[k].data + 16 * e, b.beats[k].data + 16 * e + 16);
              entries.push_back({d, admin, slot, v});
            }
          }
          if (resp == kOkay)
            for (auto& e : entries) cqe_expect.push_back(e);
        }
      } else {
        auto it = tags.find(tag);
        uint64_t span_last = (woff & ~127u) + 128u * (b.len + 1) - 1;
        if (it == tags.end() || !it->second.live || it->second.drive != requester_drive ||
            woff < (it->second.va & 0x1ffff) || span_last >= (it->second.va & 0x1ffff) + it->second.length ||
            (kWritePath && it->second.write)) {
          resp = kSlverr;
        } else {
          Command& c = it->second;
          // an abort mark handshaked in an earlier cycle discards the write, fence or not
          if (c.aborted && cycle > c.abort_cycle) {
            b_expect.push_back({b.id, kOkay, false, b.serial});
            return;
          }
          bool fence_now = dut->fence_arm_valid && dut->fence_arm_ready && int(dut->fence_arm_tag) == tag;
          bool fence_queued = false;
          for (auto& [t, n] : fence_queue) fence_queued = fence_queued || t == tag;
          if (c.armed || fence_now) {
            resp = kSlverr;
            expected_rejects++;
            b_expect.push_back({b.id, resp, false, b.serial});
            return;
          }
          either = fence_queued;
          for (int k = 0; k <= b.len; k++) {
            for (int j = 0; j < 128; j++) {
              if (!b.beats[k].strb[j]) continue;
              uint64_t va = (c.va & ~0x1ffffull) | (((woff & ~127u) + 128u * k + j) & 0x1ffff);
              uint64_t pa = physical(c.pasid, va, c.page_size);
              int route = ((pa >> 12) >= kHbmBase && (pa >> 12) < kHbmLimit) ? 0 : 1;
              auto key = std::make_pair(route, pa);
              if (expect.count(key)) fail("test wrote one physical byte twice");
              expect[key] = Expected{b.beats[k].data[j], c.serial, b.serial, false, either};
            }
          }
        }
      }
    }
    if (resp != kOkay) expected_rejects++;
    b_expect.push_back({b.id, resp, either, b.serial});
  }

  void send_read(int drive, uint64_t addr, int len, int size = 7, int burst = 1) {
    ReadBurst r{uint8_t(rng.below(256)), addr, uint8_t(len), uint8_t(size), uint8_t(burst),
                uint16_t(drive >= 0 ? requester[drive] : 0x7777)};
    ar_queue.push_back(r);
  }

  void judge_read(const ReadBurst& r) {
    int resp = kSlverr;
    bool forward = false;
    int requester_drive = -1;
    for (int d = kDrives - 1; d >= 0; d--)
      if (drive_on[d] && requester[d] == r.user) requester_drive = d;
    uint64_t off = r.addr - aperture;
    bool legal = r.burst == 1 && r.size == 7 && r.len <= 3 && ((r.addr >> 7) & 31) + r.len <= 31;
    if ((r.addr >> 27) != (aperture >> 27)) {
      resp = kDecerr;
    } else if (requester_drive >= 0 && legal && !((contained_prev >> requester_drive) & 1)) {
      int tag = int(off >> 17);
      uint32_t woff = uint32_t(off & 0x1ffff);
      if (tag >= 1016 && (woff & 0x10000)) {
        int d = tag - 1016;
        uint32_t co = woff & 0xffff;
        uint32_t last_beat = ((co >> 7) + r.len) << 7;
        if (co < 0x2000 && d == requester_drive) {
          forward = (co / 64) <= uint32_t(depth_m1[d]) && (last_beat / 64) <= uint32_t(depth_m1[d]);
        } else if (co >= 0x3000 && co < 0x3200 && d == requester_drive) {
          forward = last_beat < 0x3200;
        } else if (co >= 0x8000) {
          forward = true;
          for (uint32_t beat = co & ~127u; beat <= last_beat; beat += 128) {
            int t = d * 128 + int((beat - 0x8000) / 256);
            auto it = tags.find(t);
            if (it == tags.end() || !it->second.live || it->second.drive != requester_drive || it->second.sgl) {
              forward = false;
            }
          }
        }
      }
      if (forward) resp = kOkay;
      // the read-write build forwards data-window reads of a live tag of the requester
      auto it = tags.find(tag);
      if (kWritePath && !(tag >= 1016 && (woff & 0x10000)) && it != tags.end() && it->second.live &&
          it->second.drive == requester_drive) {
        auto s = std::make_shared<SourceRead>();
        s->id = r.id;
        s->stream = requester_drive;
        s->tag = tag;
        s->offset = woff;
        s->len = r.len;
        s->discard = it->second.tainted || it->second.aborted;
        source_expect.push_back(s);
        r_expect.push_back({r.id, kOkay, false, off, s});
        return;
      }
    }
    if (!forward) expected_rejects++;
    r_expect.push_back({r.id, resp, forward, off, nullptr});
    if (forward) read_expect.push_back({r.id, off, r.len});
  }

  static void source_beat(const SourceRead& s, int k, std::array<uint32_t, 32>& w) {
    for (int i = 0; i < 32; i++)
      w[i] = uint32_t(pattern((uint64_t(s.tag) << 17) + s.offset + 3, k, i) * 0x01000193u) ^ uint32_t(s.id);
  }
  void send_read_mark(int tag, int generation) { read_mark_queue.push_back({tag, generation & 63}); }

  // A read mark reads the generation in the first cycle from its handshake on without an abort
  // mark handshake and is compared in the next. For the live generation it marks the command for
  // replay, as a taint does.
  void resolve_read_marks() {
    for (size_t i = 0; i < pending_read_marks.size();) {
      PendingAbort a = pending_read_marks[i];
      if (a.cycle + 1 != cycle) {
        i++;
        continue;
      }
      pending_read_marks.erase(pending_read_marks.begin() + i);
      auto it = tags.find(a.tag);
      if (it == tags.end()) continue;
      Command& c = it->second;
      bool offered = c.offered != 0 || (dut->fence_done_valid && int(dut->fence_done_tag) == a.tag);
      bool live = c.live && !c.done && !offered && c.written < cycle;
      if (live && c.generation == a.generation) {
        c.tainted = true;
        read_marks_taken++;
      }
    }
  }

  static void sub_beat(uint64_t offset, int k, std::array<uint32_t, 32>& w) {
    for (int i = 0; i < 32; i++) w[i] = uint32_t(pattern(offset + 7, k, i) * 0x01010101u) ^ uint32_t(i);
  }

  void arm_fence(int tag) { fence_queue.push_back({tag, bursts_sent}); }
  void send_abort(int tag, int generation) { abort_queue.push_back({tag, generation & 63}); }

  // random recovery events
  void recovery_events() {
    if (policy.abort_pct && rng.chance(policy.abort_pct) && !tags.empty()) {
      auto it = tags.begin();
      std::advance(it, rng.below(uint32_t(tags.size())));
      send_abort(it->first, it->second.generation - int(rng.below(2)));
    }
    if (policy.contain_pct && rng.chance(policy.contain_pct)) contained ^= uint8_t(1u << rng.below(kDrives));
  }

  // a mark takes effect in the cycle after its handshake if the tag's live command has its
  // generation; a tag_write in that cycle wins, and the tag stops being live when its fence_done
  // is first offered
  void resolve_aborts() {
    for (size_t i = 0; i < pending_aborts.size();) {
      PendingAbort a = pending_aborts[i];
      if (a.cycle + 1 != cycle) {
        i++;
        continue;
      }
      pending_aborts.erase(pending_aborts.begin() + i);
      auto it = tags.find(a.tag);
      if (it == tags.end()) continue;
      Command& c = it->second;
      bool offered = c.offered != 0 || (dut->fence_done_valid && int(dut->fence_done_tag) == a.tag);
      bool live = c.live && !c.done && !offered && c.written < cycle;
      if (live && c.generation == a.generation && !c.aborted) {
        c.aborted = true;
        c.abort_cycle = a.cycle;
        aborts_taken++;
      }
    }
  }

  // one clock cycle: drive, settle, sample, edge
  void step() {
    if (!errors.empty()) throw Stopped{};
    if (cycle >= kWatchdogCycles) {
      fail("watchdog: cycle limit reached");
      throw WatchdogExpired{};
    }
    apply_config();
    // inbound stimulus
    if (!aw_queue.empty()) {
      const WriteBurst& b = aw_queue.front();
      dut->s_axi_awvalid = 1;
      dut->s_axi_awid = b.id;
      dut->s_axi_awaddr = b.addr;
      dut->s_axi_awlen = b.len;
      dut->s_axi_awsize = b.size;
      dut->s_axi_awburst = b.burst;
      dut->s_axi_awuser = b.user;
    } else {
      dut->s_axi_awvalid = 0;
    }
    if (!w_queue.empty()) {
      auto& [b, k] = w_queue.front();
      dut->s_axi_wvalid = 1;
      for (int j = 0; j < 128; j++) {
        set_byte(dut->s_axi_wdata, j, b.beats[k].data[j]);
        set_bit(dut->s_axi_wstrb, j, b.beats[k].strb[j]);
      }
      dut->s_axi_wlast = k == int(b.beats.size()) - 1;
    } else {
      dut->s_axi_wvalid = 0;
    }
    if (!ar_queue.empty()) {
      const ReadBurst& r = ar_queue.front();
      dut->s_axi_arvalid = 1;
      dut->s_axi_arid = r.id;
      dut->s_axi_araddr = r.addr;
      dut->s_axi_arlen = r.len;
      dut->s_axi_arsize = r.size;
      dut->s_axi_arburst = r.burst;
      dut->s_axi_aruser = r.user;
    } else {
      dut->s_axi_arvalid = 0;
    }
    dut->s_axi_bready = rng.chance(policy.bready_pct);
    dut->s_axi_rready = rng.chance(policy.rready_pct);
    dut->cqe_ready = rng.chance(policy.cqe_ready_pct);
    dut->fence_done_ready = rng.chance(policy.fence_ready_pct);
    dut->read_ready = rng.chance(policy.read_ready_pct);
    dut->miss_ready = rng.chance(policy.miss_ready_pct);
    dut->release_mem_ready = 1;
    dut->release_up_ready = 1;
    dut->mem_aw_ready = rng.chance(policy.aw_ready_pct);
    dut->up_aw_ready = rng.chance(policy.aw_ready_pct);
    dut->mem_w_ready = rng.chance(policy.w_ready_pct);
    dut->up_w_ready = rng.chance(policy.w_ready_pct);
    recovery_events();
    dut->contained = contained;
    if (!abort_queue.empty()) {
      dut->abort_mark_valid = 1;
      dut->abort_mark_tag = abort_queue.front().first;
      dut->abort_mark_generation = abort_queue.front().second;
    } else {
      dut->abort_mark_valid = 0;
    }
    if (!fence_queue.empty() && w_bursts_done >= fence_queue.front().second) {
      dut->fence_arm_valid = 1;
      dut->fence_arm_tag = fence_queue.front().first;
    } else {
      dut->fence_arm_valid = 0;
    }
    // a burst still without its fill 257 cycles after the miss is discarded
    for (auto& f : fills)
      if (cycle - f.miss_cycle == uint64_t(kTimeout) + 1) taint(f.owner);
    // fills due this cycle, one at a time
    dut->fill_valid = 0;
    for (size_t i = 0; i < fills.size(); i++) {
      if (fills[i].due <= cycle) {
        dut->fill_valid = 1;
        dut->fill_ticket = fills[i].ticket;
        dut->fill_result = fills[i].result;
        dut->fill_ppn = fills[i].ppn;
        dut->fill_epoch = fills[i].epoch;
        if (fills[i].result == kHit) epoch_count[fills[i].epoch]++;
        if (fills[i].result != kHit || cycle - fills[i].miss_cycle > uint64_t(kTimeout)) taint(fills[i].owner);
        ticket_open.erase(fills[i].ticket);
        fills.erase(fills.begin() + i);
        break;
      }
    }
    // submission engine beats
    dut->rdata_valid = 0;
    if (!sub_pending.empty() && (sub_offering || rng.chance(policy.rdata_pct))) {
      sub_offering = true;
      auto& [id, offset, len, next] = sub_pending.front();
      std::array<uint32_t, 32> w;
      sub_beat(offset, next, w);
      dut->rdata_valid = 1;
      dut->rdata_id = id;
      for (int i = 0; i < 32; i++) dut->rdata_data[i] = w[i];
      dut->rdata_resp = 0;
      dut->rdata_last = next == len;
    }
    // write-path model: takes reads and returns their beats in order
    dut->wrp_read_ready = rng.chance(policy.source_ready_pct);
    dut->wrp_rdata_valid = 0;
    if (!source_pending.empty() && (source_offering || rng.chance(policy.source_data_pct))) {
      SourceRead& s = *source_pending.front();
      int k = int(s.resp.size()) - (source_offering ? 1 : 0);
      if (!source_offering) {
        std::array<uint32_t, 32> w{};
        int resp = kOkay;
        if (s.refused) resp = kSlverr;
        else if (!s.discard) {
          source_beat(s, k, w);
          if (rng.chance(policy.source_error_pct)) {
            resp = kSlverr;
            w.fill(0);
          }
        }
        s.data.push_back(w);
        s.resp.push_back(resp);
      }
      source_offering = true;
      dut->wrp_rdata_valid = 1;
      dut->wrp_rdata_id = s.id;
      for (int i = 0; i < 32; i++) dut->wrp_rdata_data[i] = s.data[k][i];
      dut->wrp_rdata_resp = s.resp[k];
      dut->wrp_rdata_last = k == s.len;
      dut->wrp_rdata_refused = s.refused;
    }
    if (!read_mark_queue.empty()) {
      dut->read_mark_valid = 1;
      dut->read_mark_tag = read_mark_queue.front().first;
      dut->read_mark_generation = read_mark_queue.front().second;
    } else {
      // payload changes while invalid, so a mark that waits must come from the unit's own copy
      dut->read_mark_valid = 0;
      dut->read_mark_tag = uint32_t(pattern(cycle, 1, 2)) << 2 | (cycle & 3);
      dut->read_mark_generation = pattern(cycle, 2, 1) & 63;
    }
    // write responses from the masters
    for (int m = 0; m < 2; m++) {
      bool sent = false;
      std::set<uint8_t> blocked;
      for (size_t i = 0; i < pending_b[m].size() && !sent; i++) {
        PendingB& p = pending_b[m][i];
        if (blocked.count(p.id)) continue;
        blocked.insert(p.id);
        if (p.due > cycle) continue;
        if (m == 0) {
          dut->mem_b_valid = 1;
          dut->mem_b_id = p.id;
          dut->mem_b_resp = p.resp;
        } else {
          dut->up_b_valid = 1;
          dut->up_b_id = p.id;
          dut->up_b_resp = p.resp;
        }
        if (p.resp != kOkay) taint(p.command);
        out_outstanding[p.command]--;
        pending_b[m].erase(pending_b[m].begin() + i);
        sent = true;
      }
      if (!sent) {
        if (m == 0) dut->mem_b_valid = 0;
        else dut->up_b_valid = 0;
      }
    }

    dut->clk = 0;
    dut->eval();
    // micro-TLB answers in the same cycle
    dut->lookup_hit = 0;
    if (dut->lookup_valid) {
      bool hit = rng.chance(policy.hit_pct);
      if (policy.miss_tag >= 0) {
        auto owner = region_owner.find({uint32_t(dut->lookup_pasid), (uint64_t(dut->lookup_vpn) << 12) >> 17});
        hit = owner == region_owner.end() || by_serial[owner->second]->tag != policy.miss_tag;
      }
      if (hit) {
        dut->lookup_hit = 1;
        dut->lookup_ppn = page_4k(dut->lookup_pasid, dut->lookup_vpn, dut->lookup_page_size);
        dut->lookup_epoch = current_epoch;
        epoch_count[current_epoch]++;
      }
    }
    dut->eval();
    sample();
    if (on_cycle) on_cycle();
    rising_edge();
    cycle++;
    contained_prev = contained;
    if (rng.chance(1)) current_epoch = rng.below(4);
  }

  void taint(uint64_t serial) {
    auto it = by_serial.find(serial);
    if (it != by_serial.end()) it->second->tainted = true;
  }

  void sample() {
    resolve_aborts();
    resolve_read_marks();
    if (!kWritePath && (dut->wrp_read_valid || dut->wrp_rdata_ready || dut->read_mark_ready))
      fail("write-path channel active in the read-only build");
    if (dut->wrp_read_valid && dut->wrp_read_ready) {
      if (source_expect.empty()) {
        fail("unexpected write-path read");
      } else {
        std::shared_ptr<SourceRead> s = source_expect.front();
        source_expect.pop_front();
        if (dut->wrp_read_id != s->id || int(dut->wrp_read_stream) != s->stream || int(dut->wrp_read_tag) != s->tag ||
            dut->wrp_read_offset != s->offset || int(dut->wrp_read_len) != s->len)
          fail("write-path read fields");
        if (policy.check_discard && bool(dut->wrp_read_discard) != s->discard)
          fail("write-path read discard " + std::to_string(dut->wrp_read_discard) + " tag " + std::to_string(s->tag));
        s->discard = dut->wrp_read_discard;
        s->refused = rng.chance(policy.source_refuse_pct);
        if (s->refused) expected_rejects++;
        source_pending.push_back(s);
        source_reads++;
      }
    }
    if (dut->wrp_rdata_valid && dut->wrp_rdata_ready) {
      source_offering = false;
      if (int(source_pending.front()->resp.size()) > source_pending.front()->len) source_pending.pop_front();
    }
    // read_mark is ready out of reset unless a mark taken beside an abort mark still waits
    if (kWritePath && bool(dut->read_mark_ready) == !waiting_read_marks.empty())
      fail(waiting_read_marks.empty() ? "read_mark not ready with no mark waiting"
                                      : "read_mark ready while a mark waits");
    if (dut->read_mark_valid && dut->read_mark_ready) {
      waiting_read_marks.push_back({read_mark_queue.front().first, read_mark_queue.front().second, cycle});
      read_mark_queue.pop_front();
    }
    if (!dut->abort_mark_ready) fail("abort_mark refused out of reset");
    bool abort_now = dut->abort_mark_valid && dut->abort_mark_ready;
    if (abort_now) {
      pending_aborts.push_back({int(dut->abort_mark_tag), int(dut->abort_mark_generation), cycle});
      abort_queue.pop_front();
      aborts_sent++;
    }
    if (!abort_now) {
      for (PendingAbort m : waiting_read_marks) pending_read_marks.push_back({m.tag, m.generation, cycle});
      waiting_read_marks.clear();
    }
    if (dut->fence_done_valid) {
      auto it = tags.find(int(dut->fence_done_tag));
      if (it != tags.end() && it->second.offered == 0) it->second.offered = cycle;
    }
    if (measuring && dut->s_axi_wvalid) {
      wvalid_cycles++;
      if (!dut->s_axi_wready) wready_low++;
    }
    if (dut->s_axi_awvalid && dut->s_axi_awready) {
      judge_write(aw_queue.front());
      aw_queue.pop_front();
    }
    if (dut->s_axi_wvalid && dut->s_axi_wready) {
      auto& [b, k] = w_queue.front();
      if (++k == int(b.beats.size())) {
        w_queue.pop_front();
        w_bursts_done++;
      }
    }
    if (dut->s_axi_bvalid && dut->s_axi_bready) {
      if (b_expect.empty() || b_seen >= w_bursts_done) {
        fail("B without a finished burst");
      } else {
        auto [id, resp, either, serial] = b_expect.front();
        if (either && dut->s_axi_bresp == kSlverr) {
          resp = kSlverr;
          expected_rejects++;
          refused_racers.insert(serial);
        }
        if (dut->s_axi_bid != id || dut->s_axi_bresp != resp)
          fail("B id/resp " + std::to_string(dut->s_axi_bid) + "/" + std::to_string(dut->s_axi_bresp) +
               " expected " + std::to_string(id) + "/" + std::to_string(resp));
        b_expect.pop_front();
        b_seen++;
      }
    }
    if (dut->s_axi_arvalid && dut->s_axi_arready) {
      judge_read(ar_queue.front());
      ar_queue.pop_front();
    }
    if (dut->read_valid && dut->read_ready) {
      if (read_expect.empty()) {
        fail("unexpected aperture read");
      } else {
        auto [id, offset, len] = read_expect.front();
        if (dut->read_id != id || dut->read_offset != offset || dut->read_len != len)
          fail("aperture read fields");
        read_expect.pop_front();
        sub_pending.push_back({id, offset, len, 0});
      }
    }
    if (dut->rdata_valid && dut->rdata_ready) {
      sub_offering = false;
      auto& [id, offset, len, next] = sub_pending.front();
      std::vector<std::array<uint32_t, 32>> none;
      if (++next > len) sub_pending.pop_front();
    }
    if (dut->s_axi_rvalid && dut->s_axi_rready) check_r();
    if (dut->cqe_valid && dut->cqe_ready) {
      if (cqe_expect.empty()) {
        fail("unexpected cqe");
      } else {
        auto [d, admin, slot, v] = cqe_expect.front();
        bool same = dut->cqe_drive == d && dut->cqe_admin == admin && dut->cqe_slot == slot;
        for (int j = 0; j < 16; j++) same = same && get_byte(dut->cqe_entry, j) == v[j];
        if (!same) fail("cqe out of order or wrong");
        cqe_expect.pop_front();
      }
    }
    if (dut->fence_arm_valid && dut->fence_arm_ready) {
      auto it = tags.find(fence_queue.front().first);
      if (it != tags.end()) it->second.armed = true;
      fence_queue.pop_front();
    }
    if (dut->fence_done_valid && dut->fence_done_ready) check_fence();
    if (dut->lookup_valid) {
      // nothing beyond the same-cycle answer
    }
    if (dut->miss_valid && dut->miss_ready) {
      if (ticket_open.count(dut->miss_ticket)) fail("ticket reused before its fill");
      ticket_open[dut->miss_ticket] = true;
      Fill f;
      f.ticket = dut->miss_ticket;
      int latency = policy.fill_min + int(rng.below(policy.fill_max - policy.fill_min + 1));
      if (rng.chance(policy.slow_fill_pct)) latency = kTimeout + 20 + int(rng.below(100));
      int roll = int(rng.below(100));
      f.result = roll < policy.fault_pct ? kFault : roll < policy.fault_pct + policy.not_present_pct ? kNotPresent : kHit;
      f.ppn = page_4k(dut->miss_pasid, dut->miss_vpn, dut->miss_page_size);
      f.epoch = current_epoch;
      f.due = cycle + latency;
      f.miss_cycle = cycle;
      uint64_t va = dut->miss_vpn << 12;
      auto owner = region_owner.find({dut->miss_pasid, va >> 17});
      if (owner == region_owner.end()) fail("miss for a page of no command");
      else f.owner = owner->second;
      fills.push_back(f);
    }
    if (dut->release_mem_valid && dut->release_mem_ready) release(dut->release_mem_epoch);
    if (dut->release_up_valid && dut->release_up_ready) release(dut->release_up_epoch);
    if (dut->stats_reject) rejects++;
    if (dut->stats_replay_mark) replay_marks++;
    for (int m = 0; m < 2; m++) sample_master(m);
  }

  void release(int epoch) {
    releases++;
    if (--epoch_count[epoch] < 0) fail("epoch released more often than counted");
  }

  void check_r() {
    if (r_expect.empty()) {
      fail("unexpected R beat");
      return;
    }
    auto [id, resp, forward, offset, source] = r_expect.front();
    if (dut->s_axi_rid != id) fail("R id");
    if (source) {
      if (r_beat >= int(source->resp.size())) {
        fail("R beat of a write-path read before the write path returned it");
      } else {
        if (int(dut->s_axi_rresp) != source->resp[r_beat]) fail("R resp of a write-path read");
        for (int i = 0; i < 32; i++)
          if (dut->s_axi_rdata[i] != source->data[r_beat][i]) {
            fail("R data of a write-path read");
            break;
          }
      }
      if (bool(dut->s_axi_rlast) != (r_beat == source->len)) fail("R last of a write-path read");
    } else if (forward) {
      std::array<uint32_t, 32> w;
      sub_beat(offset, r_beat, w);
      if (dut->s_axi_rresp != kOkay) fail("R resp on forwarded read");
      for (int i = 0; i < 32; i++)
        if (dut->s_axi_rdata[i] != w[i]) {
          fail("R data of a forwarded read");
          break;
        }
    } else {
      if (dut->s_axi_rresp != resp) fail("R resp " + std::to_string(dut->s_axi_rresp));
      for (int i = 0; i < 32; i++)
        if (dut->s_axi_rdata[i] != 0) fail("refused read with data");
    }
    r_beat++;
    if (dut->s_axi_rlast) {
      r_expect.pop_front();
      r_beat = 0;
    }
  }

  void check_fence() {
    int tag = dut->fence_done_tag;
    auto it = tags.find(tag);
    if (it == tags.end() || !it->second.armed || it->second.done) {
      fail("fence_done for a tag not armed " + std::to_string(tag));
      return;
    }
    Command& c = it->second;
    if (out_outstanding[c.serial] != 0) fail("fence_done with writes unacknowledged");
    for (auto& [key, e] : expect)
      if (e.command == c.serial && !e.landed && !c.tainted && !e.optional) {
        fail("fence_done before data landed, tag " + std::to_string(tag));
        break;
      }
    if (bool(dut->fence_done_replay) != (c.tainted || c.aborted))
      fail("fence replay " + std::to_string(dut->fence_done_replay) + " tag " + std::to_string(tag));
    c.replay_seen = dut->fence_done_replay;
    c.done = true;
    c.live = false;
  }

  void sample_master(int m) {
    bool aw_valid = m ? dut->up_aw_valid : dut->mem_aw_valid;
    bool aw_ready = m ? dut->up_aw_ready : dut->mem_aw_ready;
    if (aw_valid && aw_ready) {
      OutBurst o;
      o.id = m ? dut->up_aw_id : dut->mem_aw_id;
      o.addr = m ? dut->up_aw_addr : dut->mem_aw_addr;
      o.len = m ? dut->up_aw_len : dut->mem_aw_len;
      o.user = m ? dut->up_aw_user : dut->mem_aw_user;
      int size = m ? dut->up_aw_size : dut->mem_aw_size;
      if (size != 7 || o.len > 3) fail("output burst shape");
      if (o.user != (m ? 2 : 0)) fail("output aw_user");
      out_aw[m].push_back(o);
    }
    bool w_valid = m ? dut->up_w_valid : dut->mem_w_valid;
    bool w_ready = m ? dut->up_w_ready : dut->mem_w_ready;
    if (w_valid && w_ready) {
      Beat b;
      for (int j = 0; j < 128; j++) {
        b.data[j] = m ? get_byte(dut->up_w_data, j) : get_byte(dut->mem_w_data, j);
        b.strb[j] = m ? get_bit(dut->up_w_strb, j) : get_bit(dut->mem_w_strb, j);
      }
      out_w[m].push_back(b);
      out_w_last[m].push_back(m ? dut->up_w_last : dut->mem_w_last);
    }
    // match beats to bursts in AW order
    while (!out_aw[m].empty() && out_w[m].size() >= size_t(out_aw[m].front().len + 1)) {
      OutBurst o = out_aw[m].front();
      out_aw[m].pop_front();
      uint64_t command = 0;
      std::set<uint64_t> inputs;
      for (int k = 0; k <= o.len; k++) {
        Beat b = out_w[m].front();
        bool last = out_w_last[m].front();
        out_w[m].pop_front();
        out_w_last[m].pop_front();
        if (last != (k == o.len)) fail("output w_last");
        for (int j = 0; j < 128; j++) {
          if (!b.strb[j]) continue;
          uint64_t pa = (o.addr & ~127ull) + 128ull * k + j;
          auto it = expect.find({m, pa});
          if (it == expect.end()) {
            fail("byte at unexpected address or route " + std::to_string(pa));
            return;
          }
          if (it->second.landed) fail("byte landed twice");
          if (it->second.value != b.data[j]) fail("byte value");
          it->second.landed = true;
          command = it->second.command;
          inputs.insert(it->second.burst);
          auto c = by_serial.find(command);
          if (c != by_serial.end() && c->second->done) fail("write issued after its fence_done");
        }
      }
      if (inputs.size() > 1) fail("output burst merges input bursts");
      for (uint64_t i : inputs) {
        if (bursts_out.count(i)) fail("input burst split over output bursts");
        bursts_out.insert(i);
      }
      PendingB p;
      p.due = cycle + policy.b_min + rng.below(policy.b_max - policy.b_min + 1);
      p.id = o.id;
      p.resp = rng.chance(policy.b_error_pct) ? kSlverr : kOkay;
      p.command = command;
      out_outstanding[command]++;
      pending_b[m].push_back(p);
    }
  }

  bool idle() const {
    for (auto& [t, c] : tags)
      if (c.armed && !c.done) return false;
    return aw_queue.empty() && w_queue.empty() && b_expect.empty() && ar_queue.empty() && r_expect.empty() &&
           cqe_expect.empty() && fence_queue.empty() && abort_queue.empty() && fills.empty() && pending_b[0].empty() &&
           pending_b[1].empty() && out_aw[0].empty() && out_aw[1].empty() && sub_pending.empty() &&
           source_expect.empty() && source_pending.empty() && read_mark_queue.empty() &&
           waiting_read_marks.empty() && pending_read_marks.empty();
  }

  bool run_until_idle(int limit) {
    for (int i = 0; i < limit; i++) {
      if (idle()) {
        for (int j = 0; j < 40; j++) step();
        if (idle()) return true;
      }
      step();
    }
    fail("watchdog: traffic did not drain");
    return false;
  }

  void final_checks(bool strict_landing = true) {
    for (auto& [key, e] : expect) {
      auto c = by_serial.find(e.command);
      bool tainted = c != by_serial.end() && c->second->tainted;
      if (e.optional && refused_racers.count(e.burst)) {
        if (e.landed) {
          fail("refused write landed");
          break;
        }
        continue;
      }
      if (!e.landed && !tainted && strict_landing) {
        fail("byte never landed");
        break;
      }
    }
    for (int e = 0; e < 4; e++)
      if (epoch_count[e] != 0) fail("epoch " + std::to_string(e) + " count left " + std::to_string(epoch_count[e]));
    if (rejects != expected_rejects)
      fail("reject pulses " + std::to_string(rejects) + " expected " + std::to_string(expected_rejects));
    uint64_t tainted = 0;
    for (auto& [s, c] : by_serial) tainted += c->tainted;
    if (replay_marks != tainted)
      fail("replay marks " + std::to_string(replay_marks) + " expected " + std::to_string(tainted));
    for (auto& [t, c] : tags)
      if (c.armed && !c.done) fail("fence never done for tag " + std::to_string(t));
  }
};

// tests

using Test = std::function<void(Bench&)>;

void test_decode_errors(Bench& b) {
  b.reset(4);
  b.open_command(5, 2, 0x1000, 0x2000, 0);
  b.send_write(b.make_write(2, 0x12345000ull, 0));                 // outside the aperture
  b.send_write(b.make_write(-1, b.data_addr(5, 0x1000), 0));       // unknown requester
  auto w = b.make_write(2, b.data_addr(5, 0x1000), 0);
  w.size = 6;
  b.send_write(w);                                                  // narrow beats
  w = b.make_write(2, b.data_addr(5, 0x1000), 1);
  w.burst = 2;
  b.send_write(w);                                                  // wrap burst
  b.send_write(b.make_write(2, b.data_addr(5, 0x1000), 4));        // five beats
  b.send_write(b.make_write(2, b.data_addr(5, 0x1f00), 2));        // crosses 4 KiB
  b.send_write(b.make_write(2, b.data_addr(6, 0x1000), 0));        // tag without a command
  b.send_write(b.make_write(3, b.data_addr(5, 0x1000), 0));        // another drive
  b.send_write(b.make_write(2, b.data_addr(5, 0x0f80), 0));        // below the range
  b.send_write(b.make_write(2, b.data_addr(5, 0x2f80), 1));        // runs past the range
  b.send_write(b.make_write(2, b.chunk_addr(3, 0x2000), 0));       // another drive's chunk
  b.send_write(b.make_write(2, b.chunk_addr(2, 0x6000), 0));       // reserved chunk offset
  b.send_write(b.make_write(2, b.chunk_addr(2, 0x0000), 0));       // write to the SQ
  b.send_write(b.make_write(2, b.data_addr(5, 0x1080), 1));        // a good one in between
  b.run_until_idle(3000);
  b.final_checks();
}

void test_hit_routes(Bench& b) {
  b.reset(4);
  for (int size = 0; size < 3; size++) {
    int tag = 100 + size;
    b.open_command(tag, size + 1, 0x4000, 0x8000, size);
    for (int i = 0; i < 16; i++) b.send_write(b.make_write(size + 1, b.data_addr(tag, 0x4000 + 0x200 * i), 1));
    b.send_write(b.make_write(size + 1, b.data_addr(tag, 0x7000 + 0x10), 0, 0x00ff00ff0f0f3c3cull));
  }
  b.run_until_idle(4000);
  for (int size = 0; size < 3; size++) b.arm_fence(100 + size);
  b.run_until_idle(2000);
  b.final_checks();
}

void test_cqe(Bench& b) {
  b.reset(4);
  b.policy.cqe_ready_pct = 60;
  auto entries = [&](int drive, uint32_t offset, uint64_t lanes) {
    WriteBurst w = b.make_write(drive, b.chunk_addr(drive, offset), 0);
    for (int e = 0; e < 8; e++)
      for (int j = 0; j < 16; j++) w.beats[0].strb[16 * e + j] = (lanes >> e) & 1;
    return w;
  };
  b.send_write(entries(1, 0x2000, 0x01));
  b.send_write(entries(1, 0x2010, 0x06));
  b.send_write(entries(1, 0x2080, 0xff));
  b.send_write(entries(0, 0x4000, 0x81));  // admin CQ
  b.send_write(entries(0, 0x2000, 0x30));  // drive 0 depth 16: slots 4, 5
  b.send_write(entries(0, 0x2080, 0x01));  // slot 16 is past the depth
  auto partial = entries(4, 0x2000, 0x03);
  partial.beats[0].strb[20] = false;
  b.send_write(partial);                   // partial entry
  b.send_write(entries(5, 0x2100, 0x0c));
  b.run_until_idle(3000);
  b.final_checks();
}

void test_reads(Bench& b) {
  b.reset(4);
  b.policy.rdata_pct = 50;
  b.policy.rready_pct = 70;
  b.open_command(130, 1, 0, 0x4000, 0);  // list in chunk 1
  b.open_command(131, 2, 0, 0x4000, 0);
  b.send_read(1, b.chunk_addr(1, 0x0000), 1);   // SQ entries 0 to 3
  b.send_read(1, b.chunk_addr(1, 0x3000), 3);   // admin SQ
  b.send_read(2, b.chunk_addr(1, 0x0000), 0);   // another drive's SQ
  b.send_read(1, b.chunk_addr(1, 0x8000 + 2 * 256), 1);  // list of tag 130
  b.send_read(1, b.chunk_addr(1, 0x8000 + 3 * 256), 0);  // list of tag 131, drive 2
  b.send_read(2, b.chunk_addr(1, 0x8000 + 3 * 256 + 128), 0);
  b.send_read(1, b.chunk_addr(1, 0x8000 + 9 * 256), 0);  // list of a free tag
  b.send_read(1, b.data_addr(130, 0), 0);       // data window
  b.send_read(1, 0x1000, 0);                    // outside the aperture
  b.send_read(1, b.chunk_addr(1, 0x0000 + 64 * 16), 0);  // entry 16 of 32
  b.send_read(1, b.chunk_addr(1, 0x2000), 0);   // CQ is not readable
  b.send_read(1, b.chunk_addr(1, 0x0780), 3, 7, 1);      // runs past depth
  b.run_until_idle(3000);
  b.final_checks();
}

// list reads of commands with an SGL data pointer are refused, alone or in a burst with PRP lists
void test_sgl_lists(Bench& b) {
  b.reset(4);
  b.policy.rdata_pct = 50;
  b.policy.rready_pct = 70;
  b.open_sgl_command(130, 1, 0, 0x4000, 0);
  b.open_command(131, 1, 0, 0x4000, 0);
  b.open_command(132, 1, 0, 0x4000, 0);
  b.open_sgl_command(133, 1, 0, 0x4000, 0);
  b.open_command(134, 1, 0, 0x4000, 0);
  b.open_sgl_command(135, 2, 0, 0x4000, 0);
  b.send_read(1, b.chunk_addr(1, 0x8000 + 2 * 256), 0);        // SGL list alone
  b.send_read(1, b.chunk_addr(1, 0x8000 + 2 * 256 + 128), 1);  // SGL list, then PRP list
  b.send_read(1, b.chunk_addr(1, 0x8000 + 3 * 256), 3);        // two PRP lists
  b.send_read(1, b.chunk_addr(1, 0x8000 + 4 * 256 + 128), 1);  // PRP list, then SGL list
  b.send_read(1, b.chunk_addr(1, 0x8000 + 4 * 256 + 128), 3);  // SGL list in the middle
  b.send_read(1, b.chunk_addr(1, 0x8000 + 6 * 256), 1);        // PRP list alone
  b.send_read(2, b.chunk_addr(1, 0x8000 + 7 * 256), 0);        // SGL list of its own drive
  b.send_read(1, b.chunk_addr(1, 0x8000 + 7 * 256), 0);        // SGL list of another drive
  b.run_until_idle(3000);
  if (b.expected_rejects != 6) b.fail("expected six refused list reads, model has " + std::to_string(b.expected_rejects));

  // the same tag reused by a command with PRPs has its list again, and the reverse
  b.arm_fence(130);
  b.arm_fence(131);
  b.run_until_idle(3000);
  b.open_command(130, 1, 0, 0x4000, 0);
  b.open_sgl_command(131, 1, 0, 0x4000, 0);
  b.send_read(1, b.chunk_addr(1, 0x8000 + 2 * 256), 1);
  b.send_read(1, b.chunk_addr(1, 0x8000 + 3 * 256), 1);
  b.run_until_idle(3000);
  if (b.expected_rejects != 7) b.fail("expected seven refused list reads, model has " + std::to_string(b.expected_rejects));

  // random list reads over a chunk where one command in three has an SGL data pointer
  for (int t = 256; t < 320; t++) {
    if (b.rng.below(3) == 0) b.open_sgl_command(t, int(b.rng.below(3)) + 2, 0, 0x4000, 0);
    else b.open_command(t, int(b.rng.below(3)) + 2, 0, 0x4000, 0);
  }
  for (int i = 0; i < 300; i++) {
    uint32_t beat = b.rng.below(128);
    int len = int(b.rng.below(4));
    if ((beat & 31) + uint32_t(len) > 31) len = 0;
    b.send_read(int(b.rng.below(3)) + 2, b.chunk_addr(2, 0x8000 + 128 * beat), len);
    if (b.rng.chance(30)) b.step();
  }
  b.run_until_idle(20000);
  b.final_checks();
}

void test_fence(Bench& b) {
  b.reset(4);
  b.open_command(7, 0, 0, 0x2000, 0);
  b.arm_fence(7);
  uint64_t start = b.cycle;
  bool done = false;
  b.on_cycle = [&] {
    if (b.dut->fence_done_valid && b.dut->fence_done_ready) done = true;
  };
  for (int i = 0; i < 12 && !done; i++) b.step();
  if (!done) b.fail("fence of an idle tag not answered within 12 cycles");
  (void)start;
  // held responses keep the fence open
  b.open_command(8, 0, 0, 0x2000, 0);
  b.policy.b_min = 200;
  b.policy.b_max = 220;
  for (int i = 0; i < 4; i++) b.send_write(b.make_write(0, b.data_addr(8, 0x400 * i), 1));
  for (int i = 0; i < 60; i++) b.step();
  done = false;
  b.arm_fence(8);
  for (int i = 0; i < 100; i++) b.step();
  if (done) b.fail("fence answered with responses outstanding");
  b.run_until_idle(2000);
  if (!done) b.fail("fence not answered after responses");
  b.on_cycle = nullptr;
  b.send_write(b.make_write(0, b.data_addr(8, 0x1000), 0));  // after the fence
  b.run_until_idle(1000);
  b.final_checks();
}

void test_miss_fill(Bench& b) {
  b.reset(4);
  b.policy.hit_pct = 0;
  b.policy.fill_min = 20;
  b.policy.fill_max = 120;
  b.open_command(20, 3, 0, 0x10000, 0);
  b.open_command(21, 4, 0, 0x10000, 1);
  for (int i = 0; i < 12; i++) {
    b.send_write(b.make_write(3, b.data_addr(20, 0x1000 * i), 1));
    b.send_write(b.make_write(4, b.data_addr(21, 0x1000 * i + 0x100), 0));
  }
  b.run_until_idle(20000);
  b.arm_fence(20);
  b.arm_fence(21);
  b.run_until_idle(2000);
  b.final_checks();
}

void test_miss_fault(Bench& b) {
  b.reset(4);
  b.policy.hit_pct = 0;
  b.policy.not_present_pct = 50;
  b.policy.fault_pct = 50;
  b.open_command(30, 5, 0, 0x4000, 0);
  b.send_write(b.make_write(5, b.data_addr(30, 0x0), 1));
  b.run_until_idle(2000);
  b.policy.not_present_pct = 0;
  b.policy.fault_pct = 0;
  b.policy.hit_pct = 100;
  // later writes of the marked command are answered OKAY and discarded
  auto late = b.make_write(5, b.data_addr(30, 0x1000), 1);
  b.aw_queue.push_back(late);
  b.w_queue.push_back({late, 0});
  b.run_until_idle(2000);
  b.arm_fence(30);
  b.run_until_idle(2000);
  b.final_checks();
}

void test_timeout(Bench& b) {
  b.reset(4);
  b.policy.hit_pct = 0;
  b.policy.slow_fill_pct = 100;
  b.open_command(40, 6, 0, 0x4000, 0);
  b.open_command(41, 7, 0, 0x4000, 0);
  b.send_write(b.make_write(6, b.data_addr(40, 0x0), 1));
  b.send_write(b.make_write(7, b.data_addr(41, 0x0), 0));
  uint64_t start = b.cycle;
  b.run_until_idle(5000);
  if (b.cycle - start < kTimeout) b.fail("timed-out bursts resolved too early");
  b.arm_fence(40);
  b.arm_fence(41);
  b.run_until_idle(2000);
  b.final_checks();
}

void test_b_error(Bench& b) {
  b.reset(4);
  b.policy.b_error_pct = 50;
  b.open_command(50, 0, 0, 0x8000, 0);
  b.open_command(51, 1, 0, 0x8000, 0);
  for (int i = 0; i < 6; i++) {
    b.send_write(b.make_write(0, b.data_addr(50, 0x1000 * i), 1));
    b.send_write(b.make_write(1, b.data_addr(51, 0x1000 * i), 1));
  }
  b.run_until_idle(3000);
  b.arm_fence(50);
  b.arm_fence(51);
  b.run_until_idle(2000);
  b.final_checks();
}

void random_traffic(Bench& b, int bursts, bool with_errors) {
  std::vector<int> open;
  std::map<int, uint32_t> cursor;
  int next_tag = 0;
  for (int i = 0; i < bursts; i++) {
    if (open.size() < 6 || b.rng.chance(5)) {
      int tag = (next_tag * 37 + 11) % 1000;
      next_tag++;
      int drive = int(b.rng.below(kDrives));
      uint32_t offset = 0x200 * b.rng.below(16);
      b.open_command(tag, drive, offset, 0x10000, int(b.rng.below(2)));
      open.push_back(tag);
      cursor[tag] = offset;
    }
    int pick = open[b.rng.below(uint32_t(open.size()))];
    Command& c = b.tags[pick];
    int len = int(b.rng.below(2));
    uint32_t end = uint32_t(c.va & 0x1ffff) + c.length;
    uint32_t at = cursor[pick];
    if (((at >> 7) & 31) + len > 31) len = 0;
    if (at + 128 * (len + 1) > end) {
      b.arm_fence(pick);
      open.erase(std::find(open.begin(), open.end(), pick));
      continue;
    }
    uint64_t strobes = b.rng.chance(20) ? b.rng.next() | 1 : 0;
    b.send_write(b.make_write(c.drive, b.data_addr(pick, at), len, strobes));
    cursor[pick] = at + 128 * (len + 1);
    if (with_errors && b.rng.chance(8)) b.send_write(b.make_write(int(b.rng.below(kDrives)), b.data_addr(999, 0), 0));
    if (b.rng.chance(10)) {
      int d = int(b.rng.below(kDrives));
      WriteBurst w = b.make_write(d, b.chunk_addr(d, 0x2000 + 16 * b.rng.below(8)), 0);
      uint32_t first = uint32_t((w.addr & 0x7f) / 16);
      for (int e = 0; e < 8; e++)
        for (int j = 0; j < 16; j++) w.beats[0].strb[16 * e + j] = e == int(first);
      b.send_write(w);
    }
    if (b.rng.chance(10)) b.send_read(int(b.rng.below(kDrives)), b.chunk_addr(int(b.rng.below(kDrives)), 0x80 * b.rng.below(4)), int(b.rng.below(2)));
    int gap = int(b.rng.below(3));
    while (b.aw_queue.size() > 4) b.step();
    for (int g = 0; g < gap; g++) b.step();
  }
  for (int t : open) b.arm_fence(t);
}

void test_random(Bench& b, uint64_t seed, bool misses) {
  b.rng = Rng(seed);
  b.reset(4);
  b.policy.aw_ready_pct = 70;
  b.policy.w_ready_pct = 70;
  b.policy.bready_pct = 80;
  b.policy.rready_pct = 80;
  b.policy.cqe_ready_pct = 80;
  b.policy.read_ready_pct = 70;
  b.policy.rdata_pct = 70;
  b.policy.fence_ready_pct = 60;
  b.policy.b_min = 1;
  b.policy.b_max = 80;
  if (misses) {
    b.policy.hit_pct = 85;
    b.policy.fill_min = 4;
    b.policy.fill_max = 200;
    b.policy.fault_pct = 3;
    b.policy.not_present_pct = 3;
    b.policy.slow_fill_pct = 3;
    b.policy.b_error_pct = 2;
  }
  random_traffic(b, 1500, true);
  b.run_until_idle(200000);
  b.final_checks();
}

// two commands written back to back at full rate; the fraction of W cycles with ready low
// is measured while the link has data to offer
void stream_two_commands(Bench& b, int first_tag, int first_drive, int len, int warm_up, int drain,
                         double* low_fraction) {
  for (int i = 0; i < 2048 / (len + 1); i++) {
    int tag = first_tag + (i & 1);
    b.send_write(b.make_write(first_drive + (i & 1), b.data_addr(tag, 128 * (len + 1) * (i / 2)), len));
  }
  for (int i = 0; i < warm_up; i++) b.step();
  b.measuring = true;
  while (!b.w_queue.empty() && b.cycle < 20000) b.step();
  b.measuring = false;
  b.run_until_idle(drain);
  b.arm_fence(first_tag);
  b.arm_fence(first_tag + 1);
  b.run_until_idle(2000);
  b.final_checks();
  *low_fraction = b.wvalid_cycles ? double(b.wready_low) / double(b.wvalid_cycles) : 1.0;
}

void test_throughput(Bench& b, int len, double* low_fraction) {
  b.reset(4);
  b.open_command(200, 0, 0, 0x20000, 0);
  b.open_command(201, 1, 0, 0x20000, 0);
  stream_two_commands(b, 200, 0, len, 50, 4000, low_fraction);
  if (*low_fraction >= 0.01) b.fail("inbound ready low on " + std::to_string(*low_fraction * 100) + "% of cycles");
}

void test_reset(Bench& b) {
  b.reset(4);
  b.policy.b_min = 30;
  b.policy.b_max = 90;
  b.policy.hit_pct = 70;
  b.policy.fill_min = 10;
  b.policy.fill_max = 60;
  random_traffic(b, 200, false);
  for (int i = 0; i < 20; i++) b.step();
  // reset in mid-traffic; the registers return to their reset values
  for (int d = 0; d < kDrives; d++) b.drive_on[d] = false;
  uint64_t saved = b.aperture;
  b.aperture = 0;
  b.reset(3);
  b.rejects = b.expected_rejects = b.replay_marks = 0;
  b.send_write(b.make_write(0, 0x10000, 0));
  b.send_read(0, 0x20000, 1);
  b.send_write(b.make_write(0, 0x20000000, 0));
  bool first = false;
  b.on_cycle = [&] {
    if (!first && !(b.dut->s_axi_awready && b.dut->s_axi_arready)) b.fail("access not accepted in the first cycle after reset");
    first = true;
  };
  b.run_until_idle(2000);
  b.on_cycle = nullptr;
  b.final_checks();
  b.aperture = saved;
  for (int d = 0; d < kDrives; d++) b.drive_on[d] = true;
  b.reset(3);
  b.rejects = b.expected_rejects = b.replay_marks = 0;
  random_traffic(b, 200, false);
  b.run_until_idle(20000);
  b.final_checks();
}


// every burst staged at full rate, fills after 50 to 200 cycles
void test_staged_rate(Bench& b, int len, double* low_fraction) {
  b.reset(4);
  b.policy.hit_pct = 0;
  b.policy.fill_min = 50;
  b.policy.fill_max = 200;
  b.open_command(300, 2, 0, 0x20000, 0);
  b.open_command(301, 3, 0, 0x20000, 1);
  stream_two_commands(b, 300, 2, len, 20, 6000, low_fraction);
  for (int t : {300, 301})
    if (b.tags[t].tainted) b.fail("staged burst discarded with fills inside the timeout");
  if (*low_fraction >= 0.01) b.fail("inbound ready low on " + std::to_string(*low_fraction * 100) + "% of cycles");
}

// hits of other commands pass a burst that waits for its fill
void test_hits_pass(Bench& b) {
  b.reset(4);
  b.policy.miss_tag = 310;
  b.policy.fill_min = 180;
  b.policy.fill_max = 180;
  b.open_command(310, 0, 0, 0x4000, 0);
  b.open_command(311, 1, 0, 0x8000, 0);
  b.send_write(b.make_write(0, b.data_addr(310, 0), 1));
  for (int i = 0; i < 32; i++) b.send_write(b.make_write(1, b.data_addr(311, 0x100 * i), 1));
  bool filled = false, checked = false;
  b.on_cycle = [&] {
    if (b.dut->fill_valid) filled = true;
    if (filled && !checked) {
      checked = true;
      for (auto& [key, e] : b.expect)
        if (e.command == b.tags[311].serial && !e.landed) {
          b.fail("hit waited behind a staged burst");
          break;
        }
    }
  };
  b.run_until_idle(3000);
  b.on_cycle = nullptr;
  if (!checked) b.fail("no fill seen");
  b.arm_fence(310);
  b.arm_fence(311);
  b.run_until_idle(2000);
  b.final_checks();
}

// both masters stop accepting; staging absorbs the link
void test_backpressure(Bench& b) {
  b.reset(4);
  b.open_command(320, 4, 0, 0x20000, 0);
  b.open_command(321, 5, 0, 0x20000, 0);
  for (int i = 0; i < 200; i++) {
    int tag = 320 + (i & 1);
    b.send_write(b.make_write(tag - 316, b.data_addr(tag, 256 * (i / 2)), 1));
  }
  b.policy.aw_ready_pct = 0;
  b.policy.w_ready_pct = 0;
  for (int i = 0; i < 10; i++) b.step();
  b.measuring = true;
  for (int i = 0; i < 400 && !b.w_queue.empty(); i++) b.step();
  b.measuring = false;
  if (b.wready_low != 0) b.fail("link stalled by output back-pressure, " + std::to_string(b.wready_low) + " cycles");
  if (!b.w_queue.empty()) b.fail("staging did not take 400 beats");
  b.policy.aw_ready_pct = 60;
  b.policy.w_ready_pct = 60;
  b.run_until_idle(8000);
  b.arm_fence(320);
  b.arm_fence(321);
  b.run_until_idle(2000);
  b.final_checks();
}

// a CQE passes the command's own staged data; the fence waits for that data
void test_cqe_while_staged(Bench& b) {
  b.reset(4);
  b.policy.miss_tag = 330;
  b.policy.fill_min = 200;
  b.policy.fill_max = 200;
  b.open_command(330, 6, 0, 0x4000, 0);
  b.send_write(b.make_write(6, b.data_addr(330, 0x1000), 1));
  WriteBurst cq = b.make_write(6, b.chunk_addr(6, 0x2000), 0);
  for (int j = 0; j < 128; j++) cq.beats[0].strb[j] = j < 16;
  b.send_write(cq);
  bool cqe_seen = false, fill_seen = false, done_seen = false;
  uint64_t cqe_cycle = 0;
  b.on_cycle = [&] {
    if (b.dut->fill_valid) fill_seen = true;
    if (b.dut->cqe_valid && b.dut->cqe_ready && !cqe_seen) {
      cqe_seen = true;
      cqe_cycle = b.cycle;
      if (fill_seen) b.fail("CQE waited for the staged burst's fill");
      b.arm_fence(330);
    }
    if (b.dut->fence_done_valid && b.dut->fence_done_ready) {
      done_seen = true;
      if (!fill_seen) b.fail("fence_done before the staged data's fill");
    }
  };
  b.run_until_idle(3000);
  b.on_cycle = nullptr;
  if (!cqe_seen || !done_seen) b.fail("CQE or fence_done missing");
  if (cqe_seen && cqe_cycle > 40) b.fail("CQE late: cycle " + std::to_string(cqe_cycle));
  b.final_checks();
}

// fill 256 cycles after the miss handshake is used, 257 is too late
void test_timeout_boundary(Bench& b, int latency) {
  b.reset(4);
  b.policy.miss_tag = 340;
  b.policy.fill_min = latency;
  b.policy.fill_max = latency;
  b.open_command(340, 7, 0, 0x4000, 0);
  b.send_write(b.make_write(7, b.data_addr(340, 0x2000), 1));
  uint64_t releases_at_fill = 0;
  bool filled = false;
  b.on_cycle = [&] {
    if (b.dut->fill_valid) {
      filled = true;
      releases_at_fill = b.releases;
    }
  };
  b.run_until_idle(3000);
  b.on_cycle = nullptr;
  b.arm_fence(340);
  b.run_until_idle(2000);
  b.final_checks();
  bool landed = false;
  for (auto& [key, e] : b.expect) landed = landed || e.landed;
  bool late = latency > kTimeout;
  if (!filled) b.fail("no fill");
  if (late && (landed || !b.tags[340].tainted || b.replay_marks != 1)) b.fail("late fill did not discard the burst");
  if (!late && (!landed || b.tags[340].tainted)) b.fail("fill inside the timeout did not issue the burst");
  // a late HIT is released at once, within a few cycles of the fill
  if (late && b.releases != releases_at_fill + 1) b.fail("late fill epoch not released");
}

// a late HIT fill long after the timeout releases its epoch count
void test_late_fill(Bench& b) {
  b.reset(4);
  b.policy.miss_tag = 350;
  b.policy.fill_min = 700;
  b.policy.fill_max = 700;
  b.open_command(350, 1, 0, 0x4000, 0);
  b.open_command(351, 2, 0, 0x4000, 0);
  b.send_write(b.make_write(1, b.data_addr(350, 0x0), 0));
  b.send_write(b.make_write(2, b.data_addr(351, 0x0), 1));
  uint64_t fill_cycle = 0, release_cycle = 0;
  b.on_cycle = [&] {
    if (b.dut->fill_valid) fill_cycle = b.cycle;
    if (fill_cycle && !release_cycle && (b.dut->release_mem_valid || b.dut->release_up_valid)) release_cycle = b.cycle;
  };
  b.run_until_idle(3000);
  b.on_cycle = nullptr;
  b.arm_fence(350);
  b.arm_fence(351);
  b.run_until_idle(2000);
  b.final_checks();
  if (!fill_cycle || !release_cycle || release_cycle > fill_cycle + 4) b.fail("late fill not released at once");
  if (!b.tags[350].tainted || b.tags[351].tainted) b.fail("replay marks");
}

// staging full: wready low, nothing lost
void test_staging_full(Bench& b) {
  b.reset(4);
  b.open_command(360, 0, 0, 0x20000, 0);
  b.open_command(361, 1, 0, 0x20000, 0);
  for (int i = 0; i < 300; i++) {
    int tag = 360 + (i & 1);
    b.send_write(b.make_write(tag - 360, b.data_addr(tag, 512 * (i / 2)), 3));
  }
  b.policy.aw_ready_pct = 0;
  b.policy.w_ready_pct = 0;
  uint64_t beats = 0;
  b.on_cycle = [&] {
    if (b.dut->s_axi_wvalid && b.dut->s_axi_wready) beats++;
  };
  for (int i = 0; i < 3000; i++) b.step();
  uint64_t held = beats;
  for (int i = 0; i < 500; i++) b.step();
  if (beats != held) b.fail("beats accepted with staging full");
  // staging holds 1,024 beats; the issue queues hold at most 3 beats per master
  if (held < 1024 || held > 1024 + 6) b.fail("staging took " + std::to_string(held) + " beats");
  b.on_cycle = nullptr;
  b.policy.aw_ready_pct = 80;
  b.policy.w_ready_pct = 80;
  b.run_until_idle(10000);
  b.arm_fence(360);
  b.arm_fence(361);
  b.run_until_idle(2000);
  b.final_checks();
}

// writes race the fence of their tag: each is counted before fence_done or refused
void test_fence_race(Bench& b) {
  b.reset(4);
  b.policy.b_min = 20;
  b.policy.b_max = 60;
  for (int round = 0; round < 12; round++) {
    int tag = 370 + round;
    b.open_command(tag, round % kDrives, 0, 0x8000, 0);
    for (int i = 0; i < 4; i++) b.send_write(b.make_write(round % kDrives, b.data_addr(tag, 0x400 * i), 0));
    b.arm_fence(tag);
    for (int i = 0; i < round % 4; i++) b.step();
    for (int i = 4; i < 12; i++) b.send_write(b.make_write(round % kDrives, b.data_addr(tag, 0x400 * i), 0));
    b.run_until_idle(3000);
  }
  b.final_checks();
  if (b.rejects == 0) b.fail("no racing write was refused");
}

// a fence for an idle tag, held back by bursts of another tag in decode, is answered once
void test_fence_held(Bench& b) {
  b.reset(4);
  b.open_command(60, 1, 0, 0x10000, 0);
  for (int round = 0; round < 32; round++) {
    int tag = 400 + round;
    b.policy.miss_tag = round >= 16 ? 60 : -1;
    b.open_command(tag, 0, 0, 0x2000, 0);
    int offset = 0x400 * round;
    for (int i = 0; i < 4; i++) b.send_write(b.make_write(1, b.data_addr(60, offset + 0x100 * i), 1));
    for (int i = 0; i < round % 8; i++) b.step();
    b.fence_queue.push_back({tag, 0});
    b.run_until_idle(3000);
  }
  b.arm_fence(60);
  b.run_until_idle(3000);
  b.final_checks();
}

// a write of the fenced tag one cycle either side of the fence handshake, swept over alignments
void test_fence_align(Bench& b) {
  b.reset(4);
  b.open_command(80, 1, 0, 0x10000, 0);
  int round = 0;
  for (int lead = 0; lead < 4; lead++) {
    for (int gap = 0; gap < 4; gap++) {
      int tag = 500 + round;
      b.open_command(tag, 0, 0, 0x2000, 0);
      b.run_until_idle(3000);
      b.send_write(b.make_write(1, b.data_addr(80, 0x400 * round), 0));
      for (int i = 0; i < lead; i++) b.step();
      b.fence_queue.push_back({tag, 0});
      for (int i = 0; i < gap; i++) b.step();
      b.send_write(b.make_write(0, b.data_addr(tag, 0), 0));
      b.run_until_idle(3000);
      round++;
    }
  }
  b.arm_fence(80);
  b.run_until_idle(3000);
  b.final_checks();
}

// a CQ burst with a bad later beat delivers none of its entries
void test_cq_bursts(Bench& b) {
  b.reset(4);
  auto burst = [&](int drive, uint32_t offset, int len) {
    WriteBurst w = b.make_write(drive, b.chunk_addr(drive, offset), len);
    return w;
  };
  b.send_write(burst(2, 0x2000, 1));  // 16 entries, drive 2 depth 47
  WriteBurst bad = burst(2, 0x2100, 1);
  bad.beats[1].strb[40] = false;      // partial entry in the second beat
  b.send_write(bad);
  b.send_write(burst(2, 0x2200, 3));  // runs past depth 47 in its last beat
  b.send_write(burst(3, 0x2000, 2));
  b.send_write(burst(0, 0x4000, 1));  // admin CQ then a reserved beat
  b.run_until_idle(3000);
  b.final_checks();
}

// reset with bursts in staging and masters stalled, then traffic again
void test_reset_staged(Bench& b) {
  b.reset(4);
  b.policy.hit_pct = 50;
  b.policy.fill_min = 100;
  b.policy.fill_max = 250;
  b.policy.aw_ready_pct = 10;
  b.policy.w_ready_pct = 10;
  random_traffic(b, 150, false);
  for (int i = 0; i < 60; i++) b.step();
  b.reset(3);
  b.rejects = b.expected_rejects = b.replay_marks = 0;
  b.policy = Policy();
  b.open_command(380, 3, 0, 0x4000, 0);
  b.send_write(b.make_write(3, b.data_addr(380, 0), 1));
  b.send_read(3, b.chunk_addr(3, 0), 0);
  random_traffic(b, 150, false);
  b.run_until_idle(20000);
  b.final_checks();
}

// an abort mark for the live generation discards later writes and reports a replay, uncounted
void test_abort_match(Bench& b) {
  b.reset(4);
  b.policy.b_min = 40;
  b.policy.b_max = 80;
  b.open_command(600, 2, 0, 0x8000, 0, 17, 5);
  b.open_command(601, 3, 0, 0x8000, 0, 17, 9);
  for (int i = 0; i < 4; i++) {
    b.send_write(b.make_write(2, b.data_addr(600, 0x400 * i), 1));
    b.send_write(b.make_write(3, b.data_addr(601, 0x400 * i), 1));
  }
  // the first writes get error responses, which arrive after the mark and still count
  b.policy.b_error_pct = 100;
  for (int i = 0; i < 30; i++) b.step();
  b.policy.b_error_pct = 0;
  b.send_abort(600, 5);
  for (int i = 0; i < 4; i++) b.step();
  for (int i = 4; i < 8; i++) {
    b.send_write(b.make_write(2, b.data_addr(600, 0x400 * i), 1));
    b.send_write(b.make_write(3, b.data_addr(601, 0x400 * i), 1));
  }
  b.run_until_idle(4000);
  b.arm_fence(600);
  b.arm_fence(601);
  b.run_until_idle(2000);
  b.final_checks();
  if (!b.tags[600].aborted || b.tags[601].aborted) b.fail("abort taken by the wrong command");
  if (b.tags[600].replay_seen != 1 || b.tags[601].replay_seen != 1) b.fail("fence replay flags");
  if (!b.tags[600].tainted || !b.tags[601].tainted) b.fail("no error response");
  if (b.replay_marks != 2) b.fail("replay marks " + std::to_string(b.replay_marks) + ", expected the two inbound marks");
}

// stale generations, tags that are not live and marks around a tag_write are ignored
void test_abort_stale(Bench& b) {
  b.reset(4);
  b.open_command(610, 4, 0, 0x8000, 0, 17, 7);
  b.send_abort(610, 6);
  b.send_abort(611, 0);
  b.send_abort(610, 8);
  for (int i = 0; i < 4; i++) b.send_write(b.make_write(4, b.data_addr(610, 0x400 * i), 1));
  b.run_until_idle(3000);
  b.arm_fence(610);
  b.run_until_idle(2000);
  if (b.tags[610].aborted || b.tags[610].replay_seen != 0) b.fail("stale abort taken");
  // a mark after fence_done names a tag that is no longer live
  b.send_abort(610, 7);
  b.run_until_idle(200);
  // marks in the cycle of a tag_write and in the cycle before it
  struct Case {
    int lead;
    int generation;
    bool taken;
  };
  const Case cases[] = {{0, 8, true}, {0, 7, false}, {1, 8, false}, {1, 7, false}};
  int tag = 620;
  for (const Case& k : cases) {
    b.open_command(tag, 5, 0, 0x8000, 0, 17, 7);
    b.arm_fence(tag);
    b.run_until_idle(2000);
    b.send_abort(tag, k.generation);
    for (int i = 0; i < k.lead; i++) b.step();
    b.open_command(tag, 5, 0, 0x8000, 0, 17, 8);
    for (int i = 0; i < 3; i++) b.step();
    for (int i = 0; i < 2; i++) b.send_write(b.make_write(5, b.data_addr(tag, 0x400 * i), 0));
    b.run_until_idle(2000);
    if (b.tags[tag].aborted != k.taken) b.fail("abort around tag_write, lead " + std::to_string(k.lead));
    b.arm_fence(tag);
    b.run_until_idle(2000);
    if (b.tags[tag].replay_seen != int(k.taken)) b.fail("fence replay after a mark around tag_write");
    tag++;
  }
  b.final_checks();
}

// abort marks swept over the AW handshakes of a stream of writes to their command
void test_abort_race_data(Bench& b) {
  b.reset(4);
  b.policy.aw_ready_pct = 80;
  b.policy.w_ready_pct = 80;
  int landed_rounds = 0, discarded_rounds = 0;
  for (int round = 0; round < 16; round++) {
    int tag = 630 + round;
    b.open_command(tag, round % kDrives, 0, 0x8000, round % 2);
    for (int i = 0; i < 12; i++) b.send_write(b.make_write(round % kDrives, b.data_addr(tag, 0x400 * i), i % 2));
    for (int i = 0; i < round; i++) b.step();
    b.send_abort(tag, b.tags[tag].generation);
    b.run_until_idle(3000);
    b.arm_fence(tag);
    b.run_until_idle(3000);
    bool some_landed = false;
    for (auto& [key, e] : b.expect) some_landed = some_landed || (e.command == b.tags[tag].serial && e.landed);
    landed_rounds += some_landed;
    discarded_rounds += b.tags[tag].aborted;
  }
  b.final_checks();
  if (landed_rounds == 0 || discarded_rounds == 0) b.fail("the sweep missed one of the outcomes");
}

// abort marks swept around the CQE, the fence and its fence_done
void test_abort_race_cqe(Bench& b) {
  b.reset(4);
  b.policy.b_min = 10;
  b.policy.b_max = 30;
  int replays = 0, plain = 0;
  for (int round = 0; round < 48; round++) {
    int tag = 660 + round;
    int drive = round % kDrives;
    b.open_command(tag, drive, 0, 0x4000, 0);
    b.send_write(b.make_write(drive, b.data_addr(tag, 0x1000), 1));
    WriteBurst cq = b.make_write(drive, b.chunk_addr(drive, 0x2000 + 16 * (round % 8)), 0);
    for (int j = 0; j < 128; j++) cq.beats[0].strb[j] = j / 16 == round % 8;
    b.send_write(cq);
    bool armed = false;
    int delay = round;
    b.on_cycle = [&] {
      if (!armed && b.dut->cqe_valid && b.dut->cqe_ready) {
        armed = true;
        b.arm_fence(tag);
      }
      if (armed && delay-- == 0) b.send_abort(tag, b.tags[tag].generation);
    };
    b.run_until_idle(3000);
    b.on_cycle = nullptr;
    if (b.tags[tag].replay_seen == 1) replays++;
    if (b.tags[tag].replay_seen == 0) plain++;
  }
  b.final_checks();
  if (replays == 0 || plain == 0) b.fail("the sweep missed one of the outcomes");
}

// a contained drive's accesses are refused; other drives and the counts already held carry on
void test_contain(Bench& b) {
  b.reset(4);
  b.policy.b_min = 150;
  b.policy.b_max = 200;
  b.open_command(700, 3, 0, 0x8000, 0);
  b.open_command(701, 4, 0, 0x8000, 0);
  b.open_command(3 * 128 + 5, 3, 0, 0x2000, 0);  // PRP list 5 of chunk 3
  b.open_command(4 * 128 + 5, 4, 0, 0x2000, 0);
  for (int i = 0; i < 4; i++) {
    b.send_write(b.make_write(3, b.data_addr(700, 0x400 * i), 1));
    b.send_write(b.make_write(4, b.data_addr(701, 0x400 * i), 1));
  }
  for (int i = 0; i < 40; i++) b.step();
  b.contained = 1u << 3;
  b.step();
  b.arm_fence(700);
  auto cq = [&](int drive, int entry) {
    WriteBurst w = b.make_write(drive, b.chunk_addr(drive, 0x2000 + 16 * entry), 0);
    for (int j = 0; j < 128; j++) w.beats[0].strb[j] = j / 16 == entry;
    return w;
  };
  for (int d : {3, 4}) {
    int tag = 697 + d;
    for (int i = 4; i < 8; i++) b.send_write(b.make_write(d, b.data_addr(tag, 0x400 * i), 1));
    b.send_write(cq(d, 0));
    b.send_write(b.make_write(d, b.chunk_addr(d, 0x4000), 0));  // admin CQ, all entries
    b.send_read(d, b.chunk_addr(d, 0x0000), 0);
    b.send_read(d, b.chunk_addr(d, 0x3000), 0);
    b.send_read(d, b.chunk_addr(d, 0x8000 + 5 * 256), 0);
  }
  b.run_until_idle(4000);
  b.arm_fence(701);
  b.run_until_idle(2000);
  if (!b.tags[700].done) b.fail("fence of the contained drive's command never done");
  uint64_t refused = b.expected_rejects;
  // writes and reads handshaked in the cycle after the bit drops are accepted again
  b.contained = 0;
  b.step();
  b.open_command(702, 3, 0, 0x4000, 0);
  b.send_write(b.make_write(3, b.data_addr(702, 0), 1));
  b.send_write(cq(3, 1));
  b.send_read(3, b.chunk_addr(3, 0x0000), 0);
  b.run_until_idle(3000);
  b.arm_fence(702);
  b.run_until_idle(3000);
  b.final_checks();
  // drive 3: four data writes, two CQ writes and three reads
  if (refused != 9) b.fail("contained accesses refused: " + std::to_string(refused) + " of 9");
  if (b.expected_rejects != refused) b.fail("accesses refused after containment cleared");
}

// containment toggled around the handshakes of a stream of writes and reads
void test_contain_race(Bench& b) {
  b.reset(4);
  b.open_command(710, 6, 0, 0x20000, 0);
  for (int round = 0; round < 24; round++) {
    for (int i = 0; i < 4; i++) b.send_write(b.make_write(6, b.data_addr(710, 0x1000 * round + 0x400 * i), 0));
    b.send_read(6, b.chunk_addr(6, 0x80 * (round % 4)), 0);
    for (int i = 0; i < round % 6; i++) b.step();
    b.contained = 1u << 6;
    for (int i = 0; i < 1 + round % 3; i++) b.step();
    b.contained = 0;
    b.run_until_idle(3000);
  }
  b.arm_fence(710);
  b.run_until_idle(3000);
  b.final_checks();
  if (b.expected_rejects == 0) b.fail("no access refused");
}

// mixed traffic with random abort marks and containment
void test_random_recovery(Bench& b, uint64_t seed) {
  b.rng = Rng(seed);
  b.reset(4);
  b.policy.aw_ready_pct = 70;
  b.policy.w_ready_pct = 70;
  b.policy.b_min = 1;
  b.policy.b_max = 80;
  b.policy.hit_pct = 85;
  b.policy.fill_min = 4;
  b.policy.fill_max = 200;
  b.policy.fault_pct = 3;
  b.policy.slow_fill_pct = 2;
  b.policy.b_error_pct = 2;
  b.policy.abort_pct = 2;
  b.policy.contain_pct = 1;
  random_traffic(b, 1200, true);
  b.policy.abort_pct = 0;
  b.policy.contain_pct = 0;
  b.contained = 0;
  b.run_until_idle(200000);
  b.final_checks();
  if (b.aborts_taken == 0 || b.aborts_taken == b.aborts_sent) b.fail("aborts all taken or all ignored");
}

// reads held without data fill the order queue: 64 in the read-write build, 4 in the read-only one
void test_order_depth(Bench& b) {
  b.reset(4);
  b.policy.rdata_pct = 0;
  b.policy.source_data_pct = 0;
  b.open_command(140, 3, 0, 0x10000, 0);
  for (int i = 0; i < 80; i++) {
    if (kWritePath && i % 2) b.send_read(3, b.data_addr(140, 0x200 * (i % 64)), 0);
    else b.send_read(3, b.chunk_addr(3, 0x3000 + 0x80 * (i % 4)), 0);
  }
  for (int i = 0; i < 600; i++) b.step();
  size_t accepted = 80 - b.ar_queue.size();
  size_t depth = kWritePath ? 64 : 4;
  if (accepted != depth)
    b.fail("reads accepted without data " + std::to_string(accepted) + ", expected " + std::to_string(depth));
  b.policy.rdata_pct = 100;
  b.policy.source_data_pct = 100;
  b.run_until_idle(5000);
  b.arm_fence(140);
  b.run_until_idle(2000);
  b.final_checks();
}

// data-window reads go to the write path, and their beats keep AR order with the others
void test_source_reads(Bench& b) {
  b.reset(4);
  b.policy.rdata_pct = 50;
  b.policy.source_data_pct = 40;
  b.policy.source_ready_pct = 60;
  b.policy.rready_pct = 70;
  b.open_command(130, 1, 0, 0x4000, 0);
  b.open_write_command(200, 3, 0x1000, 0x8000, 0);
  b.open_write_command(201, 1, 0, 0x8000, 1);
  b.send_read(3, b.data_addr(200, 0x1000), 3);              // whole four-beat burst
  b.send_read(1, b.chunk_addr(1, 0x0000), 1);               // SQ entries
  b.send_read(3, b.data_addr(200, 0x1f80), 0);              // last beat of a page
  b.send_read(1, b.data_addr(201, 0x0000), 2);              // another command
  b.send_read(2, b.data_addr(200, 0x1000), 0);              // another drive's command
  b.send_read(3, b.data_addr(202, 0x1000), 0);              // tag without a command
  b.send_read(3, b.data_addr(200, 0x1f80), 1);              // crosses 4 KiB
  b.send_read(3, b.data_addr(200, 0x1000), 0, 6);           // narrow beats
  b.send_read(1, b.chunk_addr(1, 0x8000 + 2 * 256), 1);     // list of tag 130
  b.send_read(1, b.data_addr(130, 0x0000), 1);              // a READ command's window, checked downstream
  b.send_read(3, b.data_addr(200, 0x0040), 0);              // unaligned, checked downstream
  b.send_read(1, b.data_addr(1016, 0x0000), 0);             // data window of a control tag
  b.send_read(3, b.data_addr(200, 0x9000), 0);              // past the range, checked downstream
  b.run_until_idle(4000);
  if (b.source_reads != (kWritePath ? 6 : 0))
    b.fail("write-path reads " + std::to_string(b.source_reads));
  b.arm_fence(130);
  b.arm_fence(200);
  b.arm_fence(201);
  b.run_until_idle(2000);
  b.final_checks();
}

// reads refused by the write path are counted once each, on their last beat
void test_source_refused(Bench& b) {
  b.reset(4);
  b.open_write_command(210, 4, 0, 0x10000, 0);
  b.policy.source_refuse_pct = 100;
  for (int i = 0; i < 6; i++) b.send_read(4, b.data_addr(210, 0x800 * i), i % 4);
  b.run_until_idle(3000);
  b.policy.source_refuse_pct = 0;
  b.policy.source_error_pct = 100;
  for (int i = 0; i < 3; i++) b.send_read(4, b.data_addr(210, 0x800 * i + 0x400), 2);
  b.run_until_idle(3000);
  if (b.rejects != 6) b.fail("rejects " + std::to_string(b.rejects) + ", expected one per refused read");
  b.arm_fence(210);
  b.run_until_idle(2000);
  b.final_checks();
}

// reads of a command marked for replay or aborted are forwarded with discard set
void test_source_discard(Bench& b) {
  b.reset(4);
  b.policy.b_min = 2;
  b.policy.b_max = 4;
  b.open_write_command(220, 5, 0, 0x8000, 0, 17, 3);
  b.open_write_command(221, 5, 0, 0x8000, 0, 17, 4);
  b.open_write_command(222, 6, 0, 0x8000, 0, 17, 5);
  b.open_command(223, 6, 0, 0x8000, 0, 17, 6);
  b.open_write_command(224, 6, 0, 0x8000, 0, 17, 7);
  for (int t = 220; t <= 224; t++) b.send_read(t < 222 ? 5 : 6, b.data_addr(t, 0), 1);
  b.run_until_idle(2000);
  b.send_read_mark(220, 3);
  b.send_abort(221, 4);
  b.send_read_mark(222, 4);  // stale generation
  b.policy.b_error_pct = 100;
  b.send_write(b.make_write(6, b.data_addr(223, 0x100), 0));
  b.run_until_idle(2000);
  b.policy.b_error_pct = 0;
  for (int t = 220; t <= 224; t++) b.send_read(t < 222 ? 5 : 6, b.data_addr(t, 0x200), 0);
  b.run_until_idle(2000);
  for (int t = 220; t <= 224; t++) b.arm_fence(t);
  b.run_until_idle(2000);
  b.final_checks();
  if (!b.tags[220].tainted || !b.tags[221].aborted || b.tags[222].tainted || !b.tags[223].tainted)
    b.fail("marks taken by the wrong commands");
}

// writes to the data window of a live WRITE command are refused and never land
void test_write_window(Bench& b) {
  b.reset(4);
  b.open_write_command(230, 2, 0x1000, 0x4000, 0);
  b.open_command(231, 2, 0x1000, 0x4000, 0);
  for (int i = 0; i < 4; i++) {
    b.send_write(b.make_write(2, b.data_addr(230, 0x1000 + 0x400 * i), i % 2));
    b.send_write(b.make_write(2, b.data_addr(231, 0x1000 + 0x400 * i), i % 2));
  }
  b.send_read_mark(230, b.tags[230].generation);
  for (int i = 0; i < 10; i++) b.step();
  b.send_write(b.make_write(2, b.data_addr(230, 0x1000), 0));  // marked for replay, still refused
  b.run_until_idle(3000);
  b.arm_fence(230);
  b.arm_fence(231);
  b.run_until_idle(2000);
  b.final_checks();
  for (auto& [key, e] : b.expect)
    if (e.landed && e.command == b.tags[230].serial) b.fail("write to a WRITE window landed");
}

// read marks: generation compared, one count per command, reported by the fence
void test_read_marks(Bench& b) {
  b.reset(4);
  b.policy.b_min = 2;
  b.policy.b_max = 4;
  b.open_write_command(240, 0, 0, 0x8000, 0, 17, 10);
  b.open_write_command(241, 1, 0, 0x8000, 0, 17, 11);
  b.open_command(242, 2, 0, 0x8000, 0, 17, 12);
  b.send_read_mark(240, 10);
  b.send_read_mark(240, 10);  // second mark of one command
  b.send_read_mark(241, 12);  // stale generation
  b.send_read_mark(250, 0);   // tag not live
  b.policy.b_error_pct = 100;
  b.send_write(b.make_write(2, b.data_addr(242, 0x100), 0));
  b.run_until_idle(2000);
  b.policy.b_error_pct = 0;
  b.send_read_mark(242, 12);  // already marked by the router
  b.run_until_idle(2000);
  for (int t = 240; t <= 242; t++) b.arm_fence(t);
  b.run_until_idle(2000);
  if (!b.tags[240].tainted || b.tags[241].tainted || !b.tags[242].tainted) b.fail("read marks taken wrongly");
  if (b.replay_marks != 2) b.fail("replay marks " + std::to_string(b.replay_marks) + ", expected 2");
  // a mark after fence_done names a tag that is no longer live
  b.send_read_mark(240, 10);
  b.run_until_idle(200);
  if (b.replay_marks != 2) b.fail("mark of a finished command counted");
  // the read mark swept around the router's own mark of one command, counted once each
  for (int lead = 0; lead < 10; lead++) {
    int tag = 280 + lead;
    b.open_command(tag, 3, 0, 0x8000, 0, 17, lead);
    b.policy.b_error_pct = 100;
    b.send_write(b.make_write(3, b.data_addr(tag, 0x100), 0));
    uint64_t due = 0;
    b.on_cycle = [&] {
      if (due == 0 && (b.dut->mem_b_valid || b.dut->up_b_valid)) due = b.cycle + lead;
      if (due != 0 && b.cycle == due) b.send_read_mark(tag, lead);
    };
    b.run_until_idle(2000);
    b.on_cycle = nullptr;
    b.policy.b_error_pct = 0;
    b.arm_fence(tag);
    b.run_until_idle(2000);
    if (b.replay_marks != uint64_t(3 + lead)) b.fail("replay marks at lead " + std::to_string(lead));
  }
  b.final_checks();
}

// handshakes and read_mark ready seen by the mark tests
struct MarkTrace {
  std::set<uint64_t> aborts;
  std::vector<std::pair<uint64_t, int>> marks;  // handshake cycle, tag
  std::set<uint64_t> not_ready;
  std::map<int, uint64_t> reads;   // data-window AR handshake by tag
  std::map<int, int> discard;      // wrp_read discard by tag
  std::map<int, std::vector<uint64_t>> writes;  // data-window AW handshakes by tag

  void watch(Bench& b) {
    b.on_cycle = [this, &b] {
      Vtb_inb_top* d = b.dut.get();
      if (d->abort_mark_valid && d->abort_mark_ready) aborts.insert(b.cycle);
      if (d->read_mark_valid && d->read_mark_ready) marks.push_back({b.cycle, int(d->read_mark_tag)});
      if (!d->read_mark_ready) not_ready.insert(b.cycle);
      if (d->s_axi_arvalid && d->s_axi_arready) reads[int((d->s_axi_araddr - b.aperture) >> 17) & 1023] = b.cycle;
      if (d->wrp_read_valid && d->wrp_read_ready) discard[int(d->wrp_read_tag)] = d->wrp_read_discard;
      if (d->s_axi_awvalid && d->s_axi_awready)
        writes[int((d->s_axi_awaddr - b.aperture) >> 17) & 1023].push_back(b.cycle);
    };
  }

  // the mark reads the generation in the first cycle from its handshake on without an abort mark
  uint64_t generation_read(uint64_t taken) const {
    uint64_t c = taken;
    while (aborts.count(c)) c++;
    return c;
  }

  uint64_t taken(int tag) const {
    for (auto& [c, t] : marks)
      if (t == tag) return c;
    return 0;
  }

  // read_mark must be low in exactly the cycles of [from, to] within the given window
  void check_ready(Bench& b, uint64_t window_from, uint64_t window_to, uint64_t from, uint64_t to) const {
    for (uint64_t c = window_from; c <= window_to; c++)
      if (not_ready.count(c) != (c >= from && c <= to)) {
        b.fail("read_mark ready " + std::to_string(!not_ready.count(c)) + " in cycle " + std::to_string(c) +
               ", expected low from " + std::to_string(from) + " to " + std::to_string(to));
        return;
      }
  }
};

// a read mark taken beside an abort mark waits until the aborts stop, holds read_mark low while
// it waits, and is then applied
void test_read_marks_with_aborts(Bench& b) {
  b.reset(4);
  MarkTrace trace;
  trace.watch(b);
  b.open_write_command(260, 4, 0, 0x8000, 0, 17, 1);
  b.open_write_command(261, 4, 0, 0x8000, 0, 17, 2);
  b.open_write_command(262, 5, 0, 0x8000, 0, 17, 3);
  for (int i = 0; i < 20; i++) b.send_abort(261, 9);  // stale, ignored
  b.send_read_mark(260, 1);
  b.send_read_mark(262, 3);
  b.run_until_idle(2000);

  // first mark beside the first abort, second once the first has read its generation
  uint64_t first = *trace.aborts.begin(), last = *trace.aborts.rbegin();
  if (trace.aborts.size() != 20 || last != first + 19) b.fail("abort marks not taken back to back");
  if (trace.marks.size() != 2) b.fail("read marks taken " + std::to_string(trace.marks.size()) + ", expected 2");
  if (trace.taken(260) != first) b.fail("first read mark not taken beside the first abort mark");
  if (trace.generation_read(first) != last + 1) b.fail("abort marks not contiguous");
  if (trace.taken(262) != last + 2)
    b.fail("second read mark taken in cycle " + std::to_string(trace.taken(262)) + ", expected " +
           std::to_string(last + 2));
  trace.check_ready(b, first, last + 4, first + 1, last + 1);

  // a data-window read swept over the compare cycle of a waiting mark: discard from the read
  // whose decode follows the compare
  bool before_seen = false, after_seen = false;
  for (int lead = 0; lead < 5; lead++) {
    int tag = 264 + lead;
    b.open_write_command(tag, 4, 0, 0x8000, 0, 17, 20 + lead);
    for (int i = 0; i < 6; i++) b.send_abort(261, 9);
    b.send_read_mark(tag, 20 + lead);
    for (int i = 0; i < 5 + lead; i++) b.step();
    b.send_read(4, b.data_addr(tag, 0x200), 0);
    b.run_until_idle(2000);
    uint64_t compare = trace.generation_read(trace.taken(tag)) + 1;
    if (!trace.reads.count(tag) || !trace.discard.count(tag)) {
      b.fail("read of tag " + std::to_string(tag) + " not forwarded");
      continue;
    }
    uint64_t read = trace.reads[tag];
    bool expected = read >= compare;
    if (trace.discard[tag] != int(expected))
      b.fail("discard " + std::to_string(trace.discard[tag]) + " for a read " +
             std::to_string(int64_t(read - compare)) + " cycles from the mark's compare");
    before_seen = before_seen || read + 1 == compare;
    after_seen = after_seen || read == compare;
  }
  if (!before_seen || !after_seen) b.fail("read sweep missed the compare cycle");

  for (int tag = 260; tag <= 268; tag++)
    if (tag != 263) b.arm_fence(tag);
  b.run_until_idle(2000);
  b.final_checks();
  if (!b.tags[260].tainted || !b.tags[262].tainted || b.tags[261].aborted || b.tags[261].tainted)
    b.fail("marks with aborts");
  if (b.tags[260].replay_seen != 1 || b.tags[262].replay_seen != 1 || b.tags[261].replay_seen != 0)
    b.fail("fence replay flags");
  if (b.replay_marks != 7) b.fail("replay marks " + std::to_string(b.replay_marks) + ", expected 7");
}

// read and abort marks of one command, and a waiting mark against tag_write and fence_done
void test_read_mark_meets_abort(Bench& b) {
  b.reset(4);
  b.policy.b_min = 2;
  b.policy.b_max = 4;
  MarkTrace trace;
  trace.watch(b);

  // both marks of one command in one cycle
  b.open_command(700, 2, 0, 0x8000, 0, 17, 5);
  b.open_command(701, 2, 0, 0x8000, 0, 17, 6);
  for (int i = 0; i < 2; i++) b.send_write(b.make_write(2, b.data_addr(700, 0x400 * i), 1));
  b.run_until_idle(2000);
  uint64_t marks_before = b.replay_marks;
  size_t outputs_before = b.bursts_out.size();
  b.send_abort(700, 5);
  b.send_read_mark(700, 5);
  b.step();
  for (int i = 2; i < 6; i++) b.send_write(b.make_write(2, b.data_addr(700, 0x400 * i), i % 2));
  b.run_until_idle(2000);
  uint64_t abort = *trace.aborts.rbegin();
  if (trace.taken(700) != abort) b.fail("read mark not taken beside the abort mark of its command");
  trace.check_ready(b, abort, abort + 3, abort + 1, abort + 1);
  if (trace.writes[700].size() != 6 || trace.writes[700][2] != abort + 1)
    b.fail("first write after the abort not in the cycle after it");
  if (b.bursts_out.size() != outputs_before) b.fail("write after the abort forwarded");
  if (!b.tags[700].aborted || !b.tags[700].tainted) b.fail("command of both marks not aborted and marked");
  if (b.replay_marks - marks_before != 1)
    b.fail("replay marks for both marks of one command " + std::to_string(b.replay_marks - marks_before));
  b.send_write(b.make_write(2, b.data_addr(701, 0x400), 1));  // another command still lands
  b.arm_fence(700);
  b.arm_fence(701);
  b.run_until_idle(2000);
  if (b.tags[700].replay_seen != 1 || b.tags[701].replay_seen != 0) b.fail("fence replay after both marks");

  // read mark in the cycle after the abort mark of its command
  b.open_command(702, 3, 0, 0x8000, 0, 17, 7);
  marks_before = b.replay_marks;
  b.send_abort(702, 7);
  b.step();
  b.send_read_mark(702, 7);
  b.step();
  for (int i = 0; i < 3; i++) b.send_write(b.make_write(3, b.data_addr(702, 0x400 * i), 0));
  b.run_until_idle(2000);
  abort = *trace.aborts.rbegin();
  if (trace.taken(702) != abort + 1) b.fail("read mark after the abort mark not taken at once");
  for (uint64_t c = abort; c <= abort + 3; c++)
    if (trace.not_ready.count(c)) b.fail("read_mark low with no mark waiting");
  if (!b.tags[702].aborted || !b.tags[702].tainted) b.fail("command not aborted and marked");
  if (b.replay_marks - marks_before != 1) b.fail("replay marks for a read mark after an abort");
  b.arm_fence(702);
  b.run_until_idle(2000);
  if (b.tags[702].replay_seen != 1) b.fail("fence replay after an abort and a read mark");

  // a mark waiting across abort marks of its own command and others
  b.open_command(704, 4, 0, 0x8000, 0, 17, 2);
  b.open_command(705, 4, 0, 0x8000, 0, 17, 3);
  b.open_command(706, 5, 0, 0x8000, 0, 17, 4);
  marks_before = b.replay_marks;
  const std::pair<int, int> aborts[] = {{705, 3}, {704, 9}, {704, 2}, {799, 0}, {705, 3}, {704, 2}};
  for (auto& [tag, generation] : aborts) b.send_abort(tag, generation);
  b.send_read_mark(704, 2);
  b.send_read_mark(706, 4);
  b.run_until_idle(2000);
  uint64_t last = *trace.aborts.rbegin();
  uint64_t first = last - 5;
  if (trace.generation_read(first) != last + 1) b.fail("abort marks not taken back to back");
  if (trace.taken(704) != first) b.fail("waiting mark not taken beside the first abort mark");
  if (trace.taken(706) != last + 2) b.fail("mark behind the waiting one not taken once it read its generation");
  trace.check_ready(b, first, last + 4, first + 1, last + 1);
  if (!b.tags[704].aborted || !b.tags[704].tainted || !b.tags[705].aborted || b.tags[705].tainted ||
      b.tags[706].aborted || !b.tags[706].tainted)
    b.fail("marks across abort marks taken by the wrong commands");
  if (b.replay_marks - marks_before != 2) b.fail("replay marks across abort marks");
  for (int tag = 704; tag <= 706; tag++) b.arm_fence(tag);
  b.run_until_idle(2000);
  if (b.tags[704].replay_seen != 1 || b.tags[705].replay_seen != 1 || b.tags[706].replay_seen != 1)
    b.fail("fence replay after marks across abort marks");

  // tag_write from the waiting mark's handshake to its generation read, then one without it
  for (int lead = 0; lead <= 5; lead++) {
    int tag = 710 + lead;
    b.open_command(tag, 6, 0, 0x8000, 0, 17, 10);
    marks_before = b.replay_marks;
    for (int i = 0; i < 4; i++) b.send_abort(799, 0);
    b.send_read_mark(tag, 10);
    for (int i = 0; i < lead; i++) b.step();
    uint64_t written = b.cycle;
    if (lead < 5) b.open_command(tag, 6, 0, 0x8000, 0, 17, 11);
    b.run_until_idle(2000);
    uint64_t taken = trace.taken(tag);
    uint64_t read = trace.generation_read(taken);
    if (read != taken + 4) b.fail("mark of tag " + std::to_string(tag) + " did not wait for four abort marks");
    if (lead < 5) {
      if (written < taken || written > read) b.fail("tag_write outside the wait, lead " + std::to_string(lead));
      if (b.tags[tag].tainted || b.replay_marks != marks_before)
        b.fail("mark for a rewritten tag taken, tag_write " + std::to_string(int64_t(written - taken)) +
               " cycles after the handshake");
    } else if (!b.tags[tag].tainted || b.replay_marks != marks_before + 1) {
      b.fail("waiting mark without a tag_write not taken");
    }
    b.arm_fence(tag);
    b.run_until_idle(2000);
    if (b.tags[tag].replay_seen != (lead < 5 ? 0 : 1)) b.fail("fence replay after a rewritten tag");
  }

  // fence_done loaded around the waiting mark's compare cycle: reported from the compare on
  bool before_seen = false, at_seen = false;
  for (int lead = -4; lead <= 2; lead++) {
    int tag = 728 + lead;
    b.open_command(tag, 7, 0, 0x8000, 0, 17, 30);
    if (lead < 0) b.arm_fence(tag);
    for (int i = 0; i < -lead; i++) b.step();
    for (int i = 0; i < 3; i++) b.send_abort(799, 0);
    b.send_read_mark(tag, 30);
    for (int i = 0; i < lead; i++) b.step();
    if (lead >= 0) b.arm_fence(tag);
    b.run_until_idle(2000);
    Command& c = b.tags[tag];
    uint64_t compare = trace.generation_read(trace.taken(tag)) + 1;
    if (!c.done || c.offered == 0) {
      b.fail("no fence_done for tag " + std::to_string(tag));
      continue;
    }
    uint64_t loaded = c.offered - 1;
    if (c.replay_seen != int(loaded >= compare))
      b.fail("fence replay " + std::to_string(c.replay_seen) + " for a fence_done loaded " +
             std::to_string(int64_t(loaded - compare)) + " cycles from the mark's compare");
    before_seen = before_seen || loaded + 1 == compare;
    at_seen = at_seen || loaded == compare;
  }
  if (!before_seen || !at_seen) b.fail("fence sweep missed the compare cycle");

  b.final_checks();
}

// mixed reads and writes with a slow, refusing and failing write path
void test_source_random(Bench& b, uint64_t seed) {
  b.rng = Rng(seed);
  b.reset(4);
  b.policy.rready_pct = 75;
  b.policy.read_ready_pct = 70;
  b.policy.rdata_pct = 70;
  b.policy.source_ready_pct = 60;
  b.policy.source_data_pct = 55;
  b.policy.source_refuse_pct = 10;
  b.policy.source_error_pct = 5;
  // a read mark may cross a read's decode, so the discard bit is not compared here
  b.policy.check_discard = false;
  b.policy.aw_ready_pct = 80;
  b.policy.w_ready_pct = 80;
  b.policy.fence_ready_pct = 70;
  std::vector<int> write_tags;
  for (int i = 0; i < 12; i++) {
    int tag = 300 + 7 * i;
    b.open_write_command(tag, i % kDrives, 0, 0x10000, int(b.rng.below(2)));
    write_tags.push_back(tag);
  }
  for (int i = 0; i < 1200; i++) {
    int tag = write_tags[b.rng.below(uint32_t(write_tags.size()))];
    int drive = b.tags[tag].drive;
    int roll = int(b.rng.below(100));
    if (roll < 55) {
      int len = int(b.rng.below(4));
      uint32_t at = 0x80 * b.rng.below(512);
      if (((at >> 7) & 31) + uint32_t(len) > 31) len = 0;
      b.send_read(b.rng.chance(90) ? drive : int(b.rng.below(kDrives)), b.data_addr(tag, at), len);
    } else if (roll < 75) {
      int d = int(b.rng.below(kDrives));
      b.send_read(d, b.chunk_addr(d, 0x3000 + 0x80 * b.rng.below(4)), int(b.rng.below(2)));
    } else if (roll < 85) {
      b.send_read(int(b.rng.below(kDrives)), b.data_addr(tag, 0x80 * b.rng.below(64)), 4);
    } else {
      b.send_write(b.make_write(drive, b.data_addr(tag, 0x80 * b.rng.below(64)), 0));
    }
    if (b.rng.chance(2)) b.send_read_mark(tag, b.tags[tag].generation);
    while (b.ar_queue.size() > 8 || b.aw_queue.size() > 4) b.step();
    if (b.rng.chance(30)) b.step();
  }
  b.run_until_idle(100000);
  for (int t : write_tags) b.arm_fence(t);
  b.run_until_idle(4000);
  b.final_checks();
  if (b.source_reads < 400) b.fail("few write-path reads: " + std::to_string(b.source_reads));
}
}  // namespace

// from a random power-up state: PRP list reads of tags without a command are refused from
// every drive, and writes then land as from a cleared state
void test_power_up(Bench& b) {
  b.reset(4);
  b.open_command(5, 2, 0x1000, 0x2000, 0);
  b.send_write(b.make_write(2, b.data_addr(5, 0x1080), 1));
  for (int tag = 0; tag < 256; tag++) {
    int drive = int(b.rng.below(kDrives));
    b.send_read(drive, b.chunk_addr(tag / 128, 0x8000 + (tag % 128) * 256), 0);
  }
  b.run_until_idle(40000);
  b.final_checks();
  b.policy.hit_pct = 85;
  b.policy.fill_min = 4;
  b.policy.fill_max = 200;
  random_traffic(b, 300, true);
  b.run_until_idle(100000);
  b.final_checks();
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::threadContextp()->fatalOnError(false);
  int passed = 0, failed = 0;
  auto run = [&](const std::string& name, const Test& test, const std::string& note = "") {
    Bench b(0x5eed);
    try {
      test(b);
    } catch (const Bench::WatchdogExpired&) {
    } catch (const Bench::Stopped&) {
    }
    if (b.errors.empty()) {
      printf("PASS %s%s\n", name.c_str(), note.empty() ? "" : (" " + note).c_str());
      passed++;
    } else {
      printf("FAIL %s %s\n", name.c_str(), b.errors[0].c_str());
      for (size_t i = 1; i < b.errors.size(); i++) printf("     %s\n", b.errors[i].c_str());
      failed++;
    }
    fflush(stdout);
  };
  run("decode_errors", test_decode_errors);
  run("hit_routes", test_hit_routes);
  run("cqe_forward", test_cqe);
  run("aperture_reads", test_reads);
  run("sgl_list_refused", test_sgl_lists);
  run("fence", test_fence);
  run("miss_fill", test_miss_fill);
  run("miss_fault_replay", test_miss_fault);
  run("stage_timeout", test_timeout);
  run("b_error_replay", test_b_error);
  for (uint64_t seed : {1, 2, 3}) run("random_hits_seed" + std::to_string(seed), [&](Bench& b) { test_random(b, seed, false); });
  for (uint64_t seed : {4, 5, 6}) run("random_misses_seed" + std::to_string(seed), [&](Bench& b) { test_random(b, seed, true); });
  for (int len : {0, 1}) {
    double low = 1.0;
    Bench b(0x5eed);
    try {
      test_throughput(b, len, &low);
    } catch (const Bench::WatchdogExpired&) {
    } catch (const Bench::Stopped&) {
    }
    char note[96];
    snprintf(note, sizeof note, "wready low %.3f%% of W cycles", low * 100);
    std::string name = "throughput_" + std::to_string((len + 1) * 128) + "B";
    if (b.errors.empty()) {
      printf("PASS %s %s\n", name.c_str(), note);
      passed++;
    } else {
      printf("FAIL %s %s (%s)\n", name.c_str(), b.errors[0].c_str(), note);
      failed++;
    }
  }
  run("reset_mid_traffic", test_reset);
  for (int len : {0, 1}) {
    double low = 1.0;
    Bench b(0x5eed);
    try {
      test_staged_rate(b, len, &low);
    } catch (const Bench::WatchdogExpired&) {
    } catch (const Bench::Stopped&) {
    }
    char note[96];
    snprintf(note, sizeof note, "wready low %.3f%% of W cycles", low * 100);
    std::string name = "staged_rate_" + std::to_string((len + 1) * 128) + "B";
    if (b.errors.empty()) {
      printf("PASS %s %s\n", name.c_str(), note);
      passed++;
    } else {
      printf("FAIL %s %s (%s)\n", name.c_str(), b.errors[0].c_str(), note);
      failed++;
    }
  }
  run("hits_pass_staged", test_hits_pass);
  run("backpressure_absorbed", test_backpressure);
  run("cqe_while_staged", test_cqe_while_staged);
  run("timeout_fill_256", [](Bench& b) { test_timeout_boundary(b, kTimeout); });
  run("timeout_fill_257", [](Bench& b) { test_timeout_boundary(b, kTimeout + 1); });
  run("late_fill_release", test_late_fill);
  run("staging_full", test_staging_full);
  run("fence_race", test_fence_race);
  run("fence_held", test_fence_held);
  run("fence_align", test_fence_align);
  run("cq_bad_later_beat", test_cq_bursts);
  run("reset_with_staged", test_reset_staged);
  run("abort_match", test_abort_match);
  run("abort_stale", test_abort_stale);
  run("abort_race_data", test_abort_race_data);
  run("abort_race_cqe", test_abort_race_cqe);
  run("contain_refuse", test_contain);
  run("contain_race", test_contain_race);
  for (uint64_t seed : {7, 8}) run("random_recovery_seed" + std::to_string(seed), [&](Bench& b) { test_random_recovery(b, seed); });
  run("order_depth", test_order_depth);
  // the model takes its reset values from the context when it is built
  for (int state : {1, 2, 3, 4}) {
    Verilated::threadContextp()->randReset(2);
    Verilated::threadContextp()->randSeed(state * 7919);
    run("random_power_up_" + std::to_string(state), test_power_up);
    Verilated::threadContextp()->randReset(0);
  }
  if (kWritePath) {
    run("source_reads", test_source_reads);
    run("source_refused", test_source_refused);
    run("source_discard", test_source_discard);
    run("write_window_refused", test_write_window);
    run("read_marks", test_read_marks);
    run("read_marks_with_aborts", test_read_marks_with_aborts);
    run("read_mark_meets_abort", test_read_mark_meets_abort);
    for (uint64_t seed : {21, 22}) run("source_random_seed" + std::to_string(seed), [&](Bench& b) { test_source_random(b, seed); });
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
