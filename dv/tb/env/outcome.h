#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <tuple>
#include <vector>

#include "../ref/ref_model.h"

namespace vgd {

class Env;
class Driver;
struct MemWrite;
struct Sqe;

// Follows requests through replay and recovery from outside the bridge. It
// logs every submission of every command, the completion entries the bridge
// took, the Aborts the drives fetched, each byte that landed and each record
// write, and checks them against what a test expects. The scoreboard is
// detached while it runs, because it predicts one submission per command.
class Outcomes {
 public:
  Outcomes(Env& env, Driver& driver);
  ~Outcomes();

  struct Attempt {
    unsigned tag = 0;
    unsigned generation = 0;
    uint64_t fetch_cycle = 0;
    bool cqe = false;
    uint16_t status = 0;
    uint64_t cqe_cycle = 0;
    bool aborted = false;
    uint64_t abort_cycle = 0;
  };

  struct Abort {
    unsigned drive = 0;
    uint16_t cid = 0;
    uint16_t target = 0;
    uint64_t cycle = 0;
    unsigned request = ~0u;
    size_t command = 0;
  };

  struct Tracked {
    unsigned ring = 0;
    unsigned drive = 0;
    std::vector<std::vector<Attempt>> commands;
    std::vector<Record> allowed;  // empty: the reference model's record
    unsigned records = 0;
    Record record;
    uint64_t record_cycle = 0;
    std::vector<uint8_t> landed;
  };

  // stimulus through the driver, tracked from the descriptor on
  unsigned post(unsigned ring, const Descriptor& descriptor);
  unsigned submit(unsigned ring, const Descriptor& descriptor);
  const std::vector<unsigned>& ids() const { return ids_; }

  // expectations; a record must equal one of the allowed ones
  Record record_with(unsigned id, uint8_t status, uint16_t nvme_status = 0) const;
  void expect(unsigned id, uint8_t status, uint16_t nvme_status = 0);
  void allow(unsigned id, uint8_t status, uint16_t nvme_status = 0);
  // a request's commands are submitted again at most limit times in all
  void set_replay_limit(unsigned limit) { replay_limit_ = limit; }

  // which submission of which command a fetched SQE is; false if none
  bool locate(unsigned drive, const Sqe& sqe, unsigned& id, size_t& command, unsigned& attempt) const;

  bool done(unsigned id) const { return tracked_.at(id).records > 0; }
  void wait(const std::vector<unsigned>& ids, uint64_t max_cycles);
  void wait_all(uint64_t max_cycles) { wait(ids_, max_cycles); }
  const Tracked& request(unsigned id) const { return tracked_.at(id); }
  unsigned attempts(unsigned id, size_t command = 0) const {
    return static_cast<unsigned>(tracked_.at(id).commands.at(command).size());
  }
  // the record and each command's submissions, for failure messages
  std::string summary(unsigned id) const;
  const std::vector<Abort>& aborts() const { return aborts_; }
  unsigned aborts_of(unsigned drive) const;
  uint64_t stray_writes() const { return stray_writes_; }

  // called for every fetched I/O SQE once it is logged
  std::function<void(unsigned drive, const Sqe& sqe, unsigned id, size_t command, unsigned attempt)> on_submission;

  // end of test: outside models quiet, then every record, byte and count checked
  void finish(uint64_t max_cycles = 300'000);

 private:
  void fetched(unsigned drive, const Sqe& sqe, uint64_t cycle);
  void cqe_taken(unsigned drive, uint16_t cid, uint16_t status);
  void abort_fetched(unsigned drive, const Sqe& sqe, uint64_t cycle);
  void memory_ack(Port port, const MemWrite& write);
  void record_written(unsigned id, const uint8_t* bytes, uint64_t cycle);
  void fail(const std::string& what);

  Env& env_;
  Driver& driver_;
  std::vector<unsigned> ids_;
  std::map<unsigned, Tracked> tracked_;
  std::map<std::tuple<unsigned, uint32_t, uint64_t>, std::vector<std::pair<unsigned, size_t>>> by_lba_;
  struct Live {
    unsigned request = 0;
    size_t command = 0;
  };
  std::map<std::pair<unsigned, unsigned>, Live> by_cid_;  // (drive, cid)
  struct Frame {
    unsigned request = 0;
    uint64_t request_offset = 0;
    uint64_t bytes = 0;
    Port port = Port::kMem;
  };
  std::map<uint64_t, Frame> frames_;
  std::map<uint64_t, unsigned> records_;  // by physical address
  std::vector<Abort> aborts_;
  unsigned replay_limit_ = 4;
  uint64_t stray_writes_ = 0;
};

}  // namespace vgd
