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

std::array<uint8_t, 16> SglEntry::bytes() const {
  std::array<uint8_t, 16> out{};
  put(out.data(), 0, address, 8);
  put(out.data(), 8, length, 4);
  std::copy(reserved.begin(), reserved.end(), out.begin() + 12);
  out[15] = identifier;
  return out;
}

SglEntry SglEntry::parse(const uint8_t* bytes) {
  SglEntry e;
  e.address = get(bytes, 0, 8);
  e.length = static_cast<uint32_t>(get(bytes, 8, 4));
  std::copy(bytes + 12, bytes + 15, e.reserved.begin());
  e.identifier = bytes[15];
  return e;
}

const char* sgl_case_name(unsigned index) {
  static const char* const names[kCaseCount] = {
      "data_block",        "bit_bucket",         "zero_length",         "segment",
      "last_segment",      "three_segments",     "out_of_order",        "partial_last",
      "past_length",       "no_data_block",      "cut_page",            "cut_128k",
      "cut_mdts",          "beat_offset",        "rule_type",           "rule_subtype",
      "rule_segment_not_last", "rule_in_last_segment", "rule_segment_align", "rule_segment_size",
      "rule_segment_cross", "rule_data_align",   "rule_data_length",    "rule_bucket_length",
      "rule_data_wrap",    "rule_bucket_write",  "short_list",          "read_error",
      "segment_fault",     "data_fault",         "first_segment",
  };
  return index < kCaseCount ? names[index] : "?";
}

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

bool RefModel::page_wait_never_ends(uint32_t pasid, uint64_t va, bool need_write) const {
  const Translation t = pages_.translate(pasid, va);
  const bool usable = need_write ? t.usable_for_write() : t.usable_for_read();
  if (usable || t.status != TcplStatus::kSuccess || setup_.prg_credits == 0) return false;
  const FaultPlan* plan = pages_.fault_plan(pasid, va);
  if (plan == nullptr) return false;
  if (!plan->respond) return setup_.prg_timeout == 0;
  return plan->code == 0 && !(need_write ? plan->write : plan->read);
}

bool RefModel::segment_ok(uint64_t address, uint64_t bytes) {
  if (address % 16 != 0 || bytes % 16 != 0 || bytes < 16 || bytes > 4096) return false;
  return (address & 0xfff) + bytes <= 4096;
}

// appends the commands and placements of [va, va + bytes) at request_offset,
// up to the first page that fails to translate
void RefModel::cut(Prediction& p, const Descriptor& d, uint64_t va, uint64_t bytes, uint64_t request_offset,
                   bool& fault) const {
  const DriveSetup& drive = setup_.drives[d.drive];
  const uint64_t end = va + bytes;  // may be 2^64, which wraps to 0
  const uint64_t mdts = mdts_bytes(d.drive);
  uint64_t address = va;
  while (address - va < bytes) {
    const Translation page = resolve(d.pasid, address, !p.write);
    if (!(p.write ? page.usable_for_read() : page.usable_for_write())) {
      if (page_wait_never_ends(d.pasid, address, !p.write)) p.data_waits = true;
      fault = true;
      return;
    }

    const uint64_t rest = end - address;
    const uint64_t to_page = page.page_end() - address;
    const uint64_t to_window = kWindowBytes - (address & (kWindowBytes - 1));
    uint64_t cut = std::min({rest, to_page, to_window});
    if (mdts != 0) cut = std::min(cut, mdts);
    if (cut < rest) {
      if (cut == to_page) p.cases[kCaseCutPage] = true;
      if (cut == to_window) p.cases[kCaseCut128k] = true;
      if (mdts != 0 && cut == mdts) p.cases[kCaseCutMdts] = true;
    }

    Command command;
    command.drive = d.drive;
    command.nsid = d.nsid;
    command.request_offset = request_offset + (address - va);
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
    p.extent = std::max(p.extent, command.request_offset + cut);
    address += cut;
  }
}

bool RefModel::read_entry(uint32_t pasid, uint64_t va, SglEntry& entry) const {
  const Translation t = resolve(pasid, va, false);
  if (!t.usable_for_read() || !memory_byte) return false;
  uint8_t bytes[16];
  for (unsigned i = 0; i < 16; ++i) {
    const uint64_t pa = t.physical(va + i);
    bytes[i] = memory_byte(route(pa), pa);
  }
  entry = SglEntry::parse(bytes);
  return true;
}

// The list walk: descriptors in list order, a running total of Data Block and
// Bit Bucket lengths, and nothing past the descriptor at which the total
// reaches the request's length.
void RefModel::walk(Prediction& p, const Descriptor& d) const {
  p.sgl = true;
  const uint64_t length = request_bytes(d);
  const uint64_t lba_bytes = 1ULL << setup_.drives[d.drive].lba_shift;
  uint64_t total = 0;
  uint64_t segment = d.dst_va;
  uint64_t entries = uint64_t{d.sgl_count} + 1;
  bool in_last = false;
  bool data_fault = false;
  bool have_block = false;
  uint64_t previous_block = 0;
  unsigned segments = 0;
  uint64_t stop_segment = 0;   // segment and entry index at which the walk ended
  uint64_t stop_entries = 0;
  uint64_t stop_index = 0;
  WalkEnd end = WalkEnd::kShort;
  unsigned rule = kCaseCount;

  bool done = false;
  while (!done) {
    ++segments;
    if (segment % 128 != 0) p.cases[kCaseBeatOffset] = true;
    if (!resolve(d.pasid, segment, false).usable_for_read()) {
      if (page_wait_never_ends(d.pasid, segment, false)) p.data_waits = true;
      end = WalkEnd::kSegmentFault;
      break;
    }

    bool chained = false;
    uint64_t last_beat = ~uint64_t{0};
    for (uint64_t i = 0; i < entries && !done && !chained; ++i) {
      const uint64_t va = segment + 16 * i;
      const uint64_t beat = va & ~uint64_t{127};
      if (beat != last_beat) {
        p.segment_beats.push_back(beat);
        last_beat = beat;
        if (segment_response && segment_response(d.pasid, beat) != 0) {
          end = WalkEnd::kReadError;
          done = true;
          break;
        }
      }
      stop_segment = segment;
      stop_entries = entries;
      stop_index = i;

      SglEntry e;
      if (!read_entry(d.pasid, va, e)) {
        end = WalkEnd::kSegmentFault;
        done = true;
        break;
      }
      auto broken = [&](unsigned which) {
        rule = which;
        end = WalkEnd::kFormat;
        done = true;
      };
      if (e.subtype() != 0) {
        broken(kCaseRuleSubtype);
        break;
      }

      switch (e.type()) {
        case kSglSegment:
        case kSglLastSegment:
          if (i + 1 != entries) {
            broken(kCaseRuleSegmentNotLast);
          } else if (in_last) {
            broken(kCaseRuleInLastSegment);
          } else if (e.address % 16 != 0) {
            broken(kCaseRuleSegmentAlign);
          } else if (e.length % 16 != 0 || e.length < 16 || e.length > 4096) {
            broken(kCaseRuleSegmentSize);
          } else if (!segment_ok(e.address, e.length)) {
            broken(kCaseRuleSegmentCross);
          } else {
            p.cases[e.type() == kSglSegment ? kCaseSegment : kCaseLastSegment] = true;
            in_last = e.type() == kSglLastSegment;
            segment = e.address;
            entries = e.length / 16;
            chained = true;
          }
          break;

        case kSglDataBlock: {
          if (e.address % lba_bytes != 0) {
            broken(kCaseRuleDataAlign);
            break;
          }
          if (e.length % lba_bytes != 0) {
            broken(kCaseRuleDataLength);
            break;
          }
          if (e.length != 0 && e.address + (e.length - 1ULL) < e.address) {
            broken(kCaseRuleDataWrap);
            break;
          }
          if (e.length == 0) {
            p.cases[kCaseZeroLength] = true;
            break;
          }
          const uint64_t use = std::min<uint64_t>(e.length, length - total);
          if (use < e.length) p.cases[kCasePartialLast] = true;
          p.cases[kCaseDataBlock] = true;
          if (have_block && e.address < previous_block) p.cases[kCaseOutOfOrder] = true;
          have_block = true;
          previous_block = e.address;
          if (!data_fault) cut(p, d, e.address, use, total, data_fault);
          total += use;
          if (total == length) {
            end = WalkEnd::kLength;
            done = true;
          }
          break;
        }

        case kSglBitBucket: {
          if (p.write) {
            broken(kCaseRuleBucketWrite);
            break;
          }
          if (e.length % lba_bytes != 0) {
            broken(kCaseRuleBucketLength);
            break;
          }
          if (e.length == 0) {
            p.cases[kCaseZeroLength] = true;
            break;
          }
          p.cases[kCaseBitBucket] = true;
          const uint64_t use = std::min<uint64_t>(e.length, length - total);
          if (use < e.length) p.cases[kCasePartialLast] = true;
          total += use;
          if (total == length) {
            end = WalkEnd::kLength;
            done = true;
          }
          break;
        }

        default:
          broken(kCaseRuleType);
          break;
      }
    }
    if (!done && !chained) {
      end = WalkEnd::kShort;
      done = true;
    }
  }

  // the list goes on past the length: its rest is never read
  if (end == WalkEnd::kLength && (stop_index + 1 < stop_entries)) p.cases[kCasePastLength] = true;
  // after a broken rule the rule of reading allows the rest of that segment
  if (end == WalkEnd::kFormat) {
    uint64_t last_beat = p.segment_beats.back();
    for (uint64_t i = stop_index + 1; i < stop_entries; ++i) {
      const uint64_t beat = (stop_segment + 16 * i) & ~uint64_t{127};
      if (beat != last_beat) p.segment_beats.push_back(beat);
      last_beat = beat;
    }
  }
  if (segments >= 3) p.cases[kCaseMultiSegment] = true;
  if (rule != kCaseCount) p.cases[rule] = true;
  if (end == WalkEnd::kLength && !have_block) p.cases[kCaseNoDataBlock] = true;

  Record walk_record = p.expected;
  switch (end) {
    case WalkEnd::kLength:
      break;
    case WalkEnd::kFormat:
      walk_record.status = kInvalid;
      walk_record.detail = kDetailSglFormat;
      break;
    case WalkEnd::kShort:
      p.cases[kCaseShortList] = true;
      walk_record.status = kInvalid;
      walk_record.detail = kDetailSglLength;
      break;
    case WalkEnd::kReadError:
      p.cases[kCaseReadError] = true;
      walk_record.status = kSglError;
      break;
    case WalkEnd::kSegmentFault:
      p.cases[kCaseSegmentFault] = true;
      walk_record.status = kTranslationFault;
      break;
    case WalkEnd::kDataFault:
      break;
  }
  p.walk_end = end;
  if (data_fault) {
    // the walker runs ahead of the cutting, so a list error after the faulting
    // page may be seen first
    p.cases[kCaseDataFault] = true;
    p.walk_end = WalkEnd::kDataFault;
    p.expected.status = kTranslationFault;
    if (walk_record.status != kSuccess && walk_record.status != kTranslationFault)
      p.alternatives.push_back(walk_record);
  } else {
    p.expected = walk_record;
  }
}

uint8_t RefModel::validate(unsigned ring, const Descriptor& d) const {
  bool reserved_clear = (d.flags & 0xfc) == 0 && d.reserved_drive == 0 && (d.sgl() || d.sgl_count == 0) &&
                        (d.pasid >> 20) == 0;
  for (uint8_t byte : d.reserved_tail) reserved_clear = reserved_clear && byte == 0;
  if (!reserved_clear) return kDetailReserved;

  const bool opcode_ok = d.opcode == kOpcodeRead || (setup_.write_path && d.opcode == kOpcodeWrite);
  if (!opcode_ok) return kDetailOpcode;

  if (d.drive >= kNumDrives || !setup_.drives[d.drive].enabled) return kDetailDrive;
  const DriveSetup& drive = setup_.drives[d.drive];

  if (d.nsid < 1 || d.nsid > drive.ns_count) return kDetailNsid;
  if (d.pasid != setup_.rings[ring].pasid) return kDetailPasid;

  const uint64_t lba_bytes = 1ULL << drive.lba_shift;
  if (d.sgl()) {
    if (!segment_ok(d.dst_va, 16ULL * (uint64_t{d.sgl_count} + 1))) return kDetailSglSegment;
  } else if ((d.dst_va & (lba_bytes - 1)) != 0) {
    return kDetailDstAlign;
  }

  const uint64_t length = request_bytes(d);
  const bool lba_overflow = d.slba + d.nlb < d.slba;
  const bool va_overflow = !d.sgl() && d.dst_va + (length - 1) < d.dst_va;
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

  // a contained drive ends the checks after DRIVE
  const uint8_t detail = validate(ring, d);
  const bool past_drive = detail == kDetailNone || detail >= kDetailNsid;
  if (past_drive && setup_.drives[d.drive].contained) {
    p.expected.status = kDriveContained;
    p.expected.detail = kDetailNone;
  } else if (detail != kDetailNone) {
    p.expected.status = kInvalid;
    p.expected.detail = detail;
    if (detail == kDetailSglSegment) {
      p.sgl = true;
      p.cases[kCaseFirstSegment] = true;
    }
  } else {
    // completion address must translate before anything is cut
    const Translation cpl = resolve(ring_setup.pasid, d.cpl_va);
    if (!cpl.usable_for_write() && page_wait_never_ends(ring_setup.pasid, d.cpl_va)) {
      p.data_waits = true;
      p.waits_for_page = true;
      return p;
    }
    if (!cpl.usable_for_write()) {
      p.halt = kHaltCplFault;
      p.interrupt = true;
      return p;
    }

    p.write = d.opcode == kOpcodeWrite;
    p.expected.status = kSuccess;
    if (d.sgl()) {
      walk(p, d);
    } else {
      bool fault = false;
      cut(p, d, d.dst_va, request_bytes(d), 0, fault);
      if (fault) p.expected.status = kTranslationFault;
    }
    p.required_commands = p.sgl && p.walk_end == WalkEnd::kSegmentFault ? 0 : p.commands.size();
    const DriveSetup& drive = setup_.drives[d.drive];

    if (!p.write && written_block) {
      for (uint64_t lba = d.slba; lba - d.slba < p.extent >> drive.lba_shift; ++lba)
        if (const std::vector<uint8_t>* block = written_block(d.drive, d.nsid, lba)) p.written[lba] = *block;
    }
  }

  place_record(p);
  return p;
}

// The record address is translated again when the record is due, and a page
// that is not present then is brought in by a page request, as at the check
// before the first command.
void RefModel::place_record(Prediction& p) const {
  const RingSetup& ring_setup = setup_.rings[p.ring];
  const Translation record = resolve(ring_setup.pasid, p.descriptor.cpl_va);
  p.waits_for_page = p.data_waits;
  if (p.data_waits || (!record.usable_for_write() && page_wait_never_ends(ring_setup.pasid, p.descriptor.cpl_va))) {
    p.record = false;
    p.halt = kHaltNone;
    p.interrupt = false;
    p.waits_for_page = true;
    return;
  }
  if (!record.usable_for_write()) {
    p.record = false;
    p.halt = kHaltRecordFault;
    p.interrupt = true;
    return;
  }
  p.record = true;
  p.halt = kHaltNone;
  p.record_pa = record.physical(p.descriptor.cpl_va);
  p.record_port = route(p.record_pa);
  p.interrupt = (p.descriptor.flags & 1) != 0 && ring_setup.irq_enable;
}

}  // namespace vgd
