#include "driver.h"

#include "agent_model.h"
#include "drive.h"
#include "hex.h"
#include "list_memory.h"
#include "mem.h"
#include "scoreboard.h"

namespace vgd {

namespace {

constexpr uint32_t kRegApertureLo = 0x0010;
constexpr uint32_t kRegApertureHi = 0x0014;
constexpr uint32_t kRegHbmBaseLo = 0x0018;
constexpr uint32_t kRegHbmBaseHi = 0x001c;
constexpr uint32_t kRegHbmLimitLo = 0x0020;
constexpr uint32_t kRegHbmLimitHi = 0x0024;

}  // namespace

void Driver::bring_up(const DriverConfig& config) {
  config_ = config;
  BridgeSetup& setup = env_.ref().setup();
  setup.aperture = config.aperture;
  setup.hbm_base = config.hbm_base;
  setup.hbm_limit = config.hbm_limit;
  setup.prg_timeout = 0x0010'0000;  // reset value, until set_prg_timeout

  env_.reg_write(kRegApertureLo, static_cast<uint32_t>(config.aperture));
  env_.reg_write(kRegApertureHi, static_cast<uint32_t>(config.aperture >> 32));
  env_.reg_write(kRegHbmBaseLo, static_cast<uint32_t>(config.hbm_base));
  env_.reg_write(kRegHbmBaseHi, static_cast<uint32_t>(config.hbm_base >> 32));
  env_.reg_write(kRegHbmLimitLo, static_cast<uint32_t>(config.hbm_limit));
  env_.reg_write(kRegHbmLimitHi, static_cast<uint32_t>(config.hbm_limit >> 32));
  env_.set_descriptor_area(config.ring_area, uint64_t{64} * 0x20'0000);
  env_.lists().set_window(config.hbm_base, config.hbm_limit);
  sgl_pointers_ = config.sgl_pointer_mask;

  // CAPS[16] reports the write path, which the build under test must match
  const bool write_path = (env_.reg_read(kRegCaps) >> 16) & 1;
  env_.check(write_path == Env::write_path_build, std::string("CAPS[16] is ") + (write_path ? "1" : "0") +
                                                      " in the " + (Env::write_path_build ? "read-write" : "read-only") +
                                                      " build");
  setup.write_path = Env::write_path_build;

  for (unsigned d = 0; d < 8; ++d) {
    Drive& drive = env_.drive(d);
    DriveConfig& dc = drive.config();
    dc.requester = static_cast<uint16_t>(config.requester_base + 8 * d);
    dc.nsid_count = config.ns_count;
    dc.lba_shift = config.lba_shift;
    dc.sq_base = chunk(d) + 0x0000;
    dc.cq_base = chunk(d) + 0x2000;
    dc.asq_base = chunk(d) + 0x3000;
    dc.acq_base = chunk(d) + 0x4000;
    dc.sq_depth = dc.cq_depth = config.depth;
    dc.asq_depth = dc.acq_depth = 8;
    dc.io_queue_id = 1;
    dc.bar = drive_bar(d);
    dc.abort_limit = config.abort_limit;
    dc.sgl_pointers = (config.sgl_pointer_mask >> d) & 1;
    dc.aperture = config.aperture;

    uint64_t sq_db = dc.bar + 0x1000 + 8 * dc.io_queue_id;
    uint64_t cq_db = sq_db + 4;
    uint64_t asq_db = dc.bar + 0x1000;
    uint64_t acq_db = asq_db + 4;
    env_.reg_write(drive_reg(d, 0x04), dc.requester);
    env_.reg_write(drive_reg(d, 0x08), static_cast<uint32_t>(sq_db));
    env_.reg_write(drive_reg(d, 0x0c), static_cast<uint32_t>(sq_db >> 32));
    env_.reg_write(drive_reg(d, 0x10), static_cast<uint32_t>(cq_db));
    env_.reg_write(drive_reg(d, 0x14), static_cast<uint32_t>(cq_db >> 32));
    env_.reg_write(drive_reg(d, 0x18), static_cast<uint32_t>(asq_db));
    env_.reg_write(drive_reg(d, 0x1c), static_cast<uint32_t>(asq_db >> 32));
    env_.reg_write(drive_reg(d, 0x20), static_cast<uint32_t>(acq_db));
    env_.reg_write(drive_reg(d, 0x24), static_cast<uint32_t>(acq_db >> 32));
    env_.reg_write(drive_reg(d, 0x28), dc.io_queue_id | ((config.depth - 1) << 16));
    env_.reg_write(drive_reg(d, 0x2c), config.ns_count);
    env_.reg_write(drive_reg(d, 0x30), format_value(d, config.abort_limit));
    env_.reg_write(drive_reg(d, 0x34), config.timeout);

    DriveSetup& ds = setup.drives[d];
    ds.requester = dc.requester;
    ds.ns_count = config.ns_count;
    ds.lba_shift = config.lba_shift;
    ds.mdts = config.mdts;
    ds.depth = config.depth;
    ds.sq_doorbell = sq_db;
    ds.cq_doorbell = cq_db;
    ds.asq_doorbell = asq_db;
    ds.acq_doorbell = acq_db;
    ds.sgl_pointers = dc.sgl_pointers;
    ds.enabled = false;
    if (config.drive_mask & (1u << d)) enable_drive(d);
  }
  env_.reg_write(kRegCtrl, 1);
}

void Driver::enable_drive(unsigned d) {
  env_.reg_write(drive_reg(d, 0x00), 1);
  env_.ref().setup().drives[d].enabled = true;
}

void Driver::disable_drive(unsigned d) {
  env_.reg_write(drive_reg(d, 0x00), 0);
  env_.ref().setup().drives[d].enabled = false;
}

void Driver::tune_drive(unsigned d, const DriveTuning& tuning) {
  DriveConfig& dc = env_.drive(d).config();
  dc.sq_depth = dc.cq_depth = tuning.depth;
  dc.abort_limit = tuning.abort_limit;
  env_.reg_write(drive_reg(d, 0x28), dc.io_queue_id | ((tuning.depth - 1) << 16));
  env_.reg_write(drive_reg(d, 0x30), format_value(d, tuning.abort_limit));
  env_.reg_write(drive_reg(d, 0x34), tuning.timeout);
  env_.ref().setup().drives[d].depth = tuning.depth;
}

uint32_t Driver::format_value(unsigned d, unsigned abort_limit) const {
  const uint32_t sgl = ((sgl_pointers_ >> d) & 1) ? 1u << 24 : 0u;
  return config_.lba_shift | (config_.mdts << 8) | (abort_limit << 16) | sgl;
}

void Driver::set_sgl_pointers(unsigned d, bool on) {
  if (env_.ref().setup().drives[d].enabled) env_.fail("FORMAT[24] of drive " + std::to_string(d) + " set while enabled");
  sgl_pointers_ = static_cast<uint8_t>(on ? sgl_pointers_ | (1u << d) : sgl_pointers_ & ~(1u << d));
  env_.reg_write(drive_reg(d, 0x30), format_value(d, env_.drive(d).config().abort_limit));
  env_.drive(d).config().sgl_pointers = on;
  env_.ref().setup().drives[d].sgl_pointers = on;
}

void Driver::setup_ring(unsigned ring, const RingConfig& config) {
  uint64_t base = ring_base(ring);
  env_.reg_write(ring_reg(ring, 0x18), 0);
  env_.reg_write(ring_reg(ring, 0x00), static_cast<uint32_t>(base));
  env_.reg_write(ring_reg(ring, 0x04), static_cast<uint32_t>(base >> 32));
  env_.reg_write(ring_reg(ring, 0x08), config.size_log2);
  env_.reg_write(ring_reg(ring, 0x0c), config.pasid);
  env_.reg_write(ring_reg(ring, 0x10), config.weight);
  env_.reg_write(ring_reg(ring, 0x14), config.credit);
  if (config.write_head) env_.reg_write(ring_reg(ring, 0x1c), tails_[ring]);
  env_.reg_write(ring_reg(ring, 0x18), 1u | (config.irq ? 2u : 0u));
  prepare_ring(ring, config);
}

void Driver::prepare_ring(unsigned ring, const RingConfig& config) {
  sizes_[ring] = config.size_log2;
  RingSetup& rs = env_.ref().setup().rings[ring];
  rs.pasid = config.pasid;
  rs.irq_enable = config.irq;
  env_.hbm().allow_rewrite(ring_base(ring), uint64_t{64} << config.size_log2);
}

unsigned Driver::post(unsigned ring, const Descriptor& descriptor) {
  uint16_t index = tails_[ring];
  uint64_t address = ring_base(ring) + 64 * (index & ((1u << sizes_[ring]) - 1));
  auto bytes = descriptor.bytes();
  env_.hbm().store().fill(address, bytes.data(), bytes.size());
  tails_[ring] = static_cast<uint16_t>(index + 1);
  return env_.scoreboard().expect(ring, descriptor, env_.cycle());
}

unsigned Driver::replace(unsigned ring, uint16_t index, const Descriptor& descriptor) {
  uint64_t address = ring_base(ring) + 64 * (index & ((1u << sizes_[ring]) - 1));
  auto bytes = descriptor.bytes();
  env_.hbm().store().fill(address, bytes.data(), bytes.size());
  return env_.scoreboard().expect(ring, descriptor, env_.cycle());
}

uint8_t Driver::wait_halt(unsigned ring, uint64_t max_cycles) {
  uint64_t start = env_.cycle();
  uint32_t status = 0;
  while (!((status = env_.reg_read(ring_reg(ring, 0x24))) & 1)) {
    if (env_.cycle() - start > max_cycles) env_.fail("ring " + std::to_string(ring) + " never halted");
    env_.step(32);
  }
  uint8_t cause = static_cast<uint8_t>(status >> 8);
  env_.scoreboard().ring_halted(ring, cause, env_.cycle());
  return cause;
}

void Driver::clear_halt(unsigned ring) { env_.reg_write(ring_reg(ring, 0x24), 1); }

void Driver::clear_interrupt(unsigned ring) {
  env_.reg_write(ring < 32 ? 0x0040 : 0x0044, 1u << (ring % 32));
  env_.scoreboard().irq_cleared(ring, env_.cycle());
}

uint64_t Driver::read_irq_status() {
  uint64_t value = 0;
  for (unsigned word = 0; word < 2; ++word) {
    uint32_t half = env_.reg_read(word == 0 ? 0x0040 : 0x0044);
    env_.scoreboard().irq_status_read(word, half, env_.cycle());
    value |= uint64_t{half} << (32 * word);
  }
  return value;
}

void Driver::doorbell(unsigned ring) { env_.reg_write(0x2000 + 4 * ring, tails_[ring]); }

void Driver::map(uint32_t pasid, uint64_t va, uint64_t pa, uint64_t bytes, PageSize size) {
  uint64_t page = page_bytes(size);
  uint64_t start = va & ~(page - 1);
  uint64_t frame = pa & ~(page - 1);
  for (uint64_t v = start; v < va + bytes; v += page, frame += page) env_.agent().map(pasid, v, frame, size);
}

void Driver::wait(const std::vector<unsigned>& ids, uint64_t max_cycles) {
  env_.run_until(
      [&] {
        for (unsigned id : ids)
          if (!env_.scoreboard().done(id)) return false;
        return true;
      },
      max_cycles, std::to_string(ids.size()) + " requests to complete");
}

void Driver::fill_source(uint32_t pasid, uint64_t va, uint64_t bytes, uint32_t seed) {
  for (uint64_t o = 0; o < bytes; ++o) {
    Translation t = env_.agent().translate(pasid, va + o);
    if (!t.present) env_.fail("source " + hex(va + o) + " is not mapped");
    uint64_t pa = t.physical(va + o);
    // never zero, so that a zero beat is told apart from data
    uint8_t value = static_cast<uint8_t>(1 + (source_byte(seed, va + o) % 255));
    (local(pa) ? env_.hbm() : env_.host()).store().fill(pa, &value, 1);
  }
}

uint8_t Driver::source_byte(uint32_t seed, uint64_t va) {
  uint64_t x = (uint64_t{seed} << 32) ^ (va * 0x9e3779b97f4a7c15ULL);
  x ^= x >> 29;
  x *= 0xbf58476d1ce4e5b9ULL;
  x ^= x >> 32;
  return static_cast<uint8_t>(x);
}

// a WRITE request's blocks on the drive equal its source through the page table
void Driver::check_media(unsigned id) {
  const Prediction& p = env_.scoreboard().prediction(id);
  const Descriptor& d = p.descriptor;
  unsigned shift = env_.ref().setup().drives[d.drive].lba_shift;
  uint64_t bytes = uint64_t{d.nlb + 1u} << shift;
  uint64_t mismatches = 0;
  std::string first;
  for (uint64_t o = 0; o < bytes; ++o) {
    const Placement* placement = d.sgl() ? p.placement_of(o) : nullptr;
    if (d.sgl() && placement == nullptr) continue;
    uint64_t va = placement ? placement->va + (o - placement->request_offset) : d.dst_va + o;
    Translation t = env_.agent().translate(d.pasid & 0xfffff, va);
    if (!t.usable_for_read()) env_.fail("source " + hex(va) + " has no read translation after a successful record");
    uint64_t pa = t.physical(va);
    uint8_t want = (local(pa) ? env_.hbm() : env_.host()).store().read(pa);
    uint8_t seen = 0;
    bool written = env_.drive(d.drive).media_byte(d.nsid, d.slba + (o >> shift), static_cast<uint32_t>(o & ((1u << shift) - 1)), seen);
    if (!written || seen != want) {
      if (!mismatches)
        first = "request " + std::to_string(id) + " byte " + hex(o) + " (source pa " + hex(pa) + "): drive holds " +
                (written ? hex(seen) : std::string("nothing")) + ", source " + hex(want);
      ++mismatches;
    }
  }
  env_.check(mismatches == 0, first + (mismatches > 1 ? " (" + std::to_string(mismatches) + " bytes wrong)" : ""));
}

void Driver::check_data(unsigned id, bool once) {
  const Prediction& p = env_.scoreboard().prediction(id);
  const Descriptor& d = p.descriptor;
  if (!p.record || p.expected.status != kSuccess) return;
  if (p.write) {
    check_media(id);
    return;
  }
  unsigned shift = env_.ref().setup().drives[d.drive].lba_shift;
  uint64_t bytes = uint64_t{d.nlb + 1u} << shift;
  uint64_t mismatches = 0;
  std::string first;
  for (uint64_t o = 0; o < bytes; ++o) {
    // a list's Bit Buckets land nowhere, which the scoreboard checks
    const Placement* placement = d.sgl() ? p.placement_of(o) : nullptr;
    if (d.sgl() && placement == nullptr) continue;
    uint64_t va = placement ? placement->va + (o - placement->request_offset) : d.dst_va + o;
    Translation t = env_.agent().translate(d.pasid & 0xfffff, va);
    if (!t.usable_for_write()) {
      env_.fail("destination " + hex(va) + " has no translation after a successful record");
    }
    uint64_t pa = t.physical(va);
    MemModel& memory = local(pa) ? env_.hbm() : env_.host();
    uint8_t want = p.value(o);
    uint8_t seen = memory.store().read(pa);
    unsigned writes = memory.store().write_count(pa);
    if (seen != want || writes == 0 || (once && writes != 1)) {
      if (!mismatches)
        first = "request " + std::to_string(id) + " byte " + hex(o) + " at pa " + hex(pa) + ": seen " + hex(seen) +
                " want " + hex(want) + ", written " + std::to_string(writes) + " times";
      ++mismatches;
    }
  }
  env_.check(mismatches == 0, first + (mismatches > 1 ? " (" + std::to_string(mismatches) + " bytes wrong)" : ""));
}

void Driver::check_record(unsigned id) {
  const Prediction& p = env_.scoreboard().prediction(id);
  if (p.record) check_record(id, p.expected);
}

void Driver::check_record(unsigned id, const Record& want) {
  const Prediction& p = env_.scoreboard().prediction(id);
  const Descriptor& d = p.descriptor;
  // records go through the ring's address space, whatever the descriptor says
  const uint32_t pasid = env_.ref().setup().rings[p.ring].pasid;
  Translation t = env_.agent().translate(pasid, d.cpl_va);
  env_.check(t.usable_for_write(), "completion page " + hex(d.cpl_va) + " not writable");
  uint64_t pa = t.physical(d.cpl_va);
  // a record translated before its page moved lands at an earlier frame
  if ((local(pa) ? env_.hbm() : env_.host()).store().write_count(pa) == 0)
    for (uint64_t old : env_.scoreboard().old_frames(pasid, d.cpl_va))
      if ((local(old) ? env_.hbm() : env_.host()).store().write_count(old) != 0) pa = old;
  MemModel& memory = local(pa) ? env_.hbm() : env_.host();
  uint8_t bytes[16];
  memory.store().read_block(pa, bytes, 16);
  Record seen = Record::parse(bytes);
  env_.check(memory.store().write_count(pa) >= 1, "record of request " + std::to_string(id) + " never written");
  env_.check(seen == want, "record of request " + std::to_string(id) + ": seen " + seen.text() + ", want " +
                               want.text());
}

}  // namespace vgd
