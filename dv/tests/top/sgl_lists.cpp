#include "sgl_common.h"

namespace vgd {

namespace {

// a page no list names a Data Block in; zero-length Data Blocks point here so
// that any access to it fails the test
constexpr uint64_t kNowhere = 0x5000'0000'0000ULL;

// three segments by hand: Data Blocks out of address order over 4 KiB, 64 KiB
// and 2 MiB pages in HBM and host memory, Bit Buckets between them, a block
// that crosses pages and one that crosses a 128 KiB boundary
std::vector<std::vector<SglEntry>> handmade(SglBench& bench, bool write) {
  SglBuilder& lists = bench.lists;
  const uint64_t a = lists.buffer(12 * 1024, PageSize::k4K, false, 1024);
  const uint64_t b = lists.buffer(4 * 1024, PageSize::k4K, true);
  const uint64_t c = lists.buffer(24 * 1024, PageSize::k2M, false, 128 * 1024 - 8 * 1024);
  const uint64_t d = lists.buffer(2 * 1024, PageSize::k64K, true, 60 * 1024);
  const uint64_t e = lists.buffer(3 * 512, PageSize::k4K, false, 512);

  std::vector<std::vector<SglEntry>> segments(3);
  segments[0] = {SglEntry::data_block(d, 2 * 1024), SglEntry::data_block(b, 4 * 1024)};
  if (!write) segments[0].push_back(SglEntry::bit_bucket(1024));
  segments[1] = {SglEntry::data_block(c, 24 * 1024), SglEntry::data_block(kNowhere, 0)};
  if (!write) segments[1].push_back(SglEntry::bit_bucket(3 * 512));
  segments[1].push_back(SglEntry::data_block(a, 12 * 1024));
  segments[2] = {SglEntry::data_block(e, 3 * 512)};
  if (!write) segments[2].insert(segments[2].begin(), SglEntry::bit_bucket(512));
  return segments;
}

void run_multi_segment(Env& env, bool write) {
  SglBench bench(env);
  std::vector<unsigned> ids;

  auto segments = handmade(bench, write);
  std::vector<SglEntry> flat;
  for (const auto& segment : segments) flat.insert(flat.end(), segment.begin(), segment.end());
  if (write) bench.fill(flat);
  const SglList list = bench.lists.chain(segments);
  const unsigned first = bench.driver.post(3, bench.request(list, 1, 0x4000, sgl_bytes(flat), 1, write));
  ids.push_back(first);
  expect_cases(env, first, {kCaseSegment, kCaseLastSegment, kCaseMultiSegment, kCaseOutOfOrder, kCaseZeroLength,
                            kCaseCutPage, kCaseCut128k});
  if (!write) expect_cases(env, first, {kCaseBitBucket});

  // random lists: segments of two to five descriptors, Segment links only or a Last Segment at the end
  for (unsigned n = 0; n < 6; ++n) {
    ScatterOptions options;
    options.bucket_percent = write ? 0 : 20;
    options.zero_percent = write ? 0 : 10;
    options.size = static_cast<PageSize>(n % 3);
    options.host_percent = 30;
    options.max_blocks = 24;
    const uint64_t bytes = 512ULL * (32 + random_below(env, 200));
    const auto entries = bench.lists.scatter(bytes, options);
    if (write) bench.fill(entries);
    const SglList random_list =
        bench.lists.chain(SglBuilder::split(entries, 2 + random_below(env, 4)), n % 2 == 0, n % 3 == 1);
    ids.push_back(bench.driver.post(3, bench.request(random_list, n % 8, 0x10'0000 * (n + 1), bytes,
                                                     static_cast<uint16_t>(10 + n), write)));
  }

  bench.doorbells();
  bench.driver.wait(ids, 600'000);
  bench.check(ids);
}

}  // namespace

VGD_TEST(sgl_multi_segment) { run_multi_segment(env, false); }

VGD_TEST(sgl_write_multi_segment) {
  if (!Env::write_path_build) env.fail("WRITE requests need the read-write build");
  run_multi_segment(env, true);
}

// MDTS of 8 KiB cuts inside a Data Block, and a block on a 2 MiB page is cut at
// 128 KiB and MDTS alone
VGD_TEST(sgl_mdts_cuts) {
  DriverConfig config;
  config.mdts = 1;
  SglBench bench(env, config);
  const uint64_t big = bench.lists.buffer(40 * 1024, PageSize::k2M, false, 120 * 1024);
  const uint64_t small = bench.lists.buffer(6 * 1024, PageSize::k64K, true, 2048);
  const std::vector<SglEntry> entries = {SglEntry::data_block(small, 6 * 1024), SglEntry::bit_bucket(2048),
                                         SglEntry::data_block(big, 40 * 1024)};
  const SglList list = bench.lists.chain({entries});
  const unsigned id = bench.driver.post(3, bench.request(list, 2, 0x800, sgl_bytes(entries), 1));
  expect_cases(env, id, {kCaseCutMdts, kCaseCut128k, kCaseBitBucket});
  bench.doorbells();
  bench.driver.wait({id}, 300'000);
  bench.check({id});
}

// lists without a Data Block complete SUCCESS with no drive access; zero-length
// descriptors are skipped wherever they stand
VGD_TEST(sgl_no_data_block) {
  SglBench bench(env);
  std::vector<unsigned> ids;
  auto post = [&](unsigned drive, const std::vector<std::vector<SglEntry>>& segments, uint64_t bytes, bool last) {
    const SglList list = bench.lists.chain(segments, last);
    ids.push_back(bench.driver.post(3, bench.request(list, drive, 0x100 * (ids.size() + 1), bytes,
                                                     static_cast<uint16_t>(ids.size()))));
    return ids.back();
  };

  const unsigned buckets = post(1, {{SglEntry::bit_bucket(4096)}}, 4096, true);
  const unsigned zeros = post(2,
                              {{SglEntry::data_block(kNowhere, 0), SglEntry::bit_bucket(0), SglEntry::bit_bucket(2048),
                                SglEntry::data_block(kNowhere + 0x1000, 0), SglEntry::bit_bucket(2048)}},
                              4096, true);
  const unsigned chained = post(4, {{SglEntry::bit_bucket(1024)}, {SglEntry::data_block(kNowhere, 0)},
                                    {SglEntry::bit_bucket(512), SglEntry::bit_bucket(2560)}},
                                4096, false);
  const uint64_t a = bench.lists.buffer(2048);
  const uint64_t b = bench.lists.buffer(2048, PageSize::k4K, true);
  const unsigned skipped = post(5,
                                {{SglEntry::data_block(a, 2048), SglEntry::data_block(kNowhere, 0),
                                  SglEntry::bit_bucket(0)},
                                 {SglEntry::bit_bucket(0), SglEntry::data_block(b, 2048)}},
                                4096, true);
  for (unsigned id : {buckets, zeros, chained}) expect_cases(env, id, {kCaseNoDataBlock});
  expect_cases(env, zeros, {kCaseZeroLength});
  expect_cases(env, skipped, {kCaseZeroLength, kCaseDataBlock});

  bench.doorbells();
  bench.driver.wait(ids, 200'000);
  bench.check(ids);
  for (unsigned drive : {1u, 2u, 4u})
    env.check(env.drive(drive).commands_fetched == 0, "drive " + std::to_string(drive) + " fetched " +
                                                          std::to_string(env.drive(drive).commands_fetched) +
                                                          " commands for a list without a Data Block");
  env.check(env.drive(5).commands_fetched == 2, "drive 5 fetched " +
                                                    std::to_string(env.drive(5).commands_fetched) +
                                                    " commands, want one per Data Block");
}

// Lists that go on past the request's length. What follows the descriptor at
// which the total reaches the length is never read, checked or followed, so
// each request ends SUCCESS and reads exactly the beats up to that descriptor.
VGD_TEST(sgl_past_length) {
  SglBench bench(env);
  std::vector<unsigned> ids;
  SglBuilder& lists = bench.lists;
  const SglEntry broken = SglEntry::make(0xf, 0x1234, 0x777, 0x5);
  auto buffer = [&](uint64_t bytes) { return lists.buffer(bytes, PageSize::k4K, random_below(env, 2) != 0); };
  auto post = [&](unsigned drive, const SglList& list, uint64_t bytes) {
    ids.push_back(bench.driver.post(3, bench.request(list, drive, 0x1000 * (ids.size() + 1), bytes,
                                                     static_cast<uint16_t>(ids.size()))));
    return ids.back();
  };

  // a broken descriptor in the same beat as the last one used, and in the next beat
  {
    const uint64_t at = lists.room(16 * 3, false, false);
    lists.write(at, {SglEntry::data_block(buffer(4096), 4096), SglEntry::data_block(buffer(4096), 4096), broken});
    post(0, lists.at(at, 3), 8192);
  }
  {
    const uint64_t at = lists.room(16 * 12, false, false);
    std::vector<SglEntry> entries;
    for (unsigned i = 0; i < 8; ++i) entries.push_back(SglEntry::data_block(buffer(512), 512));
    for (unsigned i = 0; i < 4; ++i) entries.push_back(broken);
    lists.write(at, entries);
    post(1, lists.at(at, entries.size()), 8 * 512);
  }

  // a Segment descriptor to an unmapped page, right after the last one used and a beat later
  const uint64_t unmapped = 0x5100'0000'0000ULL;
  {
    const std::vector<SglEntry> entries = {SglEntry::data_block(buffer(4096), 4096),
                                           SglEntry::segment(unmapped, 64)};
    post(2, lists.chain({entries}), 4096);
  }
  {
    const uint64_t at = lists.room(16 * 10, false, false);
    std::vector<SglEntry> entries;
    for (unsigned i = 0; i < 8; ++i) entries.push_back(SglEntry::data_block(buffer(512), 512));
    entries.push_back(SglEntry::bit_bucket(512));
    entries.push_back(SglEntry::last_segment(unmapped + 0x1000, 32));
    lists.write(at, entries);
    post(3, lists.at(at, entries.size()), 8 * 512);
  }

  // segments on unreadable pages: no read permission, and an error completion
  const uint64_t no_read = lists.list_page();
  env.agent().protect(kSglPasid, no_read, false, true);
  const uint64_t aborting = lists.list_page();
  env.agent().fail(kSglPasid, aborting, TcplStatus::kAbort);
  {
    const std::vector<SglEntry> entries = {SglEntry::data_block(buffer(2048), 2048),
                                           SglEntry::data_block(buffer(2048), 2048),
                                           SglEntry::segment(no_read + 0x100, 128)};
    post(4, lists.chain({entries}), 4096);
  }
  {
    // the Last Segment's target breaks a rule too, after the length
    const std::vector<std::vector<SglEntry>> segments = {
        {SglEntry::data_block(buffer(2048), 2048)},
        {SglEntry::data_block(buffer(2048), 2048), SglEntry::segment(aborting, 16)}};
    post(5, lists.chain(segments, true), 4096);
  }

  // the last Data Block is used only in part, and the list goes on into a segment never read
  {
    const uint64_t tail = lists.room(16 * 2);
    lists.write(tail, {SglEntry::data_block(buffer(4096), 4096), broken});
    const uint64_t at = lists.room(16 * 3);
    lists.write(at, {SglEntry::bit_bucket(1024), SglEntry::data_block(buffer(8192), 8192),
                     SglEntry::segment(tail, 32)});
    const unsigned id = post(6, lists.at(at, 3), 5 * 1024);
    expect_cases(env, id, {kCasePartialLast});
  }

  for (unsigned id : ids) expect_cases(env, id, {kCasePastLength});
  bench.doorbells();
  bench.driver.wait(ids, 300'000);
  bench.check(ids);
  for (unsigned id : ids)
    env.check(env.scoreboard().prediction(id).expected.status == kSuccess, "request " + std::to_string(id) +
                                                                                " not predicted SUCCESS");

  // the memory model's rule itself: a beat past the last one a walk needs, or
  // one read before the previous beat returned, is reported with its request
  ListMemory probe(env.hbm(), env.host(), env.agent().pages());
  probe.set_window(bench.driver.config().hbm_base, bench.driver.config().hbm_limit);
  const uint64_t page = lists.list_page();
  probe.add_page(kSglPasid, page);
  probe.expect(77, kSglPasid, {page, page + 128});
  const uint64_t pa = env.agent().translate(kSglPasid, page).physical(page);
  MemRead read;
  read.address = pa;
  read.size = 7;
  read.burst = 1;
  probe.read_issued(false, read, env.cycle());
  read.address = pa + 128;
  probe.read_issued(false, read, env.cycle());
  env.check(probe.errors().size() == 1 && probe.errors()[0].find("request 77") != std::string::npos,
            "a beat read before the previous one returned went unreported");
  read.address = pa;
  probe.read_returned(false, read, kRespOkay, env.cycle());
  read.address = pa + 128;
  probe.read_returned(false, read, kRespOkay, env.cycle());
  read.address = pa + 256;
  probe.read_issued(false, read, env.cycle());
  env.check(probe.errors().size() == 2, "a beat past the walk's length went unreported");
}

}  // namespace vgd
