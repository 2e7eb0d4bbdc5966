#include <algorithm>
#include <map>
#include <numeric>
#include <utility>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;
constexpr uint32_t kOtherPasid = 29;
constexpr unsigned kRing = 4;
constexpr unsigned kOtherRing = 9;
constexpr unsigned kDrive = 2;
constexpr uint64_t kSlba = 512;
constexpr uint64_t kOtherSlba = 0x9000;
constexpr uint64_t kBeat = 128;

// one WRITE request whose window reads are followed
struct Source {
  unsigned drive = 0;
  uint32_t nsid = 1;
  uint64_t slba = 0;
  uint64_t blocks = 0;
  uint32_t pasid = 0;
  uint64_t va = 0;
};

// Source reads are checked where they reach memory. Each must read the frame
// that the agent's page table gives for the virtual address of a piece the
// drive has asked for and not yet received. A page being split may still be
// read at its old frame until its invalidation completes.
class PieceCheck {
 public:
  PieceCheck(Env& env, const Driver& driver) : env_(env), driver_(driver) {}

  void follow(const Source& source) { sources_.push_back(source); }
  // printed with every failure
  std::string stimulus;

  // the old page stays readable until the next invalidation completes
  void moving(const Mapping& old) { retired_.push_back({old, env_.agent().invalidations_done().size() + 1}); }

  void attach(unsigned drive_index) {
    Drive& drive = env_.drive(drive_index);
    auto fetch = drive.on_fetch;
    drive.on_fetch = [this, fetch, drive_index](const Sqe& sqe, uint64_t cycle) {
      if (fetch) fetch(sqe, cycle);
      fetched(drive_index, sqe);
    };
    drive.on_source_issue = [this, drive_index](uint64_t address, unsigned beats) {
      issued(drive_index, address, beats);
    };
    auto returned = drive.on_source_read;
    drive.on_source_read = [this, returned, drive_index](uint64_t address, const std::vector<Beat>& beats) {
      if (returned) returned(address, beats);
      answered(drive_index, address, beats);
    };
    for (MemModel* memory : {&env_.hbm(), &env_.host()}) {
      auto read = memory->on_read;
      const bool upstream = memory == &env_.host();
      memory->on_read = [this, read, upstream](const MemRead& r) {
        if (read) read(r);
        memory_read(upstream, r);
      };
    }
  }

  // every piece asked for has come back, and some were read from memory
  void finish(uint64_t minimum_reads) {
    for (const auto& [key, count] : pending_)
      env_.check(count == 0, stimulus + ": piece at va " + hex(key.second) + " of PASID " + std::to_string(key.first) +
                                 " never answered");
    env_.check(reads_ >= minimum_reads, std::to_string(reads_) + " source reads checked at memory, want at least " +
                                            std::to_string(minimum_reads));
  }

  uint64_t reads() const { return reads_; }
  uint64_t error_beats() const { return error_beats_; }
  uint64_t old_frame_reads() const { return old_frame_reads_; }

 private:
  using Key = std::pair<uint32_t, uint64_t>;

  void fetched(unsigned drive, const Sqe& sqe) {
    if (sqe.opcode() != kNvmeWrite) return;
    const unsigned shift = driver_.config().lba_shift;
    for (const Source& source : sources_) {
      if (source.drive != drive || source.nsid != sqe.nsid() || sqe.slba() - source.slba >= source.blocks) continue;
      // the command's virtual base: its first byte, with the window bits cleared
      const uint64_t first = source.va + ((sqe.slba() - source.slba) << shift);
      windows_[{drive, sqe.cid() & 1023u}] = {source.pasid, first & ~(kWindowBytes - 1)};
      return;
    }
  }

  Key piece(unsigned drive, uint64_t address) {
    const uint64_t offset = address - driver_.config().aperture;
    const unsigned tag = static_cast<unsigned>(offset >> 17);
    auto window = windows_.find({drive, tag});
    if (window == windows_.end())
      env_.fail("drive " + std::to_string(drive) + " read " + hex(address) + " of tag " + std::to_string(tag) +
                ", which holds no WRITE command of the test");
    return {window->second.first, window->second.second | (offset & (kWindowBytes - 1))};
  }

  void issued(unsigned drive, uint64_t address, unsigned beats) {
    for (unsigned n = 0; n < beats; ++n) ++pending_[piece(drive, address + kBeat * n)];
  }

  void answered(unsigned drive, uint64_t address, const std::vector<Beat>& beats) {
    for (size_t n = 0; n < beats.size(); ++n) {
      const Key key = piece(drive, address + kBeat * n);
      const bool zero = std::all_of(beats[n].data.begin(), beats[n].data.end(), [](uint8_t b) { return b == 0; });
      if (beats[n].resp != kRespOkay) ++error_beats_;
      if (beats[n].resp == kRespOkay && !zero) {
        if (served_[key] == 0)
          env_.fail(stimulus + ": drive " + std::to_string(drive) + " got data for the piece at va " + hex(key.second) +
                    " of PASID " + std::to_string(key.first) + " with no memory read of its frame");
        --served_[key];
      } else if (pending_[key] != 0) {
        --pending_[key];
      } else if (served_[key] != 0) {
        --served_[key];
      }
    }
  }

  void memory_read(bool upstream, const MemRead& r) {
    const uint64_t descriptors = driver_.config().ring_area;
    if (!upstream && r.address - descriptors < uint64_t{kNumRings} * 0x20'0000) return;
    ++reads_;

    std::vector<Key> owners;
    bool old_frame = false;
    for (const Mapping& mapping : env_.agent().pages().all())
      if (r.address - mapping.pa < mapping.bytes()) owners.push_back({mapping.pasid, mapping.va + (r.address - mapping.pa)});
    const size_t done = env_.agent().invalidations_done().size();
    for (const auto& [mapping, until] : retired_)
      if (done < until && r.address - mapping.pa < mapping.bytes()) {
        owners.push_back({mapping.pasid, mapping.va + (r.address - mapping.pa)});
        old_frame = true;
      }
    for (const Key& owner : owners) {
      auto it = pending_.find(owner);
      if (it == pending_.end() || it->second == 0) continue;
      --it->second;
      ++served_[owner];
      if (old_frame) ++old_frame_reads_;
      return;
    }

    std::string seen = owners.empty() ? "no mapped page" : "";
    for (const Key& owner : owners)
      seen += (seen.empty() ? "" : ", ") + std::string("PASID ") + std::to_string(owner.first) + " va " +
              hex(owner.second);
    std::string want;
    unsigned listed = 0;
    for (const auto& [key, count] : pending_) {
      if (count == 0 || (key.second & 0xfff) != (r.address & 0xfff) || listed == 4) continue;
      const Translation t = env_.agent().translate(key.first, key.second);
      want += (want.empty() ? "" : ", ") + std::string("va ") + hex(key.second) + " at pa " +
              (t.present ? hex(t.physical(key.second)) : std::string("(not mapped)"));
      ++listed;
    }
    env_.fail(stimulus + ": " + std::string(upstream ? "m_up" : "m_mem") + " source read at pa " + hex(r.address) + " maps back to " +
              seen + " under the page table, which is no piece in flight; pieces in flight at that page offset: " +
              (want.empty() ? "none" : want));
  }

  Env& env_;
  const Driver& driver_;
  std::vector<Source> sources_;
  std::map<std::pair<unsigned, unsigned>, Key> windows_;  // by drive and tag
  std::map<Key, unsigned> pending_;  // asked for, no memory read seen yet
  std::map<Key, unsigned> served_;   // read from memory, not yet returned to the drive
  std::vector<std::pair<Mapping, size_t>> retired_;  // with the count of completed invalidations that ends it
  uint64_t reads_ = 0;
  uint64_t error_beats_ = 0;
  uint64_t old_frame_reads_ = 0;
};

unsigned size_log2(uint64_t bytes) {
  unsigned log2 = 0;
  while ((1ULL << log2) < bytes) ++log2;
  return log2;
}

// a permutation without fixed points, so that no small page keeps its place
std::vector<unsigned> derangement(Env& env, unsigned count) {
  std::vector<unsigned> slots(count);
  std::iota(slots.begin(), slots.end(), 0u);
  std::shuffle(slots.begin(), slots.end(), env.rng());
  for (unsigned i = 0; i < count; ++i)
    if (slots[i] == i) std::swap(slots[i], slots[(i + 1) % count]);
  return slots;
}

MemModel& memory_of(Env& env, uint64_t pa) { return env.ref().route(pa) == Port::kMem ? env.hbm() : env.host(); }

// The host moves the page holding va into pages of the smaller size. Small
// page i goes to blocks[i], a fresh block of the old page's size, at another
// slot than its own, so that no new frame shares the old page's layout. The
// contents are copied, as an operating system does when it migrates a page,
// and one invalidation of the old page's range is sent.
void split_page(Env& env, PieceCheck& check, uint32_t pasid, uint64_t va, PageSize to,
                const std::vector<uint64_t>& blocks) {
  const Mapping* found = env.agent().pages().find(pasid, va);
  if (found == nullptr) env.fail("source " + hex(va) + " is not mapped before the split");
  const Mapping old = *found;
  const uint64_t small = page_bytes(to);
  const unsigned count = static_cast<unsigned>(old.bytes() / small);
  const std::vector<unsigned> slots = derangement(env, count);

  std::vector<uint8_t> buffer(4096);
  for (unsigned i = 0; i < count; ++i) {
    const uint64_t from = old.pa + small * i;
    const uint64_t to_pa = blocks[i] + small * slots[i];
    for (uint64_t o = 0; o < small; o += buffer.size()) {
      memory_of(env, from + o).store().read_block(from + o, buffer.data(), buffer.size());
      memory_of(env, to_pa + o).store().fill(to_pa + o, buffer.data(), buffer.size());
    }
    env.agent().map(pasid, old.va + small * i, to_pa, to, old.read, old.write);
  }
  check.moving(old);
  env.scoreboard().remapped(pasid, old.va, old.pa, old.bytes());
  env.check(env.agent().invalidate_range(pasid, old.va, size_log2(old.bytes())), "the invalidation could not be queued");
}

struct SplitCase {
  PageSize from = PageSize::k64K;
  PageSize to = PageSize::k4K;
  uint64_t offset = 0;  // source start within its page
  uint16_t nlb = 95;
  bool host = false;
  bool tenant = false;  // a READ of another PASID at the same window offset, on the same drive
  unsigned rounds = 4;
};

void run_split(Env& env, const SplitCase& c) {
  env.reset();
  follow_invalidations(env);
  Driver driver(env);
  driver.bring_up();
  // a piece whose translation misses for longer than 256 cycles costs an issue
  env.reg_write(kRegReplayLimit, 15);
  RingConfig config;
  config.pasid = kPasid;
  driver.setup_ring(kRing, config);
  RingConfig other_config;
  other_config.pasid = kOtherPasid;
  if (c.tenant) driver.setup_ring(kOtherRing, other_config);
  Buffers buffers(driver, kPasid);
  Buffers other(driver, kOtherPasid, 1);
  set_drive_latency(env, 60, 60);
  Drive& drive = env.drive(kDrive);

  PieceCheck check(env, driver);
  check.attach(kDrive);

  const uint64_t page = page_bytes(c.from);
  const uint64_t small = page_bytes(c.to);
  const uint64_t bytes = (uint64_t{c.nlb} + 1) << driver.config().lba_shift;
  uint64_t pieces = 0;
  for (unsigned round = 0; round < c.rounds; ++round) {
    env.agent().options().latency = 20;
    env.agent().options().latency_jitter = 10;
    // Rounds take turns at answering within 150 to 180 cycles or 150 to 700,
    // and the drive reads front to back in the first two of every four. The
    // short answers keep every piece inside the 256-cycle limit, and with
    // one-beat reads front to back each 4 KiB page is read over several
    // waves of eight reads, so that the first issue goes on to read pieces of
    // pages already translated.
    const bool fast = round % 2 == 0;
    drive.config().reorder = (round / 2) % 2 == 1;
    drive.config().any_read_beats = round % 4 != 0;
    drive.config().read_bytes = 128;
    drive.hold_data = true;

    buffers.align(page);
    const uint64_t source = buffers.destination(bytes, c.from, c.host, c.offset);
    driver.fill_source(kPasid, source, bytes, 5 + round);
    std::vector<uint64_t> blocks(page / small);
    for (uint64_t& block : blocks) block = env.agent().fresh_frame(page, !c.host);
    const uint64_t slba = kSlba + 0x1000 * round;
    check.follow(Source{kDrive, 1, slba, uint64_t{c.nlb} + 1, kPasid, source});
    Descriptor write = read_descriptor(kDrive, 1, slba, c.nlb, source, buffers.completion(), 1, kPasid, true);
    write.opcode = kOpcodeWrite;
    const uint64_t fetched = drive.commands_fetched;
    std::vector<unsigned> ids = {driver.submit(kRing, write)};
    env.check(env.scoreboard().prediction(ids[0]).commands.size() == 1, "the source should be one command");

    // the other tenant's pages sit where a piece would land if it took its
    // page's frame bits from the virtual address
    if (c.tenant) {
      other.align(kWindowBytes);
      const uint64_t destination = other.destination(bytes, PageSize::k4K, false, source & (kWindowBytes - 1));
      for (uint64_t va = destination & ~0xfffULL; va < destination + bytes; va += 4096) {
        const uint64_t index = ((va - source) & (page - 1)) / small;
        env.agent().map(kOtherPasid, va, blocks[index] + (va & (page - 1) & ~0xfffULL), PageSize::k4K);
      }
      ids.push_back(driver.submit(kOtherRing, read_descriptor(kDrive, 1, kOtherSlba + 0x1000 * round, c.nlb,
                                                              destination, other.completion(), 2, kOtherPasid, true)));
    }
    env.run_until([&] { return drive.commands_fetched >= fetched + ids.size(); }, 50'000,
                  "the drive to fetch its commands");

    check.stimulus = "round " + std::to_string(round) + ", " + std::to_string(bytes >> 10) + " KiB WRITE from " +
                     hex(source) + " whose " + std::to_string(page >> 10) + " KiB page is split into " +
                     std::to_string(small >> 10) + " KiB pages, answers after 150 to " + (fast ? "180" : "700") +
                     " cycles, " + (drive.config().any_read_beats ? "1 to 4" : "1") + "-beat reads " +
                     (drive.config().reorder ? "in random order" : "front to back");
    split_page(env, check, kPasid, source, c.to, blocks);
    env.agent().options().latency = 150;
    env.agent().options().latency_jitter = fast ? 30 : 550;
    env.step(random_below(env, 101));
    drive.hold_data = false;

    driver.wait(ids, 600'000);
    env.run_until([&] { return env.agent().invalidations_open() == 0; }, 20'000, "the invalidation to complete");
    const Translation t = env.agent().translate(kPasid, write.cpl_va);
    uint8_t raw[16];
    memory_of(env, t.physical(write.cpl_va)).store().read_block(t.physical(write.cpl_va), raw, 16);
    const Record record = Record::parse(raw);
    env.check(record.status == kSuccess,
              "round " + std::to_string(round) + ": WRITE record " + record.text() +
                  ", want SUCCESS: with REPLAY_LIMIT 15 every page's translation is cached within 700 cycles, so " +
                  "a later issue reads every piece");
    check_all(env, driver, ids);
    pieces += bytes / kBeat;
  }

  check.finish(pieces);
  const uint32_t replays = env.reg_read(kRegReplayCount);
  if (check.error_beats() != 0)
    env.check(replays != 0, std::to_string(check.error_beats()) + " SLVERR beats and REPLAY_COUNT 0");
  env.note(std::to_string(check.reads()) + " source reads checked, " + std::to_string(check.old_frame_reads()) +
           " at old frames, " + std::to_string(check.error_beats()) + " SLVERR beats, REPLAY_COUNT " +
           std::to_string(replays));
}

}  // namespace

VGD_TEST(write_split_64k_4k) {
  SplitCase c;
  c.rounds = 8;
  run_split(env, c);
}

VGD_TEST(write_split_2m_4k) {
  SplitCase c;
  c.from = PageSize::k2M;
  c.offset = 0xa0000;
  c.nlb = 127;
  c.host = true;
  run_split(env, c);
}

VGD_TEST(write_split_2m_64k) {
  SplitCase c;
  c.from = PageSize::k2M;
  c.to = PageSize::k64K;
  c.offset = 0x160000;
  c.nlb = 127;
  run_split(env, c);
}

VGD_TEST(write_split_other_tenant) {
  SplitCase c;
  c.tenant = true;
  c.rounds = 8;
  run_split(env, c);
}

}  // namespace vgd
