#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_wrp_rob_top.h"
#include "verilated.h"

namespace {

constexpr int BEATS = 128;
constexpr int WORDS = 32;
constexpr int ZERO_PORT = 2;
constexpr int RESP_OKAY = 0;
constexpr int RESP_SLVERR = 2;

// cycles allowed for a filled head to appear, for a free buffer to take an
// allocation and for empty to rise after the last beat
constexpr int HEAD_LIMIT = 32;
constexpr int ALLOC_LIMIT = 16;
constexpr int EMPTY_LIMIT = 4;

using Data = std::array<uint32_t, WORDS>;

// one beat of an allocated read
struct Beat {
  uint64_t read = 0;
  int beat = 0;
  int index = 0;
  int id = 0;
  bool last = false;
  bool refused = false;
  int port = 0;
  int resp = 0;
  Data data{};
  uint64_t alloc_cycle = 0;
  int delay = 0;
  bool filled = false;
  uint64_t fill_cycle = 0;
};

// a read waiting for allocation, with the fill plan of its beats
struct Read {
  int id = 0;
  int len = 0;
  bool refused = false;
  std::array<int, 4> port{};
  std::array<int, 4> resp{};
};

enum FillOrder { OLDEST, YOUNGEST, ANY };
enum ReadyMode { READY_ALWAYS, READY_RANDOM, READY_STRETCH };

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context) { top_ = std::make_unique<Vtb_wrp_rob_top>(context); }

  std::mt19937_64 rng;
  std::string error;
  uint64_t cycle = 0;

  // read generation
  int alloc_percent = 50;
  int len_min = 0;
  int len_max = 3;
  int refused_percent = 0;
  std::array<int, 3> port_weight = {1, 1, 1};
  int error_percent = 5;
  int id_min = 0;
  int id_max = 255;
  bool id_sequential = false;
  std::deque<Read> script;

  // fills
  int fill_delay_min = 0;
  int fill_delay_max = 6;
  FillOrder fill_order = OLDEST;
  int fill_percent = 100;
  bool hold_fills = false;
  bool fill_in_alloc_cycle = false;

  // beat ready
  ReadyMode ready_mode = READY_ALWAYS;
  int ready_percent = 100;
  int stretch_low_min = 50;
  int stretch_low_max = 300;
  int stretch_high_min = 1;
  int stretch_high_max = 40;

  // results
  uint64_t reads_taken = 0;
  uint64_t beats_out = 0;
  uint64_t fills = 0;
  uint64_t same_cycle_fills = 0;
  uint64_t triple_fill_cycles = 0;
  std::array<uint64_t, 2> data_pairs{};
  int peak_held = 0;
  int min_latency = 1 << 30;
  bool record_trace = false;
  std::vector<uint64_t> trace;
  bool log_events = getenv("ROB_LOG") != nullptr;

  void fail(const std::string& message) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + message;
  }

  int uniform(int low, int high) { return low + int(rng() % unsigned(high - low + 1)); }
  bool chance(int percent) { return percent > 0 && int(rng() % 100) < percent; }

  int held() const { return int(queue_.size()); }
  bool offering() const { return offer_valid_; }
  bool alloc_ready_seen() const { return last_alloc_ready_; }
  bool beat_valid_seen() const { return last_beat_valid_; }
  bool empty_seen() const { return last_empty_; }

  Read make_read() {
    Read r;
    r.len = uniform(len_min, len_max);
    if (id_sequential) {
      r.id = next_id_;
      next_id_ = next_id_ == id_max ? id_min : next_id_ + 1;
    } else {
      r.id = uniform(id_min, id_max);
    }
    r.refused = chance(refused_percent);
    int total = port_weight[0] + port_weight[1] + port_weight[2];
    for (int k = 0; k < 4; k++) {
      if (r.refused) {
        r.port[k] = ZERO_PORT;
        r.resp[k] = RESP_SLVERR;
        continue;
      }
      int pick = int(rng() % unsigned(total));
      r.port[k] = pick < port_weight[0] ? 0 : pick < port_weight[0] + port_weight[1] ? 1 : 2;
      if (r.port[k] == ZERO_PORT)
        r.resp[k] = chance(50) ? RESP_OKAY : RESP_SLVERR;
      else
        r.resp[k] = chance(error_percent) ? int(1 + rng() % 3) : RESP_OKAY;
    }
    return r;
  }

  Read plain_read(int id, int len, int port) {
    Read r;
    r.id = id;
    r.len = len;
    r.port.fill(port);
    r.resp.fill(RESP_OKAY);
    return r;
  }

  // reset for a number of edges; the source and the fill side restart with it
  void reset(int edges) {
    for (int i = 0; i < edges; i++) step(true);
    queue_.clear();
    owner_.fill(false);
    offer_valid_ = false;
    stretch_left_ = 0;
    stretch_high_ = true;
    empty_wait_ = 0;
    head_wait_ = 0;
    alloc_wait_ = 0;
    last_stalled_ = false;
    after_reset_ = true;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles && error.empty(); i++) step(false);
  }

  void wait_for(const std::function<bool()>& cond, int limit, const char* what) {
    for (int i = 0; i < limit && error.empty(); i++) {
      if (cond()) return;
      step(false);
    }
    if (error.empty() && !cond()) fail(std::string("watchdog waiting for ") + what);
  }

  // stop new reads, let every fill happen with ready high, wait for the buffer to empty
  void drain(int limit = 20000) {
    int saved_alloc = alloc_percent;
    ReadyMode saved_ready = ready_mode;
    bool saved_hold = hold_fills;
    int saved_fill = fill_percent;
    alloc_percent = 0;
    ready_mode = READY_ALWAYS;
    hold_fills = false;
    fill_percent = 100;
    wait_for([&] { return script.empty() && !offer_valid_ && queue_.empty(); }, limit, "the buffer to drain");
    run(EMPTY_LIMIT + 2);
    if (error.empty() && !last_empty_) fail("empty low after the buffer drained");
    alloc_percent = saved_alloc;
    ready_mode = saved_ready;
    hold_fills = saved_hold;
    fill_percent = saved_fill;
  }

  void step(bool in_reset) {
    auto* d = top_.get();

    d->rst_n = !in_reset;
    drive_alloc(in_reset);
    drive_ready(in_reset);
    std::array<Beat*, 3> fill{};
    if (!in_reset) choose_fills(fill);
    drive_fills(fill);
    d->clk = 0;
    d->eval();

    if (in_reset) {
      tick();
      return;
    }

    // fill of a refused read in its own allocation cycle, on the zero port
    bool early_fill = false;
    if (fill_in_alloc_cycle && offer_valid_ && d->alloc_ready && !fill[ZERO_PORT] && offer_.port[0] == ZERO_PORT) {
      early_fill = true;
      d->fill_valid |= 1u << ZERO_PORT;
      d->fill_index_2 = d->alloc_index;
      d->fill_resp_2 = offer_.resp[0];
      d->eval();
      if (!d->alloc_ready) fail("alloc_ready fell with a fill of the allocated index");
    }

    check_outputs(fill, early_fill);
    tick();
    after_reset_ = false;
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_wrp_rob_top> top_;
  std::deque<Beat> queue_;
  std::array<bool, BEATS> owner_{};
  uint64_t read_serial_ = 0;
  int next_id_ = 0;
  bool offer_valid_ = false;
  Read offer_;
  bool ready_ = true;
  int stretch_left_ = 0;
  bool stretch_high_ = true;
  bool last_alloc_ready_ = false;
  bool last_beat_valid_ = false;
  bool last_empty_ = false;
  bool last_stalled_ = false;
  int empty_wait_ = 0;
  int head_wait_ = 0;
  int alloc_wait_ = 0;
  bool after_reset_ = false;

  void drive_alloc(bool in_reset) {
    auto* d = top_.get();
    if (!in_reset && !offer_valid_) {
      if (!script.empty()) {
        offer_ = script.front();
        script.pop_front();
        offer_valid_ = true;
      } else if (chance(alloc_percent)) {
        offer_ = make_read();
        offer_valid_ = true;
      }
    }
    bool valid = !in_reset && offer_valid_;
    d->alloc_valid = valid;
    d->alloc_id = valid ? offer_.id : unsigned(rng() & 0xff);
    d->alloc_len = valid ? offer_.len : unsigned(rng() & 3);
    d->alloc_refused = valid ? offer_.refused : unsigned(rng() & 1);
  }

  void drive_ready(bool in_reset) {
    switch (ready_mode) {
      case READY_ALWAYS:
        ready_ = true;
        break;
      case READY_RANDOM:
        ready_ = chance(ready_percent);
        break;
      case READY_STRETCH:
        if (stretch_left_ <= 0) {
          stretch_high_ = !stretch_high_;
          stretch_left_ = stretch_high_ ? uniform(stretch_high_min, stretch_high_max)
                                        : uniform(stretch_low_min, stretch_low_max);
        }
        stretch_left_--;
        ready_ = stretch_high_;
        break;
    }
    top_->beat_ready = !in_reset && ready_;
  }

  // one fill per port and cycle, from the beats allocated in earlier cycles
  void choose_fills(std::array<Beat*, 3>& fill) {
    if (hold_fills) return;
    for (int port = 0; port < 3; port++) {
      std::vector<Beat*> ready;
      for (auto& b : queue_)
        if (!b.filled && b.port == port && cycle >= b.alloc_cycle + uint64_t(b.delay)) ready.push_back(&b);
      if (ready.empty() || !chance(fill_percent)) continue;
      switch (fill_order) {
        case OLDEST:
          fill[port] = ready.front();
          break;
        case YOUNGEST:
          fill[port] = ready.back();
          break;
        case ANY:
          fill[port] = ready[rng() % ready.size()];
          break;
      }
    }
  }

  void put_data(VlWide<WORDS>& wide, const Data& data) {
    for (int w = 0; w < WORDS; w++) wide[w] = data[w];
  }

  void drive_fills(const std::array<Beat*, 3>& fill) {
    auto* d = top_.get();
    unsigned valid = 0;
    for (int port = 0; port < 3; port++)
      if (fill[port]) valid |= 1u << port;
    d->fill_valid = valid;
    // idle ports carry noise
    d->fill_index_0 = fill[0] ? fill[0]->index : unsigned(rng() % BEATS);
    d->fill_index_1 = fill[1] ? fill[1]->index : unsigned(rng() % BEATS);
    d->fill_index_2 = fill[2] ? fill[2]->index : unsigned(rng() % BEATS);
    d->fill_resp_0 = fill[0] ? fill[0]->resp : unsigned(rng() & 3);
    d->fill_resp_1 = fill[1] ? fill[1]->resp : unsigned(rng() & 3);
    d->fill_resp_2 = fill[2] ? fill[2]->resp : unsigned(rng() & 3);
    Data noise;
    for (auto& w : noise) w = uint32_t(rng());
    put_data(d->fill_data_0, fill[0] ? fill[0]->data : noise);
    put_data(d->fill_data_1, fill[1] ? fill[1]->data : noise);
  }

  bool same_data(const VlWide<WORDS>& wide, const Data& data) const {
    for (int w = 0; w < WORDS; w++)
      if (wide[w] != data[w]) return false;
    return true;
  }

  std::string describe(const Beat& b) const {
    return "read " + std::to_string(b.read) + " beat " + std::to_string(b.beat) + " index " +
           std::to_string(b.index) + " id " + std::to_string(b.id);
  }

  void check_outputs(const std::array<Beat*, 3>& fill, bool early_fill) {
    auto* d = top_.get();
    bool alloc_ready = d->alloc_ready;
    bool beat_valid = d->beat_valid;
    bool beat_ready = d->beat_ready;
    bool empty = d->empty;

    // outputs in the first cycle after reset
    if (after_reset_) {
      if (beat_valid) fail("beat_valid high in the first cycle after reset");
      if (!empty) fail("empty low in the first cycle after reset");
    }

    // empty against the beats held
    if (!queue_.empty()) {
      if (empty) fail("empty high with " + std::to_string(queue_.size()) + " beats held");
      empty_wait_ = 0;
    } else if (!empty) {
      if (++empty_wait_ > EMPTY_LIMIT) fail("empty low with no beat held");
    }

    // beat valid holds until taken, then the head is checked in full
    if (last_stalled_ && !beat_valid) fail("beat_valid withdrawn before the beat was taken");
    if (beat_valid) {
      if (queue_.empty()) {
        fail("beat_valid high with no beat allocated");
      } else {
        const Beat& head = queue_.front();
        if (!head.filled) fail("beat left before it was filled: " + describe(head));
        if (d->beat_id != unsigned(head.id))
          fail("id " + std::to_string(d->beat_id) + " for " + describe(head));
        if (d->beat_last != head.last) fail("last " + std::to_string(d->beat_last) + " for " + describe(head));
        if (d->beat_refused != head.refused)
          fail("refused " + std::to_string(d->beat_refused) + " for " + describe(head));
        if (d->beat_resp != unsigned(head.resp))
          fail("resp " + std::to_string(d->beat_resp) + " expected " + std::to_string(head.resp) + " for " +
               describe(head));
        if (!same_data(d->beat_data, head.data))
          fail("data differs for " + describe(head) + " filled on port " + std::to_string(head.port));
      }
    }
    head_wait_ = !queue_.empty() && queue_.front().filled && beat_ready && !beat_valid ? head_wait_ + 1 : 0;
    if (head_wait_ > HEAD_LIMIT) fail("filled head not offered: " + describe(queue_.front()));

    // a free buffer takes an allocation
    bool room = BEATS - held() >= 4;
    alloc_wait_ = offer_valid_ && !alloc_ready && room ? alloc_wait_ + 1 : 0;
    if (alloc_wait_ > ALLOC_LIMIT)
      fail("alloc_ready low with " + std::to_string(BEATS - held()) + " beats free");

    if (record_trace) {
      uint64_t h = alloc_ready | uint64_t(beat_valid) << 1 | uint64_t(empty) << 2;
      if (offer_valid_ && alloc_ready) h ^= uint64_t(d->alloc_index) << 8;
      if (beat_valid) {
        h ^= uint64_t(d->beat_id) << 16 ^ uint64_t(d->beat_resp) << 24 ^ uint64_t(d->beat_last) << 26 ^
             uint64_t(d->beat_refused) << 27;
        for (int w = 0; w < WORDS; w++) h = h * 1000003u ^ d->beat_data[w];
      }
      trace.push_back(h);
    }

    // fills of this cycle
    int used = 0;
    for (int port = 0; port < 3; port++) {
      if (!fill[port]) continue;
      fill[port]->filled = true;
      fill[port]->fill_cycle = cycle;
      fills++;
      used++;
    }
    if (used == 3) triple_fill_cycles++;
    if (fill[0] && fill[1]) data_pairs[(fill[0]->index ^ fill[1]->index) & 1]++;
    if (log_events) {
      for (int port = 0; port < 3; port++)
        if (fill[port]) printf("%lu fill port %d index %d\n", (unsigned long)cycle, port, fill[port]->index);
      if (offer_valid_)
        printf("%lu alloc offer len %d ready %d index %d\n", (unsigned long)cycle, offer_.len, alloc_ready,
               int(d->alloc_index));
      if (beat_valid)
        printf("%lu beat ready %d id %d last %d\n", (unsigned long)cycle, beat_ready, int(d->beat_id), int(d->beat_last));
      printf("%lu held %d empty %d\n", (unsigned long)cycle, held(), empty);
    }

    // beat taken
    if (beat_valid && beat_ready && !queue_.empty()) {
      const Beat& head = queue_.front();
      if (head.filled) min_latency = std::min(min_latency, int(cycle - head.fill_cycle));
      owner_[head.index] = false;
      queue_.pop_front();
      beats_out++;
    }
    last_stalled_ = beat_valid && !beat_ready;

    // allocation taken
    if (offer_valid_ && alloc_ready) {
      int index = d->alloc_index;
      for (int k = 0; k <= offer_.len; k++) {
        int slot = (index + k) % BEATS;
        if (owner_[slot]) fail("allocation at index " + std::to_string(index) + " covers a held beat at " + std::to_string(slot));
        owner_[slot] = true;
        Beat b;
        b.read = read_serial_;
        b.beat = k;
        b.index = slot;
        b.id = offer_.id;
        b.last = k == offer_.len;
        b.refused = offer_.refused;
        b.port = offer_.port[k];
        b.resp = offer_.resp[k];
        if (b.port != ZERO_PORT)
          for (auto& w : b.data) w = uint32_t(rng());
        b.alloc_cycle = cycle + 1;
        b.delay = uniform(fill_delay_min, fill_delay_max);
        if (k == 0 && early_fill) {
          b.filled = true;
          b.fill_cycle = cycle;
          fills++;
          same_cycle_fills++;
        }
        queue_.push_back(b);
      }
      read_serial_++;
      reads_taken++;
      offer_valid_ = false;
    }
    peak_held = std::max(peak_held, held());
    if (held() > BEATS) fail("more beats held than the buffer has");

    last_alloc_ready_ = alloc_ready;
    last_beat_valid_ = beat_valid;
    last_empty_ = empty;
  }

  void tick() {
    auto* d = top_.get();
    d->clk = 1;
    d->eval();
    if (context_->gotError()) {
      fail("assertion failed in the checker");
      context_->gotError(false);
    }
    d->clk = 0;
    d->eval();
    cycle++;
  }
};

void expect(Bench& b, bool cond, const std::string& message) {
  if (!cond) b.fail(message);
}

void info(const std::string& line) { printf("INFO %s\n", line.c_str()); }

// one read at a time of each length, through each fill port
void test_single_reads(Bench& b) {
  b.reset(4);
  b.alloc_percent = 0;
  b.fill_order = ANY;
  for (int round = 0; round < 48 && b.error.empty(); round++) {
    int len = round % 4;
    int port = (round / 4) % 3;
    Read r = b.plain_read(round, len, port);
    if (port == ZERO_PORT) r.resp.fill(round % 8 < 4 ? RESP_OKAY : RESP_SLVERR);
    if (round >= 36) r = b.make_read();
    b.script.push_back(r);
    b.drain(500);
    expect(b, b.beats_out == b.fills, "beats out differ from beats filled");
  }
  expect(b, b.reads_taken == 48, "not every read was taken");
  info("single_reads fill-to-beat latency at least " + std::to_string(b.min_latency) + " cycles");
}

// several reads allocated, then filled youngest first
void test_fill_reverse(Bench& b) {
  b.reset(4);
  b.alloc_percent = 0;
  for (int round = 0; round < 20 && b.error.empty(); round++) {
    b.hold_fills = true;
    int reads = b.uniform(2, 20);
    for (int i = 0; i < reads; i++) b.script.push_back(b.make_read());
    b.wait_for([&] { return b.script.empty() && !b.offering(); }, 400, "allocations");
    b.run(3);
    expect(b, !b.beat_valid_seen(), "beat_valid with no beat filled");
    b.hold_fills = false;
    b.fill_order = YOUNGEST;
    b.fill_delay_min = 0;
    b.fill_delay_max = 0;
    b.drain();
  }
}

// fills in random order at random delays
void test_fill_random_order(Bench& b) {
  b.reset(4);
  b.fill_order = ANY;
  b.fill_delay_min = 0;
  b.fill_delay_max = 60;
  b.fill_percent = 60;
  b.alloc_percent = 70;
  b.run(6000);
  b.drain();
  expect(b, b.beats_out > 2000, "too few beats out");
}

// all three ports write in one cycle
void test_three_fills(Bench& b) {
  b.reset(4);
  b.alloc_percent = 0;
  b.len_min = 3;
  for (int round = 0; round < 30 && b.error.empty(); round++) {
    b.hold_fills = true;
    for (int i = 0; i < 6; i++) b.script.push_back(b.make_read());
    b.wait_for([&] { return b.script.empty() && !b.offering(); }, 400, "allocations");
    b.fill_order = round % 2 ? ANY : OLDEST;
    b.fill_delay_min = 0;
    b.fill_delay_max = 0;
    b.hold_fills = false;
    b.drain();
  }
  b.hold_fills = false;
  b.len_min = 0;
  b.alloc_percent = 100;
  b.fill_delay_max = 2;
  b.run(4000);
  b.drain();
  expect(b, b.triple_fill_cycles > 200, "too few cycles with three fills");
  expect(b, b.data_pairs[0] > 100 && b.data_pairs[1] > 100, "too few data fill pairs of each index parity");
  info("three_fills " + std::to_string(b.triple_fill_cycles) + " cycles with three fills, " +
       std::to_string(b.data_pairs[0]) + " and " + std::to_string(b.data_pairs[1]) +
       " with ports 0 and 1 on indexes of equal and different parity");
}

// zero-data fills mixed with data fills, some reads all zero-data
void test_zero_port(Bench& b) {
  b.reset(4);
  b.port_weight = {1, 1, 2};
  b.fill_order = ANY;
  b.fill_delay_max = 20;
  b.alloc_percent = 60;
  b.run(4000);
  b.port_weight = {0, 0, 1};
  b.run(1000);
  b.port_weight = {1, 0, 1};
  b.run(1000);
  b.drain();
  expect(b, b.beats_out > 3000, "too few beats out");
}

// fill the buffer without fills, check nothing is lost, then release
void test_full_buffer(Bench& b) {
  b.reset(4);
  const int lens[][2] = {{0, 0}, {3, 3}, {0, 3}, {1, 2}, {0, 3}, {0, 0}};
  int round = 0;
  for (const auto& len : lens) {
    if (!b.error.empty()) break;
    b.len_min = len[0];
    b.len_max = len[1];
    b.hold_fills = true;
    b.alloc_percent = 100;
    b.peak_held = 0;
    b.wait_for([&] { return b.held() >= BEATS - 3 && b.offering() && !b.alloc_ready_seen(); }, 2000,
               "alloc_ready low on a full buffer");
    b.run(50);
    expect(b, b.offering() && !b.alloc_ready_seen(), "allocation taken beyond the buffer");
    expect(b, !b.beat_valid_seen(), "beat_valid with no beat filled");
    info("full_buffer round " + std::to_string(round) + " lengths " + std::to_string(len[0] + 1) + "-" +
         std::to_string(len[1] + 1) + " held " + std::to_string(b.held()) + " of " + std::to_string(BEATS));
    b.fill_order = round % 2 ? YOUNGEST : ANY;
    b.drain();
    round++;
  }
}

// many times round the buffer
void test_wrap(Bench& b) {
  b.reset(4);
  b.alloc_percent = 80;
  b.fill_order = ANY;
  b.fill_delay_max = 30;
  b.ready_mode = READY_RANDOM;
  b.ready_percent = 85;
  while (b.beats_out < uint64_t(40 * BEATS) && b.error.empty() && b.cycle < 200000) b.run(1000);
  b.drain();
  expect(b, b.beats_out >= uint64_t(40 * BEATS), "fewer than 40 turns of the buffer");
}

// beat_ready low for long stretches
void test_ready_stretch(Bench& b) {
  b.reset(4);
  b.alloc_percent = 90;
  b.fill_order = ANY;
  b.ready_mode = READY_STRETCH;
  b.run(20000);
  b.drain();
  expect(b, b.beats_out > 2000, "too few beats out");
}

// beat_ready toggled at random
void test_ready_random(Bench& b) {
  b.reset(4);
  b.alloc_percent = 70;
  b.fill_order = ANY;
  b.ready_mode = READY_RANDOM;
  const int percents[] = {50, 10, 90, 30};
  for (int p : percents) {
    b.ready_percent = p;
    b.run(4000);
  }
  b.drain();
  expect(b, b.beats_out > 4000, "too few beats out");
}

// refused reads mixed with forwarded reads, then only refused reads
void test_refused(Bench& b) {
  b.reset(4);
  b.refused_percent = 40;
  b.fill_order = ANY;
  b.alloc_percent = 70;
  b.ready_mode = READY_RANDOM;
  b.ready_percent = 70;
  b.run(5000);
  b.refused_percent = 100;
  b.run(2000);
  b.drain();
  expect(b, b.beats_out > 3000, "too few beats out");
}

// a read in every cycle with one id
void test_same_id(Bench& b) {
  b.reset(4);
  b.id_min = 0x5a;
  b.id_max = 0x5a;
  b.alloc_percent = 100;
  b.fill_order = ANY;
  b.run(3000);
  b.len_min = 0;
  b.len_max = 0;
  b.run(1000);
  b.drain();
  expect(b, b.reads_taken > 1000, "too few reads");
}

// a read in every cycle, each id different from the last
void test_different_ids(Bench& b) {
  b.reset(4);
  b.id_sequential = true;
  b.alloc_percent = 100;
  b.fill_order = ANY;
  b.run(3000);
  b.len_min = 0;
  b.len_max = 0;
  b.run(1000);
  b.drain();
  expect(b, b.reads_taken > 1000, "too few reads");
}

// beats out per cycle with ready high and fills ahead of the head
void test_throughput(Bench& b) {
  struct Case {
    const char* name;
    int len_min, len_max, delay_min, delay_max;
  };
  const Case cases[] = {{"four-beat", 3, 3, 0, 8}, {"one-beat", 0, 0, 4, 4}, {"mixed", 0, 3, 0, 8}};
  const int window = 4000;
  b.reset(4);
  b.alloc_percent = 100;
  b.fill_order = OLDEST;
  for (const auto& c : cases) {
    if (!b.error.empty()) break;
    b.len_min = c.len_min;
    b.len_max = c.len_max;
    b.fill_delay_min = c.delay_min;
    b.fill_delay_max = c.delay_max;
    b.run(500);
    uint64_t start = b.beats_out;
    b.run(window);
    uint64_t out = b.beats_out - start;
    info("throughput " + std::string(c.name) + " reads " + std::to_string(out) + " beats in " +
         std::to_string(window) + " cycles");
    expect(b, out == uint64_t(window),
           std::string(c.name) + " reads gave " + std::to_string(out) + " beats in " + std::to_string(window) + " cycles");
    b.drain();
  }
}

// reset under traffic, then a read offered in the first cycle after reset
void test_reset_traffic(Bench& b) {
  int first_cycle = 0;
  b.reset(4);
  b.fill_order = ANY;
  for (int round = 0; round < 30 && b.error.empty(); round++) {
    b.alloc_percent = b.uniform(30, 100);
    b.ready_mode = round % 3 == 0 ? READY_ALWAYS : READY_RANDOM;
    b.ready_percent = round % 3 == 1 ? 5 : 60;
    b.fill_delay_max = b.uniform(0, 20);
    b.run(b.uniform(20, 400));
    b.reset(b.uniform(1, 3));
    b.script.push_back(b.make_read());
    b.alloc_percent = round % 2 ? 0 : 70;
    uint64_t taken = b.reads_taken;
    b.step(false);
    if (b.reads_taken > taken) first_cycle++;
    b.wait_for([&] { return b.reads_taken > taken; }, ALLOC_LIMIT - 1, "the first read after reset");
    b.run(b.uniform(0, 100));
    b.drain();
  }
  info("reset_traffic " + std::to_string(first_cycle) + " of 30 reads taken in the first cycle after reset");
}

// random traffic with settings changed every 2,000 cycles
void test_random(Bench& b) {
  b.reset(4);
  for (int round = 0; round < 20 && b.error.empty(); round++) {
    b.alloc_percent = b.uniform(10, 100);
    b.len_min = b.uniform(0, 3);
    b.len_max = b.uniform(b.len_min, 3);
    b.refused_percent = b.uniform(0, 30);
    b.port_weight = {b.uniform(0, 4), b.uniform(0, 4), b.uniform(1, 4)};
    b.fill_order = FillOrder(b.uniform(0, 2));
    b.fill_delay_min = b.uniform(0, 10);
    b.fill_delay_max = b.fill_delay_min + b.uniform(0, 80);
    b.fill_percent = b.uniform(30, 100);
    b.ready_mode = ReadyMode(b.uniform(0, 2));
    b.ready_percent = b.uniform(5, 100);
    b.stretch_low_min = b.uniform(1, 50);
    b.stretch_low_max = b.stretch_low_min + b.uniform(0, 300);
    b.id_sequential = b.chance(30);
    b.run(2000);
    if (round % 5 == 4) b.drain();
  }
  b.drain();
  expect(b, b.beats_out > 10000, "too few beats out");
}

// a refused read filled on the zero port in its allocation cycle
void test_fill_in_alloc_cycle(Bench& b) {
  b.reset(4);
  b.refused_percent = 100;
  b.fill_in_alloc_cycle = true;
  b.len_max = 1;
  b.fill_delay_max = 3;
  b.alloc_percent = 40;
  b.fill_order = ANY;
  b.run(3000);
  b.drain();
  expect(b, b.same_cycle_fills > 200, "too few fills in the allocation cycle");
}

struct Test {
  const char* name;
  std::function<void(Bench&)> body;
  uint64_t seed;
  const char* known;
};

// the same stimulus from several random power-up states gives the same outputs
bool run_random_state(const Test& test, std::string& error) {
  const int states = 4;
  std::vector<uint64_t> first;
  for (int s = 0; s < states; s++) {
    auto context = std::make_unique<VerilatedContext>();
    context->fatalOnError(false);
    context->randReset(2);
    context->randSeed(1000 + s * 7919);
    Bench b(context.get());
    b.rng.seed(test.seed);
    b.record_trace = true;
    b.alloc_percent = 80;
    b.fill_order = ANY;
    b.refused_percent = 10;
    b.ready_mode = READY_RANDOM;
    b.ready_percent = 70;
    b.reset(2);
    b.run(3000);
    b.drain();
    if (!b.error.empty()) {
      error = "power-up state " + std::to_string(s) + ": " + b.error;
      return false;
    }
    if (s == 0) {
      first = b.trace;
      continue;
    }
    size_t n = std::min(first.size(), b.trace.size());
    for (size_t i = 0; i < n; i++) {
      if (first[i] != b.trace[i]) {
        error = "outputs of power-up state " + std::to_string(s) + " differ from state 0 at cycle " +
                std::to_string(i + 2);
        return false;
      }
    }
    if (first.size() != b.trace.size()) {
      error = "power-up state " + std::to_string(s) + " ran a different number of cycles";
      return false;
    }
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(7);
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  std::vector<Test> tests = {
      {"single_reads", test_single_reads, 101, nullptr},
      {"fill_reverse", test_fill_reverse, 102, nullptr},
      {"fill_random_order", test_fill_random_order, 103, nullptr},
      {"three_fills", test_three_fills, 104, nullptr},
      {"zero_port", test_zero_port, 105, nullptr},
      {"full_buffer", test_full_buffer, 106, nullptr},
      {"wrap", test_wrap, 107, nullptr},
      {"ready_stretch", test_ready_stretch, 108, nullptr},
      {"ready_random", test_ready_random, 109, nullptr},
      {"refused", test_refused, 110, nullptr},
      {"same_id", test_same_id, 111, nullptr},
      {"different_ids", test_different_ids, 112, nullptr},
      {"throughput", test_throughput, 113, nullptr},
      {"reset_traffic", test_reset_traffic, 114, nullptr},
      {"random_1", test_random, 1, nullptr},
      {"random_2", test_random, 2, nullptr},
      {"random_3", test_random, 3, nullptr},
      {"fill_in_alloc_cycle", test_fill_in_alloc_cycle, 115, nullptr},
  };
  const Test random_state = {"random_state", nullptr, 116, nullptr};

  const char* only = getenv("ROB_TEST");
  // ROB_SEED moves every test to other seeds
  const char* seed_text = getenv("ROB_SEED");
  uint64_t seed_offset = seed_text ? std::strtoull(seed_text, nullptr, 0) * 1000003ULL : 0;
  int passed = 0;
  int failed = 0;
  auto report = [&](const Test& test, const std::string& error) {
    if (error.empty()) {
      printf("PASS %s\n", test.name);
      passed++;
    } else if (test.known) {
      printf("KNOWN-FAIL %s %s (%s)\n", test.name, error.c_str(), test.known);
    } else {
      printf("FAIL %s %s\n", test.name, error.c_str());
      failed++;
    }
    fflush(stdout);
  };
  for (auto& test : tests) {
    if (only && std::string(only) != test.name) continue;
    Bench bench(context.get());
    bench.rng.seed(test.seed + seed_offset);
    test.body(bench);
    report(test, bench.error);
  }
  if (!only || std::string(only) == random_state.name) {
    std::string error;
    Test moved = random_state;
    moved.seed += seed_offset;
    run_random_state(moved, error);
    report(random_state, error);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
