#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "../agent/page_table.h"

namespace vgd {

enum class Port : uint8_t { kMem, kUp };

inline const char* port_name(Port port) { return port == Port::kMem ? "m_mem" : "m_up"; }

// bridge status codes and validation details of the completion record
enum Status : uint8_t {
  kSuccess = 0x00,
  kInvalid = 0x01,
  kDriveError = 0x02,
  kTranslationFault = 0x03,
  kTimeout = 0x04,
  kDriveContained = 0x05,
  kReplayExhausted = 0x06,
  kSglError = 0x07,
};

enum Detail : uint8_t {
  kDetailNone = 0x00,
  kDetailReserved = 0x01,
  kDetailOpcode = 0x02,
  kDetailDrive = 0x03,
  kDetailNsid = 0x04,
  kDetailPasid = 0x05,
  kDetailDstAlign = 0x06,
  kDetailLength = 0x07,
  kDetailSglSegment = 0x08,
  kDetailSglFormat = 0x09,
  kDetailSglLength = 0x0a,
};

enum HaltCause : uint8_t {
  kHaltNone = 0x00,
  kHaltFetchError = 0x01,
  kHaltCplAlign = 0x02,
  kHaltCplFault = 0x03,
  kHaltRecordFault = 0x04,
  kHaltRecordError = 0x05,
};

constexpr uint8_t kFlagIrq = 0x01;
constexpr uint8_t kFlagSgl = 0x02;
constexpr uint8_t kOpcodeWrite = 0x01;
constexpr uint8_t kOpcodeRead = 0x02;
constexpr unsigned kNumRings = 64;
constexpr unsigned kNumDrives = 8;
constexpr unsigned kNumTags = 1024;
constexpr unsigned kControlTagFirst = 1016;
constexpr uint64_t kWindowBytes = 1ULL << 17;

// register values the prediction depends on, as the test programmed them
struct DriveSetup {
  bool enabled = false;
  uint16_t requester = 0;
  uint32_t ns_count = 0;
  unsigned lba_shift = 9;
  unsigned mdts = 0;      // FORMAT[11:8]
  unsigned depth = 128;   // QUEUE depth minus one, plus one
  uint64_t sq_doorbell = 0;
  uint64_t cq_doorbell = 0;
  uint64_t asq_doorbell = 0;
  uint64_t acq_doorbell = 0;
  bool sgl_pointers = false;  // FORMAT[24]
  bool contained = false;     // CONTAINED[d] as the test last read it
};

struct RingSetup {
  uint32_t pasid = 0;
  bool irq_enable = false;
};

struct BridgeSetup {
  uint64_t aperture = 0;
  uint64_t hbm_base = 0;   // local window, page addresses
  uint64_t hbm_limit = 0;
  bool write_path = false;
  unsigned prg_credits = 16;  // PRG_CREDITS; 0 sends no page request
  uint32_t prg_timeout = 0x0010'0000;  // PRG_TIMEOUT; 0 waits for a response for ever
  std::array<DriveSetup, kNumDrives> drives{};
  std::array<RingSetup, kNumRings> rings{};
};

struct Descriptor {
  uint8_t opcode = kOpcodeRead;
  uint8_t flags = 0;
  uint8_t drive = 0;
  uint8_t reserved_drive = 0;
  uint32_t nsid = 1;
  uint64_t slba = 0;
  uint16_t nlb = 0;  // blocks minus one
  uint16_t sgl_count = 0;
  uint32_t pasid = 0;  // [31:20] reserved
  uint64_t dst_va = 0;
  uint64_t cpl_va = 0;
  uint16_t cpl_tag = 0;
  std::array<uint8_t, 22> reserved_tail{};

  std::array<uint8_t, 64> bytes() const;
  static Descriptor parse(const uint8_t* bytes);
  bool sgl() const { return (flags & kFlagSgl) != 0; }
};

// one 16-byte SGL descriptor of a segment
enum SglType : uint8_t { kSglDataBlock = 0, kSglBitBucket = 1, kSglSegment = 2, kSglLastSegment = 3 };

struct SglEntry {
  uint64_t address = 0;
  uint32_t length = 0;
  std::array<uint8_t, 3> reserved{};
  uint8_t identifier = 0;  // [7:4] type, [3:0] sub-type

  unsigned type() const { return identifier >> 4; }
  unsigned subtype() const { return identifier & 0xf; }
  std::array<uint8_t, 16> bytes() const;
  static SglEntry parse(const uint8_t* bytes);

  static SglEntry data_block(uint64_t address, uint32_t length) { return make(kSglDataBlock, address, length); }
  static SglEntry bit_bucket(uint32_t length) { return make(kSglBitBucket, 0, length); }
  static SglEntry segment(uint64_t address, uint32_t length) { return make(kSglSegment, address, length); }
  static SglEntry last_segment(uint64_t address, uint32_t length) { return make(kSglLastSegment, address, length); }
  static SglEntry make(unsigned type, uint64_t address, uint32_t length, unsigned subtype = 0) {
    SglEntry entry;
    entry.address = address;
    entry.length = length;
    entry.identifier = static_cast<uint8_t>((type << 4) | (subtype & 0xf));
    return entry;
  }
};

// what ended a walk, and the cases it met on the way (cover points)
enum class WalkEnd : uint8_t { kLength, kFormat, kShort, kReadError, kSegmentFault, kDataFault };

enum SglCase : unsigned {
  kCaseDataBlock,
  kCaseBitBucket,
  kCaseZeroLength,
  kCaseSegment,
  kCaseLastSegment,
  kCaseMultiSegment,
  kCaseOutOfOrder,
  kCasePartialLast,
  kCasePastLength,
  kCaseNoDataBlock,
  kCaseCutPage,
  kCaseCut128k,
  kCaseCutMdts,
  kCaseBeatOffset,
  kCaseRuleType,
  kCaseRuleSubtype,
  kCaseRuleSegmentNotLast,
  kCaseRuleInLastSegment,
  kCaseRuleSegmentAlign,
  kCaseRuleSegmentSize,
  kCaseRuleSegmentCross,
  kCaseRuleDataAlign,
  kCaseRuleDataLength,
  kCaseRuleBucketLength,
  kCaseRuleDataWrap,
  kCaseRuleBucketWrite,
  kCaseShortList,
  kCaseReadError,
  kCaseSegmentFault,
  kCaseDataFault,
  kCaseFirstSegment,
  kCaseCount,
};
const char* sgl_case_name(unsigned index);

struct Record {
  uint16_t cpl_tag = 0;
  uint8_t status = 0;
  uint8_t done = 0;
  uint16_t nvme_status = 0;
  uint8_t ring = 0;
  uint8_t detail = 0;
  uint64_t reserved = 0;

  std::array<uint8_t, 16> bytes() const;
  static Record parse(const uint8_t* bytes);
  std::string text() const;
  bool operator==(const Record& other) const;
};

// one NVMe Read as the drive should see it, apart from the tag the DUT picks
struct Command {
  unsigned drive = 0;
  uint32_t nsid = 0;
  uint64_t slba = 0;
  uint32_t blocks = 0;
  uint64_t va = 0;
  uint32_t length = 0;
  uint64_t request_offset = 0;

  uint32_t window_offset() const { return static_cast<uint32_t>(va & (kWindowBytes - 1)); }
  unsigned pages() const;  // 4 KiB pages of the window it touches
  uint64_t prp1(const BridgeSetup& setup, unsigned tag) const;
  uint64_t prp2(const BridgeSetup& setup, unsigned tag) const;
  std::vector<uint64_t> prp_list(const BridgeSetup& setup, unsigned tag) const;  // 32 entries, zero filled
};

// where a stretch of the destination lands; one per translation page touched
struct Placement {
  uint64_t va = 0;
  uint64_t pa = 0;
  uint32_t bytes = 0;
  uint64_t request_offset = 0;
  Port port = Port::kMem;
};

struct Prediction {
  unsigned ring = 0;
  Descriptor descriptor;
  bool consumed = true;  // false for CPL_ALIGN: HEAD stays at the descriptor
  bool record = false;
  Record expected;
  uint64_t record_pa = 0;
  Port record_port = Port::kMem;
  uint8_t halt = kHaltNone;
  // a page the agent answers with success but too little permission is asked
  // for again and again, and one it never answers waits for ever with
  // PRG_TIMEOUT 0, so no record, halt or fault ends the request
  bool waits_for_page = false;
  bool data_waits = false;  // the completion address check or a data page, not the record page
  bool interrupt = false;  // the group's bit rises after the record's B (or the halt)
  unsigned group = 0;
  bool write = false;  // a WRITE request: placements are the source, read by the drive
  std::vector<Command> commands;
  std::vector<Placement> placements;
  uint64_t bytes = 0;  // bytes the drive is asked for
  unsigned lba_shift = 9;
  std::map<uint64_t, std::vector<uint8_t>> written;  // READ: blocks the drive holds from earlier Writes, by LBA

  // with a scatter-gather list: the walk, the segment beats it may read in
  // order (virtual addresses in the request's PASID), and records that timing
  // allows besides the expected one when two failures race
  bool sgl = false;
  WalkEnd walk_end = WalkEnd::kLength;
  std::vector<uint64_t> segment_beats;
  size_t beats_needed = 0;  // the first ones hold every descriptor the walk uses
  std::vector<Record> alternatives;
  // commands that must be submitted before the record; a walk that ends on a
  // segment page that fails to translate may end before the Data Blocks ahead
  // of it are cut, so those may or may not be submitted
  size_t required_commands = 0;
  std::array<bool, kCaseCount> cases{};
  uint64_t extent = 0;  // transfer offset past the last command, bytes covered by Bit Buckets included

  uint8_t value(uint64_t request_offset) const;  // drive contents for a destination byte
  const Placement* placement_of(uint64_t request_offset) const;
};

// Transaction-level model of the read path as the interface specification
// states it. It reads translations from the agent's page table at the time of
// prediction.
class RefModel {
 public:
  RefModel(const BridgeSetup& setup, const PageTable& pages) : setup_(setup), pages_(pages) {}

  const BridgeSetup& setup() const { return setup_; }
  BridgeSetup& setup() { return setup_; }
  const PageTable& pages() const { return pages_; }

  // the drive's copy of a block an NVMe Write stored, null when none. A READ
  // predicts these blocks as they stand when it is predicted.
  std::function<const std::vector<uint8_t>*(unsigned drive, uint32_t nsid, uint64_t lba)> written_block;
  // lists are read from memory at prediction, through the page table
  std::function<uint8_t(Port port, uint64_t pa)> memory_byte;
  // the response memory will give the segment read of the 128-byte beat at va
  std::function<uint8_t(uint32_t pasid, uint64_t beat_va)> segment_response;

  Prediction predict(unsigned ring, const Descriptor& descriptor) const;
  // the record's address, or its RECORD_FAULT halt, from the page table as it stands
  void place_record(Prediction& p) const;

  uint8_t validate(unsigned ring, const Descriptor& descriptor) const;  // detail code, 0 when valid
  Port route(uint64_t pa) const;
  // the translation a pre-translation ends with, after a page request when one
  // is sent; a WRITE request's source needs read permission only
  Translation resolve(uint32_t pasid, uint64_t va, bool need_write = true) const;
  // the page is not usable and its page requests never end the wait: they
  // succeed without granting it, or go unanswered with PRG_TIMEOUT 0
  bool page_wait_never_ends(uint32_t pasid, uint64_t va, bool need_write = true) const;
  uint64_t request_bytes(const Descriptor& descriptor) const;
  uint64_t mdts_bytes(unsigned drive) const;  // 0 for no limit
  static uint64_t prp_list_address(uint64_t aperture, unsigned tag);
  // the segment rules of the list format: aligned, 16 to 4,096 bytes, within a 4 KiB page
  static bool segment_ok(uint64_t address, uint64_t bytes);

 private:
  void walk(Prediction& p, const Descriptor& d) const;
  void cut(Prediction& p, const Descriptor& d, uint64_t va, uint64_t bytes, uint64_t request_offset, bool& fault) const;
  bool read_entry(uint32_t pasid, uint64_t va, SglEntry& entry) const;

  BridgeSetup setup_;
  const PageTable& pages_;
};

}  // namespace vgd
