#include <map>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 19;

// each slot owns a range of blocks on one drive and steps through a WRITE, a
// READ of the range, a second WRITE over part of it and a READ of the whole
// range again. A step is posted only after the previous one's record, so no
// READ of a block runs beside a WRITE of it.
struct Slot {
  unsigned drive = 0;
  unsigned ring = 0;
  uint32_t nsid = 1;
  uint64_t slba = 0;
  unsigned blocks = 0;
  unsigned step = 0;
  unsigned id = 0;
  uint64_t destination = 0;
  std::map<uint64_t, std::pair<uint64_t, uint64_t>> writer;  // block: source va, its first block
};

struct ReadBack {
  Env& env;
  Driver driver;
  Buffers buffers;
  uint32_t seed = 1;
  std::vector<unsigned> ids;
  unsigned reads_checked = 0;

  explicit ReadBack(Env& e) : env(e), driver(e), buffers(driver, kPasid) {
    env.reset();
    set_drive_latency(env, 300, 400);
    driver.bring_up();
    for (unsigned ring = 0; ring < 4; ++ring) {
      RingConfig config;
      config.pasid = kPasid;
      config.credit = 64;
      driver.setup_ring(ring, config);
    }
  }

  PageSize any_size() { return static_cast<PageSize>(random_below(env, 3)); }
  bool any_host() { return random_below(env, 100) < 30; }

  void write(Slot& slot, uint64_t first, unsigned blocks) {
    const uint64_t bytes = uint64_t{blocks} * 512;
    const uint64_t source = buffers.destination(bytes, any_size(), any_host(), 512 * random_below(env, 8));
    driver.fill_source(kPasid, source, bytes, seed++);
    Descriptor d = read_descriptor(slot.drive, slot.nsid, slot.slba + first, static_cast<uint16_t>(blocks - 1), source,
                                   buffers.completion(), static_cast<uint16_t>(ids.size()), kPasid, true);
    d.opcode = kOpcodeWrite;
    slot.id = driver.post(slot.ring, d);
    for (unsigned b = 0; b < blocks; ++b) slot.writer[first + b] = {source, first};
    ids.push_back(slot.id);
  }

  void read(Slot& slot) {
    const uint64_t bytes = uint64_t{slot.blocks} * 512;
    slot.destination = buffers.destination(bytes, any_size(), any_host(), 512 * random_below(env, 8));
    slot.id = driver.post(slot.ring, read_descriptor(slot.drive, slot.nsid, slot.slba, static_cast<uint16_t>(slot.blocks - 1),
                                                     slot.destination, buffers.completion(),
                                                     static_cast<uint16_t>(ids.size()), kPasid, true));
    ids.push_back(slot.id);
  }

  uint8_t memory_byte(uint64_t va) {
    const uint64_t pa = env.agent().translate(kPasid, va).physical(va);
    return (driver.local(pa) ? env.hbm() : env.host()).store().read(pa);
  }

  // every byte read back equals the source byte of the last WRITE of its block,
  // taken from memory and apart from the reference model
  void compare(const Slot& slot) {
    for (unsigned b = 0; b < slot.blocks; ++b) {
      const auto& [source, first] = slot.writer.at(b);
      for (unsigned i = 0; i < 512; ++i) {
        const uint8_t seen = memory_byte(slot.destination + 512 * b + i);
        const uint8_t want = memory_byte(source + 512 * (b - first) + i);
        if (seen != want)
          env.fail("drive " + std::to_string(slot.drive) + " block " + std::to_string(slot.slba + b) + " byte " +
                   std::to_string(i) + " read back as " + std::to_string(seen) + ", written as " +
                   std::to_string(want));
      }
    }
    ++reads_checked;
  }

  // posts the slot's next step, false once it has none
  bool advance(Slot& slot) {
    switch (slot.step++) {
      case 0:
        write(slot, 0, slot.blocks);
        return true;
      case 1:
      case 3:
        read(slot);
        return true;
      case 2: {
        const unsigned first = random_below(env, slot.blocks);
        write(slot, first, 1 + random_below(env, slot.blocks - first));
        return true;
      }
      default:
        return false;
    }
  }
};

}  // namespace

// random WRITEs on six drives at once, each range read back through the bridge
// once its WRITE's record is seen, rewritten in part and read back again
VGD_TEST(write_read_back_random) {
  if (!Env::write_path_build) env.fail("needs the read-write build");
  ReadBack bench(env);
  std::vector<Slot> slots;
  for (unsigned n = 0; n < 24; ++n) {
    Slot slot;
    slot.drive = n % 6;
    slot.ring = n % 4;
    slot.nsid = 1 + random_below(env, 4);
    slot.blocks = 1 + random_below(env, 48);
    slot.slba = 0x1000 * n + random_below(env, 0x800);
    slots.push_back(slot);
  }

  std::vector<bool> open(slots.size(), false);
  std::vector<bool> rung(4, false);
  auto post_ready = [&] {
    for (size_t n = 0; n < slots.size(); ++n) {
      Slot& slot = slots[n];
      if (open[n] && !env.scoreboard().done(slot.id)) continue;
      if (open[n] && (slot.step == 2 || slot.step == 4)) bench.compare(slot);
      open[n] = bench.advance(slot);
      rung[slot.ring] = rung[slot.ring] || open[n];
    }
    for (unsigned ring = 0; ring < 4; ++ring)
      if (rung[ring]) bench.driver.doorbell(ring);
    std::fill(rung.begin(), rung.end(), false);
  };

  const uint64_t start = env.cycle();
  post_ready();
  while (std::find(open.begin(), open.end(), true) != open.end()) {
    if (env.cycle() - start > 3'000'000) env.fail("watchdog: read-back slots still open after 3,000,000 cycles");
    env.step(200);
    post_ready();
  }

  // the first WRITE of a range is partly overwritten by the second, so its
  // blocks were checked against the source by the scoreboard at its record
  unsigned reads_with_written_blocks = 0;
  for (unsigned id : bench.ids) {
    const Prediction& p = env.scoreboard().prediction(id);
    bench.driver.check_record(id);
    if (p.write) continue;
    bench.driver.check_data(id);
    if (p.written.size() == (p.bytes >> 9)) ++reads_with_written_blocks;
  }
  env.check(bench.reads_checked == 2 * slots.size(),
            std::to_string(bench.reads_checked) + " reads compared with their sources, want " +
                std::to_string(2 * slots.size()));
  env.check(reads_with_written_blocks == 2 * slots.size(),
            std::to_string(reads_with_written_blocks) + " READs predicted with every block written, want " +
                std::to_string(2 * slots.size()));
  env.note(std::to_string(bench.ids.size()) + " requests, " + std::to_string(bench.reads_checked) +
           " ranges read back");
}

}  // namespace vgd
