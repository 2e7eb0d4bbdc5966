#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_regs_top.h"
#include "verilated.h"

namespace {

constexpr int kRings = 64;
constexpr int kDrives = 8;
constexpr uint64_t kWatchdog = 2000;
constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlverr = 2;

// register map as the interface specification gives it
enum class Access { kRw, kRo, kW1c };

struct Reg {
  uint16_t addr;
  uint32_t mask;
  uint32_t reset;
  Access access;
};

uint16_t ring_reg(int r, int offset) { return static_cast<uint16_t>(0x1000 + 0x40 * r + offset); }
uint16_t drive_reg(int d, int offset) { return static_cast<uint16_t>(0x3000 + 0x80 * d + offset); }
uint16_t mailbox_reg(int d, int offset) { return static_cast<uint16_t>(0x4000 + 0x80 * d + offset); }

std::vector<Reg> rw_registers() {
  std::vector<Reg> regs = {
      {0x0008, 0x00000001, 0, Access::kRw},          {0x0010, 0xf8000000, 0, Access::kRw},
      {0x0014, 0xffffffff, 0, Access::kRw},          {0x0018, 0xfffff000, 0, Access::kRw},
      {0x001c, 0xffffffff, 0, Access::kRw},          {0x0020, 0xfffff000, 0, Access::kRw},
      {0x0024, 0xffffffff, 0, Access::kRw},          {0x0028, 0x0000000f, 4, Access::kRw},
      {0x002c, 0x000003ff, 16, Access::kRw},         {0x0030, 0xffff0001, 0x01000000, Access::kRw},
      {0x0034, 0xffffffff, 0x00100000, Access::kRw},
  };
  for (int r = 0; r < kRings; r++) {
    regs.push_back({ring_reg(r, 0x00), 0xfffff000, 0, Access::kRw});
    regs.push_back({ring_reg(r, 0x04), 0xffffffff, 0, Access::kRw});
    regs.push_back({ring_reg(r, 0x08), 0x0000001f, 0, Access::kRw});
    regs.push_back({ring_reg(r, 0x0c), 0x000fffff, 0, Access::kRw});
    regs.push_back({ring_reg(r, 0x10), 0x000000ff, 1, Access::kRw});
    regs.push_back({ring_reg(r, 0x14), 0x000007ff, 0, Access::kRw});
    regs.push_back({ring_reg(r, 0x18), 0x00000003, 0, Access::kRw});
  }
  for (int d = 0; d < kDrives; d++) {
    regs.push_back({drive_reg(d, 0x00), 0x00000001, 0, Access::kRw});
    regs.push_back({drive_reg(d, 0x04), 0x0000ffff, 0, Access::kRw});
    for (int q = 0; q < 4; q++) {
      regs.push_back({drive_reg(d, 0x08 + 8 * q), 0xfffffffc, 0, Access::kRw});
      regs.push_back({drive_reg(d, 0x0c + 8 * q), 0xffffffff, 0, Access::kRw});
    }
    regs.push_back({drive_reg(d, 0x28), 0x007fffff, 0, Access::kRw});
    regs.push_back({drive_reg(d, 0x2c), 0xffffffff, 0, Access::kRw});
    regs.push_back({drive_reg(d, 0x30), 0x010f0f0f, 0, Access::kRw});
    regs.push_back({drive_reg(d, 0x34), 0xffffffff, 0, Access::kRw});
    for (int w = 0; w < 16; w++) regs.push_back({mailbox_reg(d, 4 * w), 0xffffffff, 0, Access::kRw});
  }
  return regs;
}

// set from the model's WRITE_PATH parameter, which CAPS[16] reports
bool write_path = false;

std::vector<Reg> ro_registers() {
  std::vector<Reg> regs = {
      {0x0000, 0xffffffff, 0x56474401, Access::kRo},
      {0x0004, 0xffffffff, 0x00020840u | (write_path ? 0x10000u : 0u), Access::kRo},
      {0x000c, 0xffffffff, 0x00010001, Access::kRo},
      {0x0054, 0xffffffff, 0, Access::kRo},
      {0x0058, 0xffffffff, 0, Access::kRo},
      {0x005c, 0xffffffff, 0, Access::kRo},
      {0x0060, 0xffffffff, 0, Access::kRo},
      {0x0064, 0xffffffff, 0, Access::kRo},
      {0x0068, 0xffffffff, 0, Access::kRo},
      {0x006c, 0xffffffff, 0, Access::kRo},
  };
  for (int d = 0; d < kDrives; d++) {
    for (int w = 0; w < 4; w++) regs.push_back({mailbox_reg(d, 0x50 + 4 * w), 0xffffffff, 0, Access::kRo});
  }
  return regs;
}

const std::vector<uint16_t> kUnmapped = {0x0038, 0x003c, 0x0048, 0x004c, 0x0070, 0x0100, 0x0ffc, 0x1028,
                                         0x103c, 0x1fe8, 0x2100, 0x2ffc, 0x3038, 0x307c, 0x3400, 0x3ffc,
                                         0x4048, 0x404c, 0x4060, 0x407c, 0x4400, 0x5000, 0x8000, 0xfffc};

uint64_t bits(const uint32_t* words, int lo, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    value |= static_cast<uint64_t>((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

struct WriteShape {
  int aw_delay;
  int w_delay;
  int b_delay;
};

struct Fires {
  bool aw = false;
  bool w = false;
  bool b = false;
  bool ar = false;
  bool r = false;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    top_ = new Vtb_regs_top;
    top_->eval();
    write_path = top_->write_path;
    clear_inputs();
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  Vtb_regs_top* top() { return top_; }
  std::mt19937& rng() { return rng_; }
  bool failed() const { return !error_.empty(); }
  const std::string& error() const { return error_; }
  void fail(const std::string& message) {
    if (error_.empty()) error_ = message;
  }

  void clear_inputs() {
    top_->awvalid = 0;
    top_->wvalid = 0;
    top_->bready = 0;
    top_->arvalid = 0;
    top_->rready = 0;
    top_->irq_valid = 0;
    top_->admin_sqe_ready = 0;
    top_->admin_cqe_valid = 0;
    top_->stale_cqe = 0;
    top_->duplicate_cqe = 0;
    top_->reject = 0;
    top_->replay_mark = 0;
    top_->contained = 0;
    top_->timeout = 0;
    top_->contained_event = 0;
    top_->stale_admin = 0;
    top_->halt_event_valid = 0;
  }

  // one clock: settle inputs, sample handshakes and pulses, then the rising edge
  Fires step() {
    Fires fires;
    top_->clk = 0;
    top_->eval();
    fires.aw = top_->awvalid && top_->awready;
    fires.w = top_->wvalid && top_->wready;
    fires.b = top_->bvalid && top_->bready;
    fires.ar = top_->arvalid && top_->arready;
    fires.r = top_->rvalid && top_->rready;
    // the unit registers rst_n, so a cycle is in its reset when rst_n was low two edges before
    bool settled = cycles_ >= 2;
    bool in_reset = settled && !rst_n_at_[1];
    bool running = settled && rst_n_at_[1];
    if (running) {
      if (top_->doorbell_valid) doorbells.push_back({top_->doorbell_ring, top_->doorbell_tail});
      if (top_->head_write_valid) head_writes.push_back({top_->head_write_ring, top_->head_write_value});
      if (top_->halt_clear_valid) halt_clears.push_back(top_->halt_clear_ring);
      if (top_->admin_sqe_valid && top_->admin_sqe_ready) {
        std::vector<uint32_t> entry(top_->admin_sqe_entry.m_storage, top_->admin_sqe_entry.m_storage + 16);
        admin_sqes.push_back({top_->admin_sqe_drive, entry});
      }
      if (!top_->irq_ready || !top_->admin_cqe_ready) fail("irq or admin_cqe not always ready out of reset");
    } else if (in_reset && (top_->awready || top_->wready || top_->arready || top_->irq_ready || top_->admin_cqe_ready)) {
      fail("ready high during reset");
    }
    rst_n_at_[1] = rst_n_at_[0];
    rst_n_at_[0] = top_->rst_n;
    top_->clk = 1;
    top_->eval();
    cycles_++;
    return fires;
  }

  void idle(int count) {
    for (int i = 0; i < count; i++) step();
  }

  void reset(int cycles = 4) {
    clear_inputs();
    top_->rst_n = 0;
    for (int i = 0; i < cycles; i++) step();
    // the unit's reset ends two edges after rst_n rises
    top_->rst_n = 1;
    step();
    if (top_->bvalid || top_->rvalid || top_->admin_sqe_valid || top_->irq_group != 0 || top_->doorbell_valid ||
        top_->head_write_valid || top_->halt_clear_valid) {
      fail("output not idle in reset");
    }
    step();
    doorbells.clear();
    head_writes.clear();
    halt_clears.clear();
    admin_sqes.clear();
  }

  uint32_t write(uint16_t addr, uint32_t data, uint32_t strb = 0xf, WriteShape shape = {0, 0, 0}) {
    bool aw_done = false;
    bool w_done = false;
    int b_wait = 0;
    for (uint64_t start = cycles_; cycles_ - start < kWatchdog;) {
      int t = static_cast<int>(cycles_ - start);
      top_->awvalid = !aw_done && t >= shape.aw_delay;
      top_->awaddr = addr;
      top_->wvalid = !w_done && t >= shape.w_delay;
      top_->wdata = data;
      top_->wstrb = strb;
      top_->bready = top_->bvalid && b_wait >= shape.b_delay;
      if (top_->bvalid) b_wait++;
      uint32_t resp = top_->bresp;
      bool before_both = !(aw_done && w_done);
      Fires fires = step();
      if (fires.b && before_both) fail("B before AW and W");
      aw_done |= fires.aw;
      w_done |= fires.w;
      if (fires.b) {
        top_->awvalid = 0;
        top_->wvalid = 0;
        top_->bready = 0;
        return resp;
      }
    }
    fail("write timed out");
    return 0xff;
  }

  uint32_t read(uint16_t addr, uint32_t* resp = nullptr, int r_delay = 0) {
    bool ar_done = false;
    int r_wait = 0;
    for (uint64_t start = cycles_; cycles_ - start < kWatchdog;) {
      top_->arvalid = !ar_done;
      top_->araddr = addr;
      top_->rready = top_->rvalid && r_wait >= r_delay;
      if (top_->rvalid) r_wait++;
      uint32_t data = top_->rdata;
      uint32_t rresp = top_->rresp;
      Fires fires = step();
      ar_done |= fires.ar;
      if (fires.r) {
        top_->arvalid = 0;
        top_->rready = 0;
        if (resp) *resp = rresp;
        return data;
      }
    }
    fail("read timed out");
    return 0;
  }

  void expect_read(uint16_t addr, uint32_t expected, uint32_t expected_resp, const char* what) {
    uint32_t resp = 0;
    uint32_t value = read(addr, &resp);
    if (value != expected || resp != expected_resp) {
      char text[200];
      std::snprintf(text, sizeof text, "%s: read 0x%04x gave 0x%08x/%u, expected 0x%08x/%u", what, addr, value, resp,
                    expected, expected_resp);
      fail(text);
    }
  }

  void expect_write(uint16_t addr, uint32_t data, uint32_t expected_resp, const char* what, uint32_t strb = 0xf) {
    uint32_t resp = write(addr, data, strb);
    if (resp != expected_resp) {
      char text[200];
      std::snprintf(text, sizeof text, "%s: write 0x%04x gave resp %u, expected %u", what, addr, resp, expected_resp);
      fail(text);
    }
  }

  struct Pulse {
    uint32_t ring;
    uint32_t value;
  };
  struct AdminSqe {
    uint32_t drive;
    std::vector<uint32_t> entry;
  };
  std::vector<Pulse> doorbells;
  std::vector<Pulse> head_writes;
  std::vector<uint32_t> halt_clears;
  std::vector<AdminSqe> admin_sqes;

 private:
  Vtb_regs_top* top_;
  std::mt19937 rng_;
  uint64_t cycles_ = 0;
  bool rst_n_at_[2] = {false, false};
  std::string error_;
};

// register values the model expects, keyed by address
using Model = std::map<uint16_t, uint32_t>;

Model reset_model() {
  Model model;
  for (const Reg& reg : rw_registers()) model[reg.addr] = reg.reset;
  return model;
}

uint64_t pair(const Model& model, uint16_t lo) {
  return (static_cast<uint64_t>(model.at(static_cast<uint16_t>(lo + 4))) << 32) | model.at(lo);
}

// compare every configuration output with the model
void check_cfg(Bench& bench, const Model& m) {
  Vtb_regs_top* top = bench.top();
  auto expect = [&](uint64_t got, uint64_t want, const std::string& what) {
    if (got != want) {
      char text[200];
      std::snprintf(text, sizeof text, "cfg %s = 0x%llx, expected 0x%llx", what.c_str(),
                    static_cast<unsigned long long>(got), static_cast<unsigned long long>(want));
      bench.fail(text);
    }
  };
  expect(top->cfg_enable, m.at(0x0008) & 1, "enable");
  expect(top->cfg_aperture, pair(m, 0x0010), "aperture");
  expect(top->cfg_hbm_base, pair(m, 0x0018), "hbm_base");
  expect(top->cfg_hbm_limit, pair(m, 0x0020), "hbm_limit");
  expect(top->cfg_replay_limit, m.at(0x0028), "replay_limit");
  expect(top->cfg_prg_credits, m.at(0x002c), "prg_credits");
  expect(top->cfg_flush, m.at(0x0030) & 1, "flush");
  expect(top->cfg_hysteresis, m.at(0x0030) >> 16, "hysteresis");
  for (int r = 0; r < kRings; r++) {
    const uint32_t* w = top->cfg_ring[r].m_storage;
    std::string n = "ring" + std::to_string(r);
    expect((top->cfg_ring_irq_enable >> r) & 1, (m.at(ring_reg(r, 0x18)) >> 1) & 1, n + " ring_irq_enable");
    expect(bits(w, 0, 1), m.at(ring_reg(r, 0x18)) & 1, n + ".enable");
    expect(bits(w, 1, 11), m.at(ring_reg(r, 0x14)), n + ".credit");
    expect(bits(w, 12, 8), m.at(ring_reg(r, 0x10)), n + ".weight");
    expect(bits(w, 20, 20), m.at(ring_reg(r, 0x0c)), n + ".pasid");
    expect(bits(w, 40, 5), m.at(ring_reg(r, 0x08)), n + ".size");
    expect(bits(w, 45, 52), pair(m, ring_reg(r, 0x00)) >> 12, n + ".base");
  }
  for (int d = 0; d < kDrives; d++) {
    const uint32_t* w = top->cfg_drive[d].m_storage;
    std::string n = "drive" + std::to_string(d);
    expect(bits(w, 0, 32), m.at(drive_reg(d, 0x34)), n + ".timeout");
    expect(bits(w, 32, 4), (m.at(drive_reg(d, 0x30)) >> 16) & 0xf, n + ".acl");
    expect(bits(w, 36, 4), (m.at(drive_reg(d, 0x30)) >> 8) & 0xf, n + ".mdts");
    expect(bits(w, 40, 4), m.at(drive_reg(d, 0x30)) & 0xf, n + ".lba_shift");
    expect((top->cfg_drive_sgl >> d) & 1, (m.at(drive_reg(d, 0x30)) >> 24) & 1, n + " drive_sgl");
    expect(bits(w, 44, 32), m.at(drive_reg(d, 0x2c)), n + ".ns_count");
    expect(bits(w, 76, 7), m.at(drive_reg(d, 0x28)) >> 16, n + ".depth_m1");
    expect(bits(w, 83, 16), m.at(drive_reg(d, 0x28)) & 0xffff, n + ".queue_id");
    expect(bits(w, 99, 62), pair(m, drive_reg(d, 0x20)) >> 2, n + ".acq_doorbell");
    expect(bits(w, 161, 62), pair(m, drive_reg(d, 0x18)) >> 2, n + ".asq_doorbell");
    expect(bits(w, 223, 62), pair(m, drive_reg(d, 0x10)) >> 2, n + ".cq_doorbell");
    expect(bits(w, 285, 62), pair(m, drive_reg(d, 0x08)) >> 2, n + ".sq_doorbell");
    expect(bits(w, 347, 16), m.at(drive_reg(d, 0x04)), n + ".requester");
    expect(bits(w, 363, 1), m.at(drive_reg(d, 0x00)) & 1, n + ".enable");
  }
}

void set_ring_state(Bench& bench, uint32_t seed) {
  std::mt19937 rng(seed);
  for (int r = 0; r < kRings; r++) {
    bench.top()->state_head[r] = rng() & 0xffff;
    bench.top()->state_tail[r] = rng() & 0xffff;
    bench.top()->state_halted[r] = rng() & 1;
    bench.top()->state_halt_cause[r] = rng() & 0xff;
    bench.top()->state_outstanding[r] = rng() & 0x7ff;
  }
}

// tests

void test_reset_values(Bench& b) {
  b.reset();
  Model m = reset_model();
  for (const Reg& reg : rw_registers()) b.expect_read(reg.addr, reg.reset, kOkay, "reset value");
  for (const Reg& reg : ro_registers()) b.expect_read(reg.addr, reg.reset, kOkay, "read-only reset value");
  b.expect_read(0x0040, 0, kOkay, "irq status lo");
  b.expect_read(0x0044, 0, kOkay, "irq status hi");
  b.expect_read(0x0050, 0, kOkay, "event status");
  for (int d = 0; d < kDrives; d++) {
    b.expect_read(mailbox_reg(d, 0x44), 0, kOkay, "mailbox status");
    b.expect_read(mailbox_reg(d, 0x40), 0, kOkay, "mailbox submit");
  }
  check_cfg(b, m);
  if (b.top()->irq_group != 0) b.fail("irq_group not zero after reset");
}

void test_read_write(Bench& b) {
  b.reset();
  Model m = reset_model();
  std::vector<Reg> regs = rw_registers();
  for (const Reg& reg : regs) {
    uint32_t value = b.rng()();
    b.expect_write(reg.addr, value, kOkay, "rw write");
    m[reg.addr] = value & reg.mask;
  }
  for (const Reg& reg : regs) b.expect_read(reg.addr, m[reg.addr], kOkay, "rw readback");
  check_cfg(b, m);
  for (const Reg& reg : regs) {
    b.expect_write(reg.addr, ~m[reg.addr], kOkay, "rw invert");
    m[reg.addr] = ~m[reg.addr] & reg.mask;
    b.expect_read(reg.addr, m[reg.addr], kOkay, "rw invert readback");
  }
  check_cfg(b, m);
}

void test_slverr(Bench& b) {
  b.reset();
  Model m = reset_model();
  for (uint16_t addr : kUnmapped) {
    b.expect_read(addr, 0, kSlverr, "unmapped read");
    b.expect_write(addr, 0xffffffff, kSlverr, "unmapped write");
  }
  b.expect_read(0x0009, 0, kSlverr, "unaligned read");
  b.expect_write(0x000a, 1, kSlverr, "unaligned write");
  for (const Reg& reg : ro_registers()) {
    b.expect_write(reg.addr, 0x12345678, kSlverr, "read-only write");
    b.expect_read(reg.addr, reg.reset, kOkay, "read-only unchanged");
  }
  for (int r = 0; r < kRings; r += 9) b.expect_write(ring_reg(r, 0x20), 5, kSlverr, "tail write");
  // partial strobes change nothing
  const uint32_t strobes[] = {0x0, 0x1, 0x7, 0xe, 0x8};
  for (uint32_t strb : strobes) {
    b.expect_write(0x0014, 0xa5a5a5a5, kSlverr, "partial strobe", strb);
    b.expect_write(ring_reg(3, 0x10), 0x77, kSlverr, "partial strobe ring", strb);
    b.expect_write(0x2000 + 4 * 5, 0x10, kSlverr, "partial strobe doorbell", strb);
    b.expect_write(mailbox_reg(2, 0x40), 0, kSlverr, "partial strobe submit", strb);
  }
  b.idle(3);
  if (!b.doorbells.empty() || !b.admin_sqes.empty()) b.fail("refused write had a side effect");
  b.expect_read(0x0014, 0, kOkay, "partial strobe unchanged");
  b.expect_read(ring_reg(3, 0x10), 1, kOkay, "partial strobe ring unchanged");
  check_cfg(b, m);
}

void test_w1c_and_counters(Bench& b) {
  b.reset();
  Vtb_regs_top* top = b.top();
  uint64_t status = 0;
  std::vector<int> rings = {0, 5, 31, 32, 40, 63};
  for (size_t i = 0; i < rings.size(); i++) {
    if (i % 2 == 0) {
      top->irq_valid = 1;
      top->irq_ring = rings[i];
    } else {
      top->halt_event_valid = 1;
      top->halt_event_ring = rings[i];
    }
    b.step();
    top->irq_valid = 0;
    top->halt_event_valid = 0;
    status |= 1ull << rings[i];
  }
  b.idle(2);
  b.expect_read(0x0040, static_cast<uint32_t>(status), kOkay, "irq status lo");
  b.expect_read(0x0044, static_cast<uint32_t>(status >> 32), kOkay, "irq status hi");
  b.expect_write(0x0040, 1u << 5, kOkay, "irq w1c");
  status &= ~(1ull << 5);
  b.expect_write(0x0044, 0, kOkay, "irq w1c zero");
  b.expect_read(0x0040, static_cast<uint32_t>(status), kOkay, "irq status after w1c");
  b.expect_write(0x0044, 0xffffffff, kOkay, "irq w1c hi");
  status &= 0xffffffffull;
  b.expect_read(0x0044, 0, kOkay, "irq status hi after w1c");

  // stats pulses
  const int counts[4] = {3, 1, 7, 2};
  for (int k = 0; k < 4; k++) {
    for (int i = 0; i < counts[k]; i++) {
      top->stale_cqe = k == 0;
      top->duplicate_cqe = k == 1;
      top->reject = k == 2;
      top->replay_mark = k == 3;
      b.step();
      top->stale_cqe = top->duplicate_cqe = top->reject = top->replay_mark = 0;
      b.step();
    }
  }
  top->stale_cqe = top->duplicate_cqe = top->reject = top->replay_mark = 1;
  b.step();
  top->stale_cqe = top->duplicate_cqe = top->reject = top->replay_mark = 0;
  b.idle(2);
  b.expect_read(0x0050, 0xf, kOkay, "event status");
  b.expect_read(0x0054, counts[0] + 1, kOkay, "stale count");
  b.expect_read(0x0058, counts[1] + 1, kOkay, "dup count");
  b.expect_read(0x005c, counts[2] + 1, kOkay, "reject count");
  b.expect_read(0x0060, counts[3] + 1, kOkay, "replay count");
  b.expect_write(0x0050, 0x5, kOkay, "event w1c");
  b.expect_read(0x0050, 0xa, kOkay, "event after w1c");
  // a set in the cycle of the clearing write wins
  top->reject = 1;
  b.expect_write(0x0050, 0xf, kOkay, "event w1c with set");
  top->reject = 0;
  b.idle(1);
  b.expect_read(0x0050, 0x4, kOkay, "event set beats clear");
  b.expect_read(0x0054, counts[0] + 1, kOkay, "counter not cleared by w1c");
}

void test_irq_group(Bench& b) {
  b.reset();
  Vtb_regs_top* top = b.top();
  for (int g = 0; g < 8; g++) {
    int ring = 8 * g + static_cast<int>(b.rng()() % 8);
    top->irq_valid = 1;
    top->irq_ring = ring;
    b.step();
    top->irq_valid = 0;
    // status is set at this edge and the group output one edge later
    if (top->irq_group & (1u << g)) b.fail("irq_group not registered after status");
    b.step();
    uint32_t expected = (2u << g) - 1;
    if (top->irq_group != expected) b.fail("irq_group wrong after set");
  }
  b.expect_write(0x0040, 0x0000ff00, kOkay, "clear group 1");
  b.idle(2);
  if (top->irq_group != 0xfd) b.fail("irq_group after clearing group 1");
  b.expect_write(0x0040, 0xffffffff, kOkay, "clear lo");
  b.expect_write(0x0044, 0xffffffff, kOkay, "clear hi");
  b.idle(2);
  if (top->irq_group != 0) b.fail("irq_group after clearing all");
}

void test_ring_control(Bench& b) {
  b.reset();
  set_ring_state(b, 77);
  Vtb_regs_top* top = b.top();
  for (int r = 0; r < kRings; r++) {
    b.expect_read(ring_reg(r, 0x1c), top->state_head[r], kOkay, "head readback");
    b.expect_read(ring_reg(r, 0x20), top->state_tail[r], kOkay, "tail readback");
    b.expect_read(0x2000 + 4 * r, top->state_tail[r], kOkay, "doorbell readback");
    uint32_t status = top->state_halted[r] | (top->state_halt_cause[r] << 8) | (top->state_outstanding[r] << 16);
    b.expect_read(ring_reg(r, 0x24), status, kOkay, "status readback");
  }
  // doorbells forward ring and tail
  for (int i = 0; i < 20; i++) {
    int ring = b.rng()() % kRings;
    uint32_t tail = b.rng()();
    b.doorbells.clear();
    b.expect_write(static_cast<uint16_t>(0x2000 + 4 * ring), tail, kOkay, "doorbell");
    b.idle(1);
    if (b.doorbells.size() != 1 || b.doorbells[0].ring != static_cast<uint32_t>(ring) ||
        b.doorbells[0].value != (tail & 0xffff)) {
      b.fail("doorbell pulse wrong");
    }
  }
  // head writes only while the ring is disabled
  b.head_writes.clear();
  b.expect_write(ring_reg(9, 0x1c), 0x1234, kOkay, "head write disabled");
  b.idle(1);
  if (b.head_writes.size() != 1 || b.head_writes[0].ring != 9 || b.head_writes[0].value != 0x1234) {
    b.fail("head write pulse wrong");
  }
  b.expect_write(ring_reg(9, 0x18), 1, kOkay, "enable ring 9");
  b.head_writes.clear();
  b.expect_write(ring_reg(9, 0x1c), 0x55, kSlverr, "head write enabled");
  b.idle(1);
  if (!b.head_writes.empty()) b.fail("head write forwarded while enabled");
  // halt clear on write one to status bit 0
  b.halt_clears.clear();
  b.expect_write(ring_reg(17, 0x24), 0xfffffffe, kOkay, "status write zero");
  b.expect_write(ring_reg(17, 0x24), 1, kOkay, "status write one");
  b.idle(1);
  if (b.halt_clears.size() != 1 || b.halt_clears[0] != 17) b.fail("halt clear pulse wrong");
}

void test_mailbox(Bench& b) {
  b.reset();
  Vtb_regs_top* top = b.top();
  // a disabled drive's mailbox command ends at once, so every drive is enabled
  for (int d = 0; d < kDrives; d++) b.expect_write(drive_reg(d, 0x00), 1, kOkay, "drive enable");
  for (int round = 0; round < 3; round++) {
    int drive = (3 * round + 2) % kDrives;
    std::vector<uint32_t> sqe(16);
    for (int w = 0; w < 16; w++) {
      sqe[w] = b.rng()();
      b.expect_write(mailbox_reg(drive, 4 * w), sqe[w], kOkay, "sqe write");
    }
    top->admin_sqe_ready = 0;
    b.admin_sqes.clear();
    b.expect_write(mailbox_reg(drive, 0x40), 0, kOkay, "submit");
    b.expect_read(mailbox_reg(drive, 0x44), 1, kOkay, "busy after submit");
    b.expect_write(mailbox_reg(drive, 0x40), 0, kSlverr, "submit while busy");
    // the entry sent is the one submitted, even if the driver writes the mailbox again
    b.expect_write(mailbox_reg(drive, 0), 0xdeadbeef, kOkay, "sqe write while busy");
    if (!top->admin_sqe_valid) b.fail("admin_sqe not valid after submit");
    b.idle(3);
    top->admin_sqe_ready = 1;
    b.idle(2);
    top->admin_sqe_ready = 0;
    if (b.admin_sqes.size() != 1) {
      b.fail("admin_sqe count");
      return;
    }
    std::vector<uint32_t> expected = sqe;
    expected[0] = (expected[0] & 0xffff) | (0x8000u << 16);
    if (b.admin_sqes[0].drive != static_cast<uint32_t>(drive) || b.admin_sqes[0].entry != expected) {
      b.fail("admin_sqe content");
    }
    b.expect_read(mailbox_reg(drive, 0), 0xdeadbeef, kOkay, "sqe readback");
    // completion for another drive does not touch this one
    uint32_t cqe[4];
    for (uint32_t& word : cqe) word = b.rng()();
    top->admin_cqe_valid = 1;
    top->admin_cqe_drive = drive;
    for (int w = 0; w < 4; w++) top->admin_cqe_entry[w] = cqe[w];
    b.step();
    top->admin_cqe_valid = 0;
    b.expect_read(mailbox_reg(drive, 0x44), 2, kOkay, "done after completion");
    for (int w = 0; w < 4; w++) b.expect_read(mailbox_reg(drive, 0x50 + 4 * w), cqe[w], kOkay, "cqe readback");
    b.expect_read(mailbox_reg((drive + 1) % kDrives, 0x44), 0, kOkay, "other mailbox idle");
    b.expect_write(mailbox_reg(drive, 0x44), 0x1, kOkay, "status write busy bit");
    b.expect_read(mailbox_reg(drive, 0x44), 2, kOkay, "busy is read-only");
    b.expect_write(mailbox_reg(drive, 0x44), 0x2, kOkay, "done w1c");
    b.expect_read(mailbox_reg(drive, 0x44), 0, kOkay, "done cleared");
    // a completion with no command outstanding is discarded
    top->admin_cqe_valid = 1;
    top->admin_cqe_drive = drive;
    for (int w = 0; w < 4; w++) top->admin_cqe_entry[w] = ~cqe[w];
    b.step();
    top->admin_cqe_valid = 0;
    b.expect_read(mailbox_reg(drive, 0x44), 0, kOkay, "no done from a completion while idle");
    for (int w = 0; w < 4; w++) {
      b.expect_read(mailbox_reg(drive, 0x50 + 4 * w), cqe[w], kOkay, "cqe kept while idle");
    }
  }
  // two drives submit back to back; the second waits for the first to leave
  top->admin_sqe_ready = 0;
  b.admin_sqes.clear();
  b.expect_write(mailbox_reg(1, 0x40), 0, kOkay, "submit drive 1");
  top->admin_sqe_ready = 0;
  uint32_t resp = 0xff;
  {
    // release the stream after a few cycles while the second submit waits
    int waited = 0;
    top->awvalid = 1;
    top->awaddr = mailbox_reg(6, 0x40);
    top->wvalid = 1;
    top->wdata = 0;
    top->wstrb = 0xf;
    bool aw_done = false;
    bool w_done = false;
    while (waited < 200) {
      top->admin_sqe_ready = waited >= 6;
      top->bready = 1;
      resp = top->bresp;
      bool bvalid = top->bvalid;
      Fires fires = b.step();
      aw_done |= fires.aw;
      w_done |= fires.w;
      if (aw_done) top->awvalid = 0;
      if (w_done) top->wvalid = 0;
      if (bvalid) break;
      waited++;
    }
    top->bready = 0;
    if (waited < 6) b.fail("second submit completed before the first entry left");
  }
  if (resp != kOkay) b.fail("second submit refused");
  top->admin_sqe_ready = 1;
  b.idle(3);
  top->admin_sqe_ready = 0;
  if (b.admin_sqes.size() != 2 || b.admin_sqes[0].drive != 1 || b.admin_sqes[1].drive != 6) {
    b.fail("back-to-back submits");
  }
}

// contained bits read through CONTAINED and DRIVE CTRL, and containment or a disable ends a mailbox command
void test_containment(Bench& b) {
  b.reset();
  Vtb_regs_top* top = b.top();
  top->admin_sqe_ready = 1;
  for (int d : {3, 5, 6}) b.expect_write(drive_reg(d, 0x00), 1, kOkay, "drive enable");
  for (int d : {3, 5, 6}) b.expect_write(mailbox_reg(d, 0x40), 0, kOkay, "submit");
  b.idle(4);
  for (int d : {3, 5, 6}) b.expect_read(mailbox_reg(d, 0x44), 1, kOkay, "busy before the containment");
  top->contained = 0x28;
  b.idle(1);
  b.expect_read(0x0064, 0x28, kOkay, "CONTAINED");
  b.expect_read(drive_reg(3, 0x00), 0x3, kOkay, "drive 3 CTRL contained and enabled");
  b.expect_read(drive_reg(4, 0x00), 0x0, kOkay, "drive 4 CTRL");
  b.expect_write(drive_reg(4, 0x00), 0x2, kOkay, "CTRL contained bit write");
  b.expect_read(drive_reg(4, 0x00), 0x0, kOkay, "CTRL contained bit is read-only");
  for (int d : {3, 5}) {
    b.expect_read(mailbox_reg(d, 0x44), 0, kOkay, "mailbox of a contained enabled drive ended without done");
  }
  b.expect_read(mailbox_reg(6, 0x44), 1, kOkay, "mailbox of a drive that is not contained still busy");
  b.expect_write(drive_reg(3, 0x00), 0, kOkay, "drive 3 disable");
  b.expect_read(drive_reg(3, 0x00), 0x2, kOkay, "drive 3 CTRL contained and disabled");
  b.expect_write(drive_reg(3, 0x00), 1, kOkay, "drive 3 enable while contained");
  b.expect_read(drive_reg(3, 0x00), 0x3, kOkay, "drive 3 CTRL contained and enabled again");

  // a SUBMIT to a contained enabled drive ends at once and sends nothing, so a command that the
  // registers have ended can never reach the drive
  for (int d : {3, 5}) {
    std::vector<uint32_t> sqe(16);
    for (int w = 0; w < 16; w++) {
      sqe[w] = b.rng()();
      b.expect_write(mailbox_reg(d, 4 * w), sqe[w], kOkay, "sqe write");
    }
    b.admin_sqes.clear();
    b.expect_write(mailbox_reg(d, 0x40), 0, kOkay, "submit to a contained enabled drive");
    b.expect_read(mailbox_reg(d, 0x44), 0, kOkay, "submit to a contained enabled drive ended without done");
    b.idle(2);
    if (!b.admin_sqes.empty()) b.fail("entry of a submit to a contained drive sent");
    b.expect_write(mailbox_reg(d, 0x40), 0, kOkay, "second submit to a contained enabled drive");
    b.expect_read(mailbox_reg(d, 0x44), 0, kOkay, "second submit ended without done");
  }
  b.expect_read(mailbox_reg(6, 0x44), 1, kOkay, "other mailbox still busy");

  // disabling a drive that is not contained ends its mailbox command too
  b.expect_write(drive_reg(6, 0x00), 0, kOkay, "drive 6 disable");
  b.expect_read(mailbox_reg(6, 0x44), 0, kOkay, "mailbox of the disabled drive 6 ended without done");
  b.expect_write(drive_reg(1, 0x00), 1, kOkay, "drive 1 enable");
  b.expect_write(mailbox_reg(1, 0x40), 0, kOkay, "submit drive 1");
  b.expect_read(mailbox_reg(1, 0x44), 1, kOkay, "mailbox busy while drive 1 is enabled");
  b.expect_write(drive_reg(1, 0x00), 0, kOkay, "drive 1 disable");
  b.expect_read(mailbox_reg(1, 0x44), 0, kOkay, "mailbox of the disabled drive ended without done");
  top->contained = 0;
  b.idle(1);
  b.expect_read(0x0064, 0, kOkay, "CONTAINED released");

  // recovery pulses: timeouts and stale Abort completions are counted, containment sets its event bit
  const int timeouts = 5;
  const int stale = 3;
  for (int i = 0; i < timeouts; i++) {
    top->timeout = 1;
    top->stale_admin = i < stale;
    b.step();
    top->timeout = 0;
    top->stale_admin = 0;
    b.step();
  }
  b.idle(2);
  b.expect_read(0x0050, 0x41, kOkay, "timeout and stale event bits");
  b.expect_read(0x0068, timeouts, kOkay, "TIMEOUT_COUNT");
  b.expect_read(0x0054, stale, kOkay, "stale admin completions in STALE_CQE_COUNT");
  top->contained_event = 1;
  b.step();
  top->contained_event = 0;
  b.idle(2);
  b.expect_read(0x0050, 0xc1, kOkay, "contained event bit");
  b.expect_write(0x0050, 0xc0, kOkay, "recovery event w1c");
  b.expect_read(0x0050, 0x01, kOkay, "recovery events cleared");
  b.expect_read(0x0068, timeouts, kOkay, "TIMEOUT_COUNT kept by w1c");
  b.expect_write(drive_reg(3, 0x00), 1, kOkay, "drive 3 enable after release");
  b.expect_write(mailbox_reg(3, 0x40), 0, kOkay, "submit after release");
  b.expect_read(mailbox_reg(3, 0x44), 1, kOkay, "busy after release");
  b.expect_write(mailbox_reg(5, 0x40), 0, kOkay, "submit to drive 5 after release");
  b.expect_read(mailbox_reg(5, 0x44), 1, kOkay, "drive 5 busy after release");
}

void test_channel_order(Bench& b) {
  b.reset();
  Model m = reset_model();
  const WriteShape shapes[] = {{0, 0, 0}, {0, 5, 0}, {5, 0, 0}, {3, 3, 2}, {0, 1, 7}, {9, 2, 0}};
  int k = 0;
  for (const WriteShape& shape : shapes) {
    uint16_t addr = ring_reg(k, 0x0c);
    uint32_t value = 0x1000 + static_cast<uint32_t>(k);
    uint32_t resp = b.write(addr, value, 0xf, shape);
    if (resp != kOkay) b.fail("ordered write refused");
    m[addr] = value;
    b.expect_read(addr, value, kOkay, "ordered write readback");
    k++;
  }
  check_cfg(b, m);
}

void test_backpressure(Bench& b) {
  b.reset();
  Model m = reset_model();
  std::vector<Reg> regs = rw_registers();
  for (int i = 0; i < 300; i++) {
    const Reg& reg = regs[b.rng()() % regs.size()];
    WriteShape shape{static_cast<int>(b.rng()() % 4), static_cast<int>(b.rng()() % 4),
                            static_cast<int>(b.rng()() % 8)};
    uint32_t value = b.rng()();
    if (b.write(reg.addr, value, 0xf, shape) != kOkay) b.fail("write under back-pressure refused");
    m[reg.addr] = value & reg.mask;
    uint32_t resp = 0;
    uint32_t got = b.read(reg.addr, &resp, static_cast<int>(b.rng()() % 8));
    if (got != m[reg.addr] || resp != kOkay) b.fail("read under back-pressure");
  }
  check_cfg(b, m);
}

void test_reset_mid_access(Bench& b) {
  b.reset();
  Vtb_regs_top* top = b.top();
  b.expect_write(0x0014, 0x11111111, kOkay, "setup");
  b.expect_write(ring_reg(4, 0x10), 0x33, kOkay, "setup ring");
  // aw accepted, w not yet, read waiting for rready
  top->awvalid = 1;
  top->awaddr = 0x0014;
  top->arvalid = 1;
  top->araddr = 0x0000;
  b.step();
  top->awvalid = 0;
  top->arvalid = 0;
  b.idle(2);
  if (!top->rvalid) b.fail("read not answered before reset");
  b.reset(2);
  // first cycle after reset: a write and a read are offered and accepted at once
  top->awvalid = 1;
  top->awaddr = 0x0028;
  top->wvalid = 1;
  top->wdata = 9;
  top->wstrb = 0xf;
  top->arvalid = 1;
  top->araddr = ring_reg(4, 0x10);
  Fires fires = b.step();
  if (!fires.aw || !fires.w || !fires.ar) b.fail("access in the first cycle after reset not accepted");
  top->awvalid = 0;
  top->wvalid = 0;
  top->arvalid = 0;
  bool got_b = false;
  bool got_r = false;
  for (int i = 0; i < 20 && !(got_b && got_r); i++) {
    top->bready = 1;
    top->rready = 1;
    if (top->bvalid) {
      got_b = true;
      if (top->bresp != kOkay) b.fail("first write refused");
    }
    if (top->rvalid) {
      got_r = true;
      if (top->rdata != 1 || top->rresp != kOkay) b.fail("first read not the reset value");
    }
    b.step();
  }
  top->bready = 0;
  top->rready = 0;
  if (!got_b || !got_r) b.fail("first access after reset not answered");
  b.expect_read(0x0028, 9, kOkay, "first write landed");
  b.expect_read(0x0014, 0, kOkay, "register back at reset");
  // w accepted without aw, then reset: the stale data must not combine with a new aw
  top->wvalid = 1;
  top->wdata = 0xabcdef00;
  top->wstrb = 0xf;
  b.step();
  top->wvalid = 0;
  b.reset(1);
  b.expect_write(0x001c, 0x42, kOkay, "write after reset with stale w");
  b.expect_read(0x001c, 0x42, kOkay, "stale w dropped");
  Model m = reset_model();
  m[0x001c] = 0x42;
  check_cfg(b, m);
}

void test_random_traffic(Bench& b) {
  b.reset();
  Model m = reset_model();
  std::vector<Reg> regs = rw_registers();
  std::vector<Reg> ro = ro_registers();
  for (int i = 0; i < 2000 && !b.failed(); i++) {
    uint32_t pick = b.rng()() % 10;
    WriteShape shape{static_cast<int>(b.rng()() % 3), static_cast<int>(b.rng()() % 3),
                            static_cast<int>(b.rng()() % 3)};
    if (pick < 4) {
      const Reg& reg = regs[b.rng()() % regs.size()];
      uint32_t value = b.rng()();
      uint32_t strb = (b.rng()() % 8 == 0) ? (b.rng()() & 0xf) : 0xf;
      uint32_t resp = b.write(reg.addr, value, strb, shape);
      if (strb == 0xf) {
        m[reg.addr] = value & reg.mask;
        if (resp != kOkay) b.fail("random write refused");
      } else if (resp != kSlverr) {
        b.fail("random partial write accepted");
      }
    } else if (pick < 8) {
      const Reg& reg = regs[b.rng()() % regs.size()];
      b.expect_read(reg.addr, m[reg.addr], kOkay, "random read");
    } else if (pick == 8) {
      uint16_t addr = kUnmapped[b.rng()() % kUnmapped.size()];
      b.expect_read(addr, 0, kSlverr, "random unmapped read");
    } else {
      const Reg& reg = ro[b.rng()() % ro.size()];
      b.expect_write(reg.addr, b.rng()(), kSlverr, "random read-only write");
    }
  }
  check_cfg(b, m);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Test {
    const char* name;
    std::function<void(Bench&)> body;
  };
  const std::vector<Test> tests = {
      {"reset_values", test_reset_values},
      {"read_write", test_read_write},
      {"slverr", test_slverr},
      {"w1c_and_counters", test_w1c_and_counters},
      {"irq_group", test_irq_group},
      {"ring_control", test_ring_control},
      {"mailbox", test_mailbox},
      {"containment", test_containment},
      {"channel_order", test_channel_order},
      {"backpressure", test_backpressure},
      {"reset_mid_access", test_reset_mid_access},
      {"random_traffic", test_random_traffic},
  };
  int passed = 0;
  int failed = 0;
  uint32_t seed = 1;
  for (const Test& test : tests) {
    Bench bench(seed++);
    test.body(bench);
    if (bench.failed()) {
      std::printf("FAIL %s%s %s\n", test.name, write_path ? "_rw" : "", bench.error().c_str());
      failed++;
    } else {
      std::printf("PASS %s%s\n", test.name, write_path ? "_rw" : "");
      passed++;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
