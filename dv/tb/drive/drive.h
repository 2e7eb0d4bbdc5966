#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "clocked.h"
#include "link.h"

namespace vgd {

// 64-byte submission queue entry, fields as NVMe places them
struct Sqe {
  std::array<uint8_t, 64> raw{};

  uint8_t opcode() const { return raw[0]; }
  uint16_t cid() const { return static_cast<uint16_t>(raw[2] | (raw[3] << 8)); }
  uint32_t dword(unsigned n) const;
  uint64_t qword(unsigned byte_offset) const;
  uint32_t nsid() const { return dword(1); }
  uint64_t prp1() const { return qword(24); }
  uint64_t prp2() const { return qword(32); }
  uint64_t slba() const { return qword(40); }
  uint32_t nlb() const { return dword(12) & 0xffff; }
  void set_dword(unsigned n, uint32_t value);
};

// 16-byte completion queue entry
struct Cqe {
  uint32_t dw0 = 0;
  uint16_t sq_head = 0;
  uint16_t sq_id = 0;
  uint16_t cid = 0;
  bool phase = false;
  uint16_t status = 0;  // SC in [7:0], SCT in [10:8], CRD [12:11], M [13], DNR [14]

  std::array<uint8_t, 16> bytes() const;
};

constexpr uint16_t nvme_status(unsigned sct, unsigned sc, bool dnr = false) {
  return static_cast<uint16_t>((sc & 0xff) | ((sct & 7) << 8) | (dnr ? 1u << 14 : 0));
}
constexpr uint16_t kStatusAbortRequested = nvme_status(0, 0x07);
constexpr uint16_t kStatusAbortLimit = nvme_status(1, 0x03, true);
constexpr uint16_t kStatusInvalidField = nvme_status(0, 0x02, true);
constexpr uint16_t kStatusInternal = nvme_status(0, 0x06);
constexpr uint16_t kStatusTransferError = nvme_status(0, 0x04);

constexpr uint8_t kNvmeRead = 0x02;
constexpr uint8_t kNvmeWrite = 0x01;
constexpr uint8_t kAdminAbort = 0x08;

struct DriveConfig {
  unsigned index = 0;
  uint16_t requester = 0;
  uint32_t nsid_count = 1;
  unsigned lba_shift = 9;
  uint64_t memory_page = 4096;

  // queue locations in the bridge aperture
  uint64_t sq_base = 0;
  uint64_t cq_base = 0;
  uint64_t asq_base = 0;
  uint64_t acq_base = 0;
  unsigned sq_depth = 128;
  unsigned cq_depth = 128;
  unsigned asq_depth = 8;
  unsigned acq_depth = 8;
  uint16_t io_queue_id = 1;

  // own BAR; doorbells sit at bar + 0x1000 + 8 qid, CQ head 4 above
  uint64_t bar = 0;

  // behaviour
  unsigned latency = 200;         // SQE fetched to first data, cycles
  unsigned latency_jitter = 100;
  unsigned fetch_depth = 4;       // SQE reads outstanding
  unsigned fetch_batch = 1;       // SQEs per read, up to 8
  unsigned max_burst = 256;
  unsigned read_bytes = 256;      // NVMe Write source reads: 128, 256 or 512 bytes
  bool mixed_reads = false;       // each source read 128, 256 or 512 bytes at random
  bool any_read_beats = false;    // each source read 1 to 4 beats at random
  unsigned max_reads = 8;         // source reads outstanding
  bool random_split = true;       // random burst sizes in 32-byte steps
  bool reorder = true;            // bursts of a command in random order
  unsigned abort_limit = 3;       // ACL, zero based
  unsigned abort_latency = 50;    // Abort fetched to its completion entry
  bool answer_aborts = true;      // Aborts fetched and never completed when false
  bool abort_victim = true;       // aborted command left as it was when false
  bool refusals_expected = false; // an SQE read refused is counted, not reported

  // FORMAT[24]: every command carries one SGL Data Block (PSDT 01) in place of PRPs
  bool sgl_pointers = false;
  // read the PRP list address of every PSDT 01 command's tag once, which must be refused
  bool probe_prp_list = false;
  uint64_t aperture = 0;
};

// what the drive does with one I/O command instead of a clean completion
struct Fault {
  uint16_t status = 0;     // NVMe status field of the completion entry
  bool write_data = true;
  bool hang = false;       // no data and no completion unless an Abort ends it
  bool drop_cqe = false;   // data as usual, completion entry never posted
  unsigned cqe_delay = 0;  // cycles from the data to the completion entry
};

class Drive : public ClockedModel {
 public:
  Drive(const uint64_t& cycle, Link& link, DriveConfig config, uint64_t seed);

  void drive(Vvgd_top& dut) override;
  void sample(Vvgd_top&) override {}
  void reset() override;
  bool idle() const override;

  DriveConfig& config() { return config_; }

  // doorbell write from the bridge, offset within the BAR
  void doorbell(uint64_t offset, uint32_t value);
  bool owns_doorbell(uint64_t address) const {
    return address >= config_.bar + 0x1000 && address < config_.bar + 0x1000 + 8 * (config_.io_queue_id + 1);
  }

  // fault injection on the next count I/O commands fetched
  void inject_status(uint16_t status, unsigned count = 1, bool write_data = true);
  // status chosen per command; returns false to leave the command alone
  std::function<bool(const Sqe&, uint16_t& status, bool& write_data)> status_hook;
  // asked last for every I/O command fetched, false leaves it alone
  std::function<bool(const Sqe&, Fault&)> fault_hook;
  void set_silent(bool silent) { silent_ = silent; }
  // no SQE read is started while set; commands already fetched go on
  bool fetch_paused = false;
  // I/O commands fetched while set wait, without data or completion, until it clears
  bool hold_data = false;
  bool silent() const { return silent_; }
  // fetches nothing and writes nothing from now on, including writes not yet on the link
  void stop();
  // controller reset by the host, forgetting every queue and command
  void controller_reset();

  // accesses of a misbehaving drive, made with its requester ID whatever its state
  void read_aperture(uint64_t address, unsigned beats, std::function<void(const std::vector<Beat>&, uint8_t)> done);
  void write_aperture(uint64_t address, unsigned bytes, uint8_t fill, std::function<void(uint8_t)> done);
  void duplicate_next_cqe(unsigned count = 1) { duplicate_ += count; }
  // an admin completion entry that answers no command the drive holds
  void unsolicited_admin_cqe(uint16_t cid);
  void stale_next_cqe(unsigned count = 1) { stale_ += count; }
  // an I/O completion entry for cid at once, even while entries are held; it
  // carries the current SQ head and completes no command of the drive
  void post_extra_cqe(uint16_t cid);
  // hold every I/O CQE while set; data still flows
  void hold_cqes(bool hold) { hold_cqes_ = hold; }

  // observation
  struct Completed {
    Sqe sqe;
    Cqe cqe;
    uint64_t fetch_cycle;
    uint64_t cqe_cycle;
  };
  std::function<void(const Sqe&, uint64_t cycle)> on_fetch;
  std::function<void(const Completed&)> on_complete;
  std::function<void(const Sqe&, const Cqe&)> on_admin;
  std::function<void(const Sqe&, uint64_t cycle)> on_admin_fetch;
  std::function<void(uint64_t address, const uint8_t* data, unsigned bytes)> on_list_read;
  // every I/O completion entry written, duplicates and stale ones included
  std::function<void(const Cqe&)> on_cqe;
  std::function<void(const Cqe&)> on_cqe_taken;
  // every write burst with the B it got, flattened from its first strobed byte
  std::function<void(uint64_t address, const uint8_t* data, const uint8_t* enables, unsigned bytes, uint8_t resp)>
      on_write_response;
  // every source read of an NVMe Write with its beats, each with its own resp
  std::function<void(uint64_t address, const std::vector<Beat>& beats)> on_source_read;
  // every source read when it is handed to the link
  std::function<void(uint64_t address, unsigned beats)> on_source_issue;

  // media written by NVMe Writes; false for a block never written
  bool media_byte(uint32_t nsid, uint64_t lba, uint32_t offset, uint8_t& value) const;
  const std::vector<uint8_t>* written_block(uint32_t nsid, uint64_t lba) const;
  // what a Read returns: the written block, else the drive's pattern
  uint8_t block_byte(uint32_t nsid, uint64_t lba, uint32_t offset) const;
  void clear_media() { media_.clear(); }
  const std::vector<std::string>& errors() const { return errors_; }

  uint64_t commands_fetched = 0;
  uint64_t commands_completed = 0;
  uint64_t bytes_written = 0;
  uint64_t aborts_received = 0;
  uint64_t slverr_responses = 0;
  uint64_t aborts_completed = 0;
  uint64_t cqes_dropped = 0;
  uint64_t source_reads = 0;
  uint64_t source_read_errors = 0;  // reads with at least one error beat
  uint64_t source_bytes = 0;        // bytes of reads answered OKAY
  uint64_t blocks_written = 0;
  uint64_t sgl_commands = 0;         // PSDT 01 commands fetched
  uint64_t list_probes = 0;          // PRP list reads of PSDT 01 commands, answered
  uint64_t list_probes_refused = 0;  // of which SLVERR with zero data
  uint64_t list_probes_live = 0;     // of which answered before the command's completion entry was posted
  unsigned max_reads_outstanding = 0;
  unsigned max_aborts_outstanding = 0;
  unsigned aborts_outstanding() const { return aborts_outstanding_; }
  unsigned sq_tail() const { return sq_tail_; }
  unsigned cq_head() const { return cq_head_; }
  unsigned admin_sq_tail() const { return asq_tail_; }
  unsigned admin_cq_head() const { return acq_head_; }
  size_t in_flight() const { return commands_.size(); }
  // CIDs of I/O commands fetched and not completed
  std::vector<uint16_t> open_cids() const {
    std::vector<uint16_t> cids;
    for (const auto& entry : commands_)
      if (!entry.second.admin) cids.push_back(entry.second.sqe.cid());
    return cids;
  }
  // commands the bridge has placed in the SQ and the drive has not completed
  unsigned outstanding() const {
    return static_cast<unsigned>(commands_fetched - commands_completed) +
           (sq_tail_ + config_.sq_depth - sq_fetch_) % config_.sq_depth + fetches_in_io_;
  }
  uint64_t doorbell_writes = 0;
  // admin SQ tail doorbells taken, and the drive's reads of its admin SQ
  uint64_t admin_sq_doorbells = 0;
  uint64_t admin_sq_reads = 0;
  uint64_t admin_sq_reads_refused = 0;

 private:
  enum class Stage { list, wait, data, reading, cqe, done };
  struct Command {
    Sqe sqe;
    bool admin = false;
    Stage stage = Stage::wait;
    uint64_t fetch_cycle = 0;
    uint64_t due = 0;
    uint16_t status = 0;
    bool write_data = true;
    bool aborted = false;
    bool drop_cqe = false;
    unsigned cqe_delay = 0;
    uint64_t cqe_due = 0;
    uint32_t dw0 = 0;
    std::vector<uint64_t> pages;  // aperture address of each memory page
    unsigned list_reads = 0;
    unsigned reads_pending = 0;
    bool read_failed = false;
    std::vector<uint8_t> buffer;  // NVMe Write data as read
  };

  struct SourceRead {
    uint64_t serial = 0;
    uint64_t address = 0;
    unsigned bytes = 0;
    uint64_t offset = 0;  // within the transfer
  };

  void error(const std::string& what);
  void fetch();
  void start(Command& command);
  void read_list(uint64_t serial);
  void probe_list(const Sqe& sqe);
  void write_data(Command& command);
  void read_data(uint64_t serial);
  void issue_reads();
  void source_done(uint64_t serial, const SourceRead& read, const std::vector<Beat>& beats);
  void watch(LinkWrite& write, uint64_t epoch);
  bool post_cqe(Command& command);
  void handle_admin(Command& command);
  uint64_t transfer_bytes(const Sqe& sqe) const;

  Link& link_;
  DriveConfig config_;
  std::mt19937_64 rng_;
  std::vector<std::string> errors_;
  bool silent_ = false;
  bool hold_cqes_ = false;
  unsigned duplicate_ = 0;
  unsigned stale_ = 0;
  struct Injection {
    uint16_t status;
    bool write_data;
  };
  std::deque<Injection> injections_;

  // queue state
  unsigned sq_tail_ = 0;
  unsigned sq_fetch_ = 0;  // next entry to read
  unsigned sq_head_ = 0;   // entries consumed, reported as SQHD
  unsigned fetches_ = 0;
  unsigned fetches_in_io_ = 0;  // I/O entries in SQE reads not yet answered
  unsigned cq_tail_ = 0;
  unsigned cq_head_ = 0;
  bool cq_phase_ = true;
  unsigned asq_tail_ = 0;
  unsigned asq_fetch_ = 0;
  unsigned asq_head_ = 0;
  unsigned acq_tail_ = 0;
  unsigned acq_head_ = 0;
  bool acq_phase_ = true;
  unsigned aborts_outstanding_ = 0;
  uint64_t epoch_ = 0;  // bumps on reset so late callbacks are dropped

  uint64_t serial_ = 0;
  std::map<uint64_t, Command> commands_;  // by arrival order
  std::deque<SourceRead> read_queue_;
  unsigned reads_out_ = 0;
  std::map<std::pair<uint32_t, uint64_t>, std::vector<uint8_t>> media_;  // by nsid and LBA
};

}  // namespace vgd
