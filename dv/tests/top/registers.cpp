#include <bitset>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 23;

// one AXI4-Lite write with any strobe, returning its response
uint8_t write_resp(Env& env, uint32_t address, uint32_t data, uint8_t strobe = 0xf) {
  bool done = false;
  uint8_t resp = 0xff;
  LiteMaster::Op op;
  op.write = true;
  op.address = address;
  op.data = data;
  op.strobe = strobe;
  op.done = [&](uint32_t, uint8_t r) {
    done = true;
    resp = r;
  };
  env.lite().post(op);
  env.run_until([&] { return done; }, 1000, "register write " + hex(address));
  return resp;
}

struct Field {
  uint32_t address;
  uint32_t written;
  uint32_t want;
};

// bits outside the fields read zero, the fields keep what was written
void check_fields(Env& env, const std::vector<Field>& fields) {
  for (const Field& field : fields) {
    const uint8_t resp = write_resp(env, field.address, field.written);
    env.check(resp == kRespOkay, "write of " + hex(field.written) + " to " + hex(field.address) + " answered " +
                                     std::to_string(resp));
    const uint32_t value = env.reg_read(field.address);
    env.check(value == field.want, hex(field.address) + " reads " + hex(value) + " after a write of " +
                                       hex(field.written) + ", want " + hex(field.want));
  }
}

// a write refused with SLVERR that leaves the addressed register as it was
void check_refused_write(Env& env, uint32_t address, uint32_t data, uint8_t strobe, const std::string& what) {
  uint32_t read_resp = 0;
  const uint32_t before = env.reg_read(address, &read_resp);
  const uint8_t resp = write_resp(env, address, data, strobe);
  env.check(resp == kRespSlverr, what + " at " + hex(address) + " answered " + std::to_string(resp) + ", want SLVERR");
  const uint32_t after = env.reg_read(address, &read_resp);
  env.check(after == before, what + " at " + hex(address) + " changed it from " + hex(before) + " to " + hex(after));
}

// AXI4-Lite master with its own timing per channel, driven over the idle
// LiteMaster, which is added to the environment first
class LiteChannels : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;

  bool write = false;
  bool read = false;
  uint64_t aw_at = 0;
  uint64_t w_at = 0;
  uint64_t ar_at = 0;
  uint32_t write_address = 0;
  uint32_t write_data = 0;
  uint32_t read_address = 0;
  uint8_t prot = 0;

  uint64_t aw_done = kNever;
  uint64_t w_done = kNever;
  uint64_t b_done = kNever;
  uint64_t ar_done = kNever;
  uint64_t r_done = kNever;
  uint8_t bresp = 0xff;
  uint8_t rresp = 0xff;
  uint32_t rdata = 0;

  void start(uint64_t aw_delay, uint64_t w_delay, uint64_t ar_delay) {
    aw_at = cycle + aw_delay;
    w_at = cycle + w_delay;
    ar_at = cycle + ar_delay;
    aw_done = w_done = b_done = ar_done = r_done = kNever;
    bresp = rresp = 0xff;
  }

  bool finished() const { return (!write || b_done != kNever) && (!read || r_done != kNever); }

  void drive(Vvgd_top& dut) override {
    if (!write && !read) return;
    dut.s_axil_awvalid = write && aw_done == kNever && cycle >= aw_at;
    dut.s_axil_awaddr = write_address;
    dut.s_axil_awprot = prot;
    dut.s_axil_wvalid = write && w_done == kNever && cycle >= w_at;
    dut.s_axil_wdata = write_data;
    dut.s_axil_wstrb = 0xf;
    dut.s_axil_bready = 1;
    dut.s_axil_arvalid = read && ar_done == kNever && cycle >= ar_at;
    dut.s_axil_araddr = read_address;
    dut.s_axil_arprot = prot;
    dut.s_axil_rready = 1;
  }

  void sample(Vvgd_top& dut) override {
    if (!write && !read) return;
    if (dut.s_axil_awvalid && dut.s_axil_awready) aw_done = cycle;
    if (dut.s_axil_wvalid && dut.s_axil_wready) w_done = cycle;
    if (dut.s_axil_bvalid && write && b_done == kNever) {
      b_done = cycle;
      bresp = dut.s_axil_bresp;
    }
    if (dut.s_axil_arvalid && dut.s_axil_arready) ar_done = cycle;
    if (dut.s_axil_rvalid && read && r_done == kNever) {
      r_done = cycle;
      rresp = dut.s_axil_rresp;
      rdata = dut.s_axil_rdata;
    }
  }

  void reset() override { write = read = false; }
};

// ats_tcpl_ready in every cycle with a translation request outstanding
class TcplReadyWatch : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;

  uint64_t checked = 0;
  uint64_t low = 0;
  uint64_t first_low = kNever;

  void drive(Vvgd_top&) override {}

  void sample(Vvgd_top& dut) override {
    if (dut.qacceptn && open_.any()) {
      ++checked;
      if (!dut.ats_tcpl_ready) {
        ++low;
        if (first_low == kNever) first_low = cycle;
      }
    }
    if (dut.ats_tcpl_valid && dut.ats_tcpl_ready) open_.reset(dut.ats_tcpl_id);
    if (dut.ats_treq_valid && dut.ats_treq_ready) open_.set(dut.ats_treq_id);
  }

  void reset() override { open_.reset(); }

 private:
  std::bitset<32> open_;
};

// irq_group edges against the B of one record on the master ports and the
// rise of s_axil_bvalid
class IrqEdges : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;

  uint64_t record_address = kNever;
  uint64_t record_b = kNever;
  uint64_t lite_b = kNever;
  std::vector<uint64_t> rises[8];
  std::vector<uint64_t> falls[8];

  void drive(Vvgd_top&) override {}

  void sample(Vvgd_top& dut) override {
    if (dut.m_mem_awvalid && dut.m_mem_awready && dut.m_mem_awaddr == record_address) mem_id_ = dut.m_mem_awid;
    if (dut.m_up_awvalid && dut.m_up_awready && dut.m_up_awaddr == record_address) up_id_ = dut.m_up_awid;
    if (dut.m_mem_bvalid && dut.m_mem_bready && int(dut.m_mem_bid) == mem_id_) {
      record_b = cycle;
      mem_id_ = -1;
    }
    if (dut.m_up_bvalid && dut.m_up_bready && int(dut.m_up_bid) == up_id_) {
      record_b = cycle;
      up_id_ = -1;
    }
    if (dut.s_axil_bvalid && !lite_bvalid_) lite_b = cycle;
    lite_bvalid_ = dut.s_axil_bvalid;
    for (unsigned group = 0; group < 8; ++group) {
      const bool now = (dut.irq_group >> group) & 1;
      const bool before = (irq_ >> group) & 1;
      if (now && !before) rises[group].push_back(cycle);
      if (!now && before) falls[group].push_back(cycle);
    }
    irq_ = dut.irq_group;
  }

  void reset() override {
    mem_id_ = up_id_ = -1;
    lite_bvalid_ = false;
    irq_ = 0;
  }

 private:
  int mem_id_ = -1;
  int up_id_ = -1;
  bool lite_bvalid_ = false;
  unsigned irq_ = 0;
};

// read bursts on m_up, and those with ARUSER other than translated
class UpReads : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  uint64_t valid_cycles = 0;
  uint64_t reads = 0;
  uint64_t untranslated = 0;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (!dut.m_up_arvalid) return;
    ++valid_cycles;
    if (dut.m_up_aruser != 2) ++untranslated;
    if (dut.m_up_arready) ++reads;
  }
};

// drives qreqn and keeps the cycles of the bridge's answers
class QuiesceController : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  bool qreqn = true;
  uint64_t accepted = kNever;
  uint64_t denied = kNever;

  void drive(Vvgd_top& dut) override { dut.qreqn = qreqn; }
  void sample(Vvgd_top& dut) override {
    if (!dut.qacceptn && accepted == kNever) accepted = cycle;
    if (dut.qdeny && denied == kNever) denied = cycle;
  }
  void reset() override { qreqn = true; }

  void lower() {
    qreqn = false;
    accepted = denied = kNever;
  }
};

// the first descriptor read on m_mem
class FirstRead : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;
  uint64_t at = kNever;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (at == kNever && dut.m_mem_arvalid && dut.m_mem_arready) at = cycle;
  }
  void reset() override { at = kNever; }
};

}  // namespace

// Register map rules on an idle bridge: a stop in the first 2,048 cycles, identity,
// field widths, clamped fields, ring and drive registers written while enabled,
// read-only and unmapped offsets, strobes, alignment, W1C and a mailbox entry for
// a disabled drive
VGD_TEST(register_access_rules) {
  QuiesceController& quiesce = env.own<QuiesceController>();
  env.reset();
  const uint64_t start = env.cycle();

  // a stop is denied during the first 2,048 cycles after reset and accepted after them
  env.step(1500);
  quiesce.lower();
  env.run_until([&] { return quiesce.denied != kNever || quiesce.accepted != kNever; }, 64,
                "an answer to a stop 1,500 cycles after reset");
  env.check(quiesce.denied != kNever && quiesce.accepted == kNever, "stop 1,500 cycles after reset not denied");
  quiesce.qreqn = true;
  env.run_until([&] { return !env.dut().qdeny; }, 8, "qdeny to fall");
  env.step(start + 2048 + 64 - env.cycle());
  quiesce.lower();
  env.run_until([&] { return quiesce.denied != kNever || quiesce.accepted != kNever; }, 64,
                "an answer to a stop 2,112 cycles after reset");
  env.check(quiesce.accepted != kNever && quiesce.denied == kNever, "stop 2,112 cycles after reset not accepted");
  quiesce.qreqn = true;
  env.run_until([&] { return env.dut().qacceptn != 0; }, 8, "qacceptn to rise");

  env.check(env.reg_read(kRegId) == kIdValue, "ID does not read 0x56474401");
  env.check(env.reg_read(kRegVersion) == kVersionValue, "VERSION does not read 0x00010001");
  const uint32_t caps = 64u | (8u << 8) | (Env::write_path_build ? 1u << 16 : 0u) | kCapsSgl;
  const uint32_t caps_seen = env.reg_read(kRegCaps);
  env.check(caps_seen == caps, "CAPS reads " + hex(caps_seen) + ", want " + hex(caps));

  // global fields
  check_fields(env, {
                        {kRegCtrl, 0xffff'ffff, 0x1},
                        {kRegCtrl, 0, 0},
                        {0x0010, 0xffff'ffff, 0xf800'0000},
                        {0x0014, 0xffff'ffff, 0xffff'ffff},
                        {0x0018, 0xffff'ffff, 0xffff'f000},
                        {0x001c, 0xffff'ffff, 0xffff'ffff},
                        {0x0020, 0xffff'ffff, 0xffff'f000},
                        {0x0024, 0xffff'ffff, 0xffff'ffff},
                        {0x0028, 0xffff'fff9, 0x9},
                        {0x002c, 0xffff'fc05, 0x5},
                        {0x002c, 0xffff'ffff, 0x3ff},
                        {0x0034, 0xffff'ffff, 0xffff'ffff},
                    });
  for (uint32_t address = 0x0010; address <= 0x0024; address += 4) env.reg_write(address, 0);
  env.reg_write(0x0028, 4);
  env.reg_write(0x002c, 16);
  env.reg_write(0x0034, 0x0010'0000);

  // ring fields, clamped ones read back as written; HEAD sets the tail too, and a doorbell
  // to a disabled ring moves the tail even 0x4444 entries past a 512-entry ring's head
  for (unsigned ring : {0u, 63u}) {
    check_fields(env, {
                          {ring_reg(ring, 0x00), 0xffff'ffff, 0xffff'f000},
                          {ring_reg(ring, 0x04), 0xffff'ffff, 0xffff'ffff},
                          {ring_reg(ring, 0x08), 0xffff'ffff, 0x1f},
                          {ring_reg(ring, 0x08), 0, 0},
                          {ring_reg(ring, 0x08), 0xffff'ffe9, 0x9},
                          {ring_reg(ring, 0x0c), 0xffff'ffff, 0x000f'ffff},
                          {ring_reg(ring, 0x10), 0xffff'ff00, 0},
                          {ring_reg(ring, 0x10), 0xffff'ff05, 0x05},
                          {ring_reg(ring, 0x14), 0xffff'ffff, 0x7ff},
                          {ring_reg(ring, 0x18), 0xffff'fffe, 0x2},
                          {ring_reg(ring, 0x1c), 0xabcd'1234, 0x1234},
                          {ring_reg(ring, 0x24), 0xffff'fffe, 0},
                      });
    env.check(env.reg_read(ring_reg(ring, 0x20)) == 0x1234, "ring " + std::to_string(ring) + " TAIL not set by HEAD");
    env.check(env.reg_read(doorbell_reg(ring)) == 0x1234, "ring " + std::to_string(ring) + " doorbell not set by HEAD");
    env.reg_write(doorbell_reg(ring), 0xffff'5678);
    env.check(env.reg_read(doorbell_reg(ring)) == 0x5678, "ring " + std::to_string(ring) + " doorbell reads back wrong");
    env.check(env.reg_read(ring_reg(ring, 0x20)) == 0x5678, "ring " + std::to_string(ring) + " TAIL not set by the doorbell");
    env.check(env.reg_read(ring_reg(ring, 0x1c)) == 0x1234, "ring " + std::to_string(ring) + " HEAD moved by the doorbell");

    // enabled with CREDIT zero and CTRL.enable clear, so nothing is fetched
    env.reg_write(ring_reg(ring, 0x14), 0);
    env.reg_write(ring_reg(ring, 0x18), 1);
    check_refused_write(env, ring_reg(ring, 0x1c), 0x0042, 0xf, "HEAD write to an enabled ring");
    env.check(env.reg_read(ring_reg(ring, 0x20)) == 0x5678, "refused HEAD write moved TAIL");

    // the other ring registers are written while it is enabled
    check_fields(env, {
                          {ring_reg(ring, 0x00), 0x0004'5000, 0x0004'5000},
                          {ring_reg(ring, 0x04), 0x17, 0x17},
                          {ring_reg(ring, 0x08), 6, 6},
                          {ring_reg(ring, 0x0c), 0x123, 0x123},
                          {ring_reg(ring, 0x10), 7, 7},
                          {ring_reg(ring, 0x14), 5, 5},
                          {ring_reg(ring, 0x14), 0, 0},
                          {ring_reg(ring, 0x18), 3, 3},
                          {ring_reg(ring, 0x18), 1, 1},
                      });
    env.reg_write(ring_reg(ring, 0x18), 0);

    for (uint32_t offset = 0; offset <= 0x0c; offset += 4) env.reg_write(ring_reg(ring, offset), 0);
    env.reg_write(ring_reg(ring, 0x10), 1);
    env.reg_write(ring_reg(ring, 0x1c), 0);
  }

  // drive fields; CTRL[1] is read-only inside a read-write register
  for (unsigned drive : {0u, 7u}) {
    std::vector<Field> fields = {
        {drive_reg(drive, 0x00), 0xffff'fffe, 0},
        {drive_reg(drive, 0x04), 0xffff'ffff, 0xffff},
        {drive_reg(drive, 0x28), 0xffff'ffff, 0x007f'ffff},
        {drive_reg(drive, 0x2c), 4, 4},
        {drive_reg(drive, 0x2c), 0xffff'ffff, 0xffff'ffff},
        {drive_reg(drive, 0x30), 0xffff'ffff, 0x010f'0f0f},
        {drive_reg(drive, 0x34), 0xffff'ffff, 0xffff'ffff},
    };
    for (uint32_t offset = 0x08; offset <= 0x20; offset += 8) {
      fields.push_back({drive_reg(drive, offset), 0xffff'ffff, 0xffff'fffc});
      fields.push_back({drive_reg(drive, offset + 4), 0xffff'ffff, 0xffff'ffff});
    }
    check_fields(env, fields);
    for (uint32_t offset = 0x04; offset <= 0x34; offset += 4) env.reg_write(drive_reg(drive, offset), 0);

    // CTRL, NS_COUNT and TIMEOUT are written while the drive is enabled
    check_fields(env, {
                          {drive_reg(drive, 0x00), 1, 1},
                          {drive_reg(drive, 0x2c), 9, 9},
                          {drive_reg(drive, 0x34), 0x1000, 0x1000},
                          {drive_reg(drive, 0x2c), 0, 0},
                          {drive_reg(drive, 0x34), 0, 0},
                          {drive_reg(drive, 0x00), 0, 0},
                      });
  }

  // mailbox entry words, STATUS and SUBMIT
  for (unsigned drive : {0u, 7u}) {
    std::vector<Field> fields;
    for (uint32_t word = 0; word < 16; ++word)
      fields.push_back({mailbox_reg(drive, 4 * word), 0x0101'0101u * (word + 1) ^ (drive << 28), 0x0101'0101u * (word + 1) ^ (drive << 28)});
    fields.push_back({mailbox_reg(drive, 0x44), 0xffff'ffff, 0});
    check_fields(env, fields);
    uint32_t resp = 0xff;
    const uint32_t submit = env.reg_read(mailbox_reg(drive, 0x40), &resp);
    env.check(submit == 0, "mailbox " + std::to_string(drive) + " SUBMIT reads " + hex(submit));
    env.note("mailbox " + std::to_string(drive) + " SUBMIT read answered " + std::to_string(resp));
  }

  // an inbound access refused with the reset values sets REJECT_COUNT and EVENT_STATUS[2]
  uint8_t inbound = 0xff;
  LinkWrite refused = Link::make_write(0x1000, 256, 0x0108, [](unsigned offset) { return uint8_t(offset); });
  refused.done = [&](uint8_t resp) { inbound = resp; };
  env.link().post_write(1, std::move(refused));
  env.run_until([&] { return inbound != 0xff; }, 2000, "refused inbound write");
  env.check(inbound == kRespSlverr || inbound == kRespDecerr, "inbound write answered " + std::to_string(inbound));
  env.check(env.reg_read(kRegRejectCount) == 1, "REJECT_COUNT not 1 after one refused access");
  env.check(env.reg_read(kRegEventStatus) == kEventRefused, "EVENT_STATUS not 0x4 after one refused access");

  // read-only offsets
  std::vector<uint32_t> read_only = {kRegId, kRegCaps, kRegVersion, 0x0054, 0x0058, 0x005c, 0x0060, 0x0064, 0x0068, 0x006c,
                                     ring_reg(5, 0x20), ring_reg(62, 0x20)};
  for (uint32_t word = 0; word < 4; ++word) read_only.push_back(mailbox_reg(3, 0x50 + 4 * word));
  for (uint32_t address : read_only) check_refused_write(env, address, 0xffff'ffff, 0xf, "write to a read-only offset");
  env.check(env.reg_read(kRegRejectCount) == 1, "REJECT_COUNT changed by the refused writes");

  // W1C: zeros and ones over clear bits change nothing, a one clears its bit alone
  env.reg_write(kRegEventStatus, 0);
  env.check(env.reg_read(kRegEventStatus) == kEventRefused, "EVENT_STATUS[2] cleared by a write of zero");
  env.reg_write(kRegEventStatus, ~kEventRefused);
  env.check(env.reg_read(kRegEventStatus) == kEventRefused, "EVENT_STATUS changed by ones over clear bits");
  check_refused_write(env, kRegEventStatus, kEventRefused, 0x1, "EVENT_STATUS write with wstrb 0x1");
  env.reg_write(kRegEventStatus, kEventRefused);
  env.check(env.reg_read(kRegEventStatus) == 0, "EVENT_STATUS[2] not cleared by a one");
  env.check(env.reg_read(kRegRejectCount) == 1, "REJECT_COUNT cleared with EVENT_STATUS[2]");
  for (uint32_t address : {kRegIrqStatusLo, kRegIrqStatusHi}) {
    env.reg_write(address, 0xffff'ffff);
    env.check(env.reg_read(address) == 0, hex(address) + " not zero after a write of ones at an idle bridge");
  }

  // strobes other than 4'hf
  for (uint8_t strobe : {0x0, 0x1, 0x3, 0x7, 0x8, 0xe})
    check_refused_write(env, kRegReplayLimit, 0x7, strobe, "REPLAY_LIMIT write with wstrb " + hex(strobe));
  check_refused_write(env, doorbell_reg(2), 0x0011, 0x3, "doorbell write with wstrb 0x3");
  env.check(env.reg_read(ring_reg(2, 0x20)) == 0, "partial doorbell write moved ring 2 TAIL");

  // unaligned accesses
  for (uint32_t offset : {1u, 2u, 3u}) {
    const uint8_t resp = write_resp(env, kRegReplayLimit + offset, 0x7);
    env.check(resp == kRespSlverr, "write at " + hex(kRegReplayLimit + offset) + " answered " + std::to_string(resp));
    uint32_t read_resp = 0xff;
    env.reg_read(kRegReplayLimit + offset, &read_resp);
    env.check(read_resp == kRespSlverr, "read at " + hex(kRegReplayLimit + offset) + " answered " + std::to_string(read_resp));
  }
  env.check(env.reg_read(kRegReplayLimit) == 4, "unaligned writes changed REPLAY_LIMIT");

  // unmapped offsets, some of them one block past the last ring, drive or mailbox
  const std::vector<uint32_t> unmapped = {
      0x0038, 0x003c, 0x0048, 0x004c, 0x0070, 0x0800, 0x0ffc, ring_reg(0, 0x28), ring_reg(0, 0x2c), ring_reg(0, 0x30),
      ring_reg(0, 0x3c), ring_reg(63, 0x3c), 0x2100, 0x2104, 0x2ffc, drive_reg(0, 0x38), drive_reg(0, 0x40),
      drive_reg(0, 0x7c), drive_reg(7, 0x7c), 0x3400, 0x3404, 0x3ffc, mailbox_reg(0, 0x48), mailbox_reg(0, 0x4c),
      mailbox_reg(0, 0x60), mailbox_reg(0, 0x7c), 0x4400, 0x4404, 0x4ffc, 0x5000, 0x8000, 0x8028, 0xfffc,
  };
  for (uint32_t address : unmapped) {
    uint32_t read_resp = 0xff;
    const uint32_t value = env.reg_read(address, &read_resp);
    env.check(read_resp == kRespSlverr && value == 0,
              "read of unmapped " + hex(address) + " answered " + std::to_string(read_resp) + " with " + hex(value));
    const uint8_t resp = write_resp(env, address, 0xffff'ffff);
    env.check(resp == kRespSlverr, "write to unmapped " + hex(address) + " answered " + std::to_string(resp));
  }
  const std::vector<Field> untouched = {
      {doorbell_reg(0), 0, 0},      {doorbell_reg(1), 0, 0},          {drive_reg(0, 0x00), 0, 0},
      {drive_reg(0, 0x04), 0, 0},   {mailbox_reg(0, 0x00), 0, 0x0101'0101}, {mailbox_reg(0, 0x04), 0, 0x0202'0202},
      {kRegReplayLimit, 0, 4},      {kRegCtrl, 0, 0},                 {kRegEventStatus, 0, 0},
  };
  for (const Field& field : untouched) {
    const uint32_t value = env.reg_read(field.address);
    env.check(value == field.want, "write to an unmapped offset changed " + hex(field.address) + " to " + hex(value));
  }

  // a mailbox entry for a disabled drive is discarded without an admin doorbell
  uint64_t upstream_writes = 0;
  env.host().on_write_address = [&, previous = env.host().on_write_address](const MemWrite& write) {
    if (previous) previous(write);
    ++upstream_writes;
  };
  env.reg_write(mailbox_reg(4, 0x00), 0x06);
  env.reg_write(mailbox_reg(4, 0x40), 1);
  env.run_until([&] { return (env.reg_read(mailbox_reg(4, 0x44)) & 1) == 0; }, 2000,
                "busy to clear for a mailbox entry of a disabled drive");
  env.check((env.reg_read(mailbox_reg(4, 0x44)) & 2) == 0, "done set for a mailbox entry of a disabled drive");
  env.step(500);
  env.check(upstream_writes == 0, std::to_string(upstream_writes) + " upstream writes for a disabled drive's entry");
}

// AW before W, W before AW, a read beside a write, and AxPROT ignored
VGD_TEST(register_lite_channels) {
  env.reset();
  LiteChannels& lite = env.own<LiteChannels>();

  struct Case {
    const char* name;
    bool write;
    bool read;
    uint64_t aw;
    uint64_t w;
    uint64_t ar;
    uint32_t write_address;
    uint32_t write_data;
    uint32_t read_address;
  };
  const Case cases[] = {
      {"W six cycles before AW", true, false, 6, 0, 0, kRegReplayLimit, 0x3, 0},
      {"AW six cycles before W", true, false, 0, 6, 0, kRegReplayLimit, 0x5, 0},
      {"read beside a write", true, true, 0, 0, 0, kRegPrgTimeout, 0x2222, kRegId},
      {"read issued while a write waits for W", true, true, 0, 9, 2, kRegPrgTimeout, 0x3333, 0x0004},
      {"read of the register being written", true, true, 1, 1, 0, kRegPrgTimeout, 0x4444, kRegPrgTimeout},
  };
  uint32_t prg_timeout = 0x0010'0000;
  for (const Case& test : cases) {
    lite.write = test.write;
    lite.read = test.read;
    lite.write_address = test.write_address;
    lite.write_data = test.write_data;
    lite.read_address = test.read_address;
    lite.prot = 0x7;
    lite.start(test.aw, test.w, test.ar);
    env.run_until([&] { return lite.finished(); }, 200, std::string(test.name) + " to be answered");
    lite.write = lite.read = false;
    env.step(2);

    const std::string name = test.name;
    env.check(lite.bresp == kRespOkay, name + ": B answered " + std::to_string(lite.bresp));
    env.check(lite.b_done > lite.aw_done && lite.b_done > lite.w_done, name + ": B before AW and W");
    if (test.read) {
      env.check(lite.rresp == kRespOkay, name + ": R answered " + std::to_string(lite.rresp));
      uint32_t want = 0;
      if (test.read_address == kRegId) want = kIdValue;
      if (test.read_address == 0x0004) want = 64u | (8u << 8) | (Env::write_path_build ? 1u << 16 : 0u) | kCapsSgl;
      if (test.read_address == kRegPrgTimeout) {
        env.check(lite.rdata == prg_timeout || lite.rdata == test.write_data,
                  name + ": read " + hex(lite.rdata) + ", neither the old nor the new value");
      } else {
        env.check(lite.rdata == want, name + ": read " + hex(lite.rdata) + ", want " + hex(want));
      }
    }
    const uint32_t value = env.reg_read(test.write_address);
    env.check(value == test.write_data, name + ": register reads " + hex(value) + ", written " + hex(test.write_data));
    if (test.write_address == kRegPrgTimeout) prg_timeout = test.write_data;
  }
}

// Ring SIZE and WEIGHT outside their ranges, IRQ_STATUS as W1C under traffic,
// irq_group timing, requests in flight in ring STATUS, the edges of the HBM window,
// ARUSER of source reads, no descriptor read in the first 1,024 cycles, NS_COUNT and
// ring PASID changed while enabled, and ats_tcpl_ready while translations are open
VGD_TEST(register_ring_settings) {
  TcplReadyWatch& tcpl = env.own<TcplReadyWatch>();
  FirstRead& first_read = env.own<FirstRead>();
  IrqEdges& edges = env.own<IrqEdges>();
  UpReads& up_reads = env.own<UpReads>();
  env.reset();
  const uint64_t start = env.cycle();
  set_drive_latency(env, 200, 100);
  Driver driver(env);
  driver.bring_up();

  // SIZE 0 acts as 3: twelve requests wrap an eight-entry ring
  RingConfig small;
  small.pasid = kPasid;
  small.size_log2 = 3;
  driver.setup_ring(3, small);
  env.reg_write(ring_reg(3, 0x18), 0);
  env.reg_write(ring_reg(3, 0x08), 0);
  env.reg_write(ring_reg(3, 0x18), 3);

  Buffers buffers(driver, kPasid);
  std::vector<unsigned> ids;
  unsigned tag = 0;
  auto request = [&](unsigned drive, unsigned blocks, bool irq) {
    const uint64_t dst = buffers.destination(512 * blocks, PageSize::k4K, false);
    ++tag;
    return read_descriptor(drive, 1, 0x100 * tag, static_cast<uint16_t>(blocks - 1), dst, buffers.completion(),
                           static_cast<uint16_t>(tag), kPasid, irq);
  };
  for (unsigned n = 0; n < 6; ++n) ids.push_back(driver.post(3, request(n % 8, 2, true)));
  driver.doorbell(3);
  const uint64_t doorbell_at = env.cycle();
  if (doorbell_at >= start + 1024) env.fail("first doorbell rung after the first 1,024 cycles, too late to probe");
  driver.wait(ids, 20'000);
  env.note("doorbell " + std::to_string(doorbell_at - start) + " cycles after reset, first descriptor read at " +
           std::to_string(first_read.at - start));
  env.check(first_read.at >= start + 1024, "first descriptor read " + std::to_string(first_read.at - start) +
                                               " cycles after reset, doorbell at " + std::to_string(doorbell_at - start));
  for (unsigned n = 0; n < 6; ++n) ids.push_back(driver.post(3, request(n % 8, 2, true)));
  driver.doorbell(3);

  // SIZE 31 acts as 15: indices 0x7ffe to 0x8001 live in slots 0x7ffe, 0x7fff, 0 and 1
  RingConfig large;
  large.pasid = kPasid;
  large.size_log2 = 15;
  driver.prepare_ring(44, large);
  const uint64_t base = driver.ring_base(44);
  env.reg_write(ring_reg(44, 0x00), static_cast<uint32_t>(base));
  env.reg_write(ring_reg(44, 0x04), static_cast<uint32_t>(base >> 32));
  env.reg_write(ring_reg(44, 0x08), 31);
  env.reg_write(ring_reg(44, 0x0c), kPasid);
  env.reg_write(ring_reg(44, 0x14), 8);
  env.reg_write(ring_reg(44, 0x1c), 0x7ffe);
  for (uint16_t index = 0x7ffe; index != 0x8002; ++index)
    ids.push_back(driver.replace(44, index, request(5, 1, true)));
  env.reg_write(doorbell_reg(44), 0x8002);
  env.reg_write(ring_reg(44, 0x18), 3);

  // WEIGHT 0 acts as 1; no interrupt with the ring's interrupt enable clear
  RingConfig light;
  light.pasid = kPasid;
  light.weight = 0;
  light.irq = false;
  driver.setup_ring(9, light);
  for (unsigned n = 0; n < 3; ++n) ids.push_back(driver.post(9, request(6, 1, true)));
  driver.doorbell(9);

  // pages on each side of HBM_BASE and HBM_LIMIT, on ring 9
  const DriverConfig& config = driver.config();
  const uint64_t frames[] = {config.hbm_base - 4096, config.hbm_base, config.hbm_limit - 4096, config.hbm_limit};
  uint64_t va = 0x7e00'0000'0000ULL;
  for (uint64_t frame : frames) {
    driver.map(kPasid, va, frame, 4096, PageSize::k4K);
    ++tag;
    ids.push_back(driver.post(9, read_descriptor(7, 1, 0x100 * tag, 7, va, buffers.completion(),
                                                 static_cast<uint16_t>(tag), kPasid, true)));
    va += 0x10'0000;
  }
  // a WRITE request whose source is in host memory reads it on m_up
  if (Env::write_path_build) {
    const uint64_t source = buffers.destination(4096, PageSize::k4K, true);
    driver.fill_source(kPasid, source, 4096, 31);
    Descriptor write = read_descriptor(3, 1, 1ULL << 40, 7, source, buffers.completion(), static_cast<uint16_t>(++tag),
                                       kPasid, true);
    write.opcode = kOpcodeWrite;
    ids.push_back(driver.post(9, write));
  }
  driver.doorbell(9);
  driver.wait(ids, 60'000);
  check_all(env, driver, ids);
  env.note("m_up read bursts " + std::to_string(up_reads.reads));
  if (Env::write_path_build) {
    env.check(up_reads.reads > 0, "no source read on m_up for a WRITE request from host memory");
    env.check(up_reads.untranslated == 0, std::to_string(up_reads.untranslated) + " m_up AR cycles with ARUSER not 2'b10");
  } else {
    env.check(up_reads.valid_cycles == 0, "m_up ARVALID high in the read-only build");
  }

  // IRQ_STATUS: ring 3 in LO, ring 44 in HI, ring 9 never
  env.step(32);
  env.check(env.reg_read(kRegIrqStatusLo) == 1u << 3, "IRQ_STATUS_LO reads " + hex(env.reg_read(kRegIrqStatusLo)) +
                                                         ", want ring 3 alone");
  env.check(env.reg_read(kRegIrqStatusHi) == 1u << 12, "IRQ_STATUS_HI reads " + hex(env.reg_read(kRegIrqStatusHi)) +
                                                          ", want ring 44 alone");
  env.check((env.dut().irq_group & 0x21) == 0x21, "irq_group[0] and irq_group[5] not both high");
  env.reg_write(kRegIrqStatusLo, 0);
  env.reg_write(kRegIrqStatusHi, 0);
  env.reg_write(kRegIrqStatusLo, 1u << 4);
  env.reg_write(kRegIrqStatusHi, 1u << 3);
  env.check(env.reg_read(kRegIrqStatusLo) == 1u << 3, "IRQ_STATUS_LO ring 3 cleared by a zero or another bit");
  env.check(env.reg_read(kRegIrqStatusHi) == 1u << 12, "IRQ_STATUS_HI ring 44 cleared by a zero or another bit");
  check_refused_write(env, kRegIrqStatusLo, 1u << 3, 0x1, "IRQ_STATUS_LO write with wstrb 0x1");
  env.step(16);
  env.check((env.dut().irq_group & 0x21) == 0x21, "an interrupt fell with its IRQ_STATUS bit still set");
  driver.clear_interrupt(3);
  env.check(env.reg_read(kRegIrqStatusLo) == 0, "IRQ_STATUS_LO ring 3 not cleared by its one");
  env.check(env.reg_read(kRegIrqStatusHi) == 1u << 12, "clearing ring 3 changed IRQ_STATUS_HI");
  env.run_until([&] { return (env.dut().irq_group & 1) == 0; }, 16, "irq_group[0] to fall");
  env.check(env.dut().irq_group & 0x20, "irq_group[5] fell with ring 44's bit set");
  driver.clear_interrupt(44);
  env.run_until([&] { return env.dut().irq_group == 0; }, 16, "irq_group[5] to fall");

  // irq_group against a lone record's B response, on each master port, and the clearing write's BVALID
  for (bool host : {false, true}) {
    const std::string port = host ? "m_up" : "m_mem";
    const uint64_t cpl = buffers.completion(host);
    edges.record_address = env.agent().translate(kPasid, cpl).physical(cpl);
    edges.record_b = kNever;
    const size_t rises = edges.rises[0].size();
    const uint64_t dst = buffers.destination(1024, PageSize::k4K, false);
    ++tag;
    const unsigned id = driver.submit(3, read_descriptor(2, 1, 0x100 * tag, 1, dst, cpl, static_cast<uint16_t>(tag),
                                                         kPasid, true));
    driver.wait({id}, 20'000);
    env.step(32);
    check_all(env, driver, {id});
    env.check(edges.record_b != kNever, "the record's B response not seen on " + port);
    env.check(edges.rises[0].size() == rises + 1, "irq_group[0] did not rise once for the record on " + port);
    if (edges.record_b != kNever && edges.rises[0].size() == rises + 1) {
      const uint64_t after = edges.rises[0].back() - edges.record_b;
      env.check(after == 6, "irq_group[0] rose " + std::to_string(after) + " cycles after the record's B on " + port +
                                ", want 6");
    }
    const size_t falls = edges.falls[0].size();
    driver.clear_interrupt(3);
    env.step(4);
    env.check(edges.falls[0].size() == falls + 1, "irq_group[0] did not fall once for its W1C write");
    if (edges.falls[0].size() == falls + 1) {
      const uint64_t after = edges.falls[0].back() - edges.lite_b;
      env.check(after == 1, "irq_group[0] fell " + std::to_string(after) + " cycles after BVALID rose, want 1");
    }
  }

  // ring STATUS[26:16] counts requests in flight up to CREDIT
  RingConfig narrow;
  narrow.pasid = kPasid;
  narrow.credit = 2;
  narrow.irq = false;
  driver.setup_ring(20, narrow);
  env.drive(4).config().latency = 3000;
  env.drive(4).config().latency_jitter = 0;
  std::vector<unsigned> slow;
  for (unsigned n = 0; n < 4; ++n) slow.push_back(driver.post(20, request(4, 1, false)));
  driver.doorbell(20);
  unsigned peak = 0;
  env.run_until(
      [&] {
        const unsigned in_flight = (env.reg_read(ring_reg(20, 0x24)) >> 16) & 0x7ff;
        peak = std::max(peak, in_flight);
        return std::all_of(slow.begin(), slow.end(), [&](unsigned id) { return env.scoreboard().done(id); });
      },
      20'000, "the credit-limited requests of ring 20");
  env.check(peak == 2, "ring 20 STATUS[26:16] peaked at " + std::to_string(peak) + ", CREDIT 2");
  env.step(32);
  const uint32_t status = env.reg_read(ring_reg(20, 0x24));
  env.check(status == 0, "ring 20 STATUS reads " + hex(status) + " with nothing in flight");
  check_all(env, driver, slow);

  // NS_COUNT of an enabled drive and PASID of an enabled ring apply to descriptors read after the write's B
  {
    constexpr uint32_t kOtherPasid = kPasid + 5;
    Buffers other(driver, kOtherPasid, 1);
    const uint8_t ns_resp = write_resp(env, drive_reg(1, 0x2c), 2);
    env.check(ns_resp == kRespOkay, "NS_COUNT write to an enabled drive answered " + std::to_string(ns_resp));
    env.ref().setup().drives[1].ns_count = 2;
    const uint8_t pasid_resp = write_resp(env, ring_reg(9, 0x0c), kOtherPasid);
    env.check(pasid_resp == kRespOkay, "PASID write to an enabled ring answered " + std::to_string(pasid_resp));
    env.ref().setup().rings[9].pasid = kOtherPasid;

    std::vector<unsigned> late;
    auto post = [&](uint32_t nsid, uint32_t pasid) {
      ++tag;
      const uint64_t dst = other.destination(512, PageSize::k4K, false);
      late.push_back(driver.post(9, read_descriptor(1, nsid, 0x100 * tag, 0, dst, other.completion(),
                                                    static_cast<uint16_t>(tag), pasid, false)));
    };
    post(2, kOtherPasid);
    post(3, kOtherPasid);
    post(2, kPasid);
    driver.doorbell(9);
    driver.wait(late, 20'000);
    check_all(env, driver, late);
    const Record want[] = {
        Record{static_cast<uint16_t>(tag - 2), 0x00, 1, 0, 9, 0x00, 0},
        Record{static_cast<uint16_t>(tag - 1), 0x01, 1, 0, 9, 0x04, 0},
        Record{static_cast<uint16_t>(tag), 0x01, 1, 0, 9, 0x05, 0},
    };
    for (unsigned n = 0; n < 3; ++n) driver.check_record(late[n], want[n]);

    env.reg_write(drive_reg(1, 0x2c), 4);
    env.ref().setup().drives[1].ns_count = 4;
    env.reg_write(ring_reg(9, 0x0c), kPasid);
    env.ref().setup().rings[9].pasid = kPasid;
  }

  env.note("ats_tcpl_ready checked in " + std::to_string(tcpl.checked) + " cycles with a translation open");
  env.check(tcpl.checked > 0, "no cycle with a translation request open");
  env.check(tcpl.low == 0, "ats_tcpl_ready low in " + std::to_string(tcpl.low) +
                               " cycles with a translation open, first in cycle " + std::to_string(tcpl.first_low));
}

}  // namespace vgd
