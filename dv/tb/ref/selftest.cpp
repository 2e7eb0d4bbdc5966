#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "ref_model.h"
#include "scoreboard.h"

using namespace vgd;

namespace {

unsigned passed = 0;
unsigned failed = 0;

void expect_true(bool condition, const std::string& what) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", what.c_str());
  }
}

template <typename A, typename B>
void expect_equal(const A& seen, const B& want, const std::string& what) {
  const bool same = static_cast<unsigned long long>(seen) == static_cast<unsigned long long>(want);
  if (!same)
    std::printf("  %s: seen 0x%llx want 0x%llx\n", what.c_str(), static_cast<unsigned long long>(seen),
                static_cast<unsigned long long>(want));
  expect_true(same, what);
}

constexpr uint64_t kAperture = 0x20'0000'0000ULL;
constexpr uint64_t kHbmBase = 0x10'0000'0000ULL;
constexpr uint64_t kHbmLimit = 0x18'0000'0000ULL;
constexpr uint64_t kHostFrame = 0x80'0000'0000ULL;

BridgeSetup example_setup() {
  BridgeSetup setup;
  setup.aperture = kAperture;
  setup.hbm_base = kHbmBase;
  setup.hbm_limit = kHbmLimit;
  DriveSetup& drive = setup.drives[3];
  drive.enabled = true;
  drive.requester = 0x0300;
  drive.ns_count = 1;
  drive.lba_shift = 9;
  drive.depth = 128;
  drive.sq_doorbell = 0xfe00'0000ULL + 0x1008;
  drive.cq_doorbell = 0xfe00'0000ULL + 0x100c;
  setup.rings[5].pasid = 17;
  setup.rings[5].irq_enable = true;
  return setup;
}

// the descriptor of the requirements' example
Descriptor example_descriptor() {
  Descriptor d;
  d.opcode = kOpcodeRead;
  d.flags = 1;
  d.drive = 3;
  d.nsid = 1;
  d.slba = 0x40000;
  d.nlb = 255;
  d.pasid = 17;
  d.dst_va = 0x7f2000000000ULL;
  d.cpl_va = 0x7f2000fff000ULL;
  d.cpl_tag = 9;
  return d;
}

PageTable example_pages() {
  PageTable pages;
  pages.map(17, 0x7f2000000000ULL, kHbmBase + 0x0200'0000, PageSize::k2M);
  pages.map(17, 0x7f2000fff000ULL, kHostFrame + 0x5000, PageSize::k4K);
  return pages;
}

void test_layouts() {
  Descriptor d = example_descriptor();
  const auto bytes = d.bytes();
  expect_equal(bytes[0], 0x02, "descriptor byte 0 is the opcode");
  expect_equal(bytes[2], 3, "descriptor byte 2 is ssd");
  expect_equal(bytes[10], 0x04, "slba 0x40000 byte 10");
  expect_equal(bytes[16], 0xff, "nlb low byte");
  expect_equal(bytes[20], 17, "pasid byte 20");
  expect_equal(bytes[29], 0x7f, "dst_va byte 29");
  expect_equal(bytes[40], 9, "cpl_tag byte 40");
  const Descriptor back = Descriptor::parse(bytes.data());
  expect_true(back.bytes() == bytes, "descriptor round trip");

  Record record;
  record.cpl_tag = 0x1234;
  record.status = kDriveError;
  record.done = 1;
  record.nvme_status = 0x0281;
  record.ring = 5;
  record.detail = 0;
  const auto raw = record.bytes();
  expect_equal(raw[0], 0x34, "record byte 0");
  expect_equal(raw[1], 0x12, "record byte 1");
  expect_equal(raw[2], kDriveError, "record byte 2 status");
  expect_equal(raw[3], 1, "record byte 3 done");
  expect_equal(raw[4], 0x81, "record byte 4 nvme status");
  expect_equal(raw[6], 5, "record byte 6 ring");
  expect_true(Record::parse(raw.data()) == record, "record round trip");
}

void test_example() {
  const BridgeSetup setup = example_setup();
  const PageTable pages = example_pages();
  const RefModel model(setup, pages);
  const Prediction p = model.predict(5, example_descriptor());

  expect_true(p.record, "example writes a record");
  expect_equal(p.halt, kHaltNone, "example does not halt");
  expect_equal(p.expected.status, kSuccess, "example status SUCCESS");
  expect_equal(p.expected.cpl_tag, 9, "example cpl_tag 9");
  expect_equal(p.expected.done, 1, "example done");
  expect_equal(p.expected.ring, 5, "example ring field");
  expect_equal(p.commands.size(), 1, "example is one command");
  expect_equal(p.bytes, 128 * 1024, "example moves 128 KiB");
  expect_equal(p.record_pa, kHostFrame + 0x5000, "example record address");
  expect_true(p.record_port == Port::kUp, "example record goes upstream");
  expect_true(p.interrupt, "example raises its interrupt");
  expect_equal(p.group, 0, "ring 5 is in group 0");
  if (p.commands.size() != 1) return;

  const Command& c = p.commands[0];
  expect_equal(c.slba, 0x40000, "command slba");
  expect_equal(c.blocks, 256, "command blocks");
  expect_equal(c.length, 128 * 1024, "command length");
  expect_equal(c.pages(), 32, "command touches 32 pages");
  const unsigned tag = 300;
  expect_equal(c.prp1(setup, tag), kAperture + (300ULL << 17), "PRP1 is the window start");
  const uint64_t list = kAperture + (1018ULL << 17) + 0x18000 + 256 * 44;
  expect_equal(c.prp2(setup, tag), list, "PRP2 is the list pointer of tag 300");
  const auto entries = c.prp_list(setup, tag);
  expect_equal(entries[0], kAperture + (300ULL << 17) + 0x1000, "list entry 0 is the second page");
  expect_equal(entries[30], kAperture + (300ULL << 17) + 0x1f000, "list entry 30 is the last page");
  expect_equal(entries[31], 0, "list entry 31 reads zero");
  expect_true(p.placements.size() == 1 && p.placements[0].port == Port::kMem, "example data goes to HBM");
  expect_equal(p.placements[0].pa, kHbmBase + 0x0200'0000, "example data base");
}

void test_cuts() {
  BridgeSetup setup = example_setup();
  PageTable pages;
  for (unsigned i = 0; i < 8; ++i) pages.map(17, 0x1000'0000ULL + 0x1000 * i, kHostFrame + 0x10'0000 * i, PageSize::k4K);
  pages.map(17, 0x7f2000fff000ULL, kHostFrame + 0x5000, PageSize::k4K);
  pages.map(17, 0x4000'0000ULL, kHbmBase, PageSize::k2M);
  pages.map(17, 0x5000'0000ULL, kHbmBase + 0x20'0000, PageSize::k64K);
  pages.map(17, 0x5001'0000ULL, kHbmBase + 0x40'0000, PageSize::k64K);
  RefModel model(setup, pages);

  // 16 KiB at 0x800 into 4 KiB pages
  Descriptor d = example_descriptor();
  d.dst_va = 0x1000'0800ULL;
  d.nlb = 31;
  Prediction p = model.predict(5, d);
  expect_equal(p.commands.size(), 5, "4 KiB pages cut 16 KiB at 0x800 into five");
  if (p.commands.size() == 5) {
    expect_equal(p.commands[0].length, 0x800, "first cut ends at the page");
    expect_equal(p.commands[1].slba, 0x40004, "second command slba");
    expect_equal(p.commands[4].length, 0x800, "last cut ends at the request");
    expect_equal(p.commands[0].prp2(setup, 7), 0, "one page, PRP2 zero");
    expect_true(p.placements[1].port == Port::kUp, "host frames go upstream");
    expect_equal(p.placements[2].pa, kHostFrame + 0x20'0000, "third piece lands in the third frame");
  }

  // 64 KiB across a 128 KiB virtual boundary inside a 2 MiB page
  d.dst_va = 0x4001'f000ULL;
  d.nlb = 127;
  p = model.predict(5, d);
  expect_equal(p.commands.size(), 2, "128 KiB boundary cuts a 2 MiB page");
  if (p.commands.size() == 2) {
    expect_equal(p.commands[0].length, 0x1000, "cut at the 128 KiB boundary");
    expect_equal(p.commands[1].length, 0xf000, "rest after the boundary");
    expect_equal(p.commands[1].prp2(setup, 2), RefModel::prp_list_address(kAperture, 2), "15 pages use a list");
  }

  // two pages need PRP2 as the second page
  d.dst_va = 0x4000'0800ULL;
  d.nlb = 7;
  p = model.predict(5, d);
  expect_true(p.commands.size() == 1 && p.commands[0].pages() == 2, "4 KiB at 0x800 touches two pages");
  if (!p.commands.empty())
    expect_equal(p.commands[0].prp2(setup, 2), kAperture + (2ULL << 17) + 0x1000, "PRP2 is the second page");

  // 64 KiB pages cut at their end
  d.dst_va = 0x5000'8000ULL;
  d.nlb = 127;
  p = model.predict(5, d);
  expect_equal(p.commands.size(), 2, "64 KiB page end cuts");
  if (p.commands.size() == 2) expect_equal(p.placements[1].pa, kHbmBase + 0x40'0000, "second 64 KiB frame");

  // MDTS of 8 KiB
  model.setup().drives[3].mdts = 1;
  d.dst_va = 0x4000'0000ULL;
  d.nlb = 63;
  p = model.predict(5, d);
  expect_equal(p.commands.size(), 4, "MDTS 1 cuts 32 KiB into four");

  // 4 KiB LBAs
  model.setup().drives[3].mdts = 0;
  model.setup().drives[3].lba_shift = 12;
  d.nlb = 1;
  p = model.predict(5, d);
  expect_true(p.commands.size() == 1 && p.commands[0].blocks == 2, "two 4 KiB blocks in one command");
  expect_equal(p.bytes, 8192, "4 KiB LBA request size");
}

void test_validation() {
  BridgeSetup setup = example_setup();
  setup.drives[3].ns_count = 2;
  setup.drives[4].enabled = false;
  const PageTable pages = example_pages();
  const RefModel model(setup, pages);

  auto detail = [&](const std::function<void(Descriptor&)>& edit) {
    Descriptor d = example_descriptor();
    edit(d);
    const Prediction p = model.predict(5, d);
    return p.record && p.expected.status == kInvalid ? p.expected.detail : 0xff;
  };
  expect_equal(detail([](Descriptor& d) { d.reserved_tail[5] = 1; d.opcode = 7; }), kDetailReserved,
               "reserved checked before opcode");
  expect_equal(detail([](Descriptor& d) { d.flags = 0x80; }), kDetailReserved, "flag bit 7 is reserved");
  expect_equal(detail([](Descriptor& d) { d.pasid = 17 | (1u << 24); }), kDetailReserved, "pasid [31:20] reserved");
  expect_equal(detail([](Descriptor& d) { d.opcode = kOpcodeWrite; }), kDetailOpcode, "WRITE refused read-only");
  expect_equal(detail([](Descriptor& d) { d.drive = 4; d.nsid = 0; }), kDetailDrive, "disabled drive before nsid");
  expect_equal(detail([](Descriptor& d) { d.drive = 9; }), kDetailDrive, "drive index 9");
  expect_equal(detail([](Descriptor& d) { d.nsid = 0; d.pasid = 3; }), kDetailNsid, "nsid 0 before pasid");
  expect_equal(detail([](Descriptor& d) { d.nsid = 3; }), kDetailNsid, "nsid above NS_COUNT");
  expect_equal(detail([](Descriptor& d) { d.pasid = 18; d.dst_va += 1; }), kDetailPasid, "pasid before alignment");
  expect_equal(detail([](Descriptor& d) { d.dst_va += 0x100; }), kDetailDstAlign, "dst_va off the 512-byte LBA");
  expect_equal(detail([](Descriptor& d) { d.slba = ~0ULL - 3; }), kDetailLength, "slba + nlb overflows");
  expect_equal(detail([](Descriptor& d) { d.dst_va = ~0ULL - 0x1ff; }), kDetailLength, "dst_va end overflows");
  expect_equal(detail([](Descriptor& d) { d.dst_va = ~0ULL - 0x1ffff; }), 0xff, "dst_va end exactly 2^64 - 1 is valid");

  Descriptor d = example_descriptor();
  d.nsid = 0;
  Prediction p = model.predict(5, d);
  expect_true(p.record && p.commands.empty() && p.bytes == 0, "invalid descriptor has no drive access");
  expect_equal(p.record_pa, kHostFrame + 0x5000, "invalid record still goes to cpl_va");

  // a contained drive: RESERVED, OPCODE and DRIVE still decide, later checks do not
  BridgeSetup contained_setup = setup;
  contained_setup.drives[3].contained = true;
  contained_setup.drives[4].contained = true;
  const RefModel contained(contained_setup, pages);
  auto outcome = [&](const std::function<void(Descriptor&)>& edit) {
    Descriptor c = example_descriptor();
    edit(c);
    const Prediction q = contained.predict(5, c);
    return q.record && q.commands.empty() ? (q.expected.status << 8) | q.expected.detail : 0xffff;
  };
  const unsigned want = kDriveContained << 8;
  expect_equal(outcome([](Descriptor&) {}), want, "valid descriptor for a contained drive");
  expect_equal(outcome([](Descriptor& c) { c.nsid = 0; }), want, "NSID not checked for a contained drive");
  expect_equal(outcome([](Descriptor& c) { c.pasid = 18; }), want, "PASID not checked for a contained drive");
  expect_equal(outcome([](Descriptor& c) { c.dst_va += 0x100; }), want, "DST_ALIGN not checked for a contained drive");
  expect_equal(outcome([](Descriptor& c) { c.slba = ~0ULL - 3; }), want, "LENGTH not checked for a contained drive");
  expect_equal(outcome([](Descriptor& c) { c.flags = 0x80; }), (kInvalid << 8) | kDetailReserved,
               "RESERVED still checked for a contained drive");
  expect_equal(outcome([](Descriptor& c) { c.opcode = 7; }), (kInvalid << 8) | kDetailOpcode,
               "OPCODE still checked for a contained drive");
  expect_equal(outcome([](Descriptor& c) { c.drive = 4; }), (kInvalid << 8) | kDetailDrive,
               "DRIVE still checked for a contained drive that is disabled");
}

void test_errors() {
  const BridgeSetup setup = example_setup();
  PageTable pages = example_pages();
  RefModel model(setup, pages);

  Descriptor d = example_descriptor();
  d.cpl_va += 8;
  d.nsid = 0;
  Prediction p = model.predict(5, d);
  expect_true(!p.record && p.halt == kHaltCplAlign && !p.consumed, "misaligned cpl_va halts CPL_ALIGN first");
  expect_true(p.interrupt, "halt raises the interrupt");

  d = example_descriptor();
  d.cpl_va = 0x6000'0000ULL;
  p = model.predict(5, d);
  expect_true(!p.record && p.halt == kHaltCplFault && p.consumed && p.commands.empty(), "unmapped cpl_va halts CPL_FAULT");

  pages.protect(17, 0x7f2000fff000ULL, true, false);
  d = example_descriptor();
  p = model.predict(5, d);
  expect_equal(p.halt, kHaltCplFault, "read-only record page halts CPL_FAULT");
  d.nsid = 0;
  p = model.predict(5, d);
  expect_true(!p.record && p.halt == kHaltRecordFault, "invalid descriptor with a read-only record page");
  pages.protect(17, 0x7f2000fff000ULL, true, true);

  // a hole in the middle of the destination
  pages.split(17, 0x7f2000000000ULL, PageSize::k4K);
  pages.unmap(17, 0x7f2000003000ULL);
  d = example_descriptor();
  p = model.predict(5, d);
  expect_equal(p.expected.status, kTranslationFault, "hole gives TRANSLATION_FAULT");
  expect_equal(p.commands.size(), 3, "three pages cut before the hole");
  expect_equal(p.bytes, 0x3000, "bytes before the hole");

  pages.map(17, 0x7f2000003000ULL, kHbmBase + 0x0200'3000, PageSize::k4K);
  pages.fail(17, 0x7f2000000000ULL, TcplStatus::kAbort);
  p = model.predict(5, d);
  expect_true(p.expected.status == kTranslationFault && p.commands.empty(), "CA on the first page cuts nothing");

  pages.map(17, 0x7f2000000000ULL, kHbmBase + 0x0200'0000, PageSize::k4K, true, false);
  p = model.predict(5, d);
  expect_equal(p.expected.status, kTranslationFault, "read-only destination is not present");

  d.flags = 0;
  pages.map(17, 0x7f2000000000ULL, kHbmBase + 0x0200'0000, PageSize::k2M);
  p = model.predict(5, d);
  expect_true(p.record && !p.interrupt, "no interrupt without the descriptor flag");
  model.setup().rings[5].irq_enable = false;
  d.flags = 1;
  p = model.predict(5, d);
  expect_true(!p.interrupt, "no interrupt without the ring enable");
}

void test_page_table() {
  PageTable pages;
  pages.map(1, 0x20'0000, 0x8000'0000, PageSize::k2M);
  expect_true(pages.split(1, 0x20'5000, PageSize::k64K), "split 2 MiB into 64 KiB");
  expect_equal(pages.size(), 32, "32 pages after the split");
  const Translation t = pages.translate(1, 0x21'2345);
  expect_true(t.present && t.size == PageSize::k64K, "64 KiB page after split");
  expect_equal(t.physical(0x21'2345), 0x8001'2345, "split keeps the frame");
  pages.map(1, 0x20'0000, 0x9000'0000, PageSize::k2M);
  expect_equal(pages.size(), 1, "a 2 MiB map replaces the pieces");
  expect_true(!pages.translate(2, 0x20'0000).present, "other PASID sees nothing");
  expect_true(pages.overlapping(false, 0, 0x20'0000, 0x1000).size() == 1, "overlap over every PASID");
}

struct Trace {
  BridgeSetup setup = example_setup();
  PageTable pages = example_pages();
  RefModel model{setup, pages};
  Scoreboard board{model};
  std::vector<std::string> caught;
  uint64_t cycle = 100;

  Trace() {
    board.set_failure_handler([this](const std::string& what) { caught.push_back(what); });
  }

  void fetch(unsigned drive, const Command& command, unsigned tag, unsigned generation, uint64_t prp2_override = 0,
             uint8_t opcode = kOpcodeRead) {
    uint8_t sqe[64] = {};
    const uint32_t dword0 = opcode | ((generation << 10 | tag) << 16);
    for (unsigned i = 0; i < 4; ++i) sqe[i] = static_cast<uint8_t>(dword0 >> (8 * i));
    for (unsigned i = 0; i < 4; ++i) sqe[4 + i] = static_cast<uint8_t>(command.nsid >> (8 * i));
    const uint64_t prp2 = prp2_override ? prp2_override : command.prp2(model.setup(), tag);
    for (unsigned i = 0; i < 8; ++i) {
      sqe[24 + i] = static_cast<uint8_t>(command.prp1(model.setup(), tag) >> (8 * i));
      sqe[32 + i] = static_cast<uint8_t>(prp2 >> (8 * i));
      sqe[40 + i] = static_cast<uint8_t>(command.slba >> (8 * i));
    }
    sqe[48] = static_cast<uint8_t>(command.blocks - 1);
    sqe[49] = static_cast<uint8_t>((command.blocks - 1) >> 8);
    board.sqe_fetched(drive, sqe, ++cycle);
  }

  // drive writes the whole command in 256-byte bursts, the bridge forwards them
  void move(const Prediction& p, const Command& command, unsigned tag, bool corrupt = false, bool twice = false) {
    for (uint32_t done = 0; done < command.length; done += 256) {
      std::vector<uint8_t> data(256), enables(256, 1);
      for (unsigned i = 0; i < 256; ++i) data[i] = p.value(command.request_offset + done + i);
      const uint64_t inbound = model.setup().aperture + (static_cast<uint64_t>(tag) << 17) + command.window_offset() + done;
      board.inbound_write(command.drive, inbound, data.data(), enables.data(), 256, 0, ++cycle);
      const Placement* placement = p.placement_of(command.request_offset + done);
      const uint64_t pa = placement->pa + (command.request_offset + done - placement->request_offset);
      if (corrupt && done == 512) data[7] ^= 1;
      board.memory_write(placement->port, true, pa, data.data(), enables.data(), 256, cycle + 2, cycle + 9);
      if (twice && done == 0) board.memory_write(placement->port, true, pa, data.data(), enables.data(), 256, cycle + 3, cycle + 10);
    }
    cycle += 20;
  }

  void complete(const Prediction& p, uint16_t status = 0) {
    const auto record = [&] {
      Record r = p.expected;
      if (status) {
        r.status = kDriveError;
        r.nvme_status = status;
      }
      return r.bytes();
    }();
    std::vector<uint8_t> enables(16, 1);
    board.memory_write(p.record_port, true, p.record_pa, record.data(), enables.data(), 16, cycle + 1, cycle + 5);
    cycle += 6;
  }

  void doorbells(unsigned sq, unsigned cq) {
    const uint8_t enables[4] = {1, 1, 1, 1};
    const uint8_t sq_value[4] = {static_cast<uint8_t>(sq), 0, 0, 0};
    const uint8_t cq_value[4] = {static_cast<uint8_t>(cq), 0, 0, 0};
    board.memory_write(Port::kUp, false, model.setup().drives[3].sq_doorbell, sq_value, enables, 4, cycle, cycle + 1);
    board.memory_write(Port::kUp, false, model.setup().drives[3].cq_doorbell, cq_value, enables, 4, cycle, cycle + 1);
  }

  void irq(uint8_t groups, unsigned cycles) {
    for (unsigned i = 0; i < cycles; ++i) board.irq_sampled(groups, ++cycle);
  }
};

void test_scoreboard_clean() {
  Trace t;
  const auto id = t.board.expect(5, example_descriptor(), t.cycle);
  const Prediction p = t.board.prediction(id);
  t.fetch(3, p.commands[0], 300, 1);
  const auto list = p.commands[0].prp_list(t.model.setup(), 300);
  std::vector<uint8_t> raw(256);
  for (unsigned i = 0; i < 256; ++i) raw[i] = static_cast<uint8_t>(list[i / 8] >> (8 * (i % 8)));
  t.board.prp_list_read(3, RefModel::prp_list_address(kAperture, 300), raw.data(), 256, ++t.cycle);
  t.move(p, p.commands[0], 300);
  t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++t.cycle);
  t.doorbells(1, 1);
  t.irq(0, 3);
  t.complete(p);
  t.irq(0, 2);
  t.irq(1, 2);
  t.board.finish(t.cycle);
  for (const auto& what : t.caught) std::printf("  unexpected: %s\n", what.c_str());
  expect_true(t.caught.empty(), "clean trace of the example passes the scoreboard");
  expect_equal(t.board.bytes_landed(), 128 * 1024, "every byte counted");
  expect_true(t.board.checks() > 10, "scoreboard made checks");
}

void test_scoreboard_catches() {
  struct Case {
    const char* name;
    std::function<void(Trace&, const Prediction&)> run;
  };
  const std::vector<Case> cases = {
      {"corrupt byte",
       [](Trace& t, const Prediction& p) { t.move(p, p.commands[0], 300, true); }},
      {"byte landing twice",
       [](Trace& t, const Prediction& p) {
         t.move(p, p.commands[0], 300, false, true);
         t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++t.cycle);
         t.complete(p);
         t.board.finish(t.cycle);
       }},
      {"record before its data",
       [](Trace& t, const Prediction& p) {
         t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++t.cycle);
         t.complete(p);
         t.move(p, p.commands[0], 300);
       }},
      {"wrong PRP2",
       [](Trace& t, const Prediction& p) { t.fetch(3, p.commands[0], 301, 1, kAperture + 0x1000); }},
      {"second record",
       [](Trace& t, const Prediction& p) {
         t.move(p, p.commands[0], 300);
         t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++t.cycle);
         t.complete(p);
         t.complete(p);
       }},
      {"SUCCESS despite a drive error",
       [](Trace& t, const Prediction& p) {
         t.move(p, p.commands[0], 300);
         t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0x0281 >> 0, ++t.cycle);
         t.complete(p);
       }},
      {"record with bytes missing",
       [](Trace& t, const Prediction& p) {
         t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++t.cycle);
         t.complete(p);
         t.board.finish(t.cycle);
       }},
      {"interrupt never raised",
       [](Trace& t, const Prediction& p) {
         t.move(p, p.commands[0], 300);
         t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++t.cycle);
         t.complete(p);
         t.irq(0, 40);
       }},
      {"interrupt without a record",
       [](Trace& t, const Prediction&) { t.irq(1, 2); }},
      {"stale doorbell",
       [](Trace& t, const Prediction& p) {
         t.move(p, p.commands[0], 300);
         t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++t.cycle);
         t.doorbells(0x10, 1);
         t.complete(p);
         t.irq(1, 2);
         t.board.finish(t.cycle);
       }},
      {"data OKAY after the completion entry",
       [](Trace& t, const Prediction& p) {
         t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++t.cycle);
         t.move(p, p.commands[0], 300);
       }},
  };

  for (const Case& c : cases) {
    Trace t;
    const auto id = t.board.expect(5, example_descriptor(), t.cycle);
    const Prediction p = t.board.prediction(id);
    if (std::string(c.name) != "wrong PRP2") t.fetch(3, p.commands[0], 300, 1);
    c.run(t, p);
    expect_true(!t.caught.empty(), std::string("scoreboard catches: ") + c.name);
    // the landing counts are compared at the end, so these two must be caught for that reason
    const std::string name = c.name;
    if (name == "byte landing twice" || name == "record with bytes missing") {
      bool counted = false;
      for (const auto& what : t.caught) counted = counted || what.find("landed") != std::string::npos;
      expect_true(counted, std::string("scoreboard reports the landing count: ") + c.name);
    }
  }

  // the drive error is reported with the first failing status
  Trace t;
  const auto id = t.board.expect(5, example_descriptor(), t.cycle);
  const Prediction p = t.board.prediction(id);
  t.fetch(3, p.commands[0], 300, 1);
  t.move(p, p.commands[0], 300);
  t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0x0281, ++t.cycle);
  t.complete(p, 0x0281);
  expect_true(t.caught.empty(), "DRIVE_ERROR with the CQE status is accepted");
}

// a replay re-issues the command on its tag with the next generation
void test_scoreboard_replay() {
  {
    Trace t;
    const auto id = t.board.expect(5, example_descriptor(), t.cycle);
    const Prediction p = t.board.prediction(id);
    t.fetch(3, p.commands[0], 300, 1);
    t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0x0006, ++t.cycle);
    t.fetch(3, p.commands[0], 300, 2);
    t.move(p, p.commands[0], 300);
    t.board.cqe_posted(3, static_cast<uint16_t>(2 << 10 | 300), 0, ++t.cycle);
    t.doorbells(2, 2);
    t.complete(p);
    t.irq(1, 2);
    t.board.finish(t.cycle);
    for (const auto& what : t.caught) std::printf("  unexpected: %s\n", what.c_str());
    expect_true(t.caught.empty(), "replayed command that lands once on its second issue passes");
    expect_equal(t.board.replays_seen(), 1, "one replay seen");
    expect_true(t.board.rewrite_expected(p.placements[0].pa), "replayed bytes may be written again");
  }

  // accepted bytes that never landed mark the command
  {
    Trace t;
    const auto id = t.board.expect(5, example_descriptor(), t.cycle);
    const Prediction p = t.board.prediction(id);
    t.fetch(3, p.commands[0], 300, 1);
    std::vector<uint8_t> data(256), enables(256, 1);
    for (unsigned i = 0; i < 256; ++i) data[i] = p.value(i);
    const uint64_t inbound = kAperture + (300ULL << 17) + p.commands[0].window_offset();
    t.board.inbound_write(3, inbound, data.data(), enables.data(), 256, 0, ++t.cycle);
    t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++t.cycle);
    t.fetch(3, p.commands[0], 300, 2);
    for (const auto& what : t.caught) std::printf("  unexpected: %s\n", what.c_str());
    expect_true(t.caught.empty(), "replay of a command whose accepted bytes did not land passes");
  }

  // no replay without a retryable status or a lost byte
  {
    Trace t;
    const auto id = t.board.expect(5, example_descriptor(), t.cycle);
    const Prediction p = t.board.prediction(id);
    t.fetch(3, p.commands[0], 300, 1);
    expect_true(!t.board.rewrite_expected(p.placements[0].pa), "bytes of a command issued once may not be rewritten");
  }
  const std::vector<std::pair<const char*, std::function<void(Trace&, const Prediction&)>>> cases = {
      {"replay before the completion entry",
       [](Trace& t, const Prediction& p) { t.fetch(3, p.commands[0], 300, 2); }},
      {"replay with a generation that is not the next",
       [](Trace& t, const Prediction& p) {
         t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0x0006, ++t.cycle);
         t.fetch(3, p.commands[0], 300, 5);
       }},
      {"record before the replay's completion entry",
       [](Trace& t, const Prediction& p) {
         t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0x0006, ++t.cycle);
         t.fetch(3, p.commands[0], 300, 2);
         t.move(p, p.commands[0], 300);
         t.complete(p);
       }},
      {"replay on another tag",
       [](Trace& t, const Prediction& p) {
         t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0x0006, ++t.cycle);
         t.fetch(3, p.commands[0], 301, 2);
       }},
      {"replay after a clean completion with every byte landed",
       [](Trace& t, const Prediction& p) {
         t.move(p, p.commands[0], 300);
         t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++t.cycle);
         t.fetch(3, p.commands[0], 300, 2);
       }},
      {"replay after a status with DNR set",
       [](Trace& t, const Prediction& p) {
         t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0x4006, ++t.cycle);
         t.fetch(3, p.commands[0], 300, 2);
       }},
  };
  for (const auto& [name, run] : cases) {
    Trace t;
    const auto id = t.board.expect(5, example_descriptor(), t.cycle);
    const Prediction p = t.board.prediction(id);
    t.fetch(3, p.commands[0], 300, 1);
    run(t, p);
    expect_true(!t.caught.empty(), std::string("scoreboard catches: ") + name);
  }
}

// an absent page is predicted from its page-request plan
void test_page_request_prediction() {
  BridgeSetup setup = example_setup();
  PageTable pages;
  pages.map(17, 0x7f2000fff000ULL, kHostFrame + 0x5000, PageSize::k4K);
  for (uint64_t va = 0x7f2000000000ULL; va < 0x7f2000020000ULL; va += 0x1000)
    if (va != 0x7f2000003000ULL) pages.map(17, va, kHbmBase + (va - 0x7f2000000000ULL), PageSize::k4K);
  RefModel model(setup, pages);
  Prediction p = model.predict(5, example_descriptor());
  expect_equal(p.expected.status, kTranslationFault, "absent page with no plan faults");
  expect_equal(p.commands.size(), 3, "three commands before the absent page");

  FaultPlan plan;
  plan.pa = kHostFrame + 0x9000;
  pages.plan_fault(17, 0x7f2000003000ULL, plan);
  p = model.predict(5, example_descriptor());
  expect_equal(p.expected.status, kSuccess, "absent page granted by its page response");
  expect_equal(p.placements[3].pa, kHostFrame + 0x9000, "granted page lands at the planned frame");
  expect_true(p.placements[3].port == Port::kUp, "granted upstream frame routes to m_up");

  model.setup().prg_credits = 0;
  p = model.predict(5, example_descriptor());
  expect_equal(p.expected.status, kTranslationFault, "PRG_CREDITS 0 sends no page request");
  model.setup().prg_credits = 16;
  plan.code = 15;
  pages.plan_fault(17, 0x7f2000003000ULL, plan);
  p = model.predict(5, example_descriptor());
  expect_equal(p.expected.status, kTranslationFault, "Response Failure faults");

  plan.code = 0;
  pages.plan_fault(17, 0x7f2000fff000ULL, plan);
  pages.unmap(17, 0x7f2000fff000ULL);
  p = model.predict(5, example_descriptor());
  expect_true(p.halt == kHaltNone && p.record_pa == kHostFrame + 0x9000, "absent record page granted");
  Descriptor invalid = example_descriptor();
  invalid.nsid = 0;
  p = model.predict(5, invalid);
  expect_true(p.halt == kHaltNone && p.record && p.record_pa == kHostFrame + 0x9000,
              "absent record page of an invalid descriptor granted by its page response");
  plan.code = 1;
  pages.plan_fault(17, 0x7f2000fff000ULL, plan);
  p = model.predict(5, invalid);
  expect_equal(p.halt, kHaltRecordFault, "refused page request of the record page halts RECORD_FAULT");
  p = model.predict(5, example_descriptor());
  expect_equal(p.halt, kHaltCplFault, "refused page request of a valid request's record page halts CPL_FAULT");

  // success without write permission: the page is asked for again, so nothing ends
  plan.code = 0;
  plan.write = false;
  pages.plan_fault(17, 0x7f2000fff000ULL, plan);
  p = model.predict(5, invalid);
  expect_true(p.waits_for_page && !p.record && p.halt == kHaltNone,
              "record page granted read only waits on further page requests");
  p = model.predict(5, example_descriptor());
  expect_true(p.waits_for_page && !p.record && p.halt == kHaltNone,
              "completion address granted read only waits on further page requests");
  plan.write = true;
  pages.plan_fault(17, 0x7f2000fff000ULL, plan);
  plan.write = false;
  pages.plan_fault(17, 0x7f2000003000ULL, plan);
  p = model.predict(5, example_descriptor());
  expect_true(p.waits_for_page && !p.record && p.halt == kHaltNone,
              "destination page granted read only waits on further page requests");

  // an unanswered page request fails by PRG_TIMEOUT, or waits for ever without it
  plan.write = true;
  plan.respond = false;
  pages.plan_fault(17, 0x7f2000003000ULL, plan);
  p = model.predict(5, example_descriptor());
  expect_true(!p.waits_for_page && p.expected.status == kTranslationFault, "unanswered page times out and faults");
  model.setup().prg_timeout = 0;
  p = model.predict(5, example_descriptor());
  expect_true(p.waits_for_page && !p.record, "unanswered page with PRG_TIMEOUT 0 waits for ever");
}

// a request predicted after its page moved may still land at the old frame
void test_scoreboard_move() {
  Trace t;
  const uint64_t old_pa = kHbmBase + 0x0200'0000;
  t.pages.map(17, 0x7f2000000000ULL, kHbmBase + 0x0400'0000, PageSize::k2M);
  t.board.remapped(17, 0x7f2000000000ULL, old_pa, 1ULL << 21);
  const auto id = t.board.expect(5, example_descriptor(), t.cycle);
  const Prediction p = t.board.prediction(id);
  expect_equal(p.placements[0].pa, kHbmBase + 0x0400'0000, "prediction uses the new frame");
  t.fetch(3, p.commands[0], 300, 1);
  std::vector<uint8_t> data(256), enables(256, 1);
  for (unsigned i = 0; i < 256; ++i) data[i] = p.value(i);
  const uint64_t inbound = kAperture + (300ULL << 17) + p.commands[0].window_offset();
  t.board.inbound_write(3, inbound, data.data(), enables.data(), 256, 0, ++t.cycle);
  t.board.memory_write(Port::kMem, true, old_pa, data.data(), enables.data(), 256, t.cycle + 1, t.cycle + 2);
  for (const auto& what : t.caught) std::printf("  unexpected: %s\n", what.c_str());
  expect_true(t.caught.empty(), "data at the old frame of a moved page is accepted");
  t.board.memory_write(Port::kMem, true, old_pa + (1ULL << 21), data.data(), enables.data(), 256, t.cycle + 3,
                       t.cycle + 4);
  expect_true(!t.caught.empty(), "data past the moved page is still refused");
}

// the record page is paged out after the check before the first command: the
// record goes to the frame its page request grants, or the ring halts
void test_record_page_changed() {
  const uint64_t cpl = example_descriptor().cpl_va;
  for (const unsigned code : {0u, 15u}) {
    Trace t;
    const auto id = t.board.expect(5, example_descriptor(), t.cycle);
    const uint64_t old_pa = t.board.prediction(id).record_pa;
    t.pages.unmap(17, cpl);
    FaultPlan plan;
    plan.code = code;
    plan.pa = kHostFrame + 0x5000;
    t.pages.plan_fault(17, cpl, plan);
    t.board.record_page_changed(17, cpl);
    const Prediction p = t.board.prediction(id);
    t.fetch(3, p.commands[0], 300, 1);
    t.move(p, p.commands[0], 300);
    t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++t.cycle);
    t.doorbells(1, 1);
    if (code == 0) {
      expect_true(p.record && p.record_pa == kHostFrame + 0x5000 && p.record_port == Port::kUp,
                  "granted record page moves the record to its new frame");
      t.complete(p);
      t.irq(1, 2);
    } else {
      expect_true(!p.record && p.halt == kHaltRecordFault, "refused record page halts RECORD_FAULT");
      t.board.ring_halted(5, kHaltRecordFault, ++t.cycle);
      t.irq(1, 2);
    }
    t.board.finish(t.cycle);
    for (const auto& what : t.caught) std::printf("  unexpected: %s\n", what.c_str());
    expect_true(t.caught.empty(), code == 0 ? "record at the granted frame is accepted" : "RECORD_FAULT halt is accepted");

    if (code == 0) {
      Trace stale;
      const auto again = stale.board.expect(5, example_descriptor(), stale.cycle);
      stale.pages.unmap(17, cpl);
      stale.pages.plan_fault(17, cpl, plan);
      stale.board.record_page_changed(17, cpl);
      Prediction at_old = stale.board.prediction(again);
      at_old.record_pa = old_pa;
      at_old.record_port = Port::kMem;
      stale.fetch(3, at_old.commands[0], 300, 1);
      stale.move(at_old, at_old.commands[0], 300);
      stale.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++stale.cycle);
      stale.complete(at_old);
      expect_true(!stale.caught.empty(), "record at the frame the page left is refused");
    }
  }
}

// WRITE requests: read permission is enough, the drive's reads are checked
// against the source, and a successful record needs the blocks on the drive
void test_write_path() {
  {
    BridgeSetup setup = example_setup();
    setup.write_path = true;
    PageTable pages = example_pages();
    pages.protect(17, 0x7f2000000000ULL, true, false);
    const RefModel model(setup, pages);
    Descriptor w = example_descriptor();
    w.opcode = kOpcodeWrite;
    const Prediction p = model.predict(5, w);
    expect_true(p.write, "WRITE prediction is marked as a source read");
    expect_equal(p.expected.status, kSuccess, "WRITE from a read-only page succeeds");
    expect_equal(p.commands.size(), 1, "WRITE is cut as a READ");
    expect_equal(model.predict(5, example_descriptor()).expected.status, kTranslationFault,
                 "READ into a read-only page faults");
    setup.write_path = false;
    const RefModel read_only(setup, pages);
    expect_equal(read_only.predict(5, w).expected.detail, kDetailOpcode, "read-only build refuses WRITE");
  }

  auto source_byte = [](uint64_t pa) { return static_cast<uint8_t>(1 + (pa * 7 + (pa >> 9)) % 251); };
  auto run = [&](bool corrupt, bool drop_block, bool write_back) {
    Trace t;
    t.model.setup().write_path = true;
    std::map<uint64_t, uint8_t> media;  // by byte address on the drive
    t.board.memory_byte = [&](Port, uint64_t pa) { return source_byte(pa); };
    t.board.media_byte = [&](unsigned, uint32_t, uint64_t lba, uint32_t offset, uint8_t& value) {
      auto it = media.find(lba * 512 + offset);
      if (it == media.end()) return false;
      value = it->second;
      return true;
    };
    Descriptor w = example_descriptor();
    w.opcode = kOpcodeWrite;
    const auto id = t.board.expect(5, w, t.cycle);
    const Prediction& p = t.board.prediction(id);
    const Command& command = p.commands[0];
    t.fetch(3, command, 300, 1, 0, kOpcodeWrite);
    const uint64_t window = kAperture + (300ULL << 17);
    for (uint32_t done = 0; done < command.length; done += 256) {
      std::vector<Scoreboard::SourceBeat> beats(2);
      for (unsigned i = 0; i < 256; ++i) {
        const uint64_t pa = p.placements[0].pa + done + i;
        beats[i / 128].data[i % 128] = source_byte(pa);
        if (!(drop_block && done == 0)) media[w.slba * 512 + done + i] = source_byte(pa);
      }
      if (corrupt && done == 1024) beats[1].data[5] ^= 0x10;
      t.board.source_read(3, window + done, beats, ++t.cycle);
    }
    if (write_back) {
      std::vector<uint8_t> data(128, 1), enables(128, 1);
      t.board.inbound_write(3, window, data.data(), enables.data(), 128, 0, ++t.cycle);
    }
    t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++t.cycle);
    t.complete(p);
    return t.caught;
  };
  const auto clean = run(false, false, false);
  for (const auto& what : clean) std::printf("  unexpected: %s\n", what.c_str());
  expect_true(clean.empty(), "a WRITE whose reads match the source and land on the drive passes");
  expect_true(!run(true, false, false).empty(), "a source beat with a wrong byte is caught");
  expect_true(!run(false, true, false).empty(), "a SUCCESS record with a block missing on the drive is caught");
  expect_true(!run(false, false, true).empty(), "an OKAY write to a WRITE command's window is caught");

  // a refused read must be SLVERR with zero data on every beat
  Trace t;
  t.model.setup().write_path = true;
  t.board.memory_byte = [&](Port, uint64_t pa) { return source_byte(pa); };
  std::vector<Scoreboard::SourceBeat> beats(1);
  beats[0].resp = 0;
  t.board.source_read(3, kAperture + (12ULL << 17), beats, ++t.cycle);
  expect_true(!t.caught.empty(), "an OKAY read of a tag with no command is caught");
}

// a refused record or descriptor read predicts its ring's halt and interrupt
void test_seen_halts() {
  auto refused_record = [](Trace& t, const Prediction& p) {
    t.move(p, p.commands[0], 300);
    t.board.cqe_posted(3, static_cast<uint16_t>(1 << 10 | 300), 0, ++t.cycle);
    t.doorbells(1, 1);
    const auto record = p.expected.bytes();
    std::vector<uint8_t> enables(16, 1);
    t.board.memory_write_refused(p.record_port, p.record_pa, record.data(), enables.data(), 16, t.cycle + 1,
                                 t.cycle + 5);
    t.cycle += 6;
  };
  struct Case {
    const char* name;
    bool caught;
    std::function<void(Trace&, const Prediction&)> run;
  };
  const std::vector<Case> cases = {
      {"RECORD_ERROR halt with its interrupt", false,
       [&](Trace& t, const Prediction& p) {
         refused_record(t, p);
         t.irq(1, 2);
         t.board.ring_halted(5, kHaltRecordError, ++t.cycle);
         t.board.irq_status_read(0, 1u << 5, t.cycle + 20);
         t.board.finish(t.cycle);
       }},
      {"refused record without a halt", true,
       [&](Trace& t, const Prediction& p) {
         refused_record(t, p);
         t.irq(1, 2);
         t.board.finish(t.cycle);
       }},
      {"refused record halting with another cause", true,
       [&](Trace& t, const Prediction& p) {
         refused_record(t, p);
         t.irq(1, 2);
         t.board.ring_halted(5, kHaltFetchError, ++t.cycle);
       }},
      {"RECORD_ERROR without an interrupt", true,
       [&](Trace& t, const Prediction& p) {
         refused_record(t, p);
         t.irq(0, 40);
       }},
      {"RECORD_ERROR with IRQ_STATUS clear", true,
       [&](Trace& t, const Prediction& p) {
         refused_record(t, p);
         t.irq(1, 2);
         t.board.irq_status_read(0, 0, t.cycle + 20);
       }},
      {"FETCH_ERROR halt with its interrupt", false,
       [&](Trace& t, const Prediction&) {
         t.board.descriptor_read_refused(5, ++t.cycle);
         t.irq(1, 2);
         t.board.ring_halted(5, kHaltFetchError, ++t.cycle);
       }},
      {"refused descriptor read without a halt", true,
       [&](Trace& t, const Prediction&) {
         t.board.descriptor_read_refused(5, ++t.cycle);
         t.irq(1, 2);
         t.board.finish(t.cycle);
       }},
      {"IRQ_STATUS set with nothing to report", true,
       [&](Trace& t, const Prediction&) { t.board.irq_status_read(0, 1u << 5, t.cycle); }},
  };
  for (const Case& c : cases) {
    Trace t;
    const auto id = t.board.expect(5, example_descriptor(), t.cycle);
    const Prediction p = t.board.prediction(id);
    t.fetch(3, p.commands[0], 300, 1);
    c.run(t, p);
    if (!c.caught)
      for (const auto& what : t.caught) std::printf("  unexpected: %s\n", what.c_str());
    expect_true(t.caught.empty() != c.caught, std::string(c.caught ? "scoreboard catches: " : "scoreboard accepts: ") +
                                                  c.name);
  }
}

// a READ of blocks a Write stored predicts the stored bytes, and the pattern elsewhere
void test_written_blocks() {
  BridgeSetup setup = example_setup();
  PageTable pages = example_pages();
  RefModel model(setup, pages);
  const Descriptor d = example_descriptor();
  std::vector<uint8_t> block(512);
  for (unsigned i = 0; i < 512; ++i) block[i] = static_cast<uint8_t>(i * 3 + 1);
  model.written_block = [&](unsigned drive, uint32_t nsid, uint64_t lba) -> const std::vector<uint8_t>* {
    return drive == 3 && nsid == 1 && lba == d.slba + 2 ? &block : nullptr;
  };
  const Prediction p = model.predict(5, d);
  expect_equal(p.written.size(), 1, "one written block in the prediction");
  bool stored = true;
  for (unsigned i = 0; i < 512; ++i) stored = stored && p.value(2 * 512 + i) == block[i];
  expect_true(stored, "the written block is predicted byte for byte");
  const Prediction plain = RefModel(setup, pages).predict(5, d);
  bool pattern = true;
  for (uint64_t o = 0; o < p.bytes; ++o)
    if (o / 512 != 2) pattern = pattern && p.value(o) == plain.value(o);
  expect_true(pattern, "every other block keeps the drive's pattern");
  block[0] ^= 0xff;
  expect_true(p.value(2 * 512) != block[0], "the prediction keeps the block as it stood when predicted");
}

}  // namespace

// scatter-gather lists worked by hand: two segments on their own pages, a
// Data Block that crosses a page, Bit Buckets, and each way a walk ends
void test_sgl() {
  constexpr uint64_t kList = 0x6000'0000'0000ULL;
  constexpr uint64_t kData = 0x7000'0000'0000ULL;
  std::map<uint64_t, uint8_t> memory;
  PageTable pages = example_pages();
  pages.map(17, kList, kHbmBase + 0x10'0000, PageSize::k4K);
  pages.map(17, kList + 0x1000, kHostFrame + 0x10'0000, PageSize::k4K);
  pages.map(17, kData, kHbmBase + 0x20'0000, PageSize::k4K);
  pages.map(17, kData + 0x1000, kHbmBase + 0x40'0000, PageSize::k4K);
  pages.map(17, kData + 0x2000, kHostFrame + 0x30'0000, PageSize::k4K);
  RefModel model(example_setup(), pages);
  std::map<uint64_t, uint8_t> responses;  // by beat va
  model.memory_byte = [&](Port, uint64_t pa) {
    auto it = memory.find(pa);
    return it == memory.end() ? uint8_t{0} : it->second;
  };
  model.segment_response = [&](uint32_t, uint64_t beat) {
    auto it = responses.find(beat);
    return it == responses.end() ? uint8_t{0} : it->second;
  };
  auto write = [&](uint64_t va, const std::vector<SglEntry>& entries) {
    for (size_t n = 0; n < entries.size(); ++n) {
      const auto bytes = entries[n].bytes();
      for (unsigned i = 0; i < 16; ++i) memory[pages.translate(17, va + 16 * n + i).physical(va + 16 * n + i)] = bytes[i];
    }
  };
  auto request = [&](uint16_t nlb) {
    Descriptor d = example_descriptor();
    d.flags = kFlagSgl;
    d.nlb = nlb;
    d.dst_va = kList + 0x10;
    d.sgl_count = 2;
    return d;
  };
  const std::vector<SglEntry> first = {SglEntry::data_block(kData + 0x200, 1024), SglEntry::bit_bucket(512),
                                       SglEntry::segment(kList + 0x1000, 64)};
  const std::vector<SglEntry> second = {SglEntry::data_block(kData + 0x1e00, 1024), SglEntry::bit_bucket(512),
                                        SglEntry::bit_bucket(0), SglEntry::bit_bucket(0)};
  write(kList + 0x10, first);
  write(kList + 0x1000, second);

  // 3,072 bytes: three commands, the second block cut at its page
  Prediction p = model.predict(5, request(5));
  expect_equal(p.expected.status, kSuccess, "sgl status");
  expect_equal(p.commands.size(), 3, "sgl commands");
  if (p.commands.size() == 3) {
    expect_equal(p.commands[0].slba, 0x40000, "sgl command 0 slba");
    expect_equal(p.commands[0].length, 1024, "sgl command 0 length");
    expect_equal(p.commands[1].va, kData + 0x1e00, "sgl command 1 va");
    expect_equal(p.commands[1].slba, 0x40003, "sgl command 1 slba, past the Bit Bucket");
    expect_equal(p.commands[1].length, 512, "sgl command 1 cut at the page");
    expect_equal(p.commands[2].request_offset, 2048, "sgl command 2 offset");
    expect_equal(p.placements[2].pa, kHostFrame + 0x30'0000, "sgl command 2 frame");
    expect_true(p.placements[2].port == Port::kUp, "sgl command 2 upstream");
  }
  expect_equal(p.segment_beats.size(), 2, "sgl beats");
  expect_equal(p.extent, 2560, "sgl extent");
  expect_true(p.cases[kCaseSegment] && p.cases[kCaseBitBucket] && p.cases[kCaseCutPage], "sgl cases");

  // 2,048 bytes end inside the second Data Block; the Bit Bucket after it is never reached
  p = model.predict(5, request(3));
  expect_equal(p.commands.size(), 2, "sgl short request commands");
  expect_true(p.cases[kCasePartialLast] && p.cases[kCasePastLength], "sgl partial last");

  // 8,192 bytes: the list ends first
  p = model.predict(5, request(15));
  expect_equal(p.expected.status, kInvalid, "sgl short list status");
  expect_equal(p.expected.detail, kDetailSglLength, "sgl short list detail");
  expect_equal(p.commands.size(), 3, "sgl short list commands before the end");

  // a segment read answered with an error, at the second segment
  responses[kList + 0x1000] = 2;
  p = model.predict(5, request(5));
  expect_equal(p.expected.status, kSglError, "sgl read error status");
  expect_equal(p.commands.size(), 1, "sgl read error commands");
  expect_equal(p.segment_beats.size(), 2, "sgl read error beats");
  responses.clear();

  // a Data Block length that is no multiple of the LBA size, in the second segment
  write(kList + 0x1000, {SglEntry::data_block(kData + 0x1e00, 700)});
  p = model.predict(5, request(5));
  expect_equal(p.expected.status, kInvalid, "sgl format status");
  expect_equal(p.expected.detail, kDetailSglFormat, "sgl format detail");
  expect_equal(p.commands.size(), 1, "sgl format commands");
  expect_equal(p.required_commands, 1, "sgl format commands required");
  write(kList + 0x1000, second);

  // the second segment's page unmapped, and a data page that fails before a broken rule
  PageTable holes = pages;
  holes.unmap(17, kList + 0x1000);
  RefModel faulty(example_setup(), holes);
  faulty.memory_byte = model.memory_byte;
  p = faulty.predict(5, request(5));
  expect_equal(p.expected.status, kTranslationFault, "sgl segment fault status");
  expect_equal(p.commands.size(), 1, "sgl segment fault commands");
  expect_equal(p.segment_beats.size(), 1, "sgl segment fault beats");
  expect_equal(p.required_commands, 0, "sgl segment fault leaves the earlier commands to timing");
  holes = pages;
  holes.unmap(17, kData);
  RefModel data_fault(example_setup(), holes);
  data_fault.memory_byte = model.memory_byte;
  write(kList + 0x1000, {SglEntry::make(9, 0, 0)});
  p = data_fault.predict(5, request(5));
  expect_equal(p.expected.status, kTranslationFault, "sgl data fault status");
  expect_equal(p.commands.size(), 0, "sgl data fault commands");
  expect_true(p.alternatives.size() == 1 && p.alternatives[0].detail == kDetailSglFormat, "sgl data fault race");
  write(kList + 0x1000, second);

  // validation: the first segment, and bytes 18-19 without the flag
  Descriptor d = request(5);
  d.dst_va = kList + 0x18;
  expect_equal(model.predict(5, d).expected.detail, kDetailSglSegment, "sgl segment misaligned");
  d = request(5);
  d.dst_va = kList + 0xff0;
  expect_equal(model.predict(5, d).expected.detail, kDetailSglSegment, "sgl segment across 4 KiB");
  d = example_descriptor();
  d.sgl_count = 1;
  expect_equal(model.predict(5, d).expected.detail, kDetailReserved, "sgl count without the flag");

  // no Bit Bucket in a WRITE request
  BridgeSetup setup = example_setup();
  setup.write_path = true;
  RefModel writes(setup, pages);
  writes.memory_byte = model.memory_byte;
  d = request(5);
  d.opcode = kOpcodeWrite;
  p = writes.predict(5, d);
  expect_equal(p.expected.detail, kDetailSglFormat, "sgl Bit Bucket in a WRITE");
  expect_equal(p.commands.size(), 1, "sgl WRITE commands before the Bit Bucket");
}

int main() {
  test_layouts();
  test_example();
  test_cuts();
  test_validation();
  test_errors();
  test_page_table();
  test_scoreboard_clean();
  test_scoreboard_catches();
  test_scoreboard_replay();
  test_page_request_prediction();
  test_scoreboard_move();
  test_record_page_changed();
  test_write_path();
  test_seen_halts();
  test_written_blocks();
  test_sgl();
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
