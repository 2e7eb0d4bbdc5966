#include "sgl_common.h"

namespace vgd {

namespace {

constexpr unsigned kSlowRead = 2500;

// first index at or after from of the beat holding va in the walk's beats
size_t beat_index(const Prediction& p, uint64_t va, size_t from) {
  for (size_t i = from; i < p.segment_beats.size(); ++i)
    if (p.segment_beats[i] == (va & ~uint64_t{127})) return i;
  return p.segment_beats.size();
}

size_t beats_of(uint64_t segment, size_t entries) {
  return static_cast<size_t>(((segment + 16 * entries - 1) >> 7) - (segment >> 7) + 1);
}

// A request whose first segment makes commands, and whose second segment, on
// a page of its own in host memory whose reads take 2,500 cycles, holds the
// error. The commands of the first segment are then in flight when the walk
// meets it. The bridge was seen to cut nothing of a request while its next
// segment waits for a late translation or a page response, so neither is used.
struct Broken {
  unsigned id = 0;
  uint64_t first = 0;      // first segment
  size_t first_entries = 0;
  uint64_t error_va = 0;   // descriptor or beat at which the walk ends
  std::vector<uint64_t> late;  // Data Blocks after the error, which must stay untouched
};

class Rules {
 public:
  Rules(Env& env, SglBench& bench) : env_(env), bench_(bench) {
    env.host().config().read_latency = kSlowRead;
  }

  uint64_t buffer(uint64_t bytes) { return bench_.lists.buffer(bytes); }


  // second: the entries of the second segment, and index the one that ends
  // the walk; resp answers the beat of that entry with an error, which then
  // starts the segment so that the beat's first descriptor is the one given;
  // page_setup changes the second segment's page once the list is written
  Broken post(const std::vector<SglEntry>& second, size_t index, bool last_link, uint64_t bytes = 64 * 1024,
              bool write = false, uint8_t resp = kRespOkay,
              const std::function<void(uint64_t page)>& page_setup = nullptr) {
    Broken broken;
    SglBuilder& lists = bench_.lists;
    const uint64_t page = bench_.lists.list_page(true);
    const uint64_t segment = page + (resp == kRespOkay ? 16 * random_below(env_, 8) : 0);
    lists.write(segment, second);
    broken.error_va = segment + 16 * index;

    std::vector<SglEntry> first = {SglEntry::data_block(buffer(4096), 4096), SglEntry::data_block(buffer(4096), 4096)};
    if (write) bench_.fill(first);
    if (write) bench_.fill(second);
    const uint32_t length = static_cast<uint32_t>(16 * second.size());
    first.push_back(last_link ? SglEntry::last_segment(segment, length) : SglEntry::segment(segment, length));
    broken.first = lists.room(16 * first.size(), false);
    broken.first_entries = first.size();
    lists.write(broken.first, first);
    for (size_t i = index + (resp == kRespOkay ? 1 : 0); i < second.size(); ++i)
      if (second[i].type() == kSglDataBlock) broken.late.push_back(second[i].address);
    if (resp != kRespOkay) env_.lists().fail_beat(kSglPasid, broken.error_va, resp);
    if (page_setup) page_setup(page);

    const SglList list = lists.at(broken.first, first.size());
    const unsigned drive = next_drive_++ % 8;
    broken.id = bench_.driver.post(bench_.rings[count_ % bench_.rings.size()],
                                   bench_.request(list, drive, 0x10'0000 * (count_ + 1), bytes,
                                                  static_cast<uint16_t>(count_), write));
    ++count_;
    all_.push_back(broken);
    return broken;
  }

  // after the run: a command of the first segment was fetched before the beat
  // that ends the walk returned, and no byte went to a later Data Block
  void check() {
    for (const Broken& broken : all_) {
      const Prediction& p = env_.scoreboard().prediction(broken.id);
      const std::string what = "request " + std::to_string(broken.id) + ": ";
      // a second segment that fails to translate is never read
      if (p.walk_end != WalkEnd::kSegmentFault) {
        const uint64_t fetch = env_.scoreboard().first_fetch(broken.id);
        env_.check(fetch != 0, what + "no command of the first segment was fetched");
        const size_t index = beat_index(p, broken.error_va, beats_of(broken.first, broken.first_entries));
        const std::vector<uint64_t> returns = env_.lists().return_cycles(broken.id);
        env_.check(index < returns.size() && returns[index] != 0, what + "the walk never received the beat that ends it");
        env_.check(fetch < returns[index], what + "no command was in flight when the beat " +
                                               hex(broken.error_va & ~uint64_t{127}) + " that ends the walk returned in cycle " +
                                               std::to_string(returns[index]) + "; the first was fetched in cycle " +
                                               std::to_string(fetch));
      }
      for (uint64_t va : broken.late) {
        const Translation t = env_.agent().translate(kSglPasid, va);
        if (!t.present) continue;
        const uint64_t pa = t.physical(va);
        MemModel& memory = bench_.driver.local(pa) ? env_.hbm() : env_.host();
        env_.check(memory.store().write_count(pa) == 0, what + "Data Block " + hex(va) + " after the error was written");
      }
    }
  }

  std::vector<unsigned> ids() const {
    std::vector<unsigned> out;
    for (const Broken& broken : all_) out.push_back(broken.id);
    return out;
  }

 private:
  Env& env_;
  SglBench& bench_;
  unsigned count_ = 0;
  unsigned next_drive_ = 0;
  std::vector<Broken> all_;
};

}  // namespace

// the first segment at validation: SGL_SEGMENT in place of DST_ALIGN, in the
// order of the validation table, and bytes 18-19 only with flag SGL
VGD_TEST(sgl_validation) {
  SglBench bench(env);
  SglBuilder& lists = bench.lists;
  std::vector<unsigned> ids;
  uint16_t tag = 1;
  auto list_of = [&](uint64_t va, size_t entries) {
    std::vector<SglEntry> all(entries, SglEntry::bit_bucket(0));
    all[0] = SglEntry::data_block(lists.buffer(4096), 4096);
    lists.write(va, all);
    return lists.at(va, entries);
  };
  auto add = [&](const Descriptor& d) {
    ids.push_back(bench.driver.post(3, d));
    return ids.back();
  };
  auto request = [&](const SglList& list) {
    const uint16_t this_tag = tag++;
    return bench.request(list, this_tag % 8, 0x100 * this_tag, 4096, this_tag);
  };

  const uint64_t page = lists.list_page();
  const SglList good = list_of(page + 16, 1);  // 16-byte aligned, not a multiple of the LBA size
  const SglList full = list_of(lists.list_page(), 256);  // 4,096 bytes
  const SglList end = list_of(page + 4096 - 48, 3);

  add(request(good));
  add(request(full));
  add(request(end));
  Descriptor d = request(good);
  d.dst_va += 8;
  add(d);
  d = request(end);
  d.sgl_count = 3;  // 64 bytes from 48 below the page end
  add(d);
  d = request(full);
  d.sgl_count = 256;
  add(d);
  d = request(good);
  d.flags |= 0x04;
  add(d);
  d = request(good);
  d.flags &= static_cast<uint8_t>(~kFlagSgl);
  add(d);  // bytes 18-19 are reserved without the flag; sgl_count is 0 here, so the request reads dst_va
  d = request(good);
  d.flags &= static_cast<uint8_t>(~kFlagSgl);
  d.sgl_count = 2;
  add(d);
  d = request(good);
  d.reserved_tail[3] = 1;
  d.dst_va += 4;
  add(d);
  d = request(good);
  d.pasid = kSglPasid + 1;
  d.dst_va += 4;
  add(d);
  d = request(good);
  d.slba = ~uint64_t{0};
  d.dst_va += 4;
  add(d);
  d = request(good);
  d.slba = ~uint64_t{0} - 2;
  add(d);
  // no LENGTH check of dst_va with the flag; the page is not mapped and its
  // page request, for reading, fails
  d = request(good);
  d.dst_va = 0xffff'ffff'ffff'ff00ULL;
  env.lists().add_frame(kSglPasid, d.dst_va, 0x00c4'0000'0000ULL);
  add(d);
  d = request(good);
  d.opcode = kOpcodeWrite;
  d.dst_va += 4;
  add(d);

  const std::vector<uint8_t> want = {kDetailNone,       kDetailNone,       kDetailNone,       kDetailSglSegment,
                                     kDetailSglSegment, kDetailSglSegment, kDetailReserved,   kDetailDstAlign,
                                     kDetailReserved,   kDetailReserved,   kDetailPasid,      kDetailSglSegment,
                                     kDetailLength,     kDetailNone,       Env::write_path_build ? kDetailSglSegment
                                                                                                 : kDetailOpcode};
  for (size_t i = 0; i < ids.size(); ++i)
    env.check(env.scoreboard().prediction(ids[i]).expected.detail == want[i],
              "descriptor " + std::to_string(i) + " predicted detail " +
                  std::to_string(env.scoreboard().prediction(ids[i]).expected.detail) + ", built for " +
                  std::to_string(want[i]));
  env.check(env.scoreboard().prediction(ids[13]).expected.status == kTranslationFault,
            "a list at an unmapped first segment is not predicted TRANSLATION_FAULT");

  bench.doorbells();
  bench.driver.wait(ids, 300'000);
  bench.check(ids);
}

// every rule of the list broken during the walk, with the commands of the
// first segment in flight: INVALID with SGL_FORMAT or SGL_LENGTH once they
// drain, their Data Blocks landed and none after the error
VGD_TEST(sgl_rules_walk) {
  SglBench bench(env, {}, {3, 4});
  Rules rules(env, bench);
  auto block = [&](uint32_t bytes) { return SglEntry::data_block(rules.buffer(bytes), bytes); };
  auto after = [&]() { return block(2048); };
  const uint64_t spare = bench.lists.list_page();

  rules.post({block(2048), SglEntry::make(4, rules.buffer(2048), 2048), after()}, 1, false);
  rules.post({block(2048), SglEntry::make(kSglDataBlock, rules.buffer(2048), 2048, 1), after()}, 1, false);
  rules.post({block(2048), SglEntry::segment(spare, 32), after()}, 1, false);
  rules.post({block(2048), SglEntry::segment(spare, 32)}, 1, true);
  rules.post({block(2048), SglEntry::last_segment(spare + 8, 32)}, 1, false);
  rules.post({block(2048), SglEntry::segment(spare, 24)}, 1, false);
  rules.post({block(2048), SglEntry::segment(spare, 0)}, 1, false);
  rules.post({block(2048), SglEntry::segment(spare, 4112)}, 1, false);
  rules.post({block(2048), SglEntry::segment(spare + 4096 - 16, 32)}, 1, false);
  rules.post({block(2048), SglEntry::data_block(rules.buffer(4096) + 256, 2048), after()}, 1, false);
  rules.post({block(2048), SglEntry::data_block(rules.buffer(4096), 700), after()}, 1, false);
  rules.post({block(2048), SglEntry::bit_bucket(300), after()}, 1, false);
  rules.post({block(2048), SglEntry::data_block(0xffff'ffff'ffff'f000ULL, 8192), after()}, 1, false);
  // short lists: the list ends with a segment reached by a Last Segment and by a Segment descriptor
  rules.post({block(2048), block(2048)}, 1, true);
  rules.post({block(2048)}, 0, false);

  const std::vector<unsigned> ids = rules.ids();
  const unsigned cases[] = {kCaseRuleType,         kCaseRuleSubtype,     kCaseRuleSegmentNotLast, kCaseRuleInLastSegment,
                            kCaseRuleSegmentAlign, kCaseRuleSegmentSize, kCaseRuleSegmentSize,    kCaseRuleSegmentSize,
                            kCaseRuleSegmentCross, kCaseRuleDataAlign,   kCaseRuleDataLength,     kCaseRuleBucketLength,
                            kCaseRuleDataWrap,     kCaseShortList,       kCaseShortList};
  for (size_t i = 0; i < ids.size(); ++i) {
    expect_cases(env, ids[i], {cases[i]});
    const Record& want = env.scoreboard().prediction(ids[i]).expected;
    const uint8_t detail = cases[i] == kCaseShortList ? kDetailSglLength : kDetailSglFormat;
    env.check(want.status == kInvalid && want.detail == detail,
              "request " + std::to_string(ids[i]) + " predicted " + want.text());
  }

  bench.doorbells();
  bench.driver.wait(ids, 400'000);
  bench.check(ids);
  rules.check();
}

// a Bit Bucket is not allowed in a WRITE request
VGD_TEST(sgl_write_rules) {
  if (!Env::write_path_build) env.fail("WRITE requests need the read-write build");
  SglBench bench(env);
  Rules rules(env, bench);
  auto block = [&](uint32_t bytes) { return SglEntry::data_block(rules.buffer(bytes), bytes); };
  rules.post({block(2048), SglEntry::bit_bucket(512), block(2048)}, 1, false, 64 * 1024, true);
  rules.post({block(2048), SglEntry::bit_bucket(0), block(2048)}, 1, false, 64 * 1024, true);
  rules.post({block(2048), SglEntry::data_block(rules.buffer(4096), 1000)}, 1, true, 64 * 1024, true);
  rules.post({block(2048)}, 0, true, 64 * 1024, true);
  const std::vector<unsigned> ids = rules.ids();
  expect_cases(env, ids[0], {kCaseRuleBucketWrite});
  expect_cases(env, ids[1], {kCaseRuleBucketWrite});
  expect_cases(env, ids[2], {kCaseRuleDataLength});
  expect_cases(env, ids[3], {kCaseShortList});
  bench.doorbells();
  bench.driver.wait(ids, 400'000);
  bench.check(ids);
  rules.check();
}

// segment reads answered with SLVERR and DECERR, and segment pages that fail
// to translate, after Data Blocks of the list and before any
VGD_TEST(sgl_segment_errors) {
  SglBench bench(env, {}, {3, 4});
  Rules rules(env, bench);
  SglBuilder& lists = bench.lists;
  auto block = [&](uint32_t bytes) { return SglEntry::data_block(rules.buffer(bytes), bytes); };

  // the first beat of the second segment, and its second beat
  rules.post({block(2048), block(2048)}, 0, false, 64 * 1024, false, kRespSlverr);
  rules.post({block(2048), block(2048)}, 0, true, 64 * 1024, false, kRespDecerr);
  std::vector<SglEntry> twelve;
  for (unsigned i = 0; i < 12; ++i) twelve.push_back(block(512));
  rules.post(twelve, 8, false, 64 * 1024, false, kRespSlverr);
  twelve.clear();
  for (unsigned i = 0; i < 12; ++i) twelve.push_back(block(512));
  rules.post(twelve, 8, true, 64 * 1024, false, kRespDecerr);

  // second segments on pages answered UR and CA, and not present with a page request that fails
  rules.post({block(2048), block(2048)}, 0, false, 64 * 1024, false, kRespOkay,
             [&](uint64_t page) { env.agent().fail(kSglPasid, page, TcplStatus::kUnsupported); });
  rules.post({block(2048), block(2048)}, 0, true, 64 * 1024, false, kRespOkay,
             [&](uint64_t page) { env.agent().fail(kSglPasid, page, TcplStatus::kAbort); });
  rules.post({block(2048), block(2048)}, 0, false, 64 * 1024, false, kRespOkay,
             [&](uint64_t page) { env.agent().unmap(kSglPasid, page); });
  std::vector<unsigned> failing = rules.ids();

  // a second segment not present until its page request, which maps it
  // readable only; the request then completes
  std::vector<SglEntry> rest;
  for (unsigned i = 0; i < 4; ++i) rest.push_back(block(4096));
  rules.post(rest, 3, false, 8192 + 4 * 4096, false, kRespOkay, [&](uint64_t page) {
    const uint64_t pa = env.agent().translate(kSglPasid, page).physical(page);
    env.agent().unmap(kSglPasid, page);
    FaultPlan plan;
    plan.pa = pa;
    plan.read = true;
    plan.write = false;
    env.agent().pages().plan_fault(kSglPasid, page, plan);
  });
  const unsigned mapped = rules.ids().back();

  // the first segment itself: its first beat answered DECERR, and its page not present
  const uint64_t first_page = lists.list_page();
  lists.write(first_page, {block(4096)});
  env.lists().fail_beat(kSglPasid, first_page, kRespDecerr);
  const unsigned at_first =
      bench.driver.post(3, bench.request(lists.at(first_page, 1), 6, 0x9000, 4096, 90));
  const uint64_t absent = 0x5200'0000'0000ULL;
  env.lists().add_frame(kSglPasid, absent, 0x00c8'0000'0000ULL);
  const unsigned absent_first = bench.driver.post(4, bench.request(lists.at(absent, 2), 7, 0xa000, 4096, 91));

  // a Data Block whose page is answered UR: the blocks before it land, none after
  const uint64_t faulting = rules.buffer(4096);
  env.agent().fail(kSglPasid, faulting, TcplStatus::kUnsupported);
  const uint64_t before = rules.buffer(4096);
  const uint64_t behind = rules.buffer(4096);
  const std::vector<SglEntry> data_fault_list = {SglEntry::data_block(before, 4096), SglEntry::bit_bucket(1024),
                                                 SglEntry::data_block(faulting, 4096),
                                                 SglEntry::data_block(behind, 4096)};
  const unsigned data_fault =
      bench.driver.post(4, bench.request(lists.chain({data_fault_list}), 5, 0xb000, 13 * 1024, 92));
  expect_cases(env, data_fault, {kCaseDataFault});

  const uint8_t statuses[] = {kSglError, kSglError, kSglError, kSglError,
                              kTranslationFault, kTranslationFault, kTranslationFault};
  for (size_t i = 0; i < failing.size(); ++i) {
    const Record& want = env.scoreboard().prediction(failing[i]).expected;
    env.check(want.status == statuses[i] && want.detail == 0,
              "request " + std::to_string(failing[i]) + " predicted " + want.text());
    expect_cases(env, failing[i], {i < 4 ? kCaseReadError : kCaseSegmentFault});
  }
  env.check(env.scoreboard().prediction(mapped).expected.status == kSuccess, "the mapped segment is not predicted SUCCESS");
  env.check(env.scoreboard().prediction(at_first).expected.status == kSglError, "a failed first beat is not predicted SGL_ERROR");
  env.check(env.scoreboard().prediction(absent_first).expected.status == kTranslationFault,
            "an absent first segment is not predicted TRANSLATION_FAULT");

  const uint64_t read_only_requests = env.agent().stats().read_only_page_requests;
  bench.doorbells();
  std::vector<unsigned> ids = rules.ids();
  ids.push_back(at_first);
  ids.push_back(absent_first);
  ids.push_back(data_fault);
  bench.driver.wait(ids, 600'000);
  bench.check(ids);
  rules.check();
  const Translation behind_page = env.agent().translate(kSglPasid, behind);
  MemModel& behind_memory = bench.driver.local(behind_page.physical(behind)) ? env.hbm() : env.host();
  env.check(behind_memory.store().write_count(behind_page.physical(behind)) == 0,
            "the Data Block after the faulting page was written");
  env.check(env.scoreboard().prediction(data_fault).commands.size() == 1,
            "the request with a faulting data page is not predicted with one command");
  env.check(env.agent().stats().read_only_page_requests >= read_only_requests + 3,
            "segment pages were not requested with read 1 and write 0");
}

}  // namespace vgd

namespace vgd {

// While a list waits for the page response of its second segment, requests
// with and without lists on other drives complete, and so does the list once
// the response maps the page.
VGD_TEST(sgl_segment_wait_others) {
  SglBench bench(env, {}, {3, 4});
  SglBuilder& lists = bench.lists;
  constexpr unsigned kResponse = 6000;
  env.agent().options().prgrsp_latency = kResponse;

  const uint64_t page = lists.list_page();
  const std::vector<SglEntry> second = {SglEntry::data_block(lists.buffer(4096), 4096)};
  lists.write(page, second);
  const uint64_t pa = env.agent().translate(kSglPasid, page).physical(page);
  env.agent().unmap(kSglPasid, page);
  FaultPlan plan;
  plan.pa = pa;
  plan.read = true;
  plan.write = false;
  env.agent().pages().plan_fault(kSglPasid, page, plan);
  const std::vector<SglEntry> first = {SglEntry::data_block(lists.buffer(4096), 4096), SglEntry::segment(page, 16)};
  const SglList list = lists.chain({first});
  const unsigned waiting = bench.driver.post(3, bench.request(list, 0, 0x100, 8192, 1));

  std::vector<unsigned> others;
  for (unsigned d = 1; d < 8; ++d) {
    const uint64_t dst = bench.buffers.destination(16 * 1024, PageSize::k4K, d % 2 != 0);
    others.push_back(bench.driver.post(4, read_descriptor(d, 1, 0x1000 * d, 31, dst, bench.buffers.completion(),
                                                          static_cast<uint16_t>(10 + d), kSglPasid)));
    const auto entries = bench.lists.scatter(8 * 1024);
    others.push_back(bench.driver.post(4, bench.request(bench.lists.chain(SglBuilder::split(entries, 3)), d,
                                                        0x8000 + 0x1000 * d, 8 * 1024, static_cast<uint16_t>(20 + d))));
  }
  bench.doorbells();

  env.run_until([&] { return env.agent().stats().page_requests >= 1; }, 20'000, "the second segment's page request");
  const uint64_t sent = env.cycle();
  bench.driver.wait(others, kResponse - 500);
  env.check(!env.scoreboard().done(waiting), "the waiting list completed before its page response");
  env.note("other requests done " + std::to_string(env.cycle() - sent) + " cycles after the page request");
  bench.driver.wait({waiting}, 50'000);
  std::vector<unsigned> ids = others;
  ids.push_back(waiting);
  bench.check(ids);
}

}  // namespace vgd
