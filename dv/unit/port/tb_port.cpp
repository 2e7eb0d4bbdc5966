#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <tuple>
#include <type_traits>
#include <vector>

#include "Vtb_port_top.h"
#include "verilated.h"

namespace {

constexpr int kDataWords = 32;
constexpr int kStrbWords = 4;

struct Rng {
  uint64_t s;
  explicit Rng(uint64_t seed) : s(seed * 0x9e3779b97f4a7c15ULL + 1) {}
  uint64_t next() {
    s ^= s << 13;
    s ^= s >> 7;
    s ^= s << 17;
    return s;
  }
  unsigned below(unsigned n) { return static_cast<unsigned>(next() % n); }
  bool chance(unsigned percent) { return below(100) < percent; }
};

uint32_t mix(uint64_t a, uint64_t b, uint64_t c) {
  uint64_t x = a * 0x9e3779b97f4a7c15ULL ^ (b + 0x632be59bd9b4e019ULL) * 0xbf58476d1ce4e5b9ULL ^ c * 0x94d049bb133111ebULL;
  x ^= x >> 29;
  x *= 0xbf58476d1ce4e5b9ULL;
  x ^= x >> 32;
  return static_cast<uint32_t>(x);
}

template <typename W>
void put_bits(W& wide, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<W>) {
    uint64_t mask = ((width == 64) ? ~0ULL : ((1ULL << width) - 1)) << lsb;
    wide = static_cast<W>((static_cast<uint64_t>(wide) & ~mask) | ((value << lsb) & mask));
    return;
  } else {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) wide[bit / 32] |= mask;
    else wide[bit / 32] &= ~mask;
  }
  }
}

template <typename W>
uint64_t get_bits(const W& wide, int lsb, int width) {
  if constexpr (std::is_integral_v<W>) {
    return (static_cast<uint64_t>(wide) >> lsb) & ((1ULL << width) - 1);
  } else {
    uint64_t v = 0;
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      v |= static_cast<uint64_t>((wide[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return v;
  }
}

struct Burst {
  uint64_t serial;
  unsigned id;
  uint64_t addr;
  unsigned len;
  unsigned size;
  unsigned user;
  unsigned resp;
};

uint32_t data_word(uint64_t serial, unsigned beat, unsigned word) { return mix(serial, beat, word); }
uint32_t strb_word(uint64_t serial, unsigned beat, unsigned word) { return mix(serial ^ 0x5555, beat, word + 100); }

struct Client {
  unsigned number = 0;
  bool active = true;
  std::deque<Burst> aw_queue;       // not yet accepted on AW
  std::deque<Burst> w_queue;        // W beats still to send
  unsigned w_beat = 0;
  std::deque<Burst> expect_order;   // accepted on AW, in order, waiting at the master
  std::vector<Burst> expect_b;      // waiting for B
  bool aw_offer = false;
  bool w_offer = false;
  unsigned others_granted = 0;      // grants to other clients while this one waits
  unsigned max_others = 0;
  uint64_t sent = 0;
  uint64_t completed = 0;
};

struct Failure {
  std::string text;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng(seed) {
    top = std::make_unique<Vtb_port_top>();
    up.resize(3);
    mem.resize(2);
    for (int c = 0; c < 3; c++) up[c].number = c + 1;
    for (int c = 0; c < 2; c++) mem[c].number = c + 1;
  }

  std::unique_ptr<Vtb_port_top> top;
  Rng rng;
  std::vector<Client> up;
  std::vector<Client> mem;
  std::string error;
  uint64_t cycle = 0;
  // rst_n as sampled at the last edges, newest in bit 0. The unit registers rst_n, so it is
  // quiet while bit 1 is low, and a cycle with bit 0 low is forgotten at the next edge.
  unsigned rst_history = 0;
  unsigned edges = 0;
  uint64_t serial = 1;
  unsigned offer_percent = 60;
  unsigned ready_percent = 70;
  unsigned max_len = 3;
  bool reads = true;
  bool up_enabled = true;
  bool mem_enabled = true;

  // master side models
  struct Master {
    std::deque<Burst> aw;                    // accepted at the master
    std::deque<std::vector<uint32_t>> w;     // completed bursts of data and strobes
    std::vector<uint32_t> w_current;
    unsigned w_current_beats = 0;
    std::deque<unsigned> w_beats;
    std::deque<std::pair<uint64_t, std::pair<unsigned, unsigned>>> b;  // ready cycle, id, resp
    uint64_t w_beats_total = 0;
  };
  Master up_master;
  Master mem_master;

  struct Read {
    uint64_t serial;
    unsigned id;
    unsigned len;
  };
  std::deque<Read> ring_pending;   // offered by the reader
  bool ring_offer = false;
  std::deque<Read> ring_expect;    // accepted, waiting for R
  unsigned ring_expect_beat = 0;
  std::deque<std::pair<Read, uint64_t>> ar_master;  // at the master, with ready cycle
  unsigned r_beat = 0;
  uint64_t reads_done = 0;

  void fail(const std::string& text) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + text;
  }

  Burst new_burst(unsigned user_mask) {
    Burst b;
    b.serial = serial++;
    b.id = rng.below(64);
    b.addr = (rng.next() & 0xffffffffff80ULL);
    b.len = rng.below(max_len + 1);
    b.size = 7;
    b.user = rng.below(4) & user_mask;
    b.resp = rng.chance(85) ? 0 : 2;
    return b;
  }

  void reset_models() {
    for (auto* side : {&up, &mem}) {
      for (auto& c : *side) {
        c.aw_queue.clear();
        c.w_queue.clear();
        c.w_beat = 0;
        c.expect_order.clear();
        c.expect_b.clear();
        c.aw_offer = c.w_offer = false;
        c.others_granted = 0;
      }
    }
    up_master = Master();
    mem_master = Master();
    ring_pending.clear();
    ring_expect.clear();
    ring_offer = false;
    ring_expect_beat = 0;
    ar_master.clear();
    r_beat = 0;
  }

  // client stimulus
  template <typename T>
  void drive_clients(std::vector<Client>& side, unsigned user_mask, T& aw_valid, T& w_valid, auto& aw_id,
                     auto& aw_addr, auto& aw_len, auto& aw_size, auto* aw_user, auto& w_data, auto& w_strb,
                     T& w_last, bool enabled) {
    aw_valid = 0;
    w_valid = 0;
    w_last = 0;
    for (size_t c = 0; c < side.size(); c++) {
      Client& cl = side[c];
      if (enabled && cl.active && cl.aw_queue.size() < 4 && rng.chance(offer_percent)) {
        Burst b = new_burst(user_mask);
        cl.aw_queue.push_back(b);
        cl.w_queue.push_back(b);
      }
      if (!cl.aw_offer && !cl.aw_queue.empty() && rng.chance(offer_percent)) cl.aw_offer = true;
      if (!cl.w_offer && !cl.w_queue.empty() && rng.chance(offer_percent + 30)) cl.w_offer = true;
      if (cl.aw_offer) {
        const Burst& b = cl.aw_queue.front();
        aw_valid |= 1u << c;
        put_bits(aw_id, c * 6, 6, b.id);
        put_bits(aw_addr, c * 64, 64, b.addr);
        put_bits(aw_len, c * 8, 8, b.len);
        put_bits(aw_size, c * 3, 3, b.size);
        if (aw_user) put_bits(*aw_user, c * 2, 2, b.user);
      }
      if (cl.w_offer) {
        const Burst& b = cl.w_queue.front();
        w_valid |= 1u << c;
        for (int w = 0; w < kDataWords; w++) w_data[c * kDataWords + w] = data_word(b.serial, cl.w_beat, w);
        for (int w = 0; w < kStrbWords; w++) w_strb[c * kStrbWords + w] = strb_word(b.serial, cl.w_beat, w);
        if (cl.w_beat == b.len) w_last |= 1u << c;
      }
    }
  }

  void client_handshakes(std::vector<Client>& side, unsigned aw_ready, unsigned w_ready) {
    for (size_t c = 0; c < side.size(); c++) {
      Client& cl = side[c];
      bool aw_take = cl.aw_offer && ((aw_ready >> c) & 1);
      if (((aw_ready >> c) & 1) && !cl.aw_offer) fail("aw_ready without aw_valid");
      if (aw_take) {
        for (size_t o = 0; o < side.size(); o++) {
          if (o != c && side[o].aw_offer) {
            side[o].others_granted++;
            if (side[o].others_granted > side[o].max_others) side[o].max_others = side[o].others_granted;
          }
        }
        cl.others_granted = 0;
        cl.expect_order.push_back(cl.aw_queue.front());
        cl.expect_b.push_back(cl.aw_queue.front());
        cl.aw_queue.pop_front();
        cl.aw_offer = false;
        cl.sent++;
      }
      if (cl.w_offer && ((w_ready >> c) & 1)) {
        const Burst& b = cl.w_queue.front();
        if (cl.w_beat == b.len) {
          cl.w_queue.pop_front();
          cl.w_beat = 0;
        } else {
          cl.w_beat++;
        }
        cl.w_offer = false;
      }
    }
  }

  // master side: pairs AW with completed W bursts in order and checks contents
  void master_match(Master& m, std::vector<Client>& side) {
    while (!m.aw.empty() && !m.w.empty()) {
      Burst aw = m.aw.front();
      std::vector<uint32_t> data = m.w.front();
      unsigned beats = m.w_beats.front();
      m.aw.pop_front();
      m.w.pop_front();
      m.w_beats.pop_front();
      unsigned number = aw.id >> 6;
      Client* cl = nullptr;
      for (auto& c : side) {
        if (c.number == number) cl = &c;
      }
      if (!cl) {
        fail("AW with unknown client number " + std::to_string(number));
        return;
      }
      if (cl->expect_order.empty()) {
        fail("AW at master that no client sent");
        return;
      }
      Burst e = cl->expect_order.front();
      cl->expect_order.pop_front();
      if ((aw.id & 63) != e.id || aw.addr != e.addr || aw.len != e.len || aw.size != e.size || aw.user != e.user) {
        fail("AW fields differ for client " + std::to_string(number));
        return;
      }
      if (beats != e.len + 1) {
        fail("burst has " + std::to_string(beats) + " beats, expected " + std::to_string(e.len + 1));
        return;
      }
      for (unsigned beat = 0; beat < beats; beat++) {
        for (int w = 0; w < kDataWords; w++) {
          if (data[beat * (kDataWords + kStrbWords) + w] != data_word(e.serial, beat, w)) {
            fail("W data mismatch, client " + std::to_string(number) + " beat " + std::to_string(beat));
            return;
          }
        }
        for (int w = 0; w < kStrbWords; w++) {
          if (data[beat * (kDataWords + kStrbWords) + kDataWords + w] != strb_word(e.serial, beat, w)) {
            fail("W strobe mismatch");
            return;
          }
        }
      }
      uint64_t when = cycle + 1 + rng.below(12);
      if (!m.b.empty() && m.b.back().first > when) when = m.b.back().first;
      m.b.push_back({when, {aw.id, e.resp}});
    }
  }

  void check_b(std::vector<Client>& side, unsigned b_valid, const auto& b_id, const auto& b_resp) {
    unsigned count = 0;
    for (size_t c = 0; c < side.size(); c++) {
      if (!((b_valid >> c) & 1)) continue;
      count++;
      Client& cl = side[c];
      unsigned id = static_cast<unsigned>(get_bits(b_id, c * 6, 6));
      unsigned resp = static_cast<unsigned>(get_bits(b_resp, c * 2, 2));
      bool found = false;
      for (size_t i = 0; i < cl.expect_b.size(); i++) {
        if (cl.expect_b[i].id == id) {
          if (cl.expect_b[i].resp != resp) fail("B resp differs");
          cl.expect_b.erase(cl.expect_b.begin() + i);
          cl.completed++;
          found = true;
          break;
        }
      }
      if (!found) fail("B for client " + std::to_string(c) + " id " + std::to_string(id) + " not outstanding");
    }
    if (count > 1) fail("B delivered to two clients at once");
  }

  void step(bool reset) {
    auto& t = *top;
    t.rst_n = reset ? 0 : 1;

    drive_clients(up, 3, t.up_aw_valid, t.up_w_valid, t.up_aw_id, t.up_aw_addr, t.up_aw_len, t.up_aw_size,
                  &t.up_aw_user, t.up_w_data, t.up_w_strb, t.up_w_last, up_enabled && !reset);
    std::remove_reference_t<decltype(t.up_aw_user)>* no_user = nullptr;
    drive_clients(mem, 0, t.mem_aw_valid, t.mem_w_valid, t.mem_aw_id, t.mem_aw_addr, t.mem_aw_len, t.mem_aw_size,
                  no_user, t.mem_w_data, t.mem_w_strb, t.mem_w_last, mem_enabled && !reset);

    // reader
    if (reads && mem_enabled && !reset && ring_pending.size() < 3 && rng.chance(offer_percent / 2)) {
      ring_pending.push_back({serial++, rng.below(64), rng.below(max_len + 1)});
    }
    if (!ring_offer && !ring_pending.empty() && rng.chance(offer_percent)) ring_offer = true;
    t.ring_ar_valid = ring_offer;
    if (ring_offer) {
      t.ring_ar_id = ring_pending.front().id;
      t.ring_ar_addr = ring_pending.front().serial << 7;
      t.ring_ar_len = ring_pending.front().len;
    }

    // master stimulus
    t.m_up_awready = rng.chance(ready_percent);
    t.m_up_wready = rng.chance(ready_percent);
    t.m_mem_awready = rng.chance(ready_percent);
    t.m_mem_wready = rng.chance(ready_percent);
    t.m_mem_arready = rng.chance(ready_percent);
    t.m_up_bvalid = 0;
    if (!up_master.b.empty() && up_master.b.front().first <= cycle) {
      t.m_up_bvalid = 1;
      t.m_up_bid = up_master.b.front().second.first;
      t.m_up_bresp = up_master.b.front().second.second;
    }
    t.m_mem_bvalid = 0;
    if (!mem_master.b.empty() && mem_master.b.front().first <= cycle) {
      t.m_mem_bvalid = 1;
      t.m_mem_bid = mem_master.b.front().second.first;
      t.m_mem_bresp = mem_master.b.front().second.second;
    }
    t.m_mem_rvalid = 0;
    if (!ar_master.empty() && ar_master.front().second <= cycle && rng.chance(80)) {
      const Read& r = ar_master.front().first;
      t.m_mem_rvalid = 1;
      t.m_mem_rid = r.id;
      for (int w = 0; w < kDataWords; w++) t.m_mem_rdata[w] = mix(r.serial, r_beat, w + 7);
      t.m_mem_rresp = r.serial & 2;
      t.m_mem_rlast = (r_beat == r.len);
    }

    t.clk = 0;
    t.eval();

    // sample before the edge; the first two edges may not have reset the unit yet
    bool live = edges >= 2 && (rst_history & 3) == 3;
    bool quiet = edges >= 2 && !(rst_history & 2);
    bool any_ready = t.m_up_bready || t.m_up_rready || t.m_mem_bready || t.m_mem_rready;
    bool all_ready = t.m_up_bready && t.m_up_rready && t.m_mem_bready && t.m_mem_rready;
    if ((quiet && any_ready) || (live && !all_ready)) fail("bready/rready do not follow reset");
    if (quiet && (t.m_up_awvalid || t.m_up_wvalid || t.m_mem_awvalid || t.m_mem_wvalid || t.m_mem_arvalid ||
                  t.up_aw_ready || t.up_w_ready || t.mem_aw_ready || t.mem_w_ready || t.ring_ar_ready)) {
      fail("handshake signal high in reset");
    }
    if (quiet && (t.up_b_valid || t.mem_b_valid || t.ring_r_valid)) fail("response valid in reset");
    if (t.m_up_arvalid) fail("m_up_arvalid raised");

    if (live && !reset) {
      unsigned up_aw_ready = t.up_aw_ready, up_w_ready = t.up_w_ready;
      unsigned mem_aw_ready = t.mem_aw_ready, mem_w_ready = t.mem_w_ready;
      check_b(up, t.up_b_valid, t.up_b_id, t.up_b_resp);
      check_b(mem, t.mem_b_valid, t.mem_b_id, t.mem_b_resp);
      client_handshakes(up, up_aw_ready, up_w_ready);
      client_handshakes(mem, mem_aw_ready, mem_w_ready);
      if (ring_offer && t.ring_ar_ready) {
        ring_expect.push_back(ring_pending.front());
        ring_pending.pop_front();
        ring_offer = false;
      }
      if (t.ring_r_valid) {
        if (ring_expect.empty()) {
          fail("R with no read outstanding");
        } else {
          const Read& r = ring_expect.front();
          bool ok = t.ring_r_id == r.id && t.ring_r_resp == (r.serial & 2) && t.ring_r_last == (ring_expect_beat == r.len);
          for (int w = 0; w < kDataWords; w++) ok = ok && t.ring_r_data[w] == mix(r.serial, ring_expect_beat, w + 7);
          if (!ok) fail("R beat differs");
          if (ring_expect_beat == r.len) {
            ring_expect.pop_front();
            ring_expect_beat = 0;
            reads_done++;
          } else {
            ring_expect_beat++;
          }
        }
      }
      // master handshakes
      for (auto [m, awv, awr, wv, wr] :
           {std::make_tuple(&up_master, (bool)t.m_up_awvalid, (bool)t.m_up_awready, (bool)t.m_up_wvalid,
                            (bool)t.m_up_wready),
            std::make_tuple(&mem_master, (bool)t.m_mem_awvalid, (bool)t.m_mem_awready, (bool)t.m_mem_wvalid,
                            (bool)t.m_mem_wready)}) {
        bool is_up = (m == &up_master);
        if (awv && awr) {
          Burst b{};
          b.id = is_up ? t.m_up_awid : t.m_mem_awid;
          b.addr = is_up ? t.m_up_awaddr : t.m_mem_awaddr;
          b.len = is_up ? t.m_up_awlen : t.m_mem_awlen;
          b.size = is_up ? t.m_up_awsize : t.m_mem_awsize;
          b.user = is_up ? t.m_up_awuser : 0;
          unsigned burst = is_up ? t.m_up_awburst : t.m_mem_awburst;
          if (burst != 1) fail("AWBURST is not INCR");
          m->aw.push_back(b);
        }
        if (wv && wr) {
          for (int w = 0; w < kDataWords; w++) m->w_current.push_back(is_up ? t.m_up_wdata[w] : t.m_mem_wdata[w]);
          for (int w = 0; w < kStrbWords; w++) m->w_current.push_back(is_up ? t.m_up_wstrb[w] : t.m_mem_wstrb[w]);
          m->w_current_beats++;
          m->w_beats_total++;
          if (is_up ? t.m_up_wlast : t.m_mem_wlast) {
            m->w.push_back(m->w_current);
            m->w_beats.push_back(m->w_current_beats);
            m->w_current.clear();
            m->w_current_beats = 0;
          }
        }
      }
      if (t.m_up_bvalid) up_master.b.pop_front();
      if (t.m_mem_bvalid) mem_master.b.pop_front();
      if (t.m_mem_arvalid && t.m_mem_arready) {
        if (t.m_mem_arburst != 1) fail("ARBURST is not INCR");
        if ((t.m_mem_arid >> 6) != 0) fail("read id prefix is not the ring client");
        uint64_t s = t.m_mem_araddr >> 7;
        ar_master.push_back({Read{s, static_cast<unsigned>(t.m_mem_arid & 63), t.m_mem_arlen}, cycle + 2 + rng.below(8)});
      }
      if (t.m_mem_rvalid) {
        if (t.m_mem_rlast) {
          ar_master.pop_front();
          r_beat = 0;
        } else {
          r_beat++;
        }
      }
      master_match(up_master, up);
      master_match(mem_master, mem);
    }

    t.clk = 1;
    t.eval();
    cycle++;
    rst_history = (rst_history << 1) | (reset ? 0u : 1u);
    edges++;
    if (reset) reset_models();
  }

  bool idle() const {
    for (const auto* side : {&up, &mem}) {
      for (const auto& c : *side) {
        if (!c.aw_queue.empty() || !c.w_queue.empty() || !c.expect_b.empty()) return false;
      }
    }
    return ring_pending.empty() && ring_expect.empty();
  }

  // stop new traffic and wait for everything to drain, bounded by a watchdog
  bool drain(uint64_t limit) {
    unsigned saved = offer_percent;
    for (auto* side : {&up, &mem}) {
      for (auto& c : *side) c.active = false;
    }
    bool saved_reads = reads;
    reads = false;
    uint64_t start = cycle;
    while (!idle() && error.empty()) {
      if (cycle - start > limit) {
        fail("watchdog: traffic did not drain");
        break;
      }
      step(false);
    }
    for (auto* side : {&up, &mem}) {
      for (auto& c : *side) c.active = true;
    }
    reads = saved_reads;
    offer_percent = saved;
    return error.empty();
  }

  void fairness_check(unsigned bound) {
    for (auto* side : {&up, &mem}) {
      for (auto& c : *side) {
        if (c.max_others > bound) fail("client " + std::to_string(c.number) + " waited through " +
                                       std::to_string(c.max_others) + " grants to others");
      }
    }
  }
};

using Test = std::function<std::string(uint64_t)>;

std::string run_random(uint64_t seed, bool up_on, bool mem_on, unsigned cycles) {
  Bench b(seed);
  b.up_enabled = up_on;
  b.mem_enabled = mem_on;
  b.reads = mem_on;
  for (int i = 0; i < 4; i++) b.step(true);
  for (unsigned i = 0; i < cycles && b.error.empty(); i++) {
    if (i % 2000 == 0) {
      b.ready_percent = 30 + b.rng.below(71);
      b.offer_percent = 20 + b.rng.below(81);
    }
    b.step(false);
  }
  b.drain(5000);
  b.fairness_check(up_on ? 2 : 1);
  uint64_t total = 0;
  for (auto& c : b.up) total += c.completed;
  for (auto& c : b.mem) total += c.completed;
  if (b.error.empty() && total < cycles / 40) b.fail("too few bursts completed: " + std::to_string(total));
  if (b.error.empty() && mem_on && b.reads_done < 50) b.fail("too few reads completed");
  return b.error;
}

std::string run_throughput(uint64_t seed) {
  Bench b(seed);
  b.mem_enabled = false;
  b.reads = false;
  b.ready_percent = 100;
  b.offer_percent = 100;
  b.max_len = 7;
  b.up[1].active = false;
  b.up[2].active = false;
  for (int i = 0; i < 4; i++) b.step(true);
  for (int i = 0; i < 200; i++) b.step(false);
  uint64_t start_beats = b.up_master.w_beats_total;
  const unsigned window = 2000;
  for (unsigned i = 0; i < window && b.error.empty(); i++) b.step(false);
  uint64_t beats = b.up_master.w_beats_total - start_beats;
  b.drain(2000);
  if (b.error.empty() && beats * 100 < window * 95) {
    b.fail("one client sustained " + std::to_string(beats) + " W beats in " + std::to_string(window) + " cycles");
  }
  return b.error;
}

std::string run_saturated(uint64_t seed) {
  Bench b(seed);
  b.offer_percent = 100;
  b.ready_percent = 50;
  for (int i = 0; i < 4; i++) b.step(true);
  for (int i = 0; i < 8000 && b.error.empty(); i++) b.step(false);
  b.drain(5000);
  b.fairness_check(2);
  for (auto& c : b.up) {
    if (b.error.empty() && c.completed < 200) b.fail("up client " + std::to_string(c.number) + " starved");
  }
  for (auto& c : b.mem) {
    if (b.error.empty() && c.completed < 200) b.fail("mem client " + std::to_string(c.number) + " starved");
  }
  return b.error;
}

std::string run_reset(uint64_t seed) {
  Bench b(seed);
  for (int i = 0; i < 4; i++) b.step(true);
  for (int round = 0; round < 5 && b.error.empty(); round++) {
    unsigned run = 300 + b.rng.below(700);
    for (unsigned i = 0; i < run && b.error.empty(); i++) b.step(false);
    unsigned hold = 1 + b.rng.below(3);
    for (unsigned i = 0; i < hold; i++) b.step(true);
    // the unit leaves reset at the second edge with rst_n high, and refuses everything until then
    for (int i = 0; i < 2; i++) b.step(false);
    // the first cycle after reset offers on every client at once
    std::vector<uint64_t> sent;
    for (auto& c : b.up) sent.push_back(c.sent);
    b.offer_percent = 100;
    b.step(false);
    b.offer_percent = 60;
    bool taken = false;
    for (size_t c = 0; c < b.up.size(); c++) {
      if (!b.up[c].aw_offer && b.up[c].sent == sent[c]) b.fail("client did not offer in the first cycle after reset");
      taken = taken || b.up[c].sent > sent[c];
    }
    if (b.error.empty() && !taken) b.fail("no address accepted in the first cycle after reset");
  }
  b.drain(5000);
  return b.error;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Entry {
    const char* name;
    Test test;
  };
  std::vector<Entry> tests = {
      {"up_random", [](uint64_t) { return run_random(11, true, false, 30000); }},
      {"mem_random", [](uint64_t) { return run_random(12, false, true, 30000); }},
      {"both_random", [](uint64_t) { return run_random(13, true, true, 30000); }},
      {"w_throughput", [](uint64_t) { return run_throughput(14); }},
      {"saturated_fairness", [](uint64_t) { return run_saturated(15); }},
      {"reset_mid_traffic", [](uint64_t) { return run_reset(16); }},
  };
  unsigned passed = 0, failed = 0;
  for (auto& t : tests) {
    std::string error = t.test(0);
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
