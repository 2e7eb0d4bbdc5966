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

#include "Vtb_sub_top.h"

namespace {

constexpr int kDrives = 8;
constexpr int kQueues = 16;
constexpr int kTags = 1024;
constexpr int kAdminDepth = 8;

// bit access on Verilator wide values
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

using Bytes = std::vector<uint8_t>;

void put_le(Bytes& b, int at, int n, uint64_t v) {
  for (int i = 0; i < n; i++) b[at + i] = uint8_t(v >> (8 * i));
}

struct Command {
  int tag, generation, drive, opcode;
  uint32_t nsid;
  uint64_t slba;
  int nlb, offset, length;
  bool sgl = false;
};

struct ReadExpect {
  int id;
  int beats;
  int received = 0;
  std::vector<Bytes> data;
  std::vector<std::vector<bool>> check;  // per 8-byte word
  std::vector<int> resp;
};

class Bench {
 public:
  Bench(uint32_t seed, std::string name) : rng_(seed), name_(std::move(name)) {
    ctx_.randReset(0);
    top_ = new Vtb_sub_top(&ctx_);
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  // knobs
  double p_reserve = 0.3, p_command = 0.5, p_head = 0.05, p_read = 0.15, p_admin = 0.02, p_admin_head = 0.02;
  double p_rdata_ready = 0.8, p_aw_ready = 0.7, p_w_ready = 0.7;
  int b_delay_max = 20;
  bool traffic = true;
  bool admin_prefer_room = false;
  bool draining = false;

  std::mt19937_64 rng_;
  std::string name_;
  std::string failure;
  uint64_t cycle = 0;
  uint64_t since_reset = 0;

  // configuration
  uint64_t aperture = 0;
  bool enable[kDrives] = {};
  int depth[kDrives] = {};
  uint64_t sq_db[kDrives] = {}, asq_db[kDrives] = {};

  // queue model
  int tail[kDrives] = {}, head[kDrives] = {}, reserved[kDrives] = {};
  int admin_tail[kDrives] = {}, admin_head[kDrives] = {};
  Bytes sq[kDrives][128];
  uint64_t sq_version[kDrives][128] = {};
  int sq_tag[kDrives][128] = {};
  Bytes asq[kDrives][kAdminDepth];
  uint64_t asq_version[kDrives][kAdminDepth] = {};
  bool tag_live[kTags] = {};
  Command tag_cmd[kTags];
  uint64_t tag_version[kTags] = {};
  // a drive reads only entries behind a doorbell, so an entry is checked once a doorbell covers it
  uint64_t published[kDrives] = {};
  uint64_t tag_entry_version[kTags] = {};
  uint64_t version = 1;
  int generation[kTags] = {};

  // stimulus state
  bool cmd_busy = false;
  Command cmd_cur{};
  bool admin_busy = false;
  int admin_drive = 0;
  Bytes admin_entry;
  bool read_busy = false;
  uint64_t read_word = 0;
  ReadExpect read_pending;
  std::deque<ReadExpect> reads;
  int next_read_id = 0;

  // doorbell slave
  std::deque<std::pair<uint64_t, int>> aw_q;  // address, id, with size/len/user checked at accept
  std::deque<std::pair<std::vector<uint32_t>, std::vector<uint32_t>>> w_q;
  bool outstanding[kQueues] = {};
  std::deque<std::pair<uint64_t, int>> b_sched;  // cycle, id
  int last_rung[kQueues];
  bool rung_any[kQueues] = {};
  uint64_t doorbells = 0;
  uint64_t beats_seen = 0;
  uint64_t sgl_entries_read = 0;
  uint64_t grants = 0;

  // idle model: the unit's own view of the last cycle, and commands still in its two-stage write
  bool quiet_last = false;
  bool command_taken[2] = {};
  uint64_t idle_rises = 0;
  bool idle_seen = false;

  bool fail(const std::string& why) {
    if (failure.empty()) failure = "cycle " + std::to_string(cycle) + ": " + why;
    return false;
  }

  int rnd(int n) { return int(rng_() % uint64_t(n)); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  int occupied(int d) const { return (tail[d] - head[d] + depth[d]) % depth[d]; }
  int admin_occupied(int d) const { return (admin_tail[d] - admin_head[d] + kAdminDepth) % kAdminDepth; }
  int queue_of(uint64_t addr) const {
    for (int d = 0; d < kDrives; d++) {
      if (enable[d] && addr == (sq_db[d] << 2)) return d;
      if (enable[d] && addr == (asq_db[d] << 2)) return d + kDrives;
    }
    return -1;
  }

  void configure(int d, bool en, int dep) {
    enable[d] = en;
    depth[d] = dep;
    tail[d] = head[d] = reserved[d] = admin_tail[d] = admin_head[d] = 0;
    // a disabled drive's doorbells restart from zero
    if (!en) {
      rung_any[d] = rung_any[d + kDrives] = false;
      last_rung[d] = last_rung[d + kDrives] = 0;
    }
    for (int e = 0; e < 128; e++) sq_version[d][e] = 0;
    published[d] = 0;
    for (int e = 0; e < kAdminDepth; e++) asq_version[d][e] = 0;
  }

  void random_config() {
    aperture = rng_() & ((uint64_t(1) << 37) - 1);
    for (int d = 0; d < kDrives; d++) {
      int choice = rnd(4);
      int dep = choice == 0 ? 2 + rnd(4) : choice == 1 ? 128 : 2 + rnd(127);
      configure(d, true, dep);
      sq_db[d] = (0x40000000ull + d * 0x10000 + rnd(32) * 4) >> 2;
      asq_db[d] = (0x40008000ull + d * 0x10000 + rnd(32) * 4) >> 2;
    }
  }

  void apply_config() {
    top_->aperture_base = aperture;
    top_->drive_enable = 0;
    for (int d = 0; d < kDrives; d++) {
      if (enable[d]) top_->drive_enable |= 1u << d;
      top_->drive_depth_m1[d] = depth[d] - 1;
      top_->drive_sq_doorbell[d] = sq_db[d];
      top_->drive_asq_doorbell[d] = asq_db[d];
    }
  }

  void reset_models() {
    for (int d = 0; d < kDrives; d++) configure(d, enable[d], depth[d]);
    for (int t = 0; t < kTags; t++) tag_live[t] = false;
    cmd_busy = admin_busy = read_busy = false;
    reads.clear();
    aw_q.clear();
    w_q.clear();
    b_sched.clear();
    for (int q = 0; q < kQueues; q++) {
      outstanding[q] = false;
      rung_any[q] = false;
      last_rung[q] = 0;
    }
    since_reset = 0;
    command_taken[0] = command_taken[1] = false;
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    clear_inputs();
    for (int i = 0; i < cycles; i++) step_clock();
    // the unit registers rst_n, so its reset ends two edges after rst_n rises
    top_->rst_n = 1;
    step_clock();
    step_clock();
    reset_models();

    // the second edge closes the unit's first cycle out of reset, in which nothing was offered
    if (top_->idle) fail("idle high after a reset cycle");
    quiet_last = true;
    idle_seen = false;
  }

  // work held at the start of a cycle: a command in its write, an aperture read being served, a
  // doorbell due, in progress or waiting for its B
  bool holds_work() const {
    if (command_taken[0] || command_taken[1] || !reads.empty() || !aw_q.empty() || !w_q.empty()) return true;
    for (int q = 0; q < kQueues; q++) {
      int d = q % kDrives;
      int t = q < kDrives ? tail[d] : admin_tail[d];
      if (outstanding[q] || (enable[d] && t != (rung_any[q] ? last_rung[q] : 0))) return true;
    }
    return false;
  }

  void clear_inputs() {
    top_->reserve_valid = 0;
    top_->command_valid = 0;
    top_->head_valid = 0;
    top_->admin_valid = 0;
    top_->read_valid = 0;
    top_->rdata_ready = 0;
    top_->aw_ready = 0;
    top_->w_ready = 0;
    top_->b_valid = 0;
  }

  void step_clock() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    cycle++;
  }

  // expected entry of an I/O command
  Bytes sqe_of(const Command& c) {
    Bytes b(64, 0);
    uint32_t cid = (uint32_t(c.generation) << 10) | uint32_t(c.tag);
    put_le(b, 0, 4, uint32_t(c.opcode) | (cid << 16));
    put_le(b, 4, 4, c.nsid);
    uint64_t window = (aperture << 27) + (uint64_t(c.tag) << 17);
    put_le(b, 24, 8, window + c.offset);
    int first = c.offset >> 12, last = (c.offset + c.length - 1) >> 12;
    int pages = last - first + 1;
    uint64_t prp2 = 0;
    if (pages == 2) prp2 = window + (uint64_t(first + 1) << 12);
    if (pages >= 3) prp2 = (aperture << 27) + (uint64_t(1016 + c.tag / 128) << 17) + 0x10000 + 0x8000 + (c.tag % 128) * 256;
    if (c.sgl) {
      b[1] |= 0x40;
      put_le(b, 32, 4, uint32_t(c.length));
    } else {
      put_le(b, 32, 8, prp2);
    }
    put_le(b, 40, 8, c.slba);
    put_le(b, 48, 4, uint32_t(c.nlb));
    return b;
  }

  uint64_t list_entry(const Command& c, int i) {
    int first = c.offset >> 12, last = (c.offset + c.length - 1) >> 12;
    int pages = last - first + 1;
    if (i >= pages - 1) return 0;
    return (aperture << 27) + (uint64_t(c.tag) << 17) + (uint64_t(first + 1 + i) << 12);
  }

  Command random_command(int d) {
    Command c{};
    int tag;
    do tag = rnd(kTags); while (tag_live[tag]);
    c.tag = tag;
    c.generation = generation[tag];
    c.drive = d;
    c.opcode = 2;
    c.nsid = uint32_t(rng_());
    c.slba = rng_();
    int kind = rnd(4);
    int span = kind == 0 ? 512 * (1 + rnd(8)) : kind == 1 ? 4096 * (1 + rnd(2)) : kind == 2 ? 4096 * (3 + rnd(30)) : 512 * (1 + rnd(256));
    if (span > 131072) span = 131072;
    int offset = 512 * rnd((131072 - span) / 512 + 1);
    if (tag >= 1016 && offset + span > 65536) {
      span = std::min(span, 65536);
      offset = 512 * rnd((65536 - span) / 512 + 1);
    }
    c.offset = offset;
    c.length = span;
    c.nlb = span / 512 - 1;
    c.sgl = rnd(4) == 0;
    return c;
  }

  void put_command(const Command& c) {
    auto& w = top_->command_data;
    put_bits(w, 0, 18, uint64_t(c.length));
    put_bits(w, 18, 17, uint64_t(c.offset));
    put_bits(w, 35, 16, uint64_t(c.nlb));
    put_bits(w, 51, 64, c.slba);
    put_bits(w, 115, 32, c.nsid);
    put_bits(w, 147, 8, uint64_t(c.opcode));
    put_bits(w, 155, 3, uint64_t(c.drive));
    put_bits(w, 158, 6, uint64_t(c.generation));
    put_bits(w, 164, 10, uint64_t(c.tag));
    put_bits(w, 174, 1, uint64_t(c.sgl));
  }

  // aperture read of a drive region, expectations taken at acceptance
  uint64_t chunk_base(int chunk) const { return (uint64_t(1016 + chunk) << 17) + 0x10000; }

  void make_read(uint64_t offset, int beats, int drive) {
    read_pending = ReadExpect{};
    read_pending.id = next_read_id++ & 0xff;
    read_pending.beats = beats;
    read_word = (uint64_t(read_pending.id) << 38) | (uint64_t(drive) << 35) | (offset << 8) | uint64_t(beats - 1);
    read_busy = true;
  }

  void expect_read() {
    uint64_t offset = (read_word >> 8) & ((uint64_t(1) << 27) - 1);
    int beats = read_pending.beats;
    for (int k = 0; k < beats; k++) {
      uint64_t a = (offset & ~uint64_t(127)) + uint64_t(k) * 128;
      int tag = int(a >> 17);
      int chunk = tag - 1016;
      uint32_t co = uint32_t(a & 0xffff);
      Bytes data(128, 0);
      std::vector<bool> check(16, false);
      int resp = 0;
      if (chunk < 0 || !(a & 0x10000)) {
        resp = 2;
        for (int j = 0; j < 16; j++) check[j] = true;
      } else if (co < 0x2000) {
        for (int h = 0; h < 2; h++) {
          int e = int(co >> 6) + h;
          if (e < depth[chunk] && sq_version[chunk][e] && sq_version[chunk][e] <= published[chunk] && e != tail[chunk] && ((e - head[chunk] + depth[chunk]) % depth[chunk]) < occupied(chunk)) {
            for (int i = 0; i < 64; i++) data[h * 64 + i] = sq[chunk][e][i];
            for (int j = 0; j < 8; j++) check[h * 8 + j] = true;
            if (sq[chunk][e][1] & 0x40) sgl_entries_read++;
          }
        }
      } else if (co >= 0x3000 && co < 0x3200) {
        for (int h = 0; h < 2; h++) {
          int e = int((co - 0x3000) >> 6) + h;
          if (asq_version[chunk][e] && ((e - admin_head[chunk] + kAdminDepth) % kAdminDepth) < admin_occupied(chunk)) {
            for (int i = 0; i < 64; i++) data[h * 64 + i] = asq[chunk][e][i];
            for (int j = 0; j < 8; j++) check[h * 8 + j] = true;
          }
        }
      } else if (co >= 0x8000) {
        int t = chunk * 128 + int((co - 0x8000) >> 8);
        int half = (co >> 7) & 1;
        if (tag_live[t] && tag_entry_version[t] <= published[tag_cmd[t].drive]) {
          for (int j = 0; j < 16; j++) {
            put_le(data, j * 8, 8, list_entry(tag_cmd[t], half * 16 + j));
            check[j] = true;
          }
        }
      } else {
        resp = 2;
        for (int j = 0; j < 16; j++) check[j] = true;
      }
      read_pending.data.push_back(data);
      read_pending.check.push_back(check);
      read_pending.resp.push_back(resp);
    }
    reads.push_back(read_pending);
  }

  void random_read() {
    std::vector<int> live;
    for (int d = 0; d < kDrives; d++)
      if (enable[d]) live.push_back(d);
    if (live.empty()) return;
    int d = live[rnd(int(live.size()))];
    int kind = rnd(3);
    if (kind == 0) {
      int e = rnd(depth[d]) & ~1;
      int beats = 1 + rnd(std::min(4, (depth[d] - e + 1) / 2));
      make_read(chunk_base(d) + uint64_t(e) * 64, beats, d);
    } else if (kind == 1) {
      int e = rnd(4) * 2;
      make_read(chunk_base(d) + 0x3000 + uint64_t(e) * 64, 1 + rnd(4 - e / 2), d);
    } else {
      std::vector<int> tags;
      for (int t = 0; t < kTags; t++)
        if (tag_live[t] && tag_cmd[t].drive == d) tags.push_back(t);
      if (tags.empty()) return;
      int t = tags[rnd(int(tags.size()))];
      uint64_t off = chunk_base(t / 128) + 0x8000 + uint64_t(t % 128) * 256;
      int half = rnd(2);
      make_read(off + half * 128, half ? 1 : 1 + rnd(2), d);
    }
  }

  // one cycle: drive inputs, settle, sample handshakes, clock, update models
  bool cycle_once() {
    if (!failure.empty()) return false;
    since_reset++;

    // reservation probe for one cycle
    int res_drive = -1;
    top_->reserve_valid = 0;
    if (traffic && chance(p_reserve)) {
      res_drive = rnd(kDrives);
      top_->reserve_valid = 1;
      top_->reserve_drive = res_drive;
    }

    // command
    if (!cmd_busy && traffic && chance(p_command)) {
      std::vector<int> cand;
      for (int d = 0; d < kDrives; d++)
        if (enable[d] && reserved[d] > 0) cand.push_back(d);
      if (!cand.empty()) {
        cmd_cur = random_command(cand[rnd(int(cand.size()))]);
        cmd_busy = true;
        tag_live[cmd_cur.tag] = true;  // claimed so no other command picks it
      }
    }
    top_->command_valid = cmd_busy;
    if (cmd_busy) put_command(cmd_cur);

    // head update
    int head_drive = -1, head_value = 0, head_admin = 0;
    top_->head_valid = 0;
    if ((traffic || draining) && chance(p_head + p_admin_head)) {
      int d = rnd(kDrives);
      if (chance(p_head / (p_head + p_admin_head))) {
        if (enable[d] && occupied(d) > 0) {
          head_drive = d;
          head_value = (head[d] + 1 + rnd(occupied(d))) % depth[d];
        }
      } else if (enable[d] && admin_occupied(d) > 0) {
        head_drive = d;
        head_admin = 1;
        head_value = (admin_head[d] + 1 + rnd(admin_occupied(d))) % kAdminDepth;
      }
      if (head_drive >= 0) {
        top_->head_valid = 1;
        top_->head_data = (uint32_t(head_drive) << 8) | (uint32_t(head_admin) << 7) | uint32_t(head_value);
      }
    }

    // admin entry
    if (!admin_busy && traffic && chance(p_admin)) {
      admin_drive = rnd(kDrives);
      if (admin_prefer_room) {
        for (int i = 0; i < kDrives && admin_occupied(admin_drive) == kAdminDepth - 1; i++) admin_drive = (admin_drive + 1) % kDrives;
      }
      if (enable[admin_drive]) {
        admin_entry.assign(64, 0);
        for (auto& x : admin_entry) x = uint8_t(rng_());
        admin_busy = true;
      }
    }
    top_->admin_valid = admin_busy;
    if (admin_busy) {
      for (int i = 0; i < 64; i++) put_bits(top_->admin_data, i * 8, 8, admin_entry[i]);
      put_bits(top_->admin_data, 512, 3, uint64_t(admin_drive));
    }

    // aperture read
    if (!read_busy && traffic && chance(p_read)) random_read();
    top_->read_valid = read_busy;
    top_->read_data = read_word;

    top_->rdata_ready = chance(p_rdata_ready);
    top_->aw_ready = chance(p_aw_ready);
    top_->w_ready = chance(p_w_ready);
    top_->b_valid = 0;
    if (!b_sched.empty() && b_sched.front().first <= cycle) {
      top_->b_valid = 1;
      top_->b_id = b_sched.front().second;
    }

    top_->clk = 0;
    top_->eval();

    // reservation check against the model
    if (res_drive >= 0) {
      int d = res_drive;
      bool room = enable[d] && occupied(d) + reserved[d] < depth[d] - 1;
      bool ready = top_->reserve_ready;
      if (ready && !room) return fail("reservation granted on drive " + std::to_string(d) + " without room");
      if (!ready && room && since_reset > 2) return fail("reservation refused on drive " + std::to_string(d) + " with room");
    }
    bool quiet = !holds_work() && !top_->reserve_valid && !top_->command_valid && !top_->head_valid &&
                 !top_->admin_valid && !top_->read_valid && !top_->b_valid && !top_->rdata_valid &&
                 !top_->aw_valid && !top_->w_valid;
    bool res_fire = res_drive >= 0 && top_->reserve_ready;
    bool cmd_fire = cmd_busy && top_->command_ready;
    bool head_fire = head_drive >= 0 && top_->head_ready;
    if (head_drive >= 0 && !top_->head_ready && since_reset > 2) return fail("sq_head not accepted");
    bool admin_fire = admin_busy && top_->admin_ready;
    if (admin_busy) {
      bool room = admin_occupied(admin_drive) < kAdminDepth - 1;
      if (admin_fire && !room) return fail("admin entry accepted into a full admin SQ");
      if (!top_->admin_ready && room && since_reset > 2) return fail("admin entry refused with room");
    }
    bool read_fire = read_busy && top_->read_ready;
    bool rdata_fire = top_->rdata_valid && top_->rdata_ready;
    bool aw_fire = top_->aw_valid && top_->aw_ready;
    bool w_fire = top_->w_valid && top_->w_ready;
    if (aw_fire) {
      if (top_->aw_len != 0 || top_->aw_size != 2 || top_->aw_user != 0) return fail("doorbell AW fields");
      aw_q.push_back({top_->aw_addr, top_->aw_id});
    }
    if (w_fire) {
      std::vector<uint32_t> data(32), strb(4);
      for (int i = 0; i < 32; i++) data[i] = top_->w_data[i];
      for (int i = 0; i < 4; i++) strb[i] = top_->w_strb[i];
      if (!top_->w_last) return fail("doorbell W without last");
      w_q.push_back({data, strb});
    }
    Bytes beat;
    int beat_id = 0, beat_resp = 0, beat_last = 0;
    if (rdata_fire) {
      beat.resize(128);
      for (int i = 0; i < 128; i++) beat[i] = uint8_t(get_bits(top_->rdata, 3 + i * 8, 8));
      beat_id = int(get_bits(top_->rdata, 1027, 8));
      beat_resp = int(get_bits(top_->rdata, 1, 2));
      beat_last = int(get_bits(top_->rdata, 0, 1));
    }

    top_->clk = 1;
    top_->eval();
    cycle++;

    // model updates in handshake order of this cycle
    if (head_fire) {
      if (head_admin) admin_head[head_drive] = head_value;
      else {
        for (int e = head[head_drive]; e != head_value; e = (e + 1) % depth[head_drive]) tag_live[sq_tag[head_drive][e]] = false;
        head[head_drive] = head_value;
      }
    }
    if (res_fire) {
      reserved[res_drive]++;
      grants++;
    }
    if (cmd_fire) {
      int d = cmd_cur.drive;
      int e = tail[d];
      sq[d][e] = sqe_of(cmd_cur);
      sq_version[d][e] = version++;
      tag_entry_version[cmd_cur.tag] = sq_version[d][e];
      sq_tag[d][e] = cmd_cur.tag;
      tag_cmd[cmd_cur.tag] = cmd_cur;
      tag_version[cmd_cur.tag] = version++;
      generation[cmd_cur.tag] = (generation[cmd_cur.tag] + 1) & 63;
      tail[d] = (e + 1) % depth[d];
      reserved[d]--;
      cmd_busy = false;
    }
    if (admin_fire) {
      int d = admin_drive;
      // admin entries are stored as they arrive; their CIDs are set by the sender
      asq[d][admin_tail[d]] = admin_entry;
      asq_version[d][admin_tail[d]] = version++;
      admin_tail[d] = (admin_tail[d] + 1) % kAdminDepth;
      admin_busy = false;
    }
    if (read_fire) {
      expect_read();
      read_busy = false;
    }
    if (rdata_fire && !check_beat(beat, beat_id, beat_resp, beat_last)) return false;
    if (top_->b_valid) {
      int id = top_->b_id;
      b_sched.pop_front();
      if (id < kQueues) outstanding[id] = false;
    }
    while (!aw_q.empty() && !w_q.empty() && !check_doorbell()) return false;

    // idle is set at the end of the second quiet cycle in a row, and only then
    bool idle_due = quiet && quiet_last;
    if (top_->idle != idle_due)
      return fail(std::string("idle ") + (top_->idle ? "high" : "low") + " after " +
                  (idle_due ? "two quiet cycles" : "a cycle with work or a transfer"));
    if (top_->idle && !idle_seen) idle_rises++;
    idle_seen = top_->idle;
    quiet_last = quiet;
    command_taken[1] = command_taken[0];
    command_taken[0] = cmd_fire;
    return true;
  }

  bool check_beat(const Bytes& beat, int id, int resp, int last) {
    beats_seen++;
    if (reads.empty()) return fail("read beat with no read outstanding");
    ReadExpect& r = reads.front();
    if (id != r.id) return fail("read beat id");
    int k = r.received++;
    if (resp != r.resp[k]) return fail("read beat resp");
    if (last != (r.received == r.beats)) return fail("read beat last");
    for (int j = 0; j < 16; j++) {
      if (!r.check[k][j]) continue;
      for (int i = 0; i < 8; i++) {
        if (beat[j * 8 + i] != r.data[k][j * 8 + i]) {
          char msg[160];
          snprintf(msg, sizeof msg, "read data mismatch beat %d word %d byte %d got %02x want %02x", k, j, i, beat[j * 8 + i], r.data[k][j * 8 + i]);
          return fail(msg);
        }
      }
    }
    if (r.received == r.beats) reads.pop_front();
    return true;
  }

  bool check_doorbell() {
    auto aw = aw_q.front();
    auto w = w_q.front();
    aw_q.pop_front();
    w_q.pop_front();
    int q = queue_of(aw.first);
    if (q < 0) return fail("doorbell to unknown address");
    if (outstanding[q]) return fail("second doorbell outstanding on queue " + std::to_string(q));
    outstanding[q] = true;
    int lane = int((aw.first >> 2) & 31);
    for (int i = 0; i < 4; i++) {
      uint32_t want = (lane / 8 == i) ? (0xfu << ((lane % 8) * 4)) : 0;
      if (w.second[i] != want) return fail("doorbell strobes");
    }
    uint32_t value = w.first[lane];
    int limit = q < kDrives ? depth[q] : kAdminDepth;
    if (value >= uint32_t(limit)) return fail("doorbell value beyond depth");
    last_rung[q] = int(value);
    if (q < kDrives) {
      int newest = (int(value) + depth[q] - 1) % depth[q];
      published[q] = std::max(published[q], sq_version[q][newest]);
    }
    rung_any[q] = true;
    doorbells++;
    b_sched.push_back({cycle + 1 + rnd(b_delay_max + 1), aw.second});
    return true;
  }

  bool run(int cycles) {
    for (int i = 0; i < cycles; i++)
      if (!cycle_once()) return false;
    return true;
  }

  // stop traffic, let doorbells and reads finish, then every queue's last doorbell must carry its tail
  bool drain(int limit) {
    traffic = false;
    draining = true;
    if (p_admin_head == 0) p_admin_head = 0.05;
    for (int i = 0; i < limit; i++) {
      if (!cycle_once()) return false;
      bool idle = !cmd_busy && !admin_busy && !read_busy && reads.empty() && aw_q.empty() && w_q.empty() && b_sched.empty();
      bool settled = true;
      for (int q = 0; q < kQueues; q++) {
        int d = q % kDrives;
        int t = q < kDrives ? tail[d] : admin_tail[d];
        if (enable[d] && t != (rung_any[q] ? last_rung[q] : 0)) settled = false;
      }
      if (idle && settled && i > 64) {
        traffic = true;
        draining = false;
        return true;
      }
    }
    std::string state;
    for (int q = 0; q < kQueues; q++) {
      int d = q % kDrives;
      int t = q < kDrives ? tail[d] : admin_tail[d];
      state += " q" + std::to_string(q) + ":" + std::to_string(t) + "/" + std::to_string(rung_any[q] ? last_rung[q] : 0) + (outstanding[q] ? "*" : "");
    }
    return fail("drain did not finish (reads " + std::to_string(reads.size()) + " cmd " + std::to_string(cmd_busy) + " admin " + std::to_string(admin_busy) + ")" + state);
  }

  Vtb_sub_top* top_;
  VerilatedContext ctx_;
};

struct Result {
  bool pass;
  std::string why;
};

Result finish(Bench& b, bool ok) {
  if (ok && b.failure.empty()) return {true, ""};
  return {false, b.failure.empty() ? "failed" : b.failure};
}

Result test_random(uint32_t seed, double rdy) {
  Bench b(seed, "random");
  b.random_config();
  b.p_rdata_ready = rdy;
  b.p_aw_ready = rdy;
  b.p_w_ready = rdy;
  b.apply_config();
  b.reset(4);
  bool ok = b.run(20000) && b.drain(4000);
  if (ok && (b.doorbells < 100 || b.beats_seen < 500 || b.grants < 500)) return {false, "too little traffic"};
  if (ok && b.sgl_entries_read < 50) return {false, "only " + std::to_string(b.sgl_entries_read) + " SGL entries read"};
  return finish(b, ok);
}

Result test_reservation_limits(uint32_t seed) {
  Bench b(seed, "limits");
  b.random_config();
  int depths[kDrives] = {2, 3, 5, 8, 17, 64, 127, 128};
  for (int d = 0; d < kDrives; d++) b.configure(d, true, depths[d]);
  b.apply_config();
  b.reset(4);
  b.traffic = false;
  b.run(4);
  // every drive: grants stop exactly at depth - 1, commands fill, heads free
  for (int round = 0; round < 3; round++) {
    for (int d = 0; d < kDrives; d++) {
      int granted = 0;
      for (int i = 0; i < 140; i++) {
        b.top_->reserve_valid = 1;
        b.top_->reserve_drive = d;
        b.top_->clk = 0;
        b.top_->eval();
        bool ready = b.top_->reserve_ready;
        b.top_->clk = 1;
        b.top_->eval();
        b.cycle++;
        b.top_->reserve_valid = 0;
        b.quiet_last = false;
        b.idle_seen = false;
        if (b.top_->idle) return {false, "idle high while reservations are offered"};
        if (ready) {
          granted++;
          b.reserved[d]++;
        }
      }
      int want = b.depth[d] - 1 - b.occupied(d) - (b.reserved[d] - granted);
      if (granted != want) return {false, "drive " + std::to_string(d) + " granted " + std::to_string(granted) + " want " + std::to_string(want)};
    }
    b.p_reserve = 0;
    b.p_head = 0;
    b.p_admin_head = 0;
    b.p_read = 0.2;
    b.p_admin = 0;
    b.traffic = true;
    if (!b.run(3000)) return finish(b, false);
    for (int d = 0; d < kDrives; d++)
      if (b.reserved[d] != 0) return {false, "commands did not use the reservations"};
    b.traffic = false;
    b.p_head = 0.3;
    b.traffic = true;
    b.p_command = 0;
    b.p_read = 0;
    if (!b.run(200)) return finish(b, false);
    b.traffic = false;
    b.p_command = 0.5;
  }
  return finish(b, b.drain(2000));
}

Result test_admin(uint32_t seed) {
  Bench b(seed, "admin");
  b.random_config();
  b.apply_config();
  b.reset(4);
  b.p_reserve = 0;
  b.p_head = 0;
  b.p_admin = 0.5;
  b.p_admin_head = 0;
  b.p_read = 0.3;
  b.admin_prefer_room = true;
  bool ok = b.run(400);
  int held_cycles = 0;
  for (int i = 0; ok && i < 50; i++) {
    ok = b.run(1);
    if (b.admin_busy) held_cycles++;
  }
  if (ok && held_cycles < 45) ok = b.fail("admin entry to a full admin SQ was not held");
  b.admin_prefer_room = false;
  for (int d = 0; ok && d < kDrives; d++)
    if (b.admin_occupied(d) != 7) ok = b.fail("admin SQ of drive " + std::to_string(d) + " not filled to 7");
  b.p_admin_head = 0.1;
  ok = ok && b.run(4000) && b.drain(2000);
  return finish(b, ok);
}

Result test_reenable(uint32_t seed) {
  Bench b(seed, "reenable");
  b.random_config();
  b.apply_config();
  b.reset(4);
  bool ok = b.run(3000) && b.drain(4000);
  if (ok) {
    // disable two drives, then enable them with new depths; the queues restart empty
    b.configure(2, false, b.depth[2]);
    b.configure(5, false, b.depth[5]);
    b.apply_config();
    ok = b.run(20);
    b.configure(2, true, 9);
    b.configure(5, true, 128);
    b.apply_config();
    ok = ok && b.run(6000) && b.drain(4000);
  }
  return finish(b, ok);
}

// quiet stretches after resets and after bursts of every kind of work
Result test_idle(uint32_t seed) {
  Bench b(seed, "idle");
  b.random_config();
  b.apply_config();
  bool ok = true;
  for (int round = 0; ok && round < 6; round++) {
    b.reset(2 + round);
    b.traffic = false;
    ok = b.run(8);
    if (ok && !b.top_->idle) ok = b.fail("idle low after eight quiet cycles out of reset");
    b.traffic = true;
    ok = ok && b.run(20 + b.rnd(400)) && b.drain(4000);
    b.traffic = false;
    ok = ok && b.run(4);
    if (ok && !b.top_->idle) ok = b.fail("idle low four cycles after the drain");
    b.traffic = true;
  }
  if (ok && b.idle_rises < 12) return {false, "idle rose only " + std::to_string(b.idle_rises) + " times"};
  return finish(b, ok);
}

Result test_reset(uint32_t seed) {
  Bench b(seed, "reset");
  b.random_config();
  b.apply_config();
  b.reset(4);
  bool ok = b.run(3000);
  for (int k = 0; ok && k < 3; k++) {
    b.reset(2 + k);
    // first cycle after reset: a read, a reservation and an admin entry are offered at once
    b.p_reserve = 1.0;
    b.p_read = 1.0;
    b.p_admin = 1.0;
    ok = b.run(1);
    b.p_reserve = 0.3;
    b.p_read = 0.15;
    b.p_admin = 0.02;
    ok = ok && b.run(3000);
  }
  ok = ok && b.drain(4000);
  return finish(b, ok);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Case {
    const char* name;
    std::function<Result()> fn;
  };
  std::vector<Case> cases = {
      {"sub_random_light_backpressure", [] { return test_random(11, 0.9); }},
      {"sub_random_heavy_backpressure", [] { return test_random(12, 0.25); }},
      {"sub_reservation_limits", [] { return test_reservation_limits(13); }},
      {"sub_admin_mailbox", [] { return test_admin(14); }},
      {"sub_reenable_restarts_queues", [] { return test_reenable(15); }},
      {"sub_reset_mid_traffic", [] { return test_reset(16); }},
      {"sub_idle", [] { return test_idle(17); }},
  };
  int passed = 0, failed = 0;
  for (auto& c : cases) {
    Result r = c.fn();
    if (r.pass) {
      printf("PASS %s\n", c.name);
      passed++;
    } else {
      printf("FAIL %s %s\n", c.name, r.why.c_str());
      failed++;
    }
    fflush(stdout);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
