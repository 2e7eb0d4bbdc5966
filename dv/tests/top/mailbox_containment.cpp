#include "recovery.h"

namespace vgd {

namespace {

constexpr unsigned kDrive = 2;
constexpr unsigned kOther = 5;
constexpr uint32_t kSubmit = 0x40;
constexpr uint32_t kStatus = 0x44;
constexpr uint32_t kCqe = 0x50;
constexpr uint32_t kBusy = 1;
constexpr uint32_t kDone = 2;
constexpr uint16_t kMailboxCid = 0x8000;
constexpr uint64_t kEndBound = 2;
constexpr uint64_t kWatch = 10'000;

std::string since(uint64_t cycle, uint64_t t) { return "t + " + std::to_string(cycle - t); }

// one register read with the cycle of its AR handshake
struct Read {
  uint64_t cycle = 0;
  uint32_t value = 0;
};

Read read(Env& env, uint32_t address) {
  Read r;
  r.value = env.reg_read(address);
  r.cycle = env.lite().address_cycle;
  return r;
}

bool contained(const Read& r, unsigned drive = kDrive) { return (r.value >> drive) & 1; }

// an Identify entry whose other dwords carry a pattern
Sqe identify(uint32_t pattern) {
  Sqe sqe;
  sqe.set_dword(0, 0x06 | (0x1234u << 16));
  sqe.set_dword(1, 0xffff'ffff);
  for (unsigned n = 2; n < 16; ++n) sqe.set_dword(n, pattern ^ (0x0101'0101u * n));
  sqe.set_dword(10, 1);
  return sqe;
}

// the entry as the drive must fetch it
Sqe with_mailbox_cid(const Sqe& sqe) {
  Sqe placed = sqe;
  placed.set_dword(0, (sqe.dword(0) & 0xffff) | (uint32_t{kMailboxCid} << 16));
  return placed;
}

void write_entry(Env& env, unsigned drive, const Sqe& sqe) {
  for (unsigned n = 0; n < 16; ++n) env.reg_write(mailbox_reg(drive, 4 * n), sqe.dword(n));
}

// returns the cycle the SUBMIT was taken, the later of its AW and W handshakes
uint64_t submit(Env& env, unsigned drive) {
  env.reg_write(mailbox_reg(drive, kSubmit), 1);
  return std::max(env.lite().address_cycle, env.lite().data_cycle);
}

uint64_t submit(Env& env, unsigned drive, const Sqe& sqe) {
  write_entry(env, drive, sqe);
  return submit(env, drive);
}

// STATUS read back to back until one whose AR handshake comes kEndBound
// cycles or more after from, which is the read judged
Read status_by(Env& env, unsigned drive, uint64_t from, std::string& reads) {
  Read r;
  do {
    r = read(env, mailbox_reg(drive, kStatus));
    reads += (reads.empty() ? "" : ", ") + std::to_string(r.value) + " at +" + std::to_string(r.cycle - from);
  } while (r.cycle < from + kEndBound);
  return r;
}

// what a drive sees of its admin queue
struct AdminWatch {
  Drive& drive;
  std::vector<Sqe> fetched;
  std::vector<Cqe> completed;
  uint64_t doorbells = 0;
  uint64_t reads = 0;
  uint64_t refused = 0;

  std::function<void(const Sqe&, uint64_t)> previous_fetch;
  std::function<void(const Sqe&, const Cqe&)> previous_admin;

  explicit AdminWatch(Drive& drive)
      : drive(drive), previous_fetch(drive.on_admin_fetch), previous_admin(drive.on_admin) {
    drive.on_admin_fetch = [this](const Sqe& sqe, uint64_t cycle) {
      if (previous_fetch) previous_fetch(sqe, cycle);
      fetched.push_back(sqe);
    };
    drive.on_admin = [this](const Sqe& sqe, const Cqe& cqe) {
      if (previous_admin) previous_admin(sqe, cqe);
      if (sqe.cid() == kMailboxCid) completed.push_back(cqe);
    };
    mark();
  }
  ~AdminWatch() {
    drive.on_admin_fetch = previous_fetch;
    drive.on_admin = previous_admin;
  }

  // counts restart from here
  void mark() {
    fetched.clear();
    completed.clear();
    doorbells = drive.admin_sq_doorbells;
    reads = drive.admin_sq_reads;
    refused = drive.admin_sq_reads_refused;
  }
  uint64_t new_doorbells() const { return drive.admin_sq_doorbells - doorbells; }
  uint64_t new_reads() const { return drive.admin_sq_reads - reads; }
  uint64_t new_refused() const { return drive.admin_sq_reads_refused - refused; }
  unsigned mailbox_entries() const {
    return static_cast<unsigned>(
        std::count_if(fetched.begin(), fetched.end(), [](const Sqe& sqe) { return sqe.cid() == kMailboxCid; }));
  }

  // empty when the drive saw nothing of its admin queue since mark()
  std::string traffic() const {
    if (new_doorbells() == 0 && new_reads() == 0 && fetched.empty()) return "";
    return std::to_string(new_doorbells()) + " admin SQ doorbells (tail " + std::to_string(drive.admin_sq_tail()) +
           "), " + std::to_string(new_reads()) + " admin SQ reads (" + std::to_string(new_refused()) +
           " refused) and " + std::to_string(fetched.size()) + " admin entries fetched";
  }
};

// a real admin command after the release: fetched once with CID 0x8000,
// completed, and its entry copied to CQE0..CQE3
void round_trip(Env& env, AdminWatch& watch, const Sqe& sqe, const std::string& name) {
  const unsigned drive = watch.drive.config().index;
  const std::string who = name + "drive " + std::to_string(drive) + " mailbox after the release: ";
  watch.mark();
  submit(env, drive, sqe);
  env.run_until([&] { return (env.reg_read(mailbox_reg(drive, kStatus)) & 3) == kDone; }, 20'000,
                who + "the command to finish");
  env.check(watch.new_doorbells() == 1 && watch.new_reads() == 1 && watch.new_refused() == 0,
            who + watch.traffic() + ", want one doorbell and one read answered OKAY");
  env.check(watch.fetched.size() == 1, who + std::to_string(watch.fetched.size()) + " admin entries fetched, want 1");
  env.check(watch.fetched[0].raw == with_mailbox_cid(sqe).raw, who + "the fetched entry is not the mailbox entry with CID 0x8000");
  env.check(watch.completed.size() == 1, who + "the drive posted " + std::to_string(watch.completed.size()) +
                                             " completions for CID 0x8000, want 1");
  const auto bytes = watch.completed[0].bytes();
  for (unsigned n = 0; n < 4; ++n) {
    const uint32_t want = bytes[4 * n] | (bytes[4 * n + 1] << 8) | (bytes[4 * n + 2] << 16) |
                          (uint32_t{bytes[4 * n + 3]} << 24);
    const uint32_t got = env.reg_read(mailbox_reg(drive, kCqe + 4 * n));
    env.check(got == want, who + "CQE" + std::to_string(n) + " " + hex(got) + ", drive wrote " + hex(want));
  }
  env.reg_write(mailbox_reg(drive, kStatus), kDone);
  env.check((env.reg_read(mailbox_reg(drive, kStatus)) & 3) == 0, who + "done did not clear");
}

// drives kDrive and kOther enabled, no other
DriverConfig two_drives() {
  DriverConfig config;
  config.drive_mask = (1u << kDrive) | (1u << kOther);
  return config;
}

struct HungTraffic {
  unsigned doomed;
  unsigned doomed_growth;
  unsigned others;
  unsigned other_blocks;
};

// requests of kDrive that it fetches and never completes, each expected to end
// DRIVE_CONTAINED, and requests of kOther beside them; returns kDrive's
std::vector<unsigned> post_hung(Bench& b, const HungTraffic& traffic, std::vector<unsigned>& others) {
  std::vector<unsigned> doomed;
  for (unsigned i = 0; i < traffic.doomed; ++i) {
    doomed.push_back(b.outcomes.post(0, b.read(kDrive, 0x200 + 0x40 * i, 8 + traffic.doomed_growth * i)));
    b.outcomes.expect(doomed.back(), kDriveContained);
  }
  b.faults(kDrive, [](unsigned, size_t, unsigned, Fault& fault) {
    fault.hang = true;
    return true;
  });
  b.driver.doorbell(0);
  for (unsigned i = 0; i < traffic.others; ++i) {
    others.push_back(b.outcomes.post(1, b.read(kOther, 0x4000 + 0x80 * i, traffic.other_blocks)));
  }
  b.driver.doorbell(1);
  return doomed;
}

// kDrive fetches its requests and never completes them; kOther carries
// requests of its own meanwhile. Returns once the drive is contained and
// its requests have ended.
void contain(Bench& b, uint32_t timeout, bool answer_aborts, std::vector<unsigned>& others) {
  Env& env = b.env;
  b.tune(kDrive, {128, 3, timeout});
  DriveConfig& config = env.drive(kDrive).config();
  config.answer_aborts = answer_aborts;
  config.abort_victim = false;
  config.refusals_expected = true;
  const std::vector<unsigned> doomed = post_hung(b, {6, 8, 8, 16}, others);

  env.run_until([&] { return b.contained(kDrive); }, 8 * timeout + 10'000, "drive 2 to be contained");
  env.check(env.reg_read(kContainedRegister) == 1u << kDrive, "CONTAINED is not drive 2 alone");
  env.check(env.reg_read(kRegEventStatus) & kEventDriveContained, "EVENT_STATUS[7] not set");
  b.outcomes.wait(doomed, 40'000);
}

// the driver resets the drive and clears CTRL[0]; returns the cycle of the B
uint64_t disable(Bench& b) {
  Env& env = b.env;
  env.drive(kDrive).controller_reset();
  b.faults(kDrive, [](unsigned, size_t, unsigned, Fault&) { return false; });
  DriveConfig& config = env.drive(kDrive).config();
  config.answer_aborts = true;
  config.abort_victim = true;
  config.abort_latency = 50;
  b.driver.disable_drive(kDrive);
  return env.cycle();
}

// CONTAINED and the mailbox STATUS read in turn until the bit clears
struct Release {
  Read clear;
  unsigned status_reads = 0;
  unsigned status_set = 0;  // reads with busy or done
};

Release poll_release(Env& env, uint64_t until, const std::string& name) {
  Release release;
  while (env.cycle() < until) {
    release.clear = read(env, kContainedRegister);
    if (!contained(release.clear)) return release;
    ++release.status_reads;
    if (env.reg_read(mailbox_reg(kDrive, kStatus)) & 3) ++release.status_set;
  }
  env.fail(name + "CONTAINED[2] still set " + std::to_string(kWatch) + " cycles after the disable");
}

std::string status_text(const Release& release) {
  return std::to_string(release.status_set) + " of " + std::to_string(release.status_reads) +
         " STATUS reads showed busy or done while CONTAINED[2] was set";
}

// one READ on the drive, which must complete SUCCESS with its data
void read_through(Bench& b) {
  const unsigned id = b.outcomes.submit(3, b.read(kDrive, 0x9000, 16));
  b.outcomes.expect(id, kSuccess);
  b.outcomes.wait({id}, 20'000);
  b.driver.check_data(id, false);
}

struct Point {
  uint64_t delay;  // cycles from the disable to the enable
  uint32_t timeout;
  bool answer_aborts;
  uint64_t submit_at = 0;  // cycles from the disable to the SUBMIT, 0 right after the entry
};

// The drive is contained, reset and disabled at t, and enabled again at
// t + delay while CONTAINED[2] still reads one. A SUBMIT made then must end
// within two cycles with done clear, and nothing of it may reach the drive,
// neither before the bit clears nor after. The drive's first admin command
// after the release must complete through the mailbox.
void reenabled_point(Env& env, const Point& point, unsigned region) {
  const std::string name = "enable at t + " + std::to_string(point.delay) + ", TIMEOUT " +
                           std::to_string(point.timeout) + (point.answer_aborts ? ", Aborts answered: " : ": ");
  Bench b(env, two_drives(), region);
  std::vector<unsigned> others;
  contain(b, point.timeout, point.answer_aborts, others);
  AdminWatch watch(env.drive(kDrive));

  const uint64_t t = disable(b);
  watch.mark();
  env.step(t + point.delay - env.cycle());
  b.driver.enable_drive(kDrive);
  const Read before = read(env, kContainedRegister);
  env.check(contained(before), name + "CONTAINED[2] already clear at " + since(before.cycle, t) +
                                   ", so the SUBMIT would not meet a contained drive");

  write_entry(env, kDrive, identify(0x5a00'0000u | static_cast<uint32_t>(point.delay)));
  if (point.submit_at) {
    env.check(env.cycle() < t + point.submit_at, name + "the entry was written after the SUBMIT's cycle");
    env.step(t + point.submit_at - env.cycle());
  }
  const uint64_t s = submit(env, kDrive);
  std::string reads;
  const Read judged = status_by(env, kDrive, s, reads);
  const Read still = read(env, kContainedRegister);
  env.note(name + "SUBMIT at " + since(s, t) + ", STATUS reads " + reads + ", CONTAINED[2] " +
           std::to_string(contained(still)) + " at " + since(still.cycle, t));
  env.check(contained(still), name + "CONTAINED[2] clear by " + since(still.cycle, t) +
                                  ", so the SUBMIT at " + since(s, t) + " may have met a released drive");

  std::vector<std::string> problems;
  if ((judged.value & 3) != 0)
    problems.push_back("STATUS read " + std::to_string(judged.value & 3) + " at SUBMIT + " +
                       std::to_string(judged.cycle - s) + ", want busy and done clear");
  const Release release = poll_release(env, t + kWatch, name);
  if (release.status_set) problems.push_back(status_text(release));
  const std::string early = watch.traffic();
  if (!early.empty()) problems.push_back(early + " before CONTAINED[2] read clear");
  env.step(500);
  const std::string late = watch.traffic();
  if (late != early) problems.push_back(late + " by 500 cycles after CONTAINED[2] read clear");
  const uint32_t status = env.reg_read(mailbox_reg(kDrive, kStatus)) & 3;
  if (status != 0) problems.push_back("STATUS " + std::to_string(status) + " 500 cycles after the release");
  env.note(name + "CONTAINED[2] first read clear at " + since(release.clear.cycle, t));
  std::string text;
  for (const std::string& problem : problems) text += (text.empty() ? "" : "; ") + problem;
  env.check(problems.empty(), name + "SUBMIT at " + since(s, t) + " to the contained drive: " + text);

  env.drive(kDrive).config().refusals_expected = false;
  round_trip(env, watch, identify(0xc300'0000u | static_cast<uint32_t>(point.delay)), name);
  read_through(b);
  b.outcomes.wait(others, 40'000);
  b.outcomes.finish();
}

}  // namespace

// a SUBMIT to a drive enabled again before its CONTAINED bit cleared
VGD_TEST(mailbox_contained_reenabled) {
  const std::vector<Point> points = {
      {43, 1'200, false},     {97, 2'000, true},  {151, 1'500, false}, {197, 1'600, false},
      {197, 1'600, true, 288}, {250, 1'200, true}, {305, 2'000, false}, {366, 1'800, true},
  };
  for (size_t n = 0; n < points.size(); ++n) reenabled_point(env, points[n], static_cast<unsigned>(n));
}

// A mailbox command that drive 2 fetches and never answers ends within two
// cycles of the rise of CONTAINED[2], without a disable. Drive 5 holds its own
// mailbox command across the rise, which must stay busy and then complete.
VGD_TEST(mailbox_ended_by_containment) {
  const std::vector<uint32_t> timeouts = {1'200, 2'000};
  for (size_t n = 0; n < timeouts.size(); ++n) {
    const uint32_t timeout = timeouts[n];
    const std::string name = "TIMEOUT " + std::to_string(timeout) + ": ";
    Bench b(env, two_drives(), static_cast<unsigned>(n));
    std::vector<unsigned> others;
    const uint64_t fetched_before = env.drive(kDrive).commands_fetched;
    b.tune(kDrive, {128, 3, timeout});
    DriveConfig& config = env.drive(kDrive).config();
    config.answer_aborts = false;
    config.abort_latency = 1'000'000;
    config.refusals_expected = true;
    const std::vector<unsigned> doomed = post_hung(b, {4, 0, 4, 8}, others);
    AdminWatch watch(env.drive(kDrive));
    AdminWatch other(env.drive(kOther));

    // drive 5's mailbox command waits in its admin SQ, unfetched
    b.outcomes.wait(others, 20'000);
    env.drive(kOther).fetch_paused = true;
    const Sqe other_entry = identify(0x7700'0000u);
    submit(env, kOther, other_entry);

    env.run_until([&] { return env.drive(kDrive).commands_fetched - fetched_before == 4; }, 20'000,
                  name + "drive 2 to fetch four commands");
    submit(env, kDrive, identify(0x6600'0000u));
    env.run_until([&] { return watch.mailbox_entries() == 1; }, 5'000, name + "drive 2 to fetch the mailbox entry");
    env.check((env.reg_read(mailbox_reg(kOther, kStatus)) & 3) == kBusy, name + "drive 5 mailbox not busy");
    const Read fetched_status = read(env, mailbox_reg(kDrive, kStatus));

    // CONTAINED and drive 2's STATUS read in turn across the rise. A STATUS
    // read between the last clear and the first set CONTAINED read may fall
    // on either side of the rise, so it is not judged.
    std::vector<Read> contained_reads;
    std::vector<Read> status_reads;
    size_t rise = 0;
    const uint64_t start = env.cycle();
    while (rise == 0 || status_reads.size() < rise + 8) {
      contained_reads.push_back(read(env, kContainedRegister));
      status_reads.push_back(read(env, mailbox_reg(kDrive, kStatus)));
      if (rise == 0 && contained(contained_reads.back())) rise = contained_reads.size();
      if (rise == 0 && env.cycle() > start + 8 * timeout + 10'000) env.fail(name + "drive 2 never contained");
    }
    env.check(rise >= 2, name + "drive 2 contained before its mailbox command was fetched and read busy");
    env.check((fetched_status.value & 3) == kBusy, name + "drive 2 mailbox STATUS " +
                                                       std::to_string(fetched_status.value & 3) + " once fetched");
    const Read& last_clear = contained_reads[rise - 2];
    const Read& first_set = contained_reads[rise - 1];
    env.note(name + "CONTAINED[2] rose between reads at " + std::to_string(last_clear.cycle) + " and " +
             std::to_string(first_set.cycle));
    for (size_t n = 0; n + 2 < rise; ++n)
      env.check((status_reads[n].value & 3) == kBusy,
                name + "drive 2 mailbox STATUS " + std::to_string(status_reads[n].value & 3) + " at " +
                    std::to_string(status_reads[n].cycle) + ", before CONTAINED[2] was read set");
    std::string seen;
    for (size_t n = rise - 1; n < status_reads.size(); ++n) {
      const Read& r = status_reads[n];
      seen += (seen.empty() ? "" : ", ") + std::to_string(r.value & 3) + " at rise read + " +
              std::to_string(r.cycle - first_set.cycle);
      if (r.cycle >= first_set.cycle + kEndBound)
        env.check((r.value & 3) == 0, name + "drive 2 mailbox STATUS reads " + seen +
                                          ", want busy and done clear from two cycles after the rise");
    }
    env.note(name + "drive 2 mailbox STATUS from the rise: " + seen);

    // drive 5's command is still outstanding and then completes
    env.step(200);
    env.check((env.reg_read(mailbox_reg(kOther, kStatus)) & 3) == kBusy,
              name + "drive 5 mailbox not busy 200 cycles after drive 2 was contained");
    env.check(other.new_reads() == 0, name + "drive 5 read its admin SQ while paused");
    env.drive(kOther).fetch_paused = false;
    env.run_until([&] { return (env.reg_read(mailbox_reg(kOther, kStatus)) & 3) == kDone; }, 5'000,
                  name + "drive 5 mailbox to finish");
    env.check(other.fetched.size() == 1 && other.fetched[0].raw == with_mailbox_cid(other_entry).raw,
              name + "drive 5 did not fetch its mailbox entry alone and unchanged");
    env.check(other.completed.size() == 1, name + "drive 5 posted no completion for its mailbox entry");
    const auto bytes = other.completed[0].bytes();
    for (unsigned n = 0; n < 4; ++n) {
      const uint32_t want = bytes[4 * n] | (bytes[4 * n + 1] << 8) | (bytes[4 * n + 2] << 16) |
                            (uint32_t{bytes[4 * n + 3]} << 24);
      env.check(env.reg_read(mailbox_reg(kOther, kCqe + 4 * n)) == want,
                name + "drive 5 CQE" + std::to_string(n) + " is not the drive's completion");
    }
    env.reg_write(mailbox_reg(kOther, kStatus), kDone);

    // drive 2's requests end, its mailbox stays ended, and it is reachable after the release
    b.outcomes.wait(doomed, 40'000);
    env.check(env.reg_read(kRegEventStatus) & kEventDriveContained, name + "EVENT_STATUS[7] not set");
    env.step(1'000);
    env.check((env.reg_read(mailbox_reg(kDrive, kStatus)) & 3) == 0, name + "drive 2 mailbox STATUS not zero 1,000 "
                                                                            "cycles after the containment");
    const uint64_t t = disable(b);
    const Release release = poll_release(env, t + kWatch, name);
    env.check(release.status_set == 0, name + status_text(release) + ", after the disable");
    b.driver.enable_drive(kDrive);
    env.drive(kDrive).config().refusals_expected = false;
    round_trip(env, watch, identify(0x6700'0000u), name);
    read_through(b);
    b.outcomes.finish();
  }
}

// SUBMITs to a drive contained and never disabled end at once, and nothing
// reaches the drive. After a disable and the release the drive's first admin
// command goes through, so none of the discarded entries moved its admin SQ.
VGD_TEST(mailbox_contained_never_disabled) {
  Bench b(env, two_drives());
  std::vector<unsigned> others;
  contain(b, 1'500, false, others);
  AdminWatch watch(env.drive(kDrive));
  env.step(500);
  watch.mark();

  for (uint32_t n = 0; n < 3; ++n) {
    const std::string name = "SUBMIT " + std::to_string(n + 1) + ": ";
    const uint64_t s = submit(env, kDrive, identify(0x3c00'0000u + n));
    std::string reads;
    const Read judged = status_by(env, kDrive, s, reads);
    env.note(name + "STATUS reads " + reads);
    env.check((judged.value & 3) == 0, name + "STATUS read " + std::to_string(judged.value & 3) + " at SUBMIT + " +
                                           std::to_string(judged.cycle - s) + ", want busy and done clear");
    env.step(300);
  }
  env.step(3'000);
  env.check(b.contained(kDrive), "CONTAINED[2] cleared with the drive still enabled");
  env.check(watch.traffic().empty(), watch.traffic() + " while drive 2 was contained");
  env.check((env.reg_read(mailbox_reg(kDrive, kStatus)) & 3) == 0, "mailbox STATUS not zero 3,000 cycles later");

  const uint64_t t = disable(b);
  const Release release = poll_release(env, t + kWatch, "");
  env.check(release.status_set == 0, status_text(release) + ", after the disable");
  env.check(watch.traffic().empty(), watch.traffic() + " by the release");
  b.driver.enable_drive(kDrive);
  env.drive(kDrive).config().refusals_expected = false;
  round_trip(env, watch, identify(0x3d00'0000u), "");
  read_through(b);
  b.outcomes.wait(others, 40'000);
  b.outcomes.finish();
}

}  // namespace vgd
