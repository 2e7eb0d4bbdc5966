#include "ref_model.h"

#include <algorithm>
#include <cstdio>

#include "../common/pattern.h"

namespace vgd {

namespace {

void put(uint8_t* bytes, unsigned offset, uint64_t value, unsigned width) {
  for (unsigned i = 0; i < width; ++i) bytes[offset + i] = static_cast<uint8_t>(value >> (8 * i));
}

uint64_t get(const uint8_t* bytes, unsigned offset, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) value |= static_cast<uint64_t>(bytes[offset + i]) << (8 * i);
  return value;
}

}  // namespace

// descriptor and record layouts

std::array<uint8_t, 64> Descriptor::bytes() const {
  std::array<uint8_t, 64> out{};
  put(out.data(), 0, opcode, 1);
  put(out.data(), 1, flags, 1);
  put(out.data(), 2, drive, 1);
  put(out.data(), 3, reserved_drive, 1);
  put(out.data(), 4, nsid, 4);
  put(out.data(), 8, slba, 8);
  put(out.data(), 16, nlb, 2);
  put(out.data(), 18, sgl_count, 2);
  put(out.data(), 20, pasid, 4);
  put(out.data(), 24, dst_va, 8);
  put(out.data(), 32, cpl_va, 8);
  put(out.data(), 40, cpl_tag, 2);
  std::copy(reserved_tail.begin(), reserved_tail.end(), out.begin() + 42);
  return out;
}

Descriptor Descriptor::parse(const uint8_t* bytes) {
  Descriptor d;
  d.opcode = static_cast<uint8_t>(get(bytes, 0, 1));
  d.flags = static_cast<uint8_t>(get(bytes, 1, 1));
  d.drive = static_cast<uint8_t>(get(bytes, 2, 1));
  d.reserved_drive = static_cast<uint8_t>(get(bytes, 3, 1));
  d.nsid = static_cast<uint32_t>(get(bytes, 4, 4));
  d.slba = get(bytes, 8, 8);
  d.nlb = static_cast<uint16_t>(get(bytes, 16, 2));
  d.sgl_count = static_cast<uint16_t>(get(bytes, 18, 2));
  d.pasid = static_cast<uint32_t>(get(bytes, 20, 4));
  d.dst_va = get(bytes, 24, 8);
  d.cpl_va = get(bytes, 32, 8);
  d.cpl_tag = static_cast<uint16_t>(get(bytes, 40, 2));
  std::copy(bytes + 42, bytes + 64, d.reserved_tail.begin());
  return d;
}

std::array<uint8_t, 16> Record::bytes() const {
  std::array<uint8_t, 16> out{};
  put(out.data(), 0, cpl_tag, 2);
  put(out.data(), 2, status, 1);
  put(out.data(), 3, done, 1);
  put(out.data(), 4, nvme_status, 2);
  put(out.data(), 6, ring, 1);
  put(out.data(), 7, detail, 1);
  put(out.data(), 8, reserved, 8);
  return out;
}

Record Record::parse(const uint8_t* bytes) {
  Record r;
  r.cpl_tag = static_cast<uint16_t>(get(bytes, 0, 2));
  r.status = static_cast<uint8_t>(get(bytes, 2, 1));
  r.done = static_cast<uint8_t>(get(bytes, 3, 1));
  r.nvme_status = static_cast<uint16_t>(get(bytes, 4, 2));
  r.ring = static_cast<uint8_t>(get(bytes, 6, 1));
  r.detail = static_cast<uint8_t>(get(bytes, 7, 1));
  r.reserved = get(bytes, 8, 8);
  return r;
}

std::string Record::text() const {
  char buffer[128];
  std::snprintf(buffer, sizeof buffer, "tag %u status 0x%02x done %u nvme 0x%04x ring %u detail 0x%02x rsvd 0x%llx",
                cpl_tag, status, done, nvme_status, ring, detail, static_cast<unsigned long long>(reserved));
  return buffer;
}

bool Record::operator==(const Record& other) const { return bytes() == other.bytes(); }

// commands and PRPs

unsigned Command::pages() const {
  const uint32_t first = window_offset();
  return ((first + length - 1) >> 12) - (first >> 12) + 1;
}

uint64_t Command::prp1(const BridgeSetup& setup, unsigned tag) const {
  return setup.aperture + (static_cast<uint64_t>(tag) << 17) + window_offset();
}

uint64_t Command::prp2(const BridgeSetup& setup, unsigned tag) const {
  const unsigned count = pages();
  if (count == 1) return 0;
  if (count == 2) return setup.aperture + (static_cast<uint64_t>(tag) << 17) + ((window_offset() & ~0xfffU) + 0x1000);
  return RefModel::prp_list_address(setup.aperture, tag);
}

// Entry i is the page after the one PRP1 names plus i, as NVMe lays out a PRP
// list behind PRP2. 256 bytes hold the 32 entries of a 33-page command.
std::vector<uint64_t> Command::prp_list(const BridgeSetup& setup, unsigned tag) const {
  std::vector<uint64_t> entries(32, 0);
  const unsigned count = pages();
  if (count < 3) return entries;
  const uint64_t first_page = setup.aperture + (static_cast<uint64_t>(tag) << 17) + (window_offset() & ~0xfffU);
  for (unsigned i = 0; i + 1 < count && i < entries.size(); ++i) entries[i] = first_page + 0x1000ULL * (i + 1);
  return entries;
}

uint64_t RefModel::prp_list_address(uint64_t aperture, unsigned tag) {
  return aperture + (static_cast<uint64_t>(kControlTagFirst + tag / 128) << 17) + 0x18000 + 256ULL * (tag % 128);
}

// prediction

uint8_t Prediction::value(uint64_t request_offset) const {
  const unsigned shift = lba_shift;
  const uint64_t lba = descriptor.slba + (request_offset >> shift);
  const uint32_t within = static_cast<uint32_t>(request_offset & ((1ULL << shift) - 1));
  auto block = written.find(lba);
  if (block != written.end() && within < block->second.size()) return block->second[within];
  return lba_byte(descriptor.drive, descriptor.nsid, lba, within);
}

const Placement* Prediction::placement_of(uint64_t request_offset) const {
  for (const Placement& placement : placements)
    if (request_offset - placement.request_offset < placement.bytes) return &placement;
  return nullptr;
}

uint64_t RefModel::request_bytes(const Descriptor& descriptor) const {
  const unsigned shift = descriptor.drive < kNumDrives ? setup_.drives[descriptor.drive].lba_shift : 9;
  return (static_cast<uint64_t>(descriptor.nlb) + 1) << shift;
}

uint64_t RefModel::mdts_bytes(unsigned drive) const {
  const unsigned mdts = setup_.drives[drive].mdts;
  if (mdts == 0) return 0;
  return 4096ULL << mdts;
}

Port RefModel::route(uint64_t pa) const {
  const uint64_t page = pa & ~0xfffULL;
  return (setup_.hbm_base <= page && page < setup_.hbm_limit) ? Port::kMem : Port::kUp;
}

Translation RefModel::resolve(uint32_t pasid, uint64_t va, bool need_write) const {
  const Translation t = pages_.translate(pasid, va);
  const bool usable = need_write ? t.usable_for_write() : t.usable_for_read();
  if (usable || t.status != TcplStatus::kSuccess || setup_.prg_credits == 0) return t;
  const FaultPlan* plan = pages_.fault_plan(pasid, va);
  if (plan == nullptr || !plan->respond || plan->code != 0 || !(need_write ? plan->write : plan->read)) return t;
  Translation granted;
  granted.present = true;
  granted.read = plan->read;
  granted.write = plan->write;
  granted.page_va = va & ~0xfffULL;
  granted.page_pa = plan->pa & ~0xfffULL;
  granted.size = PageSize::k4K;
  return granted;
}

uint8_t RefModel::validate(unsigned ring, const Descriptor& d) const {
  bool reserved_clear = (d.flags & 0xfe) == 0 && d.reserved_drive == 0 && d.sgl_count == 0 && (d.pasid >> 20) == 0;
  for (uint8_t byte : d.reserved_tail) reserved_clear = reserved_clear && byte == 0;
  if (!reserved_clear) return kDetailReserved;

  const bool opcode_ok = d.opcode == kOpcodeRead || (setup_.write_path && d.opcode == kOpcodeWrite);
  if (!opcode_ok) return kDetailOpcode;

  if (d.drive >= kNumDrives || !setup_.drives[d.drive].enabled) return kDetailDrive;
  const DriveSetup& drive = setup_.drives[d.drive];

  if (d.nsid < 1 || d.nsid > drive.ns_count) return kDetailNsid;
  if (d.pasid != setup_.rings[ring].pasid) return kDetailPasid;

  const uint64_t lba_bytes = 1ULL << drive.lba_shift;
  if ((d.dst_va & (lba_bytes - 1)) != 0) return kDetailDstAlign;

  const uint64_t length = request_bytes(d);
  const bool lba_overflow = d.slba + d.nlb < d.slba;
  const bool va_overflow = d.dst_va + (length - 1) < d.dst_va;
  if (lba_overflow || va_overflow) return kDetailLength;
  return kDetailNone;
}

Prediction RefModel::predict(unsigned ring, const Descriptor& d) const {
  Prediction p;
  p.ring = ring;
  p.descriptor = d;
  p.group = ring / 8;
  p.lba_shift = d.drive < kNumDrives ? setup_.drives[d.drive].lba_shift : 9;
  const RingSetup& ring_setup = setup_.rings[ring];
  const bool irq_wanted = (d.flags & 1) != 0 && ring_setup.irq_enable;

  // a misaligned record address halts the ring before any other check
  if ((d.cpl_va & 0xf) != 0) {
    p.consumed = false;
    p.halt = kHaltCplAlign;
    p.interrupt = true;
    return p;
  }

  p.expected.cpl_tag = d.cpl_tag;
  p.expected.done = 1;
  p.expected.ring = static_cast<uint8_t>(ring);

  const uint8_t detail = validate(ring, d);
  if (detail != kDetailNone) {
    p.expected.status = kInvalid;
    p.expected.detail = detail;
  } else {
    // completion address must translate before anything is cut
    const Translation cpl = resolve(ring_setup.pasid, d.cpl_va);
    if (!cpl.usable_for_write()) {
      p.halt = kHaltCplFault;
      p.interrupt = true;
      return p;
    }

    const DriveSetup& drive = setup_.drives[d.drive];
    p.write = d.opcode == kOpcodeWrite;
    const uint64_t length = request_bytes(d);
    const uint64_t end = d.dst_va + length;  // may be 2^64, which wraps to 0
    const uint64_t mdts = mdts_bytes(d.drive);
    uint64_t address = d.dst_va;
    p.expected.status = kSuccess;

    while (address - d.dst_va < length) {
      const Translation page = resolve(d.pasid, address, !p.write);
      if (!(p.write ? page.usable_for_read() : page.usable_for_write())) {
        p.expected.status = kTranslationFault;
        break;
      }

      uint64_t cut = end - address;
      cut = std::min(cut, page.page_end() - address);
      cut = std::min(cut, kWindowBytes - (address & (kWindowBytes - 1)));
      if (mdts != 0) cut = std::min(cut, mdts);

      Command command;
      command.drive = d.drive;
      command.nsid = d.nsid;
      command.request_offset = address - d.dst_va;
      command.slba = d.slba + (command.request_offset >> drive.lba_shift);
      command.blocks = static_cast<uint32_t>(cut >> drive.lba_shift);
      command.va = address;
      command.length = static_cast<uint32_t>(cut);
      p.commands.push_back(command);

      Placement placement;
      placement.va = address;
      placement.pa = page.physical(address);
      placement.bytes = static_cast<uint32_t>(cut);
      placement.request_offset = command.request_offset;
      placement.port = route(placement.pa);
      p.placements.push_back(placement);

      p.bytes += cut;
      address += cut;
    }

    if (!p.write && written_block) {
      for (uint64_t lba = d.slba; lba - d.slba < p.bytes >> drive.lba_shift; ++lba)
        if (const std::vector<uint8_t>* block = written_block(d.drive, d.nsid, lba)) p.written[lba] = *block;
    }
  }

  // the record address is translated again when the record is written
  // only the precheck of a valid descriptor makes a page request for the record page
  const Translation record =
      detail == kDetailNone ? resolve(ring_setup.pasid, d.cpl_va) : pages_.translate(ring_setup.pasid, d.cpl_va);
  if (!record.usable_for_write()) {
    p.halt = kHaltRecordFault;
    p.interrupt = true;
    return p;
  }
  p.record = true;
  p.record_pa = record.physical(d.cpl_va);
  p.record_port = route(p.record_pa);
  p.interrupt = irq_wanted;
  return p;
}

}  // namespace vgd
