#include <array>
#include <map>
#include <set>

#include "common.h"

namespace vgd {

namespace {

constexpr uint32_t kPasid = 17;
constexpr uint64_t kUnmapped = 0x7e00'0000'0000ULL;

uint32_t ring_tail_reg(unsigned ring) { return 0x1000 + 0x40 * ring + 0x20; }

unsigned in_flight(Env& env, unsigned ring) { return (env.reg_read(ring_status_reg(ring)) >> 16) & 0x7ff; }

RingConfig ring_config(unsigned size_log2 = 8, unsigned credit = 64, bool irq = true) {
  RingConfig config;
  config.pasid = kPasid;
  config.size_log2 = size_log2;
  config.credit = credit;
  config.irq = irq;
  return config;
}

// out of reset with the driver up, and buffers of kPasid
Buffers start(Env& env, Driver& driver, const DriverConfig& config = {}) {
  env.reset();
  driver.bring_up(config);
  return Buffers(driver, kPasid);
}

// the same with every drive's latency set before the bring-up
Buffers start(Env& env, Driver& driver, unsigned latency, unsigned jitter, const DriverConfig& config = {}) {
  env.reset();
  set_drive_latency(env, latency, jitter);
  driver.bring_up(config);
  return Buffers(driver, kPasid);
}

// drive 3 is left out of the bring-up and enabled afterwards with queues of depth 4
Buffers start_with_shallow_drive(Env& env, Driver& driver, unsigned latency, unsigned jitter) {
  DriverConfig config;
  config.drive_mask = 0xff & ~(1u << 3);
  Buffers buffers = start(env, driver, latency, jitter, config);
  DriveTuning tuning;
  tuning.depth = 4;
  driver.tune_drive(3, tuning);
  driver.enable_drive(3);
  return buffers;
}

Descriptor one_page(Buffers& buffers, unsigned drive, uint64_t slba, uint16_t tag, bool host = false) {
  uint64_t dst = buffers.destination(4096, PageSize::k4K, host);
  return read_descriptor(drive, 1, slba, 7, dst, buffers.completion(), tag, kPasid);
}

Descriptor invalid(Buffers& buffers, uint16_t tag) {
  Descriptor d = read_descriptor(0, 1, 0, 0, 0x1000, buffers.completion(), tag, kPasid);
  d.opcode = 0x7f;
  return d;
}

// descriptor reads of one ring seen on m_mem
struct FetchWatch {
  uint64_t base = 0;
  unsigned entries = 0;
  unsigned open = 0;
  unsigned peak = 0;
  unsigned reads = 0;
  unsigned widest = 0;  // beats
  uint64_t last_read = 0;
  uint64_t counted_cycle = 0;
  std::map<uint64_t, uint64_t> live;  // address to AR cycle
  uint64_t live_at_peak = 0;
  std::string widest_set;             // the reads open when the peak was reached
  std::map<uint64_t, uint64_t> returned;  // address to the cycle of its last beat

  bool holds(uint64_t address) const { return address - base < uint64_t{64} * entries; }

  // A read may start in the cycle in which another returns its last beat, and
  // the memory model reports the new AR first, so the count is taken once per
  // cycle, after both.
  void settle(uint64_t cycle) {
    if (cycle == counted_cycle) return;
    if (open > peak) {
      widest_set.clear();
      live_at_peak = live.empty() ? 0 : live.begin()->first;
      for (const auto& read : live) widest_set += " " + hex(read.first) + " (AR " + std::to_string(read.second) + ")";
    }
    peak = std::max(peak, open);
    counted_cycle = cycle;
  }
};

// AW handshakes on s_axi by address
class AwWatch : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (dut.s_axi_awvalid && dut.s_axi_awready) cycles_[dut.s_axi_awaddr].push_back(cycle);
  }

  // the last AW to address before cycle before, zero if none
  uint64_t last_before(uint64_t address, uint64_t before) const {
    auto found = cycles_.find(address);
    uint64_t last = 0;
    if (found == cycles_.end()) return last;
    for (uint64_t aw : found->second)
      if (aw < before) last = aw;
    return last;
  }

 private:
  std::map<uint64_t, std::vector<uint64_t>> cycles_;
};

// a drive access made outside the drive model, with the response it got
struct Access {
  std::string what;
  uint8_t want = 0;
  uint8_t seen = 0xff;
  bool zero = true;
  std::vector<Beat> beats;
};

void post_access_write(Env& env, std::vector<Access>& accesses, unsigned drive, const std::string& what,
                       uint8_t want, uint64_t address, unsigned bytes, uint8_t fill = 0x5a) {
  accesses.push_back({what, want});
  size_t index = accesses.size() - 1;
  env.drive(drive).write_aperture(address, bytes, fill, [&accesses, index](uint8_t resp) {
    accesses[index].seen = resp;
  });
}

void post_access_read(Env& env, std::vector<Access>& accesses, unsigned drive, const std::string& what,
                      uint8_t want, uint64_t address, unsigned beats) {
  accesses.push_back({what, want});
  size_t index = accesses.size() - 1;
  env.drive(drive).read_aperture(address, beats, [&accesses, index](const std::vector<Beat>& data, uint8_t resp) {
    Access& access = accesses[index];
    access.seen = resp;
    access.beats = data;
    for (const Beat& beat : data)
      for (uint8_t b : beat.data) access.zero = access.zero && b == 0;
  });
}

void wait_accesses(Env& env, const std::vector<Access>& accesses, uint64_t cycles) {
  env.run_until(
      [&] {
        for (const Access& access : accesses)
          if (access.seen == 0xff) return false;
        return true;
      },
      cycles, "responses to the drive accesses");
}

// translations answered not present, page requests and page responses
class PageRequestWatch : public ClockedModel {
 public:
  using ClockedModel::ClockedModel;

  void drive(Vvgd_top&) override {}
  void sample(Vvgd_top& dut) override {
    if (dut.ats_treq_valid && dut.ats_treq_ready) asked_[dut.ats_treq_id] = dut.ats_treq_vpn;
    if (dut.ats_tcpl_valid && dut.ats_tcpl_ready && dut.ats_tcpl_status == 0 && !dut.ats_tcpl_write)
      absent.push_back(asked_[dut.ats_tcpl_id]);
    if (dut.ats_prq_valid && dut.ats_prq_ready) {
      if (requested.empty()) first_request = cycle;
      requested.push_back(dut.ats_prq_vpn);
    }
    if (dut.ats_prgrsp_valid && dut.ats_prgrsp_ready) {
      if (responses++ == 0) {
        first_response = cycle;
        if (on_first_response) on_first_response();
      }
    }
  }

  std::vector<uint64_t> absent;     // vpns in answer order
  std::vector<uint64_t> requested;  // vpns in page request order
  uint64_t first_request = 0;
  uint64_t first_response = 0;
  unsigned responses = 0;
  std::function<void()> on_first_response;

 private:
  std::map<unsigned, uint64_t> asked_;
};

}  // namespace

// A ring with CREDIT 3 behind slow drives, over two postings that wrap its 32
// entries, and a ring of 200 invalid descriptors with CREDIT 64. No read
// crosses a 512-byte line, none reaches past the tail or past what the credit
// allows, and at most four reads are outstanding over both rings together.
// Beats are 128 bytes, so a read may carry one descriptor beyond its batch and
// is only refused a beat that holds no descriptor it may take.
VGD_TEST(fetch_batches) {
  Driver driver(env);
  Buffers buffers = start(env, driver, 600, 200);
  const unsigned slow = 6;
  const unsigned fast = 13;
  driver.setup_ring(slow, ring_config(5, 3));
  driver.setup_ring(fast, ring_config(8, 64, false));

  std::map<unsigned, FetchWatch> watches;
  watches[slow] = FetchWatch{driver.ring_base(slow), 32};
  watches[fast] = FetchWatch{driver.ring_base(fast), 256};
  std::map<unsigned, std::pair<uint16_t, uint16_t>> pending;  // posted head and tail
  std::map<unsigned, unsigned> credit = {{slow, 3}, {fast, 64}};
  FetchWatch all;

  env.hbm().on_read = [&, previous = env.hbm().on_read](const MemRead& read) {
    previous(read);
    for (auto& entry : watches) {
      const unsigned ring = entry.first;
      FetchWatch& watch = entry.second;
      if (!watch.holds(read.address)) continue;
      const std::string where = "ring " + std::to_string(ring) + " descriptor read at " + hex(read.address) + " len " +
                                std::to_string(read.len) + ": ";
      const uint64_t beats_start = read.address & ~uint64_t{127};
      const uint64_t end = beats_start + 128 * (uint64_t{read.len} + 1);
      env.check(read.address % 64 == 0, where + "not on a descriptor");
      env.check(read.address / 512 == (end - 1) / 512, where + "crosses a 512-byte line");

      // the last beat must hold a descriptor between the posted head and tail
      const uint16_t head = pending[ring].first;
      const uint16_t tail = pending[ring].second;
      const unsigned first = static_cast<unsigned>((read.address - watch.base) / 64);
      const unsigned last_beat = std::max(first, static_cast<unsigned>((end - 128 - watch.base) / 64));
      const unsigned ahead = (last_beat - head) & (watch.entries - 1);
      env.check(ahead < static_cast<uint16_t>(tail - head), where + "reaches past the tail " + std::to_string(tail));
      const uint64_t allowed = (read.address % 128 + 64 * uint64_t{credit[ring]} + 127) / 128;
      env.check(read.len + 1u <= allowed, where + "more beats than CREDIT " + std::to_string(credit[ring]) + " needs");

      ++watch.reads;
      watch.widest = std::max(watch.widest, read.len + 1u);
      ++watch.open;
      ++all.open;
      watch.live[read.address] = env.cycle();
    }
  };
  env.hbm().on_read_done = [&, previous = env.hbm().on_read_done](const MemRead& read, uint8_t resp) {
    previous(read, resp);
    for (auto& entry : watches)
      if (entry.second.holds(read.address)) {
        --entry.second.open;
        --all.open;
        entry.second.live.erase(read.address);
        entry.second.returned[read.address] = env.cycle();
      }
  };
  auto settle = [&] {
    for (auto& entry : watches) entry.second.settle(env.cycle());
    all.settle(env.cycle());
  };

  auto settle_until_done = [&](const std::vector<unsigned>& wanted, const std::string& what) {
    env.run_until(
        [&] {
          settle();
          for (unsigned id : wanted)
            if (!env.scoreboard().done(id)) return false;
          return true;
        },
        200'000, what);
  };

  std::vector<unsigned> ids;
  pending[fast] = {driver.tail(fast), static_cast<uint16_t>(driver.tail(fast) + 200)};
  for (unsigned i = 0; i < 200; ++i) ids.push_back(driver.post(fast, invalid(buffers, static_cast<uint16_t>(1000 + i))));
  for (unsigned phase = 0; phase < 2; ++phase) {
    pending[slow] = {driver.tail(slow), static_cast<uint16_t>(driver.tail(slow) + 20)};
    std::vector<unsigned> batch;
    for (unsigned i = 0; i < 20; ++i)
      batch.push_back(driver.post(slow, one_page(buffers, i % 8, 0x100 * (20 * phase + i),
                                                 static_cast<uint16_t>(20 * phase + i))));
    driver.doorbell(slow);
    if (phase == 0) driver.doorbell(fast);
    settle_until_done(batch, "the slow ring's requests");
    ids.insert(ids.end(), batch.begin(), batch.end());
  }
  settle_until_done(ids, "every request");
  env.step(2);
  settle();
  check_all(env, driver, ids);
  env.note("slow ring: " + std::to_string(watches[slow].reads) + " reads, widest " +
           std::to_string(watches[slow].widest) + " beats, peak " + std::to_string(watches[slow].peak) +
           " outstanding; fast ring: " + std::to_string(watches[fast].reads) + " reads, widest " +
           std::to_string(watches[fast].widest) + " beats, peak " + std::to_string(watches[fast].peak) +
           " outstanding; peak over both rings " + std::to_string(all.peak));
  env.check(all.peak <= 4, "the two rings had " + std::to_string(all.peak) + " descriptor reads outstanding");
  for (unsigned ring : {slow, fast})
    env.check(watches[ring].peak <= 4, "ring " + std::to_string(ring) + " had " + std::to_string(watches[ring].peak) +
                                           " descriptor reads outstanding:" + watches[ring].widest_set +
                                           ", first of them returned in " +
                                           std::to_string(watches[ring].returned[watches[ring].live_at_peak]));
}

// Clearing CTRL.enable, and then the ring's enable, while descriptors are read:
// no descriptor read starts later than 64 cycles after the B of the register
// write (the specification gives no latency), every descriptor whose read
// returned before that B gets its record, and no descriptor gets a record
// before its read. A read still in flight at the B is reported with what
// became of its descriptors.
VGD_TEST(fetch_stops_on_disable) {
  Driver driver(env);
  Buffers buffers = start(env, driver);
  const unsigned ring = 20;
  driver.setup_ring(ring, ring_config(8, 128, false));
  FetchWatch watch{driver.ring_base(ring), 256};
  struct Read {
    unsigned first = 0;
    unsigned end = 0;  // one past the last position in its beats
    uint64_t issued = 0;
    uint64_t returned = 0;
  };
  std::vector<Read> reads;
  env.hbm().on_read = [&, previous = env.hbm().on_read](const MemRead& read) {
    previous(read);
    if (!watch.holds(read.address)) return;
    ++watch.reads;
    watch.last_read = env.cycle();
    const uint64_t end = (read.address & ~uint64_t{127}) + 128 * (uint64_t{read.len} + 1);
    reads.push_back({static_cast<unsigned>((read.address - watch.base) / 64),
                     static_cast<unsigned>((end - watch.base) / 64), env.cycle(), 0});
  };
  env.hbm().on_read_done = [&, previous = env.hbm().on_read_done](const MemRead& read, uint8_t resp) {
    previous(read, resp);
    if (!watch.holds(read.address)) return;
    const unsigned first = static_cast<unsigned>((read.address - watch.base) / 64);
    for (Read& r : reads)
      if (r.first == first && r.returned == 0) {
        r.returned = env.cycle();
        break;
      }
  };

  const unsigned total = 200;
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < total; ++i) ids.push_back(driver.post(ring, invalid(buffers, static_cast<uint16_t>(i))));

  auto stop_and_check = [&](uint32_t address, const std::string& what) {
    const unsigned reads_before = watch.reads;
    env.run_until([&] { return watch.reads > reads_before; }, 5'000, "a descriptor read of ring 20");
    env.reg_write(address, 0);
    const uint64_t stopped = env.cycle();
    env.step(3'000);
    const unsigned head = env.reg_read(ring_head_reg(ring)) & 0xffff;
    unsigned done = 0;
    for (unsigned id : ids) done += env.scoreboard().done(id) ? 1 : 0;
    unsigned returned = 0;
    unsigned read_end = 0;
    std::string in_flight_reads;
    for (const Read& r : reads) {
      read_end = std::max(read_end, std::min(r.end, total));
      if (r.returned != 0 && r.returned <= stopped) returned = std::max(returned, std::min(r.end, total));
      if (r.returned == 0 || r.returned > stopped)
        in_flight_reads += " [" + std::to_string(r.first) + ", " + std::to_string(r.end) + ") issued " +
                           std::to_string(static_cast<int64_t>(r.issued) - static_cast<int64_t>(stopped)) +
                           ", returned " + std::to_string(static_cast<int64_t>(r.returned) - static_cast<int64_t>(stopped));
    }
    env.note(what + ": HEAD " + std::to_string(head) + ", " + std::to_string(done) + " records, descriptors to " +
             std::to_string(returned) + " returned before the B and to " + std::to_string(read_end) +
             " read in all; reads in flight at the B (cycles from it):" +
             (in_flight_reads.empty() ? std::string(" none") : in_flight_reads));
    env.check(watch.last_read <= stopped + 64, what + ": descriptor read " +
                                                   std::to_string(watch.last_read - stopped) +
                                                   " cycles after the register write's B");
    env.check(head < total, what + ": every descriptor was read before the fetch stopped, nothing to check");
    env.check(done == head, what + ": " + std::to_string(done) + " records for HEAD " + std::to_string(head));
    env.check(head >= returned, what + ": HEAD " + std::to_string(head) + ", but descriptors to " +
                                    std::to_string(returned) + " had been read");
    env.check(head <= read_end, what + ": HEAD " + std::to_string(head) + " past the descriptors read");
  };

  env.reg_write(kRegCtrl, 0);
  driver.doorbell(ring);
  env.reg_write(kRegCtrl, 1);
  stop_and_check(kRegCtrl, "CTRL.enable cleared");
  env.reg_write(kRegCtrl, 1);
  stop_and_check(ring_ctrl_reg(ring), "ring enable cleared");
  env.reg_write(ring_ctrl_reg(ring), 1);
  driver.wait(ids, 100'000);
  check_all(env, driver, ids);
}

// A descriptor that fails validation is not pre-checked, so a record page that
// cannot be translated is found when the record is written: the ring halts
// with RECORD_FAULT, HEAD is past the descriptor, and its slot is freed. Once
// with the page not mapped and once with the agent answering it with an error.
VGD_TEST(record_fault_invalid_descriptor) {
  Driver driver(env);
  Buffers buffers = start(env, driver, 300, 200);
  const unsigned ring = 2;
  driver.setup_ring(ring, ring_config());

  uint64_t failing = buffers.destination(4096, PageSize::k4K, false);
  env.agent().fail(kPasid, failing, TcplStatus::kUnsupported);
  const uint64_t pages[] = {kUnmapped, failing};
  std::vector<unsigned> ids;
  for (unsigned round = 0; round < 2; ++round) {
    ids.push_back(driver.post(ring, one_page(buffers, 0, 0x10 + round, static_cast<uint16_t>(10 * round))));
    Descriptor bad = invalid(buffers, static_cast<uint16_t>(10 * round + 1));
    bad.cpl_va = pages[round] + 0x40;
    driver.post(ring, bad);
    const uint16_t next = driver.tail(ring);
    ids.push_back(driver.post(ring, one_page(buffers, 1, 0x20 + round, static_cast<uint16_t>(10 * round + 2))));
    driver.doorbell(ring);

    env.check(driver.wait_halt(ring, 100'000) == kHaltRecordFault, "halt cause is not RECORD_FAULT");
    env.check(static_cast<uint16_t>((env.reg_read(ring_head_reg(ring)) & 0xffff) - next) < 0x8000,
              "HEAD did not pass the descriptor whose record faulted");
    env.check(env.reg_read(kRegIrqStatusLo) & (1u << ring), "RECORD_FAULT halt did not set IRQ_STATUS");
    driver.clear_interrupt(ring);
    driver.clear_halt(ring);
    driver.wait(ids, 100'000);
    env.run_until([&] { return in_flight(env, ring) == 0; }, 2'000, "request slots freed after RECORD_FAULT");
  }
  check_all(env, driver, ids);
}

// CPL_ALIGN is checked before every detail code and takes no request slot; a
// CPL_FAULT frees the slot of its request
VGD_TEST(cpl_align_first) {
  Driver driver(env);
  Buffers buffers = start(env, driver);
  const unsigned ring = 33;
  driver.setup_ring(ring, ring_config());

  Descriptor bad = invalid(buffers, 1);
  bad.nsid = 0;
  bad.reserved_drive = 5;
  bad.cpl_va += 4;
  const uint16_t index = driver.tail(ring);
  driver.post(ring, bad);
  driver.doorbell(ring);
  env.check(driver.wait_halt(ring, 20'000) == kHaltCplAlign, "halt cause is not CPL_ALIGN");
  env.step(200);
  env.check((env.reg_read(ring_head_reg(ring)) & 0xffff) == index, "HEAD moved past the misaligned descriptor");
  env.check(in_flight(env, ring) == 0, "the misaligned descriptor holds a request slot");

  Descriptor fixed = bad;
  fixed.cpl_va -= 4;
  unsigned fixed_id = driver.replace(ring, index, fixed);
  driver.clear_interrupt(ring);
  driver.clear_halt(ring);
  driver.wait({fixed_id}, 20'000);

  Descriptor faulting = one_page(buffers, 2, 0x40, 2);
  faulting.cpl_va = kUnmapped;
  driver.submit(ring, faulting);
  env.check(driver.wait_halt(ring, 100'000) == kHaltCplFault, "halt cause is not CPL_FAULT");
  env.run_until([&] { return in_flight(env, ring) == 0; }, 2'000, "request slot freed after CPL_FAULT");
  driver.clear_interrupt(ring);
  driver.clear_halt(ring);
  check_all(env, driver, {fixed_id});
}

// Drive 3 with queues of depth 4 holds its completion entries: the bridge
// places three commands and no fourth. A stale entry then carries SQHD 3, and
// the bridge must use it to place three more. Every SQ doorbell keeps the
// entries placed within depth - 1 of the last SQHD taken.
VGD_TEST(sq_depth_and_stale_sqhd) {
  Driver driver(env);
  Buffers buffers = start_with_shallow_drive(env, driver, 100, 50);
  const unsigned ring = 8;
  driver.setup_ring(ring, ring_config());

  Drive& drive = env.drive(3);
  drive.hold_cqes(true);
  std::vector<uint16_t> cids;
  drive.on_fetch = [&, previous = drive.on_fetch](const Sqe& sqe, uint64_t when) {
    previous(sqe, when);
    cids.push_back(sqe.cid());
  };
  unsigned sqhd = 0;
  uint64_t sqhd_total = 0;
  auto take_sqhd = [&](uint16_t value) {
    sqhd_total += (value - sqhd) & 3;
    sqhd = value;
  };
  drive.on_cqe_taken = [&, previous = drive.on_cqe_taken](const Cqe& cqe) {
    previous(cqe);
    take_sqhd(cqe.sq_head);
  };
  const uint64_t sq_doorbell = env.ref().setup().drives[3].sq_doorbell;
  unsigned tail = 0;
  uint64_t placed = 0;
  env.host().on_doorbell = [&, previous = env.host().on_doorbell](uint64_t address, uint32_t value) {
    previous(address, value);
    if (address != sq_doorbell) return;
    placed += (value - tail) & 3;
    tail = value & 3;
    env.check(placed <= sqhd_total + 3, "SQ doorbell " + std::to_string(value) + " places " + std::to_string(placed) +
                                            " entries with SQHD at " + std::to_string(sqhd_total));
  };

  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 8; ++i) ids.push_back(driver.post(ring, one_page(buffers, 3, 0x800 * i, static_cast<uint16_t>(i))));
  driver.doorbell(ring);
  env.run_until([&] { return drive.commands_fetched == 3; }, 20'000, "three commands fetched by drive 3");
  env.step(3'000);
  env.check(drive.commands_fetched == 3,
            "drive 3 fetched " + std::to_string(drive.commands_fetched) + " commands from an SQ of depth 4");

  // the stale entry carries the drive's SQ head, 3
  drive.post_extra_cqe(static_cast<uint16_t>(cids.front() ^ 0x8000));
  take_sqhd(3);
  env.run_until([&] { return drive.commands_fetched == 6; }, 10'000,
                "three more commands placed after the stale entry's SQHD");
  env.step(2'000);
  env.check(drive.commands_fetched == 6, "drive 3 fetched " + std::to_string(drive.commands_fetched) +
                                             " commands, want 6 before any completion");
  env.check(env.reg_read(kRegStaleCount) == 1, "STALE_CQE_COUNT is not 1");
  drive.hold_cqes(false);
  driver.wait(ids, 100'000);
  check_all(env, driver, ids);
}

// an entry at the CQ head whose phase bit is not the expected one (one after
// enable) is not new: it completes nothing, is not counted, and moves no CQ
// doorbell; the drive's real entry at the same slot then completes the command
VGD_TEST(cq_phase_mismatch_ignored) {
  Driver driver(env);
  Buffers buffers = start(env, driver, 100, 0);
  const unsigned ring = 5;
  driver.setup_ring(ring, ring_config());
  Drive& drive = env.drive(2);
  drive.hold_cqes(true);
  uint16_t cid = 0;
  drive.on_fetch = [&, previous = drive.on_fetch](const Sqe& sqe, uint64_t when) {
    previous(sqe, when);
    cid = sqe.cid();
  };
  const uint64_t cq_doorbell = env.ref().setup().drives[2].cq_doorbell;
  unsigned cq_doorbells = 0;
  env.host().on_doorbell = [&, previous = env.host().on_doorbell](uint64_t address, uint32_t value) {
    previous(address, value);
    if (address == cq_doorbell) ++cq_doorbells;
  };

  unsigned id = driver.submit(ring, one_page(buffers, 2, 0x300, 1));
  env.run_until([&] { return drive.commands_fetched == 1; }, 20'000, "the command fetched");
  env.step(1'500);

  Cqe old;
  old.sq_head = 1;
  old.sq_id = 1;
  old.cid = cid;
  old.phase = false;
  const auto bytes = old.bytes();
  LinkWrite write = Link::make_write(driver.chunk(2) + 0x2000, 16, drive.config().requester,
                                     [&](unsigned offset) { return bytes[offset]; });
  write.payload = false;
  uint8_t resp = 0xff;
  write.done = [&resp](uint8_t r) { resp = r; };
  env.link().post_write(2, std::move(write));
  env.run_until([&] { return resp != 0xff; }, 2'000, "B of the entry with phase zero");
  env.step(2'000);
  env.check(resp == kRespOkay, "whole entry to the drive's own CQ answered " + std::to_string(resp));
  env.check(!env.scoreboard().done(id), "an entry with the wrong phase completed the request");
  env.check(env.reg_read(kRegStaleCount) == 0 && env.reg_read(kRegDupCount) == 0,
            "the entry with the wrong phase was counted as stale or duplicate");
  env.check(cq_doorbells == 0, "CQ head doorbell written for an entry with the wrong phase");

  drive.hold_cqes(false);
  driver.wait({id}, 20'000);
  check_all(env, driver, {id});
}

// Eight descriptors are posted while CTRL.enable is clear, and the doorbell is
// written with 8 and then with 3: only three are processed until 8 is written again
VGD_TEST(doorbell_last_tail_wins) {
  Driver driver(env);
  Buffers buffers = start(env, driver);
  const unsigned ring = 41;
  driver.setup_ring(ring, ring_config());
  env.reg_write(kRegCtrl, 0);
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 8; ++i) ids.push_back(driver.post(ring, one_page(buffers, i, 0x40 * i, static_cast<uint16_t>(i))));
  env.reg_write(doorbell_reg(ring), 8);
  env.reg_write(doorbell_reg(ring), 3);
  env.check((env.reg_read(ring_tail_reg(ring)) & 0xffff) == 3, "TAIL is not the last doorbell value");
  env.reg_write(kRegCtrl, 1);
  driver.wait({ids[0], ids[1], ids[2]}, 50'000);
  env.step(3'000);
  for (unsigned i = 3; i < 8; ++i) env.check(!env.scoreboard().done(ids[i]), "descriptor past the last tail completed");
  env.check((env.reg_read(ring_head_reg(ring)) & 0xffff) == 3, "HEAD is not 3");
  driver.doorbell(ring);
  driver.wait(ids, 50'000);
  check_all(env, driver, ids);
}

// two rings post one-command requests to drive 5, a third of them to host
// memory: every command reaches the drive's SQ exactly once and every record is
// right. Requests of one ring may reach the SQ in any order, and how many
// overtook an earlier one of their ring is reported.
VGD_TEST(ring_order_one_drive) {
  Driver driver(env);
  Buffers buffers = start(env, driver, 200, 200);
  const unsigned rings[] = {11, 12};
  for (unsigned ring : rings) driver.setup_ring(ring, ring_config(6, 8));
  std::vector<uint64_t> fetched;
  env.drive(5).on_fetch = [&, previous = env.drive(5).on_fetch](const Sqe& sqe, uint64_t when) {
    previous(sqe, when);
    fetched.push_back(sqe.slba());
  };
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < 32; ++i)
    for (unsigned r = 0; r < 2; ++r)
      ids.push_back(driver.post(rings[r], one_page(buffers, 5, 0x100000 * r + 0x10 * i, static_cast<uint16_t>(2 * i + r),
                                                   i % 3 == 0)));
  for (unsigned ring : rings) driver.doorbell(ring);
  driver.wait(ids, 200'000);
  check_all(env, driver, ids);
  std::string order;
  for (uint64_t slba : fetched) order += " " + hex(slba);
  env.note("drive 5 fetched slba" + order);
  std::map<uint64_t, unsigned> placed;
  uint64_t last[2] = {0, 0};
  bool first[2] = {true, true};
  unsigned overtaking[2] = {0, 0};
  for (uint64_t slba : fetched) {
    ++placed[slba];
    unsigned r = slba >= 0x100000 ? 1 : 0;
    if (!first[r] && slba < last[r]) ++overtaking[r];
    first[r] = false;
    last[r] = std::max(last[r], slba);
  }
  env.note("commands placed ahead of an earlier request of their ring: ring " + std::to_string(rings[0]) + " " +
           std::to_string(overtaking[0]) + ", ring " + std::to_string(rings[1]) + " " + std::to_string(overtaking[1]));
  for (unsigned i = 0; i < 32; ++i)
    for (unsigned r = 0; r < 2; ++r) {
      const uint64_t slba = 0x100000 * r + 0x10 * i;
      env.check(placed[slba] == 1, "ring " + std::to_string(rings[r]) + " command slba " + hex(slba) + " placed " +
                                       std::to_string(placed[slba]) + " times");
    }
  env.check(fetched.size() == 64, std::to_string(fetched.size()) + " commands fetched, want 64");
}

// Each of six drives writes 128 bytes into its command's window after posting
// the command's completion entry: drives 0 and 3 right behind the entry on the
// link, drives 1 and 4 once the entry's last beat is taken, drives 2 and 5 once
// its B has come back. A write accepted before the bridge has checked the entry
// is counted and must land before the record. A refused one gets SLVERR, is
// counted and leaves the command's data in place. Drives 6 and 7 then each run
// one command alone and write so that the AW comes 9 cycles after the entry's
// last beat, which must be refused. Every drive writes once more after its
// record, which must be refused too.
VGD_TEST(data_after_cqe_refused) {
  constexpr uint64_t kCheckCycles = 9;
  Driver driver(env);
  Buffers buffers = start(env, driver, 200, 200);
  const unsigned ring = 23;
  driver.setup_ring(ring, ring_config());
  env.detach_scoreboard();
  AwWatch& watch = env.own<AwWatch>();
  const char* when[] = {"behind the entry", "at the entry's last beat", "at the entry's B"};

  std::vector<Access> late;
  late.reserve(16);
  std::vector<unsigned> ids;
  std::array<unsigned, 8> late_index{};
  std::array<uint64_t, 8> prp1{};
  std::array<uint64_t, 8> taken{};
  auto late_write = [&](unsigned d, const std::string& what) {
    late_index[d] = static_cast<unsigned>(late.size());
    post_access_write(env, late, d, "write from drive " + std::to_string(d) + " " + what, kRespSlverr, prp1[d], 128);
  };
  auto command = [&](unsigned d, bool host) {
    Descriptor descriptor = one_page(buffers, d, 0x70, static_cast<uint16_t>(d), host);
    const uint64_t pa = env.agent().translate(kPasid, descriptor.dst_va).physical(descriptor.dst_va);
    (driver.local(pa) ? env.hbm() : env.host()).allow_rewrite(pa, 4096);
    ids.push_back(driver.post(ring, descriptor));
  };
  for (unsigned d = 0; d < 8; ++d) {
    Drive& drive = env.drive(d);
    drive.on_fetch = [&, d, previous = drive.on_fetch](const Sqe& sqe, uint64_t cycle) {
      previous(sqe, cycle);
      prp1[d] = sqe.prp1();
    };
    drive.on_cqe_taken = [&, d, previous = drive.on_cqe_taken](const Cqe& cqe) {
      previous(cqe);
      taken[d] = env.cycle();
      if (d < 6 && d % 3 == 1) late_write(d, when[1]);
    };
    if (d < 6 && d % 3 == 0) drive.on_complete = [&, d](const Drive::Completed&) { late_write(d, when[0]); };
    if (d < 6 && d % 3 == 2)
      drive.on_cqe = [&, d, previous = drive.on_cqe](const Cqe& cqe) {
        previous(cqe);
        late_write(d, when[2]);
      };
  }

  // six drives at once
  for (unsigned d = 0; d < 6; ++d) command(d, d == 1);
  driver.doorbell(ring);
  env.run_until([&] { return late.size() == 6; }, 50'000, "six completion entries");
  wait_accesses(env, late, 5'000);
  env.run_while_busy(20'000, "outside models to go idle");

  // drives 6 (HBM) and 7 (host) alone, with the AW 9 cycles after the entry's last beat
  for (unsigned d = 6; d < 8; ++d) {
    command(d, d == 7);
    driver.doorbell(ring);
    env.run_until([&] { return taken[d] != 0; }, 20'000, "the completion entry of drive " + std::to_string(d));
    while (env.cycle() < taken[d] + kCheckCycles) env.step();
    late_write(d, std::to_string(kCheckCycles) + " cycles after its entry");
    wait_accesses(env, late, 5'000);
    env.run_while_busy(20'000, "outside models to go idle");
  }
  env.step(1'000);

  // and once more from every drive when its record has long been written
  const size_t early = late.size();
  const uint64_t early_end = env.cycle();
  for (unsigned d = 0; d < 8; ++d)
    post_access_write(env, late, d, "write from drive " + std::to_string(d) + " after its record", kRespSlverr, prp1[d],
                      128);
  wait_accesses(env, late, 5'000);

  unsigned refused = 0;
  std::string answers;
  for (const Access& access : late) {
    answers += " " + std::to_string(access.seen);
    refused += access.seen == kRespSlverr;
  }
  env.note("late writes answered" + answers + ", REJECT_COUNT " + std::to_string(env.reg_read(kRegRejectCount)));
  for (unsigned id : ids) {
    const Descriptor& d = env.scoreboard().prediction(id).descriptor;
    const unsigned drive = d.drive;
    const Access& access = late[late_index[drive]];
    const uint64_t pa = env.agent().translate(kPasid, d.dst_va).physical(d.dst_va);
    MemModel& memory = driver.local(pa) ? env.hbm() : env.host();
    const uint64_t record_pa = env.agent().translate(kPasid, d.cpl_va).physical(d.cpl_va);
    MemModel& record_memory = driver.local(record_pa) ? env.hbm() : env.host();
    const uint64_t aw = watch.last_before(prp1[drive], early_end);
    const int64_t after_entry = static_cast<int64_t>(aw) - static_cast<int64_t>(taken[drive]);
    const uint64_t record_b = record_memory.store().ack_cycle(record_pa);
    const uint8_t want = env.scoreboard().prediction(id).value(0);
    const std::string where =
        access.what + " (AW " + std::to_string(after_entry) + " cycles after the entry's last beat)";
    env.note(where + " answered " + std::to_string(access.seen) + ": first byte " + hex(memory.store().read(pa)) +
             " written " + std::to_string(memory.store().write_count(pa)) + " times, last B in cycle " +
             std::to_string(memory.store().ack_cycle(pa)) + ", record B in cycle " + std::to_string(record_b) +
             "; command data " + hex(want));
    env.check(aw != 0 && taken[drive] != 0, where + ": its AW or the entry's last beat was not seen");
    driver.check_record(id);
    if (drive >= 6)
      env.check(after_entry >= static_cast<int64_t>(kCheckCycles), where + ": the write came too early to test the bound");
    if (access.seen == kRespOkay && drive < 6) {
      // counted against the command: landed, and before the record
      env.check(memory.store().read(pa) == 0x5a && memory.store().write_count(pa) == 2,
                where + " was answered OKAY but did not land once");
      env.check(memory.store().ack_cycle(pa) < record_b, where + " landed after the record");
      const Prediction& prediction = env.scoreboard().prediction(id);
      for (uint64_t offset = 128; offset < 4096; offset += 64)
        env.check(memory.store().read(pa + offset) == prediction.value(offset),
                  where + ": command data at offset " + std::to_string(offset) + " changed");
    } else {
      env.check(access.seen == kRespSlverr, where + " answered " + std::to_string(access.seen));
      driver.check_data(id);
    }
  }
  for (size_t n = early; n < late.size(); ++n)
    env.check(late[n].seen == kRespSlverr, late[n].what + " answered " + std::to_string(late[n].seen));
  env.check(env.reg_read(kRegRejectCount) == refused,
            "REJECT_COUNT is not the " + std::to_string(refused) + " refused late writes");
}

// Three writes to the first 128 bytes of a live command's window, ahead of the
// drive's own data, into HBM and into host memory. Each is answered OKAY and
// reaches memory exactly once, in any order, and memory holds one of the three
// until the drive's own data replaces it.
VGD_TEST(same_address_writes_ordered) {
  Driver driver(env);
  Buffers buffers = start(env, driver, 3'000, 0);
  const unsigned ring = 14;
  driver.setup_ring(ring, ring_config());
  env.detach_scoreboard();

  struct Target {
    unsigned drive = 0;
    bool host = false;
    uint64_t pa = 0;
    unsigned id = 0;
    std::vector<MemWrite> writes;
    std::vector<Access> accesses;
  };
  std::vector<Target> targets(2);
  targets[0].drive = 6;
  targets[1].drive = 7;
  targets[1].host = true;
  const uint8_t fills[] = {0x11, 0x22, 0x33};
  for (Target& target : targets) {
    target.accesses.reserve(4);
    Descriptor d = one_page(buffers, target.drive, 0x500, static_cast<uint16_t>(target.drive), target.host);
    target.pa = env.agent().translate(kPasid, d.dst_va).physical(d.dst_va);
    (target.host ? env.host() : env.hbm()).allow_rewrite(target.pa, 4096);
    target.id = driver.post(ring, d);
    Drive& drive = env.drive(target.drive);
    drive.on_fetch = [&env, &target, &fills, previous = drive.on_fetch](const Sqe& sqe, uint64_t when) {
      previous(sqe, when);
      for (uint8_t fill : fills)
        post_access_write(env, target.accesses, target.drive, "write of " + hex(fill), kRespOkay, sqe.prp1(), 128,
                          fill);
    };
  }
  for (MemModel* memory : {&env.hbm(), &env.host()}) {
    memory->on_write_ack = [&, previous = memory->on_write_ack](const MemWrite& write) {
      previous(write);
      for (Target& target : targets)
        if (write.first_byte() <= target.pa && target.pa < write.end_byte()) target.writes.push_back(write);
    };
  }
  driver.doorbell(ring);

  for (Target& target : targets) {
    env.run_until([&] { return target.writes.size() >= 3; }, 20'000, "three writes at the window's first bytes");
    const std::string where = "drive " + std::to_string(target.drive) + (target.host ? " to m_up: " : " to m_mem: ");
    for (const Access& access : target.accesses)
      env.check(access.seen == kRespOkay, where + access.what + " answered " + std::to_string(access.seen));
    env.check(env.drive(target.drive).commands_completed == 0, where + "the drive's own data came too early");
    std::vector<MemWrite> order = target.writes;
    std::sort(order.begin(), order.end(), [](const MemWrite& a, const MemWrite& b) { return a.b_cycle < b.b_cycle; });
    std::string seen;
    std::multiset<uint8_t> carried;
    for (const MemWrite& write : order) {
      std::vector<uint8_t> data;
      std::vector<uint8_t> enables;
      write.flatten(data, enables);
      const uint8_t first = data[target.pa - write.address];
      carried.insert(first);
      seen += " [" + hex(first) + " ID " + std::to_string(write.id) + " AW " + std::to_string(write.aw_cycle) + " B " +
              std::to_string(write.b_cycle) + "]";
    }
    const uint8_t held = (target.host ? env.host() : env.hbm()).store().read(target.pa);
    env.note(where + "writes in B order" + seen + ", memory holds " + hex(held));
    env.check(order.size() == 3, where + std::to_string(order.size()) + " writes reached the window's first bytes, want 3");
    for (uint8_t fill : fills)
      env.check(carried.count(fill) == 1, where + "the write of " + hex(fill) + " reached memory " +
                                              std::to_string(carried.count(fill)) + " times, want once");
    env.check(carried.count(held) == 1, where + "memory holds " + hex(held) + ", the data of none of the three writes");
  }

  for (Target& target : targets) {
    env.run_until([&] { return env.drive(target.drive).commands_completed == 1; }, 20'000, "the drive's completion");
  }
  env.run_while_busy(20'000, "outside models to go idle");
  env.step(500);
  for (Target& target : targets) {
    driver.check_record(target.id);
    driver.check_data(target.id, false);
  }
}

// Drive 3 has queues of depth 4 and a live command. Refused: its data window
// written by drive 1, its window written just before and just after the
// command's bytes, a CQ slot at the depth, an SQ slot read at the depth, the
// drive's PRP list slot read by another drive, and writes to the drive's own
// SQ, admin SQ and PRP list slot. Taken: a read of the drive's own admin SQ.
VGD_TEST(inbound_window_and_queue_rules) {
  Driver driver(env);
  Buffers buffers = start_with_shallow_drive(env, driver, 3'000, 0);
  const unsigned ring = 30;
  driver.setup_ring(ring, ring_config());
  const uint64_t aperture = driver.config().aperture;

  Sqe live;
  bool fetched = false;
  env.drive(3).on_fetch = [&, previous = env.drive(3).on_fetch](const Sqe& sqe, uint64_t when) {
    previous(sqe, when);
    if (!fetched) live = sqe;
    fetched = true;
  };
  uint64_t dst = buffers.destination(2048, PageSize::k4K, false, 0x400);
  unsigned id = driver.submit(ring, read_descriptor(3, 1, 0x9000, 3, dst, buffers.completion(), 1, kPasid));
  env.run_until([&] { return fetched; }, 20'000, "drive 3 to fetch its command");

  const uint64_t start = live.prp1();
  const uint64_t end = start + 2048;
  const unsigned tag = live.cid() & 1023;
  const uint64_t list = aperture + (uint64_t{1016 + tag / 128} << 17) + 0x18000 + 256 * (tag % 128);
  std::vector<Access> accesses;
  accesses.reserve(16);
  const uint32_t rejects_before = env.reg_read(kRegRejectCount);
  post_access_write(env, accesses, 1, "write from drive 1 to drive 3's command", kRespSlverr, start, 128);
  post_access_write(env, accesses, 3, "write just before the command's bytes", kRespSlverr, start - 128, 128);
  post_access_write(env, accesses, 3, "write just after the command's bytes", kRespSlverr, end, 128);
  post_access_write(env, accesses, 3, "write to CQ slot 4 of a depth of 4", kRespSlverr, driver.chunk(3) + 0x2000 + 64,
                    16);
  post_access_read(env, accesses, 3, "read of SQ slot 4 of a depth of 4", kRespSlverr, driver.chunk(3) + 256, 1);
  post_access_read(env, accesses, 4, "read of drive 3's PRP list slot by drive 4", kRespSlverr, list, 2);
  post_access_write(env, accesses, 3, "write to the drive's own SQ slot 3", kRespSlverr, driver.chunk(3) + 192, 64);
  post_access_write(env, accesses, 3, "write to the drive's own admin SQ", kRespSlverr, driver.chunk(3) + 0x3000, 64);
  post_access_write(env, accesses, 3, "write to drive 3's PRP list slot", kRespSlverr, list, 256);
  post_access_read(env, accesses, 3, "read of the drive's own admin SQ", kRespOkay, driver.chunk(3) + 0x3000, 1);
  const size_t refused = 9;
  wait_accesses(env, accesses, 5'000);
  for (const Access& access : accesses) {
    env.check(access.seen == access.want,
              access.what + " answered " + std::to_string(access.seen) + ", want " + std::to_string(access.want));
    if (access.want != kRespOkay) env.check(access.zero, access.what + " returned non-zero data");
  }
  const uint32_t rejects = env.reg_read(kRegRejectCount);
  env.check(rejects == rejects_before + refused, "REJECT_COUNT went from " + std::to_string(rejects_before) + " to " +
                                                     std::to_string(rejects) + " over " + std::to_string(refused) +
                                                     " refused accesses");

  driver.wait({id}, 50'000);
  check_all(env, driver, {id});
}

// Drive 5 gets commands that touch one, two, three and six pages of 2 MiB
// mappings. While each is live the whole 256-byte PRP list slot of its tag is
// read by the drive and answered OKAY: entry i is the address of the
// command's page i + 2 and every later entry is zero, whether or not PRP2
// points to the list. PRP2 is checked against the address rules.
VGD_TEST(prp_list_whole_slot) {
  Driver driver(env);
  Buffers buffers = start(env, driver, 3'000, 0);
  const unsigned ring = 44;
  driver.setup_ring(ring, ring_config());
  const uint64_t aperture = driver.config().aperture;

  struct Case {
    uint64_t offset;
    unsigned blocks;
    unsigned pages;
  };
  const Case cases[] = {{0x200, 4, 1}, {0xe00, 8, 2}, {0, 24, 3}, {0x200, 40, 6}};
  std::vector<Access> reads;
  reads.reserve(8);
  struct Expect {
    unsigned tag;
    uint64_t prp1;
    unsigned pages;
  };
  std::vector<Expect> expects;
  env.drive(5).on_fetch = [&, previous = env.drive(5).on_fetch](const Sqe& sqe, uint64_t when) {
    previous(sqe, when);
    const unsigned tag = sqe.cid() & 1023;
    const uint64_t window = sqe.prp1() - aperture - (uint64_t{tag} << 17);
    const uint64_t bytes = uint64_t{sqe.nlb() + 1} * 512;
    const unsigned pages = static_cast<unsigned>(((window + bytes - 1) >> 12) - (window >> 12) + 1);
    const uint64_t list = aperture + (uint64_t{1016 + tag / 128} << 17) + 0x18000 + 256 * (tag % 128);
    const uint64_t page2 = (sqe.prp1() & ~uint64_t{0xfff}) + 0x1000;
    const uint64_t want = pages == 1 ? 0 : pages == 2 ? page2 : list;
    env.check(sqe.prp2() == want, "tag " + std::to_string(tag) + " PRP2 " + hex(sqe.prp2()) + ", want " + hex(want));
    expects.push_back({tag, sqe.prp1(), pages});
    post_access_read(env, reads, 5, "PRP list slot of tag " + std::to_string(tag), kRespOkay, list, 2);
  };

  std::vector<unsigned> ids;
  for (const Case& c : cases) {
    uint64_t dst = buffers.destination(c.blocks * 512, PageSize::k2M, false, c.offset);
    ids.push_back(driver.post(ring, read_descriptor(5, 1, 0x4000 + ids.size() * 0x100, static_cast<uint16_t>(c.blocks - 1),
                                                    dst, buffers.completion(), static_cast<uint16_t>(ids.size()), kPasid)));
  }
  driver.doorbell(ring);
  env.run_until([&] { return expects.size() == 4; }, 20'000, "four commands fetched by drive 5");
  wait_accesses(env, reads, 5'000);
  std::vector<unsigned> seen_pages;
  for (size_t n = 0; n < expects.size(); ++n) {
    const Expect& e = expects[n];
    const Access& access = reads[n];
    const std::string where = "PRP list slot of tag " + std::to_string(e.tag) + " (" + std::to_string(e.pages) +
                              " pages): ";
    seen_pages.push_back(e.pages);
    env.check(access.seen == kRespOkay && access.beats.size() == 2, where + "answered " + std::to_string(access.seen));
    for (unsigned i = 0; i < 32; ++i) {
      uint64_t value = 0;
      for (unsigned b = 0; b < 8; ++b) value |= uint64_t{access.beats[(8 * i + b) / 128].data[(8 * i + b) % 128]} << (8 * b);
      const uint64_t want = i + 1 < e.pages ? (e.prp1 & ~uint64_t{0xfff}) + 0x1000 * (i + 1) : 0;
      env.check(value == want, where + "entry " + std::to_string(i) + " " + hex(value) + ", want " + hex(want));
    }
  }
  std::sort(seen_pages.begin(), seen_pages.end());
  env.check(seen_pages == std::vector<unsigned>({1, 2, 3, 6}), "the commands do not touch 1, 2, 3 and 6 pages");
  driver.wait(ids, 50'000);
  check_all(env, driver, ids);
}

// Request A on ring 16 needs a page request for its first page, answered
// after 8,000 cycles. Request B behind it on the same ring and request C on
// ring 17, both to A's drive, complete while A waits, and A then completes.
// The order in which the drive sees the commands of A and B is reported.
VGD_TEST(page_request_others_go_on) {
  env.reset();
  follow_invalidations(env);
  set_drive_latency(env, 200, 100);
  env.agent().options().prgrsp_latency = 8'000;
  Driver driver(env);
  driver.bring_up();
  Buffers buffers(driver, kPasid);
  const unsigned rings[] = {16, 17};
  for (unsigned ring : rings) driver.setup_ring(ring, ring_config());

  uint64_t dst = buffers.destination(8192, PageSize::k4K, false);
  env.agent().unmap(kPasid, dst);
  FaultPlan plan;
  plan.pa = env.agent().fresh_frame(4096, true);
  env.agent().pages().plan_fault(kPasid, dst, plan);
  unsigned a = driver.post(rings[0], read_descriptor(1, 1, 0x1000, 15, dst, buffers.completion(), 1, kPasid));
  unsigned b = driver.post(rings[0], one_page(buffers, 1, 0x2000, 2));
  unsigned c = driver.post(rings[1], one_page(buffers, 1, 0x3000, 3));
  std::vector<uint64_t> fetched;
  env.drive(1).on_fetch = [&, previous = env.drive(1).on_fetch](const Sqe& sqe, uint64_t when) {
    previous(sqe, when);
    fetched.push_back(sqe.slba());
  };
  for (unsigned ring : rings) driver.doorbell(ring);

  driver.wait({b, c}, 6'000);
  env.check(!env.scoreboard().done(a), "request A completed before its page response");
  env.check(env.agent().stats().page_groups == 1, "no page request for request A's first page");
  driver.wait({a}, 40'000);
  check_all(env, driver, {a, b, c});
  std::string order;
  for (uint64_t slba : fetched) order += " " + hex(slba);
  env.note("drive 1 fetched slba" + order + " (A from 0x1000, B 0x2000, C 0x3000)");
}

// 48 requests on rings 20 to 25, to every drive, each with one destination
// page absent. Page responses are held 50,000 cycles, so 32 groups are
// outstanding and 16 page requests wait behind them. Then 80 requests on
// rings 40 to 47, ten to each drive, must all complete before the first
// response is sent, and the 48 waiters complete after the responses.
VGD_TEST(page_request_waiters_fill) {
  constexpr unsigned kWaiters = 48;
  constexpr unsigned kOrdinary = 80;
  constexpr unsigned kHeld = 50'000;
  env.reset();
  follow_invalidations(env);
  set_drive_latency(env, 200, 200);
  env.agent().options().prgrsp_latency = kHeld;
  Driver driver(env);
  driver.bring_up();
  set_prg_credits(env, 32);
  set_prg_timeout(env, 0);
  Buffers buffers(driver, kPasid);
  for (unsigned ring = 20; ring < 26; ++ring) driver.setup_ring(ring, ring_config());
  for (unsigned ring = 40; ring < 48; ++ring) driver.setup_ring(ring, ring_config());
  PageRequestWatch& watch = env.own<PageRequestWatch>();

  // waiters, one absent page each
  std::vector<unsigned> waiters;
  std::set<uint64_t> absent_pages;
  for (unsigned i = 0; i < kWaiters; ++i) {
    const unsigned pages = 1 + random_below(env, 3);
    const bool host = random_below(env, 100) < 30;
    const uint64_t dst = buffers.destination(4096ULL * pages, PageSize::k4K, host);
    const uint64_t page = dst + 4096ULL * random_below(env, pages);
    env.agent().unmap(kPasid, page);
    FaultPlan plan;
    plan.pa = env.agent().fresh_frame(4096, random_below(env, 2) == 0);
    env.agent().pages().plan_fault(kPasid, page, plan);
    absent_pages.insert(page >> 12);
    Descriptor d = read_descriptor(i % 8, 1, 0x10000 + 0x100 * i, static_cast<uint16_t>(8 * pages - 1), dst,
                                   buffers.completion(), static_cast<uint16_t>(i), kPasid, true);
    waiters.push_back(driver.post(20 + i / 8, d));
    env.check(env.scoreboard().prediction(waiters.back()).expected.status == kSuccess,
              "waiter " + std::to_string(i) + " is not predicted to succeed");
  }
  for (unsigned ring = 20; ring < 26; ++ring) driver.doorbell(ring);

  env.run_until([&] { return env.agent().stats().page_groups == 32; }, 20'000, "32 page-request groups");
  auto found_absent = [&] {
    std::set<uint64_t> seen;
    for (uint64_t vpn : watch.absent)
      if (absent_pages.count(vpn)) seen.insert(vpn);
    return seen.size();
  };
  env.run_until([&] { return found_absent() == kWaiters; }, 20'000, "every waiter's page answered not present");
  const uint64_t queued_at = env.cycle();

  // ordinary requests while every group is held
  const uint64_t first_due = watch.first_request + kHeld;
  size_t open_at_response = kOrdinary;
  uint64_t groups_at_response = 0;
  std::vector<unsigned> ordinary;
  watch.on_first_response = [&] {
    open_at_response = 0;
    for (unsigned id : ordinary) open_at_response += env.scoreboard().done(id) ? 0 : 1;
    groups_at_response = env.agent().stats().page_groups;
  };
  for (unsigned i = 0; i < kOrdinary; ++i) {
    const unsigned blocks = 1 + random_below(env, 64);
    const PageSize size = static_cast<PageSize>(random_below(env, 3));
    const bool host = random_below(env, 100) < 30;
    const uint64_t dst = buffers.destination(512ULL * blocks, size, host, 512ULL * random_below(env, 16));
    Descriptor d = read_descriptor((i + i / 8) % 8, 1 + random_below(env, 4), env.rng()() % (1ULL << 32),
                                   static_cast<uint16_t>(blocks - 1), dst, buffers.completion(),
                                   static_cast<uint16_t>(0x100 + i), kPasid, true);
    ordinary.push_back(driver.post(40 + i % 8, d));
  }
  for (unsigned ring = 40; ring < 48; ++ring) driver.doorbell(ring);
  env.check(env.cycle() + 10'000 < first_due, "the waiters were queued too late to leave room for the others");
  driver.wait(ordinary, first_due - env.cycle());
  const uint64_t ordinary_done = env.cycle();
  env.check(watch.responses == 0, "a page response was sent before the ordinary requests completed");
  env.check(env.agent().groups_outstanding() == 32,
            std::to_string(env.agent().groups_outstanding()) + " groups outstanding while the others ran, want 32");
  env.check(env.agent().stats().page_groups == 32,
            std::to_string(env.agent().stats().page_groups) + " page requests sent before any response, want 32");
  for (unsigned id : waiters) env.check(!env.scoreboard().done(id), "a waiter completed before its page response");

  // the waiters, after two rounds of responses
  driver.wait(waiters, 3 * kHeld);
  env.check(watch.responses > 0 && open_at_response == 0,
            std::to_string(open_at_response) + " ordinary requests open when the first page response was sent");
  env.check(groups_at_response == 32, std::to_string(groups_at_response) + " groups sent by the first response, want 32");
  check_all(env, driver, ordinary);
  check_all(env, driver, waiters);
  const AgentStats& stats = env.agent().stats();
  env.check(stats.max_groups_outstanding == 32,
            "at most " + std::to_string(stats.max_groups_outstanding) + " groups outstanding, want 32");
  env.check(stats.page_groups == kWaiters, std::to_string(stats.page_groups) + " page-request groups, want 48");
  env.check(stats.page_failures == 0 && stats.page_timeouts == 0, "a page request failed or timed out");
  env.check(env.reg_read(kRegPrgTimeoutCount) == 0, "PRG_TIMEOUT_COUNT is not 0");

  // page requests against the order their pages were answered not present
  std::vector<uint64_t> answered;
  std::set<uint64_t> listed;
  for (uint64_t vpn : watch.absent)
    if (absent_pages.count(vpn) && listed.insert(vpn).second) answered.push_back(vpn);
  unsigned moved = 0;
  for (size_t n = 0; n < answered.size() && n < watch.requested.size(); ++n) moved += answered[n] != watch.requested[n];
  env.note("first page request in cycle " + std::to_string(watch.first_request) + ", all 48 pages answered not present " +
           std::to_string(queued_at - watch.first_request) + " cycles after it, " + std::to_string(kOrdinary) +
           " ordinary requests done " + std::to_string(ordinary_done - watch.first_request) +
           " cycles after it, first response in cycle " + std::to_string(watch.first_response) + ", waiters done in cycle " +
           std::to_string(env.cycle()));
  env.note(std::to_string(moved) + " of 48 page requests out of the order their pages were answered not present");
}

}  // namespace vgd
