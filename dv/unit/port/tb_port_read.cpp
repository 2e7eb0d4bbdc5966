#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_port_read_top.h"
#include "verilated.h"

namespace {

#ifdef PORT_WRITE_PATH
constexpr bool kWritePath = true;
#else
constexpr bool kWritePath = false;
#endif
constexpr int kDataWords = 32;
constexpr unsigned kRing = 0, kSgl = 2, kWrp = 3;  // client numbers in the top ID bits
constexpr int kReaders = 5;
enum ReaderIndex { RING, WRP_MEM, WRP_UP, SGL_MEM, SGL_UP };
// readers of each master
const std::vector<int> kMemReaders = {RING, WRP_MEM, SGL_MEM};
const std::vector<int> kUpReaders = {WRP_UP, SGL_UP};

bool reader_live(int c) { return kWritePath || (c != WRP_MEM && c != WRP_UP); }
bool reader_up(int c) { return c == WRP_UP || c == SGL_UP; }
unsigned client_number(int c) { return c == RING ? kRing : (c == SGL_MEM || c == SGL_UP) ? kSgl : kWrp; }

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

struct Read {
  uint64_t serial;
  unsigned id;
  uint64_t addr;
  unsigned len;
  unsigned user;
};

// one reader: offers AR with unique IDs among its outstanding reads
struct Reader {
  std::string name;
  bool enabled = true;
  unsigned max_len = 0;
  std::deque<Read> offer;          // offered or waiting to be offered
  std::deque<Read> to_master;      // accepted, not yet seen at the master
  std::map<unsigned, Read> out;    // at memory, by ID
  std::map<unsigned, unsigned> beats_seen;
  uint64_t completed = 0;
  unsigned waited = 0, max_waited = 0;
};

struct Beat {
  unsigned client;  // reader index
  unsigned id;
  uint32_t data[kDataWords];
  unsigned resp;
  bool last;
};

struct Memory {
  std::vector<std::pair<unsigned, Read>> out;  // client, read
  std::map<std::pair<unsigned, unsigned>, unsigned> next_beat;
  int current = -1;  // read being returned, index into out
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng(seed), top(new Vtb_port_read_top) {
    readers[0].name = "ring";
    readers[0].max_len = 3;
    readers[1].name = "write path on m_mem";
    readers[2].name = "write path on m_up";
    readers[3].name = "walker on m_mem";
    readers[4].name = "walker on m_up";
  }

  Rng rng;
  std::unique_ptr<Vtb_port_read_top> top;
  Reader readers[kReaders];
  Memory mem, up;
  std::string error;
  uint64_t cycle = 0, serial = 1;
  // rst_n as sampled at the last edges, newest in bit 0. The unit registers rst_n, so it is
  // quiet while bit 1 is low, and a cycle with bit 0 low is forgotten at the next edge.
  unsigned rst_history = 0;
  unsigned edges = 0;
  unsigned offer_pct = 60, ar_ready_pct = 70, r_pct = 60;
  std::deque<Beat> expect_next;  // beats sent to a master in the last cycle, due at their client now
  uint64_t mem_ar = 0, up_ar = 0;

  void fail(const std::string& text) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + text;
  }

  bool id_free(const Reader& r, unsigned id) const {
    if (r.out.count(id)) return false;
    for (auto& x : r.offer)
      if (x.id == id) return false;
    for (auto& x : r.to_master)
      if (x.id == id) return false;
    return true;
  }

  void offer_reads(bool reset) {
    for (int c = 0; c < kReaders; c++) {
      Reader& r = readers[c];
      if (reset || !r.enabled || r.offer.size() >= 2 || !rng.chance(offer_pct)) continue;
      unsigned id = rng.below(64);
      for (int k = 0; k < 64 && !id_free(r, id); k++) id = (id + 1) & 63;
      if (!id_free(r, id)) continue;
      r.offer.push_back({serial++, id, (serial << 7) & 0xffffffffffULL, rng.below(r.max_len + 1),
                         reader_up(c) ? (rng.chance(50) ? 2u : 0u) : 0u});
    }
  }

  void drive(bool reset) {
    auto& t = *top;
    t.rst_n = !reset;
    offer_reads(reset);
    t.ring_ar_valid = !readers[0].offer.empty();
    if (t.ring_ar_valid) {
      t.ring_ar_id = readers[0].offer.front().id;
      t.ring_ar_addr = readers[0].offer.front().addr;
      t.ring_ar_len = readers[0].offer.front().len;
    }
    t.wmem_ar_valid = !readers[1].offer.empty();
    if (t.wmem_ar_valid) {
      t.wmem_ar_id = readers[1].offer.front().id;
      t.wmem_ar_addr = readers[1].offer.front().addr;
    }
    t.wup_ar_valid = !readers[2].offer.empty();
    if (t.wup_ar_valid) {
      t.wup_ar_id = readers[2].offer.front().id;
      t.wup_ar_addr = readers[2].offer.front().addr;
      t.wup_ar_user = readers[2].offer.front().user;
    }
    t.smem_ar_valid = !readers[3].offer.empty();
    if (t.smem_ar_valid) {
      t.smem_ar_id = readers[3].offer.front().id;
      t.smem_ar_addr = readers[3].offer.front().addr;
    }
    t.sup_ar_valid = !readers[4].offer.empty();
    if (t.sup_ar_valid) {
      t.sup_ar_id = readers[4].offer.front().id;
      t.sup_ar_addr = readers[4].offer.front().addr;
      t.sup_ar_user = readers[4].offer.front().user;
    }
    t.m_mem_arready = rng.chance(ar_ready_pct);
    t.m_up_arready = rng.chance(ar_ready_pct);
    expect_next.clear();
    respond(mem, reset, t.m_mem_rvalid, t.m_mem_rid, t.m_mem_rdata, t.m_mem_rresp, t.m_mem_rlast);
    respond(up, reset, t.m_up_rvalid, t.m_up_rid, t.m_up_rdata, t.m_up_rresp, t.m_up_rlast);
  }

  // memory returns whole bursts, choosing the next one at random
  template <typename V, typename I, typename D, typename R, typename L>
  void respond(Memory& m, bool reset, V& valid, I& rid, D& rdata, R& rresp, L& rlast) {
    valid = 0;
    if (reset || m.out.empty() || !rng.chance(r_pct)) return;
    if (m.current < 0) m.current = int(rng.below(unsigned(m.out.size())));
    auto [client, read] = m.out[m.current];
    unsigned& beat = m.next_beat[{client, read.id}];
    Beat b;
    b.client = client;
    b.id = read.id;
    b.resp = (read.serial + beat) & 3;
    b.last = beat == read.len;
    for (int w = 0; w < kDataWords; w++) b.data[w] = mix(read.serial, beat, w);
    valid = 1;
    rid = (client_number(int(client)) << 6) | read.id;
    for (int w = 0; w < kDataWords; w++) rdata[w] = b.data[w];
    rresp = b.resp;
    rlast = b.last;
    expect_next.push_back(b);
    if (b.last) {
      m.next_beat.erase({client, read.id});
      m.out.erase(m.out.begin() + m.current);
      m.current = -1;
    } else {
      beat++;
    }
  }

  template <typename I, typename D, typename R, typename L>
  void check_client(unsigned client, bool valid, const I& id, const D& data, const R& resp, const L& last,
                    const std::deque<Beat>& due) {
    const Beat* want = nullptr;
    for (auto& b : due)
      if (b.client == client) want = &b;
    if (!valid) {
      if (want) fail(readers[client].name + ": R beat not delivered one cycle after memory");
      return;
    }
    if (!want) {
      fail(readers[client].name + ": R beat not sent by memory");
      return;
    }
    bool same = unsigned(id) == want->id && unsigned(resp) == want->resp && bool(last) == want->last;
    for (int w = 0; w < kDataWords; w++) same = same && data[w] == want->data[w];
    if (!same) fail(readers[client].name + ": R beat fields");
    Reader& r = readers[client];
    auto it = r.out.find(want->id);
    if (it == r.out.end()) {
      fail(readers[client].name + ": R for an ID not outstanding");
      return;
    }
    if (want->last) {
      r.out.erase(it);
      r.completed++;
    }
  }

  // master AR must be the client's oldest accepted read, with its fields
  template <typename A>
  void check_ar(Memory& m, bool up_side, unsigned arid, uint64_t addr, unsigned len, unsigned size, unsigned burst,
                A user) {
    unsigned prefix = arid >> 6, id = arid & 63;
    int client = -1;
    if (!up_side && prefix == kRing) client = RING;
    if (!up_side && prefix == kWrp && kWritePath) client = WRP_MEM;
    if (!up_side && prefix == kSgl) client = SGL_MEM;
    if (up_side && prefix == kWrp && kWritePath) client = WRP_UP;
    if (up_side && prefix == kSgl) client = SGL_UP;
    if (client < 0) {
      fail("AR with client number " + std::to_string(prefix));
      return;
    }
    Reader& r = readers[client];
    if (r.to_master.empty()) {
      fail(r.name + ": AR at the master that the client never issued");
      return;
    }
    Read x = r.to_master.front();
    r.to_master.pop_front();
    if (x.id != id || x.addr != addr || x.len != len || size != 7 || burst != 1 || unsigned(user) != x.user)
      fail(r.name + ": AR fields at the master");
    r.out[x.id] = x;
    m.out.push_back({unsigned(client), x});
  }

  void sample(bool reset) {
    auto& t = *top;
    // the first two edges may not have reset the unit yet
    bool live = edges >= 2 && (rst_history & 3) == 3;
    if (edges >= 2 && !(rst_history & 2)) {
      if (t.ring_ar_ready || t.wmem_ar_ready || t.wup_ar_ready || t.smem_ar_ready || t.sup_ar_ready ||
          t.m_mem_arvalid || t.m_up_arvalid || t.ring_r_valid || t.wmem_r_valid || t.wup_r_valid ||
          t.smem_r_valid || t.sup_r_valid || t.m_mem_rready || t.m_up_rready)
        fail("valid or ready high in reset");
    }
    if (reset || !live) return;
    if (!t.m_mem_rready || !t.m_up_rready) fail("R refused");
    if (!kWritePath && (t.wmem_ar_ready || t.wup_ar_ready || t.wmem_r_valid || t.wup_r_valid))
      fail("write-path reader active in the read-only build");
    // arbitration: at most one grant per master and cycle, and a waiting reader counts the grants to others
    bool offered[kReaders] = {bool(t.ring_ar_valid), bool(t.wmem_ar_valid), bool(t.wup_ar_valid),
                              bool(t.smem_ar_valid), bool(t.sup_ar_valid)};
    bool ready[kReaders] = {bool(t.ring_ar_ready), bool(t.wmem_ar_ready), bool(t.wup_ar_ready),
                            bool(t.smem_ar_ready), bool(t.sup_ar_ready)};
    for (const auto* side : {&kMemReaders, &kUpReaders}) {
      int grants = 0;
      for (int c : *side) grants += offered[c] && ready[c];
      if (grants > 1) fail("two AR grants in one cycle on one master");
      for (int c : *side) {
        Reader& r = readers[c];
        bool granted = offered[c] && ready[c];
        if (!offered[c] || granted) r.waited = 0;
        else if (grants) r.max_waited = std::max(r.max_waited, ++r.waited);
      }
    }
    for (int c = 0; c < kReaders; c++) {
      if (offered[c] && ready[c]) {
        readers[c].to_master.push_back(readers[c].offer.front());
        readers[c].offer.pop_front();
      }
    }
    if (t.m_mem_arvalid && t.m_mem_arready) {
      mem_ar++;
      check_ar(mem, false, t.m_mem_arid, t.m_mem_araddr, t.m_mem_arlen, t.m_mem_arsize, t.m_mem_arburst, 0u);
    }
    if (t.m_up_arvalid && t.m_up_arready) {
      up_ar++;
      check_ar(up, true, t.m_up_arid, t.m_up_araddr, t.m_up_arlen, t.m_up_arsize, t.m_up_arburst, t.m_up_aruser);
    }
  }

  void step(bool reset = false) {
    auto& t = *top;
    std::deque<Beat> due = expect_next;
    drive(reset);
    t.clk = 0;
    t.eval();
    bool live = edges >= 2 && (rst_history & 3) == 3;
    sample(reset);
    if (!reset && live) {
      check_client(0, t.ring_r_valid, t.ring_r_id, t.ring_r_data, t.ring_r_resp, t.ring_r_last, due);
      check_client(1, t.wmem_r_valid, t.wmem_r_id, t.wmem_r_data, t.wmem_r_resp, t.wmem_r_last, due);
      check_client(2, t.wup_r_valid, t.wup_r_id, t.wup_r_data, t.wup_r_resp, t.wup_r_last, due);
      check_client(3, t.smem_r_valid, t.smem_r_id, t.smem_r_data, t.smem_r_resp, t.smem_r_last, due);
      check_client(4, t.sup_r_valid, t.sup_r_id, t.sup_r_data, t.sup_r_resp, t.sup_r_last, due);
    }
    t.clk = 1;
    t.eval();
    cycle++;
    rst_history = (rst_history << 1) | (reset ? 0u : 1u);
    edges++;
  }

  void reset_all() {
    for (auto& r : readers) {
      r.offer.clear();
      r.to_master.clear();
      r.out.clear();
      r.waited = 0;
    }
    mem = Memory();
    up = Memory();
    expect_next.clear();
    for (int i = 0; i < 4; i++) step(true);
  }

  bool drained() const {
    for (int c = 0; c < kReaders; c++) {
      if (!reader_live(c)) continue;
      const Reader& r = readers[c];
      if (!r.offer.empty() || !r.to_master.empty() || !r.out.empty()) return false;
    }
    return mem.out.empty() && up.out.empty() && expect_next.empty();
  }

  void drain() {
    unsigned keep = offer_pct;
    offer_pct = 0;
    for (int i = 0; i < 5000 && !drained(); i++) step();
    if (!drained()) fail("reads did not drain");
    offer_pct = keep;
    if (!kWritePath) {
      readers[1].offer.clear();
      readers[2].offer.clear();
    }
  }
};

std::string run_random(uint64_t seed) {
  Bench b(seed);
  b.reset_all();
  for (int phase = 0; phase < 4 && b.error.empty(); phase++) {
    b.offer_pct = 30 + 20 * phase;
    b.ar_ready_pct = 90 - 20 * phase;
    b.r_pct = 40 + 15 * phase;
    for (int i = 0; i < 3000 && b.error.empty(); i++) b.step();
  }
  b.drain();
  uint64_t wanted = 200;
  if (b.error.empty() && b.readers[0].completed < wanted) b.fail("few ring reads");
  if (kWritePath && b.error.empty() && (b.readers[1].completed < wanted || b.readers[2].completed < wanted))
    b.fail("few write-path reads");
  if (b.error.empty() && (b.readers[3].completed < wanted || b.readers[4].completed < wanted)) b.fail("few walker reads");
  return b.error;
}

// every reader always offering and every ready high: one AR per cycle on each master, and no reader waits
// through more grants than its master has other readers
std::string run_saturated(uint64_t seed) {
  Bench b(seed);
  b.reset_all();
  b.offer_pct = 100;
  b.ar_ready_pct = 100;
  b.r_pct = 100;
  // one-beat ring reads, so that memory returns R as fast as AR arrives
  b.readers[0].max_len = 0;
  for (int i = 0; i < 200; i++) b.step();
  uint64_t mem_start = b.mem_ar, up_start = b.up_ar;
  for (int i = 0; i < 1000; i++) b.step();
  uint64_t mem_rate = b.mem_ar - mem_start, up_rate = b.up_ar - up_start;
  b.drain();
  if (mem_rate < 950) b.fail("m_mem AR " + std::to_string(mem_rate) + " in 1,000 cycles");
  if (up_rate < 950) b.fail("m_up AR " + std::to_string(up_rate) + " in 1,000 cycles");
  for (const auto* side : {&kMemReaders, &kUpReaders}) {
    unsigned live = 0;
    for (int c : *side) live += reader_live(c);
    for (int c : *side) {
      if (!reader_live(c)) continue;
      if (b.readers[c].max_waited > live - 1)
        b.fail(b.readers[c].name + " waited through " + std::to_string(b.readers[c].max_waited) + " grants");
      if (b.readers[c].completed < 100) b.fail(b.readers[c].name + " starved");
    }
  }
  return b.error;
}

// the walker's readers alone, with the others silent, on both masters
std::string run_walker_alone(uint64_t seed) {
  Bench b(seed);
  b.reset_all();
  for (int c : {RING, WRP_MEM, WRP_UP}) b.readers[c].enabled = false;
  b.offer_pct = 70;
  b.r_pct = 70;
  for (int i = 0; i < 3000 && b.error.empty(); i++) b.step();
  b.drain();
  if (b.error.empty() && (b.readers[SGL_MEM].completed < 500 || b.readers[SGL_UP].completed < 500))
    b.fail("walker reads did not flow alone");
  return b.error;
}

std::string run_reset(uint64_t seed) {
  Bench b(seed);
  for (int round = 0; round < 4 && b.error.empty(); round++) {
    b.reset_all();
    b.offer_pct = 80;
    for (int i = 0; i < 300 + 50 * round && b.error.empty(); i++) b.step();
  }
  b.reset_all();
  b.drain();
  return b.error;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Entry {
    std::string name;
    std::function<std::string()> test;
  };
  std::vector<Entry> tests = {
      {"read_random_seed1", [] { return run_random(1); }},
      {"read_random_seed2", [] { return run_random(2); }},
      {"read_random_seed3", [] { return run_random(3); }},
      {"read_saturated", [] { return run_saturated(4); }},
      {"read_reset", [] { return run_reset(5); }},
      {"read_walker_alone", [] { return run_walker_alone(6); }},
  };
  int passed = 0, failed = 0;
  for (auto& t : tests) {
    std::string error = t.test();
    if (error.empty()) {
      printf("PASS %s\n", t.name.c_str());
      passed++;
    } else {
      printf("FAIL %s %s\n", t.name.c_str(), error.c_str());
      failed++;
    }
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
