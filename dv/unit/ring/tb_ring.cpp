#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_ring_top.h"
#include "Vtb_ring_top___024root.h"
#include "verilated.h"

namespace {

constexpr int kRings = 64;
constexpr int kDrives = 8;
constexpr int kRids = 1024;
constexpr uint64_t kRegionBase = 0x0000001000000000ull;
constexpr uint64_t kRegionStride = 0x1000000ull;

// status, detail and halt codes of the interface specification
constexpr uint8_t kStatusInvalid = 0x01;
constexpr uint8_t kStatusDriveContained = 0x05;
constexpr uint8_t kDetailNone = 0x00;
constexpr uint8_t kDetailReserved = 0x01;
constexpr uint8_t kDetailOpcode = 0x02;
constexpr uint8_t kDetailDrive = 0x03;
constexpr uint8_t kDetailNsid = 0x04;
constexpr uint8_t kDetailPasid = 0x05;
constexpr uint8_t kDetailDstAlign = 0x06;
constexpr uint8_t kDetailLength = 0x07;
constexpr uint8_t kDetailSglSegment = 0x08;
constexpr uint8_t kFlagSgl = 0x02;
constexpr uint8_t kHaltFetchError = 0x01;
constexpr uint8_t kHaltCplAlign = 0x02;

// 64-byte descriptor, little-endian
struct Desc {
  std::array<uint8_t, 64> bytes{};

  uint64_t get(int offset, int size) const {
    uint64_t value = 0;
    for (int i = 0; i < size; i++) value |= static_cast<uint64_t>(bytes[offset + i]) << (8 * i);
    return value;
  }
  void set(int offset, int size, uint64_t value) {
    for (int i = 0; i < size; i++) bytes[offset + i] = static_cast<uint8_t>(value >> (8 * i));
  }
  uint8_t opcode() const { return bytes[0]; }
  uint8_t flags() const { return bytes[1]; }
  uint8_t drive() const { return bytes[2]; }
  uint32_t nsid() const { return static_cast<uint32_t>(get(4, 4)); }
  uint64_t slba() const { return get(8, 8); }
  uint32_t nlb() const { return static_cast<uint32_t>(get(16, 2)); }
  uint32_t pasid() const { return static_cast<uint32_t>(get(20, 4) & 0xfffff); }
  uint64_t dst_va() const { return get(24, 8); }
  bool sgl() const { return (bytes[1] & kFlagSgl) != 0; }
  uint32_t sgl_count() const { return static_cast<uint32_t>(get(18, 2)); }
  // first segment in bytes, 16 to 1 MiB before the page check
  uint32_t sgl_bytes() const { return 16 * (sgl_count() + 1); }
  uint64_t cpl_va() const { return get(32, 8); }
  uint32_t cpl_tag() const { return static_cast<uint32_t>(get(40, 2)); }
};

struct RingCfg {
  uint64_t base = 0;
  uint32_t size = 3;
  uint32_t pasid = 0;
  uint32_t weight = 1;
  uint32_t credit = 0;
  bool enable = false;
  bool irq_enable = false;
};

struct DriveCfg {
  bool enable = false;
  uint32_t ns_count = 0;
  uint32_t lba_shift = 9;
  bool contained = false;
  bool phase = false;
};

enum class Outcome { kValid, kInvalid, kContained, kHaltAlign };

// set from the model's WRITE_PATH parameter; the read-write build also accepts WRITE
bool write_path = false;
uint64_t write_requests = 0;
uint64_t sgl_requests = 0;

// validation as the specification orders it
Outcome classify(const Desc& d, const RingCfg& ring, const DriveCfg* drives, uint8_t* detail) {
  *detail = kDetailNone;
  if (d.cpl_va() & 0xf) return Outcome::kHaltAlign;
  bool reserved = (d.flags() & 0xfc) || d.bytes[3] || (!d.sgl() && d.sgl_count()) || (d.get(20, 4) >> 20);
  for (int i = 42; i < 64; i++) reserved = reserved || d.bytes[i];
  if (reserved) {
    *detail = kDetailReserved;
  } else if (d.opcode() != 0x02 && !(write_path && d.opcode() == 0x01)) {
    *detail = kDetailOpcode;
  } else if (d.drive() >= kDrives || !drives[d.drive()].enable) {
    *detail = kDetailDrive;
  } else if (drives[d.drive()].contained) {
    return Outcome::kContained;
  } else if (d.nsid() == 0 || d.nsid() > drives[d.drive()].ns_count) {
    *detail = kDetailNsid;
  } else if (d.pasid() != ring.pasid) {
    *detail = kDetailPasid;
  } else {
    uint32_t shift = drives[d.drive()].lba_shift;
    unsigned __int128 last_lba = static_cast<unsigned __int128>(d.slba()) + d.nlb();
    unsigned __int128 bytes = static_cast<unsigned __int128>(d.nlb() + 1) << shift;
    unsigned __int128 last_byte = static_cast<unsigned __int128>(d.dst_va()) + bytes - 1;
    unsigned __int128 limit = static_cast<unsigned __int128>(1) << 64;
    bool segment_bad = (d.dst_va() % 16) || (d.dst_va() & 0xfff) + d.sgl_bytes() > 4096;
    if (d.sgl() && segment_bad) *detail = kDetailSglSegment;
    else if (!d.sgl() && d.dst_va() % (1ull << shift)) *detail = kDetailDstAlign;
    else if (last_lba >= limit || (!d.sgl() && last_byte >= limit)) *detail = kDetailLength;
  }
  return *detail == kDetailNone ? Outcome::kValid : Outcome::kInvalid;
}

uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdull;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ull;
  x ^= x >> 33;
  return x;
}

struct Read {
  uint32_t id;
  int ring;
  uint64_t addr;
  int beats;
  int sent = 0;
  uint64_t ready_cycle;
  int error_beat = -1;
  std::vector<Desc> data;
  std::vector<uint16_t> indices;
};

struct Open {
  uint32_t rid;
  uint32_t ring;
  bool immediate;
  uint16_t index;
  Desc desc;
  size_t record;
};

// one open, with what bounds the cycle in which its drive's contained bit and phase were sampled
struct PhaseRecord {
  int ring = 0;
  uint16_t index = 0;
  int drive = 0;
  uint64_t arrival = 0;
  uint64_t opened = 0;
  int contained = -1;  // bit the outcome shows was sampled, -1 when the outcome does not depend on it
  bool request = false;
  bool phase = false;
  uint64_t requested = 0;
};

struct PhaseStats {
  uint64_t exact = 0;
  uint64_t ones = 0;
  uint64_t held = 0;
  uint64_t ambiguous = 0;

  PhaseStats& operator+=(const PhaseStats& other) {
    exact += other.exact;
    ones += other.ones;
    held += other.held;
    ambiguous += other.ambiguous;
    return *this;
  }
};

struct Settings {
  int latency_min = 2;
  int latency_max = 12;
  int ar_ready_percent = 80;
  int r_percent = 90;
  int open_ready_percent = 80;
  int request_ready_percent = 80;
  int release_delay_max = 40;
  int fetch_error_permille = 0;
  int invalid_percent = 0;
  int sgl_percent = 0;
  int misaligned_permille = 0;
  int cpl_halt_permille = 0;
  int clear_delay = 20;
  bool auto_clear = true;
  bool auto_fix = true;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed), seed_(seed) {
    top_ = new Vtb_ring_top;
    top_->eval();
    write_path = top_->write_path;
    for (int r = 0; r < kRings; r++) {
      rings_[r].base = kRegionBase + kRegionStride * r;
      rings_[r].pasid = 0x100 + r;
    }
    for (int d = 0; d < kDrives; d++) {
      drives_[d].enable = true;
      drives_[d].ns_count = 4;
      drives_[d].lba_shift = 9 + d % 4;
    }
    clear_inputs();
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  Vtb_ring_top* top() { return top_; }
  std::mt19937& rng() { return rng_; }
  Settings settings;
  RingCfg rings_[kRings];
  DriveCfg drives_[kDrives];
  bool cfg_enable = true;
  // called in every cycle before the clock edge, with the cycle's inputs applied
  std::function<void()> probe;

  bool failed() const { return !error_.empty(); }
  const std::string& error() const { return error_; }
  void fail(const std::string& message) {
    if (error_.empty()) error_ = message + " (cycle " + std::to_string(cycles_) + ")";
  }
  uint64_t cycles() const { return cycles_; }

  // descriptor of index i of ring r as the producer wrote it
  std::map<std::pair<int, uint16_t>, Desc> overrides;

  Desc generated(int r, uint16_t index) const {
    auto found = overrides.find({r, index});
    if (found != overrides.end()) return found->second;
    uint64_t h = mix((static_cast<uint64_t>(seed_) << 40) ^ (static_cast<uint64_t>(r) << 20) ^ index ^
                     (static_cast<uint64_t>(generation_[r]) << 56));
    Desc d;
    int drive = static_cast<int>(h % kDrives);
    uint32_t shift = drives_[drive].lba_shift;
    d.bytes[0] = 0x02;
    d.bytes[1] = (h >> 8) & 1;
    d.bytes[2] = static_cast<uint8_t>(drive);
    d.set(4, 4, 1 + ((h >> 9) % 4));
    d.set(8, 8, (h >> 12) & 0xffffffffffull);
    d.set(16, 2, (h >> 20) & 0xff);
    d.set(20, 4, rings_[r].pasid);
    d.set(24, 8, ((h >> 24) & 0xffffffull) << 16 << (shift - 9));
    d.set(32, 8, 0x7f0000000000ull + (((h >> 30) & 0xfffff) << 4));
    d.set(40, 2, index);
    uint64_t h2 = mix(h);
    if (static_cast<int>((h2 >> 40) % 100) < settings.sgl_percent) make_sgl(&d, mix(h2));
    if (static_cast<int>(h2 % 100) < settings.invalid_percent) corrupt(&d, h2 >> 8);
    if (static_cast<int>((h2 >> 20) % 1000) < settings.misaligned_permille) {
      d.set(32, 8, d.cpl_va() | (1 + ((h2 >> 32) % 15)));
    }
    return d;
  }

  // a first segment anywhere in its page, one in eight of them past the page end, and a few oversized counts
  static void make_sgl(Desc* d, uint64_t h) {
    uint32_t offset = static_cast<uint32_t>(h % 256) * 16;
    uint32_t room = (4096 - offset) / 16;
    uint32_t count = 1 + static_cast<uint32_t>((h >> 8) % room);
    if ((h >> 24) % 8 == 0) count = room + 1 + static_cast<uint32_t>((h >> 28) % 4);
    if ((h >> 32) % 64 == 0) count = 0x10000 - static_cast<uint32_t>((h >> 40) % 300);
    d->bytes[1] |= kFlagSgl;
    d->set(18, 2, count - 1);
    d->set(24, 8, (d->dst_va() & ~0xfffull) | offset | ((h >> 48) % 32 == 0 ? 8 : 0));
  }

  static void corrupt(Desc* d, uint64_t h) {
    switch (h % 9) {
      case 0: d->bytes[42 + (h >> 4) % 22] = 1; break;
      case 1: d->bytes[1] |= static_cast<uint8_t>(4 << ((h >> 8) % 6)); break;
      case 2: d->bytes[0] = (h >> 8) & 1 ? 0x01 : 0x7f; break;
      case 3: d->bytes[2] = 8 + ((h >> 8) % 3); break;
      case 4: d->set(4, 4, (h >> 8) & 1 ? 0 : 5); break;
      case 5: d->set(20, 4, d->pasid() ^ 1); break;
      case 6: d->set(24, 8, d->dst_va() | 0x100); break;
      case 7: d->set(8, 8, 0xffffffffffffff00ull); d->set(16, 2, 0x100); break;
      default: d->bytes[19] = 1; d->bytes[0] = 0x09; break;
    }
  }

  void clear_inputs() {
    top_->rst_n = 0;
    top_->doorbell_valid = 0;
    top_->head_write_valid = 0;
    top_->halt_clear_valid = 0;
    top_->ar_ready = 0;
    top_->r_valid = 0;
    top_->open_ready = 0;
    top_->request_ready = 0;
    top_->release_valid = 0;
    top_->halt_valid = 0;
  }

  void apply_cfg() {
    top_->cfg_enable = cfg_enable;
    for (int r = 0; r < kRings; r++) {
      top_->ring_base[r] = rings_[r].base >> 12;
      top_->ring_size[r] = rings_[r].size;
      top_->ring_pasid[r] = rings_[r].pasid;
      top_->ring_weight[r] = rings_[r].weight;
      top_->ring_credit[r] = rings_[r].credit;
      top_->ring_enable[r] = rings_[r].enable;
      top_->ring_irq_enable[r] = rings_[r].irq_enable;
    }
    for (int d = 0; d < kDrives; d++) {
      top_->drive_enable[d] = drives_[d].enable;
      top_->drive_contained[d] = drives_[d].contained;
      top_->drive_phase[d] = drives_[d].phase;
      top_->drive_ns_count[d] = drives_[d].ns_count;
      top_->drive_lba_shift[d] = drives_[d].lba_shift;
    }
    record_drives();
  }

  void record_drives() {
    uint16_t bits = 0;
    for (int d = 0; d < kDrives; d++) bits |= (drives_[d].contained << d) | (drives_[d].phase << (8 + d));
    if (history_.size() <= cycles_) history_.resize(cycles_ + 1, bits);
    history_[cycles_] = bits;
  }

  bool contained_at(int d, uint64_t cycle) const { return (history_[cycle] >> d) & 1; }
  bool phase_at(int d, uint64_t cycle) const { return (history_[cycle] >> (8 + d)) & 1; }

  // the unit registers rst_n, so its reset ends two edges after rst_n rises and the outputs are
  // checked after every edge but the first and the last
  void reset(int cycles = 5) {
    clear_inputs();
    for (int i = 0; i < cycles + 2; i++) {
      top_->rst_n = i >= cycles;
      apply_cfg();
      top_->clk = 0;
      top_->eval();
      top_->clk = 1;
      top_->eval();
      cycles_++;
      if (i > 0 && i <= cycles && (top_->ar_valid || top_->open_valid || top_->request_valid || top_->release_ready ||
                    top_->halt_ready || top_->halt_event_valid)) {
        fail("output active in reset");
      }
    }
    phase_totals_ += check_phases();
    records_.clear();
    arrivals_.clear();
    reads_.clear();
    opens_.clear();
    pending_requests_.clear();
    releases_.clear();
    rids_.clear();
    for (int r = 0; r < kRings; r++) {
      model_head_[r] = 0;
      tail_[r] = 0;
      open_count_[r] = 0;
      outstanding_[r] = 0;
      halted_seen_[r] = false;
      clear_at_[r] = 0;
      injected_cause_[r] = 0;
      generation_[r]++;
    }
    overrides.clear();
    reset_cycle_ = cycles_;
    first_ar_cycle_ = 0;
    top_->rst_n = 1;
  }

  // registers side
  void doorbell(int r, uint16_t tail) { doorbell_queue_.push_back({r, tail}); }
  void head_write(int r, uint16_t value) { head_queue_.push_back({r, value}); }
  void halt_clear(int r) { clear_queue_.push_back(r); }
  void cpl_halt(int r, uint8_t cause) { halt_queue_.push_back({r, cause}); }

  uint16_t tail(int r) const { return tail_[r]; }
  uint16_t model_head(int r) const { return model_head_[r]; }
  uint64_t open_count(int r) const { return open_count_[r]; }
  int max_reads_outstanding() const { return max_reads_; }
  uint64_t first_ar_cycle() const { return first_ar_cycle_; }
  uint64_t reset_cycle() const { return reset_cycle_; }
  int halts_seen(uint8_t cause) const {
    auto found = halt_counts_.find(cause);
    return found == halt_counts_.end() ? 0 : found->second;
  }
  uint64_t invalid_seen() const { return invalid_count_; }
  uint64_t contained_seen() const { return contained_count_; }
  uint64_t reads_seen() const { return read_count_; }

  // as the recovery unit does it, the phase toggles in the cycle the contained bit rises
  void contain(int d) {
    drives_[d].contained = true;
    drives_[d].phase = !drives_[d].phase;
  }
  void release(int d) { drives_[d].contained = false; }

  PhaseStats phase_stats() {
    PhaseStats stats = phase_totals_;
    stats += check_phases();
    return stats;
  }

  // producer: keep at most 2^size entries between the consumed head and the tail
  uint16_t room(int r) const {
    uint32_t capacity = 1u << rings_[r].size;
    uint16_t used = static_cast<uint16_t>(tail_[r] - model_head_[r]);
    return static_cast<uint16_t>(capacity - used);
  }

  void step() {
    apply_cfg();
    drive_inputs();
    top_->clk = 0;
    top_->eval();
    sample();
    if (probe) probe();
    top_->clk = 1;
    top_->eval();
    cycles_++;
    if (halt_taken_) top_->halt_valid = 0;
    halt_taken_ = false;
    check_state();
  }

  void run(int cycles) {
    for (int i = 0; i < cycles && !failed(); i++) step();
  }

  // all rings quiet: every written descriptor consumed and every rid back
  bool drained() const {
    for (int r = 0; r < kRings; r++) {
      if (rings_[r].enable && model_head_[r] != tail_[r]) return false;
      if (outstanding_[r] != 0) return false;
    }
    return reads_.empty() && opens_.empty() && releases_.empty();
  }

  bool run_until_drained(int limit) {
    for (int i = 0; i < limit && !failed(); i++) {
      step();
      if (drained() && doorbell_queue_.empty()) {
        run(5);
        for (int r = 0; r < kRings; r++) {
          if (top_->state_outstanding[r] != 0) fail("outstanding not zero when drained");
          if (top_->state_head[r] != model_head_[r] && rings_[r].enable) fail("head differs when drained");
        }
        return true;
      }
    }
    if (!failed()) fail("did not drain");
    return false;
  }

 private:
  struct Request {
    int ring;
    uint8_t cause;
  };

  void drive_inputs() {
    top_->doorbell_valid = 0;
    top_->head_write_valid = 0;
    top_->halt_clear_valid = 0;
    if (!head_queue_.empty()) {
      auto [r, value] = head_queue_.front();
      head_queue_.pop_front();
      top_->head_write_valid = 1;
      top_->head_write_ring = r;
      top_->head_write_value = value;
      tail_[r] = value;
      model_head_[r] = value;
    } else if (!doorbell_queue_.empty()) {
      auto [r, value] = doorbell_queue_.front();
      doorbell_queue_.pop_front();
      top_->doorbell_valid = 1;
      top_->doorbell_ring = r;
      top_->doorbell_tail = value;
      tail_[r] = value;
    }
    if (!clear_queue_.empty()) {
      int r = clear_queue_.front();
      clear_queue_.pop_front();
      top_->halt_clear_valid = 1;
      top_->halt_clear_ring = r;
      halted_seen_[r] = false;
      injected_cause_[r] = 0;
    }

    // completion engine: random halts
    if (!top_->halt_valid) {
      if (!halt_queue_.empty()) {
        top_->halt_valid = 1;
        top_->halt_ring = halt_queue_.front().first;
        top_->halt_cause = halt_queue_.front().second;
        halt_queue_.pop_front();
      } else if (settings.cpl_halt_permille && static_cast<int>(rng_() % 1000) < settings.cpl_halt_permille) {
        int r = static_cast<int>(rng_() % kRings);
        if (rings_[r].enable) {
          top_->halt_valid = 1;
          top_->halt_ring = r;
          top_->halt_cause = 3 + rng_() % 3;
        }
      }
    }

    // memory
    top_->ar_ready = static_cast<int>(rng_() % 100) < settings.ar_ready_percent;
    top_->r_valid = 0;
    std::vector<size_t> ready;
    for (size_t i = 0; i < reads_.size(); i++) {
      if (reads_[i].ready_cycle <= cycles_) ready.push_back(i);
    }
    if (!ready.empty() && static_cast<int>(rng_() % 100) < settings.r_percent) {
      Read& read = reads_[ready[rng_() % ready.size()]];
      top_->r_valid = 1;
      top_->r_id = read.id;
      top_->r_resp = read.sent == read.error_beat ? 2 : 0;
      top_->r_last = read.sent == read.beats - 1;
      for (int half = 0; half < 2; half++) {
        const Desc& d = read.data[2 * read.sent + half];
        for (int w = 0; w < 16; w++) top_->r_data[16 * half + w] = static_cast<uint32_t>(d.get(4 * w, 4));
      }
    }

    // completion engine and splitter
    top_->open_ready = static_cast<int>(rng_() % 100) < settings.open_ready_percent;
    top_->request_ready = static_cast<int>(rng_() % 100) < settings.request_ready_percent;
    top_->release_valid = 0;
    for (size_t i = 0; i < releases_.size(); i++) {
      if (releases_[i].first <= cycles_) {
        top_->release_valid = 1;
        top_->release_rid_value = releases_[i].second.first;
        top_->release_ring = releases_[i].second.second;
        release_slot_ = i;
        break;
      }
    }
  }

  void sample() {
    if (!top_->rst_n) return;
    if (!top_->halt_ready) fail("halt not ready out of reset");

    if (top_->halt_valid && top_->halt_ready) {
      int r = top_->halt_ring;
      if (!top_->state_halted[r] && injected_cause_[r] == 0) injected_cause_[r] = top_->halt_cause;
      halt_taken_ = true;
    }

    if (top_->ar_valid && !ar_valid_before_) {
      uint64_t addr = top_->ar_addr;
      int r = static_cast<int>((addr - kRegionBase) / kRegionStride);
      if (r >= 0 && r < kRings && halted_before_[r]) fail("read raised for a halted ring");
    }
    ar_valid_before_ = top_->ar_valid;
    for (int r = 0; r < kRings; r++) halted_before_[r] = top_->state_halted[r];
    if (top_->ar_valid && top_->ar_ready) accept_read();
    if (top_->r_valid) {
      for (size_t i = 0; i < reads_.size(); i++) {
        if (reads_[i].id == top_->r_id && reads_[i].ready_cycle <= cycles_) {
          // the first arrival bounds the validation, whatever rewinds follow
          for (int half = 0; half < 2; half++) {
            arrivals_.emplace(std::make_pair(reads_[i].ring, reads_[i].indices[2 * reads_[i].sent + half]), cycles_);
          }
          reads_[i].sent++;
          if (reads_[i].sent == reads_[i].beats) reads_.erase(reads_.begin() + static_cast<long>(i));
          break;
        }
      }
    }

    if (top_->open_valid && top_->open_ready) accept_open();
    if (top_->request_valid && top_->request_ready) accept_request();
    if (top_->release_valid && top_->release_ready) {
      auto [rid, ring] = releases_[release_slot_].second;
      releases_.erase(releases_.begin() + static_cast<long>(release_slot_));
      rids_.erase(rid);
      outstanding_[ring]--;
    }

    if (top_->halt_event_valid) {
      int r = top_->halt_event_ring;
      if (!top_->state_halted[r] && clear_at_[r] == 0) {
        fail("halt event for ring " + std::to_string(r) + " that is not halted, last halt at " +
             std::to_string(halt_cycle_[r]));
      }
    }
  }

  void accept_read() {
    uint64_t addr = top_->ar_addr;
    uint32_t len = top_->ar_len;
    if (first_ar_cycle_ == 0) first_ar_cycle_ = cycles_;
    if (cycles_ - reset_cycle_ < 1024) fail("descriptor read before the rid list was ready");
    if (top_->ar_size != 7) fail("ar_size not 7");
    if (addr % 128) fail("read not beat aligned");
    if (len > 3) fail("read longer than four beats");
    if ((addr % 512) + 128 * (len + 1) > 512) fail("read crosses 512 bytes");
    for (const Read& other : reads_) {
      if (other.id == top_->ar_id) fail("read id reused while outstanding");
    }
    int r = static_cast<int>((addr - kRegionBase) / kRegionStride);
    if (addr < kRegionBase || r >= kRings) {
      fail("read outside every ring");
      return;
    }
    uint64_t offset = addr - rings_[r].base;
    uint32_t entries = 1u << rings_[r].size;
    if (offset + 128 * (len + 1) > 64ull * entries) fail("read past the ring end");
    Read read;
    read.id = top_->ar_id;
    read.ring = r;
    read.addr = addr;
    read.beats = static_cast<int>(len) + 1;
    read.ready_cycle = cycles_ + settings.latency_min +
                       rng_() % static_cast<uint32_t>(settings.latency_max - settings.latency_min + 1);
    if (settings.fetch_error_permille && static_cast<int>(rng_() % 1000) < settings.fetch_error_permille) {
      read.error_beat = static_cast<int>(rng_() % read.beats);
    }
    for (int k = 0; k < 2 * read.beats; k++) {
      uint16_t slot = static_cast<uint16_t>(offset / 64 + k);
      uint16_t index = static_cast<uint16_t>(tail_[r] - 1 - ((tail_[r] - 1 - slot) & (entries - 1)));
      read.indices.push_back(index);
      read.data.push_back(generated(r, index));
    }
    if (read.error_beat >= 0) errored_reads_[r].push_back(read.indices);
    reads_.push_back(read);
    read_count_++;
    if (static_cast<int>(reads_.size()) > max_reads_) max_reads_ = static_cast<int>(reads_.size());
  }

  void accept_open() {
    uint32_t r = top_->open_ring;
    uint32_t rid = top_->open_rid;
    if (rids_.count(rid)) fail("rid given twice");
    rids_.insert(rid);
    uint16_t index = model_head_[r];
    if (static_cast<uint16_t>(top_->state_head[r] - index) == 0 ||
        static_cast<uint16_t>(top_->state_head[r] - index) > 0x8000) {
      fail("open for a descriptor the ring has not consumed");
    }
    Desc d = generated(static_cast<int>(r), index);
    PhaseRecord record;
    record.ring = static_cast<int>(r);
    record.index = index;
    record.drive = d.drive();
    record.opened = cycles_;
    auto arrived = arrivals_.find({static_cast<int>(r), index});
    record.arrival = arrived == arrivals_.end() ? reset_cycle_ : arrived->second;
    if (arrived != arrivals_.end()) arrivals_.erase(arrived);

    // the contained bit may change between the descriptor's arrival and its open, so either value
    // seen in that window is allowed, and the outcome then tells which one was sampled
    bool seen[2] = {false, false};
    if (record.drive < kDrives) {
      for (uint64_t t = record.arrival + 1; t < cycles_; t++) seen[contained_at(record.drive, t)] = true;
    }
    if (!seen[0] && !seen[1]) seen[record.drive < kDrives && drives_[record.drive].contained] = true;
    DriveCfg variant[kDrives];
    std::copy(drives_, drives_ + kDrives, variant);
    uint8_t details[2] = {0, 0};
    Outcome outcomes[2];
    for (int v = 0; v < 2; v++) {
      if (record.drive < kDrives) variant[record.drive].contained = v;
      outcomes[v] = classify(d, rings_[r], variant, &details[v]);
    }
    bool irq = (d.flags() & 1) && rings_[r].irq_enable;
    auto fits = [&](Outcome outcome, uint8_t detail) {
      bool immediate = outcome == Outcome::kInvalid || outcome == Outcome::kContained;
      uint8_t status = outcome == Outcome::kContained ? kStatusDriveContained : kStatusInvalid;
      return top_->open_immediate == immediate && top_->open_detail == detail &&
             (!immediate || top_->open_status == status) && top_->open_cpl_tag == d.cpl_tag() &&
             top_->open_cpl_va == d.cpl_va() && top_->open_pasid == rings_[r].pasid && top_->open_irq == irq;
    };
    int chosen = seen[0] ? 0 : 1;
    if (seen[0] && seen[1] && !fits(outcomes[0], details[0]) && fits(outcomes[1], details[1])) chosen = 1;
    Outcome outcome = outcomes[chosen];
    uint8_t detail = details[chosen];
    if (outcomes[0] != outcomes[1] || details[0] != details[1]) record.contained = chosen;
    char text[200];
    if (outcome == Outcome::kHaltAlign) {
      std::snprintf(text, sizeof text, "ring %u index %u has a misaligned cpl_va but was opened", r, index);
      fail(text);
    }
    bool immediate = outcome == Outcome::kInvalid || outcome == Outcome::kContained;
    if (!fits(outcome, detail)) {
      std::snprintf(text, sizeof text,
                    "open ring %u index %u: immediate %u detail %u tag %x irq %u, expected %u %u %x %u", r, index,
                    top_->open_immediate, top_->open_detail, top_->open_cpl_tag, top_->open_irq, immediate, detail,
                    d.cpl_tag(), irq);
      fail(text);
    }
    model_head_[r]++;
    open_count_[r]++;
    outstanding_[r]++;
    if (outstanding_[r] > rings_[r].credit) fail("more requests in flight than the ring's credit");
    if (outcome == Outcome::kContained) contained_count_++;
    if (immediate) {
      invalid_count_++;
      schedule_release(rid, r);
    } else {
      pending_requests_.push_back({rid, r, false, index, d, records_.size()});
    }
    opens_.insert(rid);
    if (immediate) opens_.erase(rid);
    records_.push_back(record);
  }

  void accept_request() {
    if (pending_requests_.empty()) {
      fail("request without an open");
      return;
    }
    Open expected = pending_requests_.front();
    pending_requests_.pop_front();
    const Desc& d = expected.desc;
    if (top_->request_rid != expected.rid || top_->request_ring != expected.ring ||
        top_->request_opcode != d.opcode() || top_->request_drive != d.drive() || top_->request_nsid != d.nsid() ||
        top_->request_slba != d.slba() || top_->request_nlb != d.nlb() || top_->request_dst_va != d.dst_va() ||
        top_->request_pasid != d.pasid() || top_->request_cpl_va != d.cpl_va()) {
      fail("request fields differ from the descriptor");
    }
    if (top_->request_sgl != d.sgl() || top_->request_sgl_bytes != (d.sgl() ? d.sgl_bytes() : 0u)) {
      fail("request sgl " + std::to_string(top_->request_sgl) + " bytes " + std::to_string(top_->request_sgl_bytes) +
           ", expected " + std::to_string(d.sgl()) + " " + std::to_string(d.sgl() ? d.sgl_bytes() : 0u));
    }
    PhaseRecord& record = records_[expected.record];
    record.request = true;
    record.phase = top_->request_contain_phase;
    record.requested = cycles_;
    if (d.opcode() == 0x01) write_requests++;
    if (d.sgl()) sgl_requests++;
    opens_.erase(expected.rid);
    schedule_release(expected.rid, expected.ring);
  }

  // Opens leave in the order the descriptors were validated, one per cycle, each after its first read
  // beat and before its open. The contained bit that an outcome shows narrows the cycle further. A
  // request must carry its drive's phase of every cycle that remains. Where the phase differs
  // between those cycles the request is counted as ambiguous and not checked.
  PhaseStats check_phases() {
    PhaseStats stats;
    const size_t n = records_.size();
    if (n == 0) return stats;
    std::vector<uint64_t> lo(n), hi(n);
    for (size_t k = 0; k < n; k++) {
      lo[k] = records_[k].arrival + 1;
      hi[k] = records_[k].opened - 1;
    }
    for (bool changed = true; changed;) {
      changed = false;
      for (size_t k = 1; k < n; k++) {
        if (lo[k] < lo[k - 1] + 1) {
          lo[k] = lo[k - 1] + 1;
          changed = true;
        }
      }
      for (size_t k = n - 1; k-- > 0;) {
        if (hi[k] > hi[k + 1] - 1) {
          hi[k] = hi[k + 1] - 1;
          changed = true;
        }
      }
      for (size_t k = 0; k < n; k++) {
        const PhaseRecord& record = records_[k];
        if (lo[k] > hi[k]) {
          fail("no validation cycle fits the open of ring " + std::to_string(record.ring) + " index " +
               std::to_string(record.index));
          return stats;
        }
        if (record.contained < 0) continue;
        const bool bit = record.contained;
        while (lo[k] <= hi[k] && contained_at(record.drive, lo[k]) != bit) {
          lo[k]++;
          changed = true;
        }
        while (hi[k] > lo[k] && contained_at(record.drive, hi[k]) != bit) {
          hi[k]--;
          changed = true;
        }
      }
    }
    for (size_t k = 0; k < n; k++) {
      const PhaseRecord& record = records_[k];
      if (!record.request) continue;
      bool seen[2] = {false, false};
      for (uint64_t t = lo[k]; t <= hi[k]; t++) {
        if (!contained_at(record.drive, t)) seen[phase_at(record.drive, t)] = true;
      }
      if (seen[0] && seen[1]) {
        stats.ambiguous++;
        continue;
      }
      const bool expected = seen[1];
      if (record.phase != expected) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "ring %d index %u drive %d: contain_phase %d, expected %d (validated in cycles %llu to %llu)",
                      record.ring, record.index, record.drive, record.phase, expected,
                      static_cast<unsigned long long>(lo[k]), static_cast<unsigned long long>(hi[k]));
        fail(text);
      }
      stats.exact++;
      if (expected) stats.ones++;
      for (uint64_t t = record.opened + 1; t <= record.requested; t++) {
        if (phase_at(record.drive, t) != expected) {
          stats.held++;
          break;
        }
      }
    }
    return stats;
  }

  void schedule_release(uint32_t rid, uint32_t ring) {
    uint64_t when = cycles_ + 1 + rng_() % static_cast<uint32_t>(settings.release_delay_max + 1);
    releases_.push_back({when, {rid, ring}});
  }

  void check_state() {
    if (!top_->rst_n) return;
    for (int r = 0; r < kRings; r++) {
      if (top_->state_outstanding[r] > rings_[r].credit && rings_[r].credit != 0) {
        // credit may be lowered by a test while requests are in flight; only a rise past it is wrong
        if (top_->state_outstanding[r] > last_outstanding_[r]) fail("outstanding rose past the credit");
      }
      last_outstanding_[r] = top_->state_outstanding[r];
      bool halted = top_->state_halted[r];
      if (halted && !halted_seen_[r]) {
        halted_seen_[r] = true;
        halt_counts_[top_->state_halt_cause[r]]++;
        halt_cycle_[r] = cycles_;
        halt_head_[r] = top_->state_head[r];
        event_due_[r] = cycles_ + 70;
        if (injected_cause_[r] && top_->state_halt_cause[r] != injected_cause_[r]) {
          fail("ring " + std::to_string(r) + " halt cause " + std::to_string(top_->state_halt_cause[r]) +
               " differs from the completion engine's " + std::to_string(injected_cause_[r]));
        }
      }
      if (halted && top_->state_head[r] != halt_head_[r]) fail("head moved while halted");
      // a clear queued behind another ring's clear leaves the ring halted for a cycle more
      const bool clear_queued = std::find(clear_queue_.begin(), clear_queue_.end(), r) != clear_queue_.end();
      if (halted && settings.auto_clear && clear_at_[r] == 0 && !clear_queued && model_head_[r] == top_->state_head[r] &&
          cycles_ > halt_cycle_[r] + static_cast<uint64_t>(settings.clear_delay)) {
        verify_halt(r);
        clear_at_[r] = cycles_ + 1;
      }
      if (clear_at_[r] && cycles_ >= clear_at_[r]) {
        clear_at_[r] = 0;
        halt_clear(r);
      }
    }
    if (top_->halt_event_valid) event_due_[top_->halt_event_ring] = 0;
    for (int r = 0; r < kRings; r++) {
      if (event_due_[r] && cycles_ > event_due_[r]) fail("halt without a halt event");
    }
  }

  // a halt the ring raised itself must match the descriptor at the head
  void verify_halt(int r) {
    uint8_t cause = top_->state_halt_cause[r];
    uint16_t head = top_->state_head[r];
    if (injected_cause_[r]) return;
    if (cause == kHaltCplAlign) {
      Desc d = generated(r, head);
      uint8_t detail = 0;
      if (classify(d, rings_[r], drives_, &detail) != Outcome::kHaltAlign) fail("CPL_ALIGN halt on a good cpl_va");
      if (settings.auto_fix) {
        d.set(32, 8, d.cpl_va() & ~0xfull);
        overrides[{r, head}] = d;
      }
    } else if (cause == kHaltFetchError) {
      bool covered = false;
      for (const auto& indices : errored_reads_[r]) {
        for (uint16_t index : indices) covered = covered || index == head;
      }
      if (!covered) fail("FETCH_ERROR halt with no failed read at the head");
      errored_reads_[r].clear();
    } else {
      fail("unexpected halt cause " + std::to_string(cause));
    }
  }

  Vtb_ring_top* top_;
  std::mt19937 rng_;
  uint32_t seed_;
  uint64_t cycles_ = 0;
  std::string error_;
  std::deque<std::pair<int, uint16_t>> doorbell_queue_;
  std::deque<std::pair<int, uint16_t>> head_queue_;
  std::deque<int> clear_queue_;
  std::deque<std::pair<int, uint8_t>> halt_queue_;
  std::vector<Read> reads_;
  std::set<uint32_t> opens_;
  std::deque<Open> pending_requests_;
  std::vector<std::pair<uint64_t, std::pair<uint32_t, uint32_t>>> releases_;
  size_t release_slot_ = 0;
  bool ar_valid_before_ = false;
  bool halted_before_[kRings] = {};
  bool halt_taken_ = false;
  std::set<uint32_t> rids_;
  uint16_t model_head_[kRings] = {};
  uint16_t tail_[kRings] = {};
  uint64_t open_count_[kRings] = {};
  uint32_t outstanding_[kRings] = {};
  uint32_t last_outstanding_[kRings] = {};
  bool halted_seen_[kRings] = {};
  uint64_t halt_cycle_[kRings] = {};
  uint16_t halt_head_[kRings] = {};
  uint64_t clear_at_[kRings] = {};
  uint64_t event_due_[kRings] = {};
  uint8_t injected_cause_[kRings] = {};
  uint32_t generation_[kRings] = {};
  std::vector<std::vector<uint16_t>> errored_reads_[kRings];
  std::map<uint8_t, int> halt_counts_;
  int max_reads_ = 0;
  uint64_t first_ar_cycle_ = 0;
  uint64_t reset_cycle_ = 0;
  uint64_t invalid_count_ = 0;
  uint64_t contained_count_ = 0;
  uint64_t read_count_ = 0;
  std::vector<uint16_t> history_;
  std::map<std::pair<int, uint16_t>, uint64_t> arrivals_;
  std::vector<PhaseRecord> records_;
  PhaseStats phase_totals_;
};

void enable_rings(Bench& b, int count, uint32_t size, uint32_t credit) {
  for (int r = 0; r < count; r++) {
    b.rings_[r].size = size;
    b.rings_[r].credit = credit;
    b.rings_[r].enable = true;
    b.rings_[r].irq_enable = r % 2 == 0;
  }
}

// post up to n new descriptors on ring r
void post(Bench& b, int r, int n) {
  uint16_t room = b.room(r);
  int count = n < room ? n : room;
  if (count > 0) b.doorbell(r, static_cast<uint16_t>(b.tail(r) + count));
}

void feed(Bench& b, int rings, int cycles, int max_batch) {
  for (int i = 0; i < cycles && !b.failed(); i++) {
    if (b.rng()() % 4 == 0) post(b, static_cast<int>(b.rng()() % rings), 1 + static_cast<int>(b.rng()() % max_batch));
    b.step();
  }
}

// tests

void test_basic_flow(Bench& b) {
  b.reset();
  enable_rings(b, 4, 5, 64);
  b.run(1100);
  post(b, 0, 1);
  post(b, 1, 8);
  post(b, 2, 13);
  post(b, 3, 32);
  b.run_until_drained(20000);
  if (b.open_count(3) != 32 || b.open_count(0) != 1) b.fail("descriptor count");
}

void test_init_window(Bench& b) {
  b.reset();
  enable_rings(b, 1, 4, 16);
  post(b, 0, 4);
  b.run(1500);
  if (b.first_ar_cycle() == 0) b.fail("no fetch after the rid list was ready");
  else if (b.first_ar_cycle() - b.reset_cycle() < 1024) b.fail("fetch during rid initialization");
  b.run_until_drained(5000);
}

void test_validation(Bench& b) {
  b.reset();
  enable_rings(b, 1, 6, 64);
  b.drives_[5].enable = false;
  b.drives_[2].lba_shift = 12;
  b.drives_[2].ns_count = 7;
  b.rings_[0].irq_enable = true;
  std::vector<std::function<void(Desc*)>> cases = {
      [](Desc*) {},
      [](Desc* d) { d->bytes[1] = 0x02; },
      [](Desc* d) { d->bytes[1] = 0x81; },
      [](Desc* d) { d->bytes[3] = 1; },
      [](Desc* d) { d->bytes[18] = 1; },
      [](Desc* d) { d->bytes[23] = 0x10; },
      [](Desc* d) { d->bytes[42] = 1; },
      [](Desc* d) { d->bytes[63] = 0x80; },
      [](Desc* d) { d->bytes[0] = 0x01; },
      [](Desc* d) { d->bytes[0] = 0x00; },
      [](Desc* d) { d->bytes[0] = 0x01; d->bytes[2] = 9; },
      [](Desc* d) { d->bytes[2] = 8; },
      [](Desc* d) { d->bytes[2] = 0xff; d->set(4, 4, 0); },
      [](Desc* d) { d->bytes[2] = 5; },
      [](Desc* d) { d->set(4, 4, 0); },
      [](Desc* d) { d->set(4, 4, 7); },
      [](Desc* d) { d->set(4, 4, 8); },
      [](Desc* d) { d->set(4, 4, 0xffffffff); },
      [](Desc* d) { d->set(20, 4, 0x101); d->set(4, 4, 0); },
      [](Desc* d) { d->set(20, 4, 0x101); },
      [](Desc* d) { d->set(24, 8, 0x7f2000000200ull); },
      [](Desc* d) { d->set(24, 8, 0x7f2000000800ull); d->set(20, 4, 0); },
      [](Desc* d) { d->set(8, 8, 0xffffffffffffff00ull); d->set(16, 2, 0xff); },
      [](Desc* d) { d->set(8, 8, 0xffffffffffffff00ull); d->set(16, 2, 0x100); },
      [](Desc* d) { d->set(8, 8, 0xffffffffffffffffull); d->set(16, 2, 0); },
      [](Desc* d) { d->set(24, 8, 0xffffffffffff0000ull); d->set(16, 2, 0x0f); },
      [](Desc* d) { d->set(24, 8, 0xffffffffffff0000ull); d->set(16, 2, 0x10); },
      [](Desc* d) { d->set(24, 8, 0xfffffffffffff000ull); d->set(16, 2, 0xffff); },
      [](Desc* d) { d->set(24, 8, 0x7f2000000001ull); d->set(8, 8, 0xffffffffffffffffull); d->set(16, 2, 1); },
      [](Desc* d) { d->bytes[1] = 1; },
      [](Desc* d) { d->bytes[1] = 0; d->set(40, 2, 0xbeef); },
      // scatter-gather lists: the first segment replaces DST_ALIGN, and LENGTH leaves dst_va out
      [](Desc* d) { d->bytes[1] = 0x03; d->set(18, 2, 0xff); },
      [](Desc* d) { d->bytes[1] = 0x02; d->set(24, 8, 0x7f2000000ff0ull); },
      [](Desc* d) { d->bytes[1] = 0x02; d->set(24, 8, 0x7f2000000010ull); d->set(18, 2, 0xfe); },
      [](Desc* d) { d->bytes[1] = 0x02; d->set(24, 8, 0x7f2000000010ull); d->set(18, 2, 0xff); },
      [](Desc* d) { d->bytes[1] = 0x02; d->set(24, 8, 0x7f2000000ff0ull); d->set(18, 2, 1); },
      [](Desc* d) { d->bytes[1] = 0x02; d->set(24, 8, 0x7f2000000008ull); },
      [](Desc* d) { d->bytes[1] = 0x02; d->set(18, 2, 0x100); },
      [](Desc* d) { d->bytes[1] = 0x02; d->set(18, 2, 0xffff); },
      [](Desc* d) { d->bytes[1] = 0x02; d->set(24, 8, 0x7f2000000ff0ull); d->set(18, 2, 0xffff); },
      [](Desc* d) { d->bytes[1] = 0x06; },
      [](Desc* d) { d->bytes[1] = 0x02; d->bytes[3] = 1; d->set(18, 2, 0xffff); },
      [](Desc* d) { d->bytes[1] = 0x02; d->set(4, 4, 0); d->set(24, 8, 0x7f2000000008ull); },
      [](Desc* d) { d->bytes[1] = 0x02; d->set(20, 4, 0x101); d->set(18, 2, 0xffff); },
      [](Desc* d) { d->bytes[1] = 0x02; d->set(24, 8, 0xfffffffffffff000ull); d->set(16, 2, 0xffff); },
      [](Desc* d) { d->bytes[1] = 0x02; d->set(8, 8, 0xffffffffffffff00ull); d->set(16, 2, 0x100); },
      [](Desc* d) { d->bytes[1] = 0x02; d->set(8, 8, 0xffffffffffffff00ull); d->set(16, 2, 0x100); d->set(18, 2, 0x100); },
      [](Desc* d) { d->bytes[1] = 0x02; d->bytes[0] = 0x01; d->set(18, 2, 7); },
      [](Desc* d) { d->bytes[1] = 0x02; d->bytes[2] = 5; d->set(18, 2, 0xffff); },
  };
  uint16_t index = 0;
  for (const auto& edit : cases) {
    Desc d;
    d.bytes[0] = 0x02;
    d.bytes[1] = 1;
    d.bytes[2] = 2;
    d.set(4, 4, 3);
    d.set(8, 8, 0x40000);
    d.set(16, 2, 255);
    d.set(20, 4, b.rings_[0].pasid);
    d.set(24, 8, 0x7f2000000000ull);
    d.set(32, 8, 0x7f2000fff000ull);
    d.set(40, 2, index);
    edit(&d);
    b.overrides[{0, index}] = d;
    index++;
  }
  uint64_t expected_invalid = 0;
  uint64_t expected_sgl = 0;
  std::set<uint8_t> details;
  for (const auto& entry : b.overrides) {
    uint8_t detail = 0;
    Outcome outcome = classify(entry.second, b.rings_[0], b.drives_, &detail);
    if (outcome == Outcome::kInvalid) expected_invalid++;
    if (outcome == Outcome::kValid && entry.second.sgl()) expected_sgl++;
    details.insert(detail);
  }
  if (details.size() != 9) b.fail("validation cases do not reach every detail code");
  write_requests = 0;
  sgl_requests = 0;
  b.run(1100);
  b.doorbell(0, index);
  b.run_until_drained(20000);
  if (b.invalid_seen() != expected_invalid) {
    b.fail("invalid count " + std::to_string(b.invalid_seen()) + ", expected " + std::to_string(expected_invalid));
  }
  // the two WRITE cases on an enabled drive reach the splitter, with their opcode, in the read-write build only
  if (write_requests != (write_path ? 2u : 0u)) {
    b.fail(std::to_string(write_requests) + " WRITE requests passed to the splitter");
  }
  if (sgl_requests != expected_sgl) {
    b.fail(std::to_string(sgl_requests) + " SGL requests passed to the splitter, expected " +
           std::to_string(expected_sgl));
  }
}

// a contained drive completes its descriptors at once, after the drive check and before the others
void test_contained_drive(Bench& b) {
  b.reset();
  enable_rings(b, 1, 6, 64);
  b.drives_[2].contained = true;
  b.drives_[4].contained = true;
  b.drives_[4].enable = false;
  b.drives_[2].ns_count = 7;
  std::vector<std::function<void(Desc*)>> cases = {
      [](Desc*) {},
      [](Desc* d) { d->bytes[2] = 3; },
      [](Desc* d) { d->set(4, 4, 0); },
      [](Desc* d) { d->set(4, 4, 8); },
      [](Desc* d) { d->set(20, 4, 0x101); },
      [](Desc* d) { d->set(24, 8, 0x7f2000000001ull); },
      [](Desc* d) { d->bytes[3] = 1; },
      [](Desc* d) { d->bytes[0] = 0x01; },
      [](Desc* d) { d->bytes[2] = 4; },
      [](Desc* d) { d->bytes[2] = 10; },
      [](Desc* d) { d->bytes[1] = 0; d->set(40, 2, 0xbeef); },
  };
  uint16_t index = 0;
  for (const auto& edit : cases) {
    Desc d;
    d.bytes[0] = 0x02;
    d.bytes[1] = 1;
    d.bytes[2] = 2;
    d.set(4, 4, 3);
    d.set(8, 8, 0x40000);
    d.set(16, 2, 255);
    d.set(20, 4, b.rings_[0].pasid);
    d.set(24, 8, 0x7f2000000000ull);
    d.set(32, 8, 0x7f2000fff000ull);
    d.set(40, 2, index);
    edit(&d);
    b.overrides[{0, index}] = d;
    index++;
  }
  uint64_t expected_contained = 0;
  uint64_t expected_immediate = 0;
  for (const auto& entry : b.overrides) {
    uint8_t detail = 0;
    Outcome outcome = classify(entry.second, b.rings_[0], b.drives_, &detail);
    if (outcome == Outcome::kContained) expected_contained++;
    if (outcome == Outcome::kContained || outcome == Outcome::kInvalid) expected_immediate++;
  }
  // the WRITE case is valid in the read-write build and also ends contained there
  const uint64_t want_contained = write_path ? 7 : 6;
  if (expected_contained != want_contained) {
    b.fail("contained cases reach " + std::to_string(expected_contained) + " descriptors, not " +
           std::to_string(want_contained));
  }
  b.run(1100);
  b.doorbell(0, index);
  b.run_until_drained(20000);
  if (b.contained_seen() != expected_contained || b.invalid_seen() != expected_immediate) {
    b.fail("contained count " + std::to_string(b.contained_seen()) + ", expected " +
           std::to_string(expected_contained));
  }
}

void test_cpl_align_halt(Bench& b) {
  b.reset();
  enable_rings(b, 2, 5, 64);
  b.settings.clear_delay = 50;
  for (uint16_t k : {5, 6, 17}) {
    Desc d = b.generated(0, k);
    d.set(32, 8, d.cpl_va() | 0x8);
    b.overrides[{0, k}] = d;
  }
  b.run(1100);
  post(b, 0, 30);
  post(b, 1, 30);
  b.run_until_drained(40000);
  if (b.halts_seen(kHaltCplAlign) != 3) b.fail("expected three CPL_ALIGN halts");
  if (b.open_count(0) != 30 || b.open_count(1) != 30) b.fail("descriptor count after halts");
}

void test_fetch_error(Bench& b) {
  b.reset();
  enable_rings(b, 3, 6, 128);
  b.settings.fetch_error_permille = 150;
  b.run(1100);
  for (int round = 0; round < 6; round++) {
    for (int r = 0; r < 3; r++) post(b, r, 20);
    b.run(400);
  }
  b.settings.fetch_error_permille = 0;
  b.run_until_drained(60000);
  if (b.halts_seen(kHaltFetchError) == 0) b.fail("no fetch error halts");
}

void test_cpl_halt(Bench& b) {
  b.reset();
  enable_rings(b, 4, 6, 64);
  b.settings.release_delay_max = 200;
  b.run(1100);
  for (int r = 0; r < 4; r++) post(b, r, 60);
  b.run(150);
  b.cpl_halt(1, 0x03);
  b.cpl_halt(2, 0x04);
  b.run(5);
  b.cpl_halt(2, 0x05);
  b.cpl_halt(3, 0x05);
  b.run_until_drained(40000);
  if (b.halts_seen(0x03) != 1 || b.halts_seen(0x04) != 1 || b.halts_seen(0x05) != 1) {
    b.fail("completion halts not all seen: " + std::to_string(b.halts_seen(3)) + " " + std::to_string(b.halts_seen(4)) + " " + std::to_string(b.halts_seen(5)));
  }
}

void test_credit(Bench& b) {
  b.reset();
  enable_rings(b, 3, 7, 1);
  b.rings_[1].credit = 3;
  b.rings_[2].credit = 0;
  b.settings.release_delay_max = 300;
  b.run(1100);
  for (int r = 0; r < 3; r++) post(b, r, 40);
  b.run(8000);
  if (b.open_count(2) != 0) b.fail("ring with zero credit fetched");
  b.rings_[2].credit = 5;
  b.run_until_drained(60000);
}

void test_batching(Bench& b) {
  b.reset();
  enable_rings(b, 1, 7, 1024);
  b.settings.latency_min = 150;
  b.settings.latency_max = 250;
  b.settings.ar_ready_percent = 100;
  b.settings.release_delay_max = 5;
  b.settings.open_ready_percent = 100;
  b.settings.request_ready_percent = 100;
  b.run(1100);
  post(b, 0, 120);
  b.run_until_drained(40000);
  if (b.max_reads_outstanding() != 4) {
    b.fail(std::to_string(b.max_reads_outstanding()) + " reads outstanding with slow memory, want four");
  }
  // 120 descriptors from index 0 on 512-byte groups need exactly 15 reads
  if (b.reads_seen() != 15) b.fail("expected 15 batched reads, saw " + std::to_string(b.reads_seen()));
}

void test_wrr_shares(Bench& b) {
  b.reset();
  const uint32_t weights[8] = {1, 2, 3, 4, 8, 16, 0, 5};
  enable_rings(b, 8, 15, 512);
  uint32_t total_weight = 0;
  for (int r = 0; r < 8; r++) {
    b.rings_[r].weight = weights[r];
    total_weight += weights[r] == 0 ? 1 : weights[r];
  }
  b.settings.latency_min = 2;
  b.settings.latency_max = 6;
  b.settings.ar_ready_percent = 100;
  b.settings.r_percent = 100;
  b.settings.open_ready_percent = 100;
  b.settings.request_ready_percent = 100;
  b.settings.release_delay_max = 3;
  b.run(1100);
  for (int r = 0; r < 8; r++) b.doorbell(r, 30000);
  b.run(60000);
  uint64_t total = 0;
  for (int r = 0; r < 8; r++) total += b.open_count(r);
  if (total < 4000) b.fail("too few descriptors for a share measurement: " + std::to_string(total));
  for (int r = 0; r < 8; r++) {
    uint32_t weight = weights[r] == 0 ? 1 : weights[r];
    double expected = static_cast<double>(total) * weight / total_weight;
    double error = static_cast<double>(b.open_count(r)) - expected;
    // one batch of debt or overshoot per ring, and the other rings' share of theirs
    double tolerance = weight + 8 + static_cast<double>(weight) * (total_weight + 64) / total_weight;
    if (error > tolerance || error < -tolerance) {
      char text[200];
      std::snprintf(text, sizeof text, "ring %d took %llu of %llu, expected %.1f", r,
                    static_cast<unsigned long long>(b.open_count(r)), static_cast<unsigned long long>(total),
                    expected);
      b.fail(text);
    }
  }
}

void test_disable_and_head_write(Bench& b) {
  b.reset();
  enable_rings(b, 2, 5, 32);
  b.rings_[1].enable = false;
  b.run(1100);
  // a doorbell to a disabled ring is kept until it is enabled
  b.doorbell(1, 10);
  post(b, 0, 30);
  b.run(2000);
  if (b.open_count(1) != 0) b.fail("disabled ring fetched");
  b.rings_[1].enable = true;
  b.run_until_drained(20000);
  if (b.open_count(1) != 10) b.fail("recorded doorbell lost");
  // disable in mid-traffic, then move the head while disabled
  b.settings.open_ready_percent = 30;
  post(b, 0, 32);
  b.run(300);
  b.rings_[0].enable = false;
  b.run(3000);
  uint16_t stopped = b.top()->state_head[0];
  b.run(500);
  if (b.top()->state_head[0] != stopped) b.fail("disabled ring kept consuming");
  if (b.model_head(0) != stopped) b.fail("opens differ from head after disable");
  b.head_write(0, 0x7ff0);
  b.run(5);
  if (b.top()->state_head[0] != 0x7ff0 || b.top()->state_tail[0] != 0x7ff0) b.fail("head write");
  b.rings_[0].enable = true;
  b.settings.open_ready_percent = 80;
  b.run(5);
  post(b, 0, 32);
  b.run_until_drained(20000);
  if (b.model_head(0) != static_cast<uint16_t>(0x7ff0 + 32)) b.fail("ring did not restart at the written head");
}

void test_global_enable(Bench& b) {
  b.reset();
  enable_rings(b, 2, 4, 16);
  b.cfg_enable = false;
  b.run(1100);
  post(b, 0, 10);
  post(b, 1, 10);
  b.run(1000);
  if (b.reads_seen() != 0) b.fail("fetch while the block is disabled");
  b.cfg_enable = true;
  b.run_until_drained(20000);
}

void test_random_traffic(Bench& b) {
  b.reset();
  sgl_requests = 0;
  for (int r = 0; r < kRings; r++) {
    b.rings_[r].size = 3 + b.rng()() % 5;
    b.rings_[r].credit = 1 + b.rng()() % 40;
    b.rings_[r].weight = b.rng()() % 6;
    b.rings_[r].enable = b.rng()() % 8 != 0;
    b.rings_[r].irq_enable = b.rng()() % 2;
  }
  b.drives_[b.rng()() % kDrives].enable = false;
  b.settings.invalid_percent = 15;
  b.settings.sgl_percent = 20;
  b.settings.misaligned_permille = 8;
  b.settings.fetch_error_permille = 15;
  b.settings.cpl_halt_permille = 2;
  b.settings.latency_max = 60;
  b.settings.ar_ready_percent = 60;
  b.settings.open_ready_percent = 60;
  b.settings.request_ready_percent = 60;
  b.run(1100);
  feed(b, kRings, 30000, 12);
  b.settings.fetch_error_permille = 0;
  b.settings.cpl_halt_permille = 0;
  for (int r = 0; r < kRings; r++) b.rings_[r].enable = true;
  b.run_until_drained(100000);
  uint64_t total = 0;
  for (int r = 0; r < kRings; r++) total += b.open_count(r);
  if (total < 2000) b.fail("random traffic moved too little: " + std::to_string(total));
  if (sgl_requests < total / 20) b.fail("only " + std::to_string(sgl_requests) + " SGL requests in random traffic");
}

void test_reset_mid_traffic(Bench& b) {
  b.reset();
  enable_rings(b, 8, 6, 32);
  b.settings.latency_max = 40;
  b.run(1100);
  feed(b, 8, 3000, 10);
  b.reset(3);
  // doorbell in the first cycle after reset is kept through the rid initialization
  b.doorbell(2, 12);
  b.step();
  b.run(5);
  if (b.top()->state_tail[2] != 12) b.fail("doorbell in the first cycle after reset lost");
  b.run_until_drained(20000);
  if (b.first_ar_cycle() - b.reset_cycle() < 1024) b.fail("fetch during rid initialization after reset");
  if (b.open_count(2) != 12) b.fail("descriptors after reset");
  feed(b, 8, 3000, 10);
  b.run_until_drained(40000);
}

// fetcher states of vgd_ring_fetch
constexpr uint8_t kFetchPick = 0;
constexpr uint8_t kFetchGrant = 1;
constexpr uint8_t kFetchLoad = 2;

struct RingView {
  uint16_t head = 0;
  uint16_t tail = 0;
  uint16_t fetch = 0;
  uint32_t outstanding = 0;
};

struct Batch {
  uint32_t count = 0;
  uint64_t addr = 0;
  uint32_t len = 0;
};

// batch size, address and length from the ring's state, as the ring unit document gives them
Batch size_batch(const RingCfg& ring, const RingView& view) {
  const uint32_t size = std::min(std::max(ring.size, 3u), 15u);
  const uint32_t slot = view.fetch & ((1u << size) - 1);
  const int64_t boundary = 8 - slot % 8;
  const int64_t unfetched = static_cast<uint16_t>(view.tail - view.fetch);
  const int64_t in_flight = static_cast<uint16_t>(view.fetch - view.head);
  const int64_t credit = static_cast<int64_t>(ring.credit) - view.outstanding - in_flight;
  Batch batch;
  batch.count = static_cast<uint32_t>(std::max<int64_t>(0, std::min({boundary, unfetched, credit})));
  batch.addr = ring.base + 128ull * (slot / 2);
  if (batch.count) batch.len = (slot % 2 + batch.count - 1) / 2;
  return batch;
}

// every read is sized from the ring's state in the load cycle, with doorbells, consumes and releases
// landing on that cycle
void test_load_sizing(Bench& b) {
  b.reset();
  enable_rings(b, 4, 4, 8);
  const uint32_t sizes[4] = {3, 4, 5, 6};
  const uint32_t credits[4] = {6, 16, 32, 64};
  for (int r = 0; r < 4; r++) {
    b.rings_[r].size = sizes[r];
    b.rings_[r].credit = credits[r];
  }
  b.settings.release_delay_max = 30;
  b.run(1100);

  auto* root = b.top()->rootp;
  auto view_of = [&](int r) {
    RingView view;
    view.head = root->tb_ring_top__DOT__u_ring__DOT__head[r];
    view.tail = root->tb_ring_top__DOT__u_ring__DOT__tail[r];
    view.fetch = root->tb_ring_top__DOT__u_ring__DOT__fetch_ptr[r];
    view.outstanding = root->tb_ring_top__DOT__u_ring__DOT__outstanding[r];
    return view;
  };

  RingView before[4];
  for (int r = 0; r < 4; r++) before[r] = view_of(r);
  int load_ring = -1;
  RingView load_view;
  Batch expected;
  bool pending = false;
  bool ar_valid_before = false;
  int advance_ring = -1;
  uint16_t advance_to = 0;
  uint64_t loads = 0;
  uint64_t reads = 0;
  uint64_t tail_moved = 0;
  uint64_t state_sensitive = 0;
  bool tail_moved_at_load = false;
  bool sensitive_at_load = false;

  b.probe = [&]() {
    const uint8_t state = root->tb_ring_top__DOT__u_ring__DOT__u_fetch__DOT__fetch_state;
    const int grant = root->tb_ring_top__DOT__u_ring__DOT__grant_ring;
    char text[240];

    // fetch pointer after the last handshake
    if (advance_ring >= 0) {
      const uint16_t fetch = root->tb_ring_top__DOT__u_ring__DOT__fetch_ptr[advance_ring];
      if (fetch != advance_to) {
        std::snprintf(text, sizeof text, "ring %d fetch pointer %u after the read, expected %u", advance_ring, fetch,
                      advance_to);
        b.fail(text);
      }
      advance_ring = -1;
    }

    if (state == kFetchLoad) {
      if (grant >= 4) b.fail("load for a ring that is not enabled");
      if (pending) b.fail("batch of " + std::to_string(expected.count) + " was never read");
      load_ring = grant;
      load_view = view_of(grant);
      expected = size_batch(b.rings_[grant], load_view);
      pending = expected.count != 0;
      loads++;
      tail_moved_at_load = load_view.tail != before[grant].tail;
      Batch earlier = size_batch(b.rings_[grant], before[grant]);
      sensitive_at_load =
          earlier.count != expected.count || earlier.len != expected.len || earlier.addr != expected.addr;
    }

    const bool ar_valid = b.top()->ar_valid;
    if (ar_valid && !ar_valid_before) {
      const uint64_t addr = b.top()->ar_addr;
      const uint32_t len = b.top()->ar_len;
      if (!pending) {
        b.fail("read raised with no batch from the last load");
      } else if (addr != expected.addr || len != expected.len) {
        std::snprintf(text, sizeof text,
                      "ring %d read at %llx len %u, expected %llx len %u from head %u tail %u fetch %u outstanding %u",
                      load_ring, static_cast<unsigned long long>(addr), len,
                      static_cast<unsigned long long>(expected.addr), expected.len, load_view.head, load_view.tail,
                      load_view.fetch, load_view.outstanding);
        b.fail(text);
      }
      reads++;
      if (tail_moved_at_load) tail_moved++;
      if (sensitive_at_load) state_sensitive++;
    }
    if (ar_valid && b.top()->ar_ready && pending) {
      advance_ring = load_ring;
      advance_to = static_cast<uint16_t>(load_view.fetch + expected.count);
      pending = false;
    }
    ar_valid_before = ar_valid;

    for (int r = 0; r < 4; r++) before[r] = view_of(r);
  };

  // a doorbell in the grant cycle moves the tail in the load cycle. doorbells are held back while a ring
  // has a batch waiting, so the tail is often the bound on the batch.
  auto waiting = [&](int r) {
    const RingView view = view_of(r);
    return static_cast<uint16_t>(view.tail - view.fetch);
  };
  for (int i = 0; i < 20000 && !b.failed(); i++) {
    const uint8_t state = root->tb_ring_top__DOT__u_ring__DOT__u_fetch__DOT__fetch_state;
    const int grant = root->tb_ring_top__DOT__u_ring__DOT__grant_ring;
    const int other = static_cast<int>(b.rng()() % 4);
    if (state == kFetchGrant && grant < 4 && waiting(grant) < 8 && b.rng()() % 8 != 0) {
      post(b, grant, 1 + static_cast<int>(b.rng()() % 2));
    } else if (waiting(other) < 4 && b.rng()() % 8 == 0) {
      post(b, other, 1 + static_cast<int>(b.rng()() % 3));
    }
    b.step();
  }
  b.run_until_drained(20000);
  b.probe = nullptr;

  if (loads == 0 || reads == 0) b.fail("no reads checked");
  if (tail_moved < 20) b.fail("only " + std::to_string(tail_moved) + " reads had a tail change in their load cycle");
  if (state_sensitive < 20) {
    b.fail("only " + std::to_string(state_sensitive) + " reads had a size that the load cycle's state changed");
  }
}

// drains the output, then checks that both phases were seen, that enough requests waited across a
// change and that some descriptor met a contained drive
void finish_phases(Bench& b, const char* name, int drain, uint64_t min_held) {
  b.run_until_drained(drain);
  const PhaseStats stats = b.phase_stats();
  std::printf("%s%s: %llu requests with an exact contain_phase (%llu of them one, %llu held across a change), "
              "%llu ambiguous\n",
              name, write_path ? "_rw" : "", static_cast<unsigned long long>(stats.exact),
              static_cast<unsigned long long>(stats.ones), static_cast<unsigned long long>(stats.held),
              static_cast<unsigned long long>(stats.ambiguous));
  if (stats.exact == 0 || stats.ones == 0) b.fail("no request checked with each phase");
  if (stats.held < min_held) b.fail("only " + std::to_string(stats.held) + " requests held across a phase change");
  if (b.contained_seen() == 0) b.fail("no descriptor validated on a contained drive");
}

// requests wait at the output with ready low while the drive of the first one, and in half of the
// rounds another drive in the next cycle, is contained and released; in every third round the
// output drains while the drives are still contained
void test_contain_phase_hold(Bench& b) {
  b.reset();
  enable_rings(b, 4, 6, 64);
  b.run(1100);
  int rounds = 0;
  for (int round = 0; round < 24 && !b.failed(); round++) {
    b.settings.request_ready_percent = 0;
    for (int r = 0; r < 4; r++) post(b, r, 16);
    b.run(200);
    if (!b.top()->request_valid) break;
    rounds++;
    const int held = b.top()->request_drive;
    const int other = static_cast<int>((held + 1 + b.rng()() % (kDrives - 1)) % kDrives);
    b.contain(held);
    if (round % 2 == 0) {
      b.step();
      b.contain(other);
    }
    b.run(1 + static_cast<int>(b.rng()() % 40));
    if (round % 3 == 1) {
      b.settings.request_ready_percent = 80;
      b.run(20 + static_cast<int>(b.rng()() % 40));
    }
    b.release(held);
    b.run(static_cast<int>(b.rng()() % 3));
    b.release(other);
    b.run(static_cast<int>(b.rng()() % 20));
    b.settings.request_ready_percent = 80;
    b.run(300);
  }
  if (rounds != 24) b.fail("no request waiting at the output with ready low");
  finish_phases(b, "contain_phase_hold", 20000, 24);
}

// random traffic on 16 rings while drives are contained at random, one rise per cycle at most, for
// 1 to 8 or up to 300 cycles, with stalls of the splitter
void test_contain_phase_random(Bench& b) {
  b.reset();
  enable_rings(b, 16, 6, 32);
  b.settings.latency_max = 40;
  b.settings.open_ready_percent = 70;
  b.settings.request_ready_percent = 50;
  b.run(1100);
  uint64_t release_at[kDrives] = {};
  uint64_t stall_until = 0;
  for (int i = 0; i < 30000 && !b.failed(); i++) {
    const uint64_t now = b.cycles();
    if (b.rng()() % 4 == 0) post(b, static_cast<int>(b.rng()() % 16), 1 + static_cast<int>(b.rng()() % 8));
    for (int d = 0; d < kDrives; d++) {
      if (b.drives_[d].contained && now >= release_at[d]) b.release(d);
    }
    const int d = static_cast<int>(b.rng()() % kDrives);
    if (!b.drives_[d].contained && b.rng()() % 100 == 0) {
      b.contain(d);
      const uint32_t length = b.rng()() % 2 ? 8 : 300;
      release_at[d] = now + 1 + b.rng()() % length;
    }
    if (now >= stall_until && b.rng()() % 500 == 0) stall_until = now + 100 + b.rng()() % 400;
    b.settings.request_ready_percent = now < stall_until ? 0 : 50;
    b.step();
  }
  for (int d = 0; d < kDrives; d++) b.release(d);
  b.settings.request_ready_percent = 80;
  finish_phases(b, "contain_phase_random", 40000, 50);
}

// eight backlogged rings stream through the check pipeline with every ready high, while a random drive
// is contained every 40 to 80 cycles for 20 to 60 cycles, so that many rises meet a descriptor of
// their drive in the cycle before
void test_contain_phase_stream(Bench& b) {
  b.reset();
  enable_rings(b, 8, 7, 128);
  b.settings.latency_min = 2;
  b.settings.latency_max = 6;
  b.settings.ar_ready_percent = 100;
  b.settings.r_percent = 100;
  b.settings.open_ready_percent = 100;
  b.settings.request_ready_percent = 100;
  b.settings.release_delay_max = 3;
  b.run(1100);
  uint64_t release_at[kDrives] = {};
  uint64_t next_rise = b.cycles() + 40;
  for (int i = 0; i < 20000 && !b.failed(); i++) {
    const uint64_t now = b.cycles();
    if (b.room(i % 8) > 64) post(b, i % 8, 32);
    for (int d = 0; d < kDrives; d++) {
      if (b.drives_[d].contained && now >= release_at[d]) b.release(d);
    }
    const int d = static_cast<int>(b.rng()() % kDrives);
    if (now >= next_rise && !b.drives_[d].contained) {
      b.contain(d);
      release_at[d] = now + 20 + b.rng()() % 41;
      next_rise = now + 40 + b.rng()() % 41;
    }
    b.step();
  }
  for (int d = 0; d < kDrives; d++) b.release(d);
  finish_phases(b, "contain_phase_stream", 40000, 0);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Test {
    const char* name;
    std::function<void(Bench&)> body;
    uint32_t seed;
  };
  const std::vector<Test> tests = {
      {"basic_flow", test_basic_flow, 11},
      {"init_window", test_init_window, 12},
      {"validation", test_validation, 13},
      {"contained_drive", test_contained_drive, 23},
      {"cpl_align_halt", test_cpl_align_halt, 14},
      {"fetch_error", test_fetch_error, 15},
      {"cpl_halt", test_cpl_halt, 16},
      {"credit", test_credit, 17},
      {"batching", test_batching, 18},
      {"wrr_shares", test_wrr_shares, 19},
      {"disable_and_head_write", test_disable_and_head_write, 20},
      {"global_enable", test_global_enable, 21},
      {"random_traffic_a", test_random_traffic, 101},
      {"random_traffic_b", test_random_traffic, 202},
      {"random_traffic_c", test_random_traffic, 303},
      {"reset_mid_traffic", test_reset_mid_traffic, 22},
      {"load_sizing", test_load_sizing, 24},
      {"contain_phase_hold", test_contain_phase_hold, 25},
      {"contain_phase_random", test_contain_phase_random, 26},
      {"contain_phase_stream", test_contain_phase_stream, 27},
  };
  int passed = 0;
  int failed = 0;
  const char* only = argc > 1 && argv[argc - 1][0] != '+' ? argv[argc - 1] : nullptr;
  for (const Test& test : tests) {
    if (only && std::string(only) != test.name) continue;
    Bench bench(test.seed);
    test.body(bench);
    bench.phase_stats();
    if (bench.failed()) {
      std::printf("FAIL %s%s %s\n", test.name, write_path ? "_rw" : "", bench.error().c_str());
      failed++;
    } else {
      std::printf("PASS %s%s\n", test.name, write_path ? "_rw" : "");
      passed++;
    }
    std::fflush(stdout);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
