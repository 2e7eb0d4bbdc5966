#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <optional>
#include <string>
#include <tuple>
#include <vector>

#include "ref_model.h"

namespace vgd {

// Takes what the outside models saw and checks it against the reference
// model's predictions. Byte counts are per destination byte, so a request of
// n bytes costs 2n bytes of memory here.
class Scoreboard {
 public:
  using RequestId = unsigned;

  explicit Scoreboard(RefModel& model) : model_(model) {}

  void set_failure_handler(std::function<void(const std::string&)> handler) { on_failure_ = std::move(handler); }
  const std::vector<std::string>& errors() const { return errors_; }
  uint64_t checks() const { return checks_; }

  // stimulus: call when the descriptor is written to the ring, before its doorbell
  RequestId expect(unsigned ring, const Descriptor& descriptor, uint64_t cycle);
  const Prediction& prediction(RequestId id) const { return requests_.at(id).prediction; }

  // the test lets data be discarded for replay (cold pages, faults), so the
  // request may end REPLAY_EXHAUSTED with bytes missing
  void allow_replay(RequestId id) { requests_.at(id).replay_allowed = true; }

  // after the agent moved a page, the bytes of open requests may land at either
  // frame, and so may those of requests predicted later, until the invalidation
  // completes (the agent fails any write to the old frame after that)
  void remapped(uint32_t pasid, uint64_t va);
  void remapped(uint32_t pasid, uint64_t va, uint64_t old_pa, uint64_t bytes);
  // the host changed the 4 KiB page holding va and its invalidation has
  // completed: records still due on that page are predicted again from the
  // page table and its page-request answers, and earlier frames are dropped
  void record_page_changed(uint32_t pasid, uint64_t va);

  // drive side, reported by the drive models
  void sqe_fetched(unsigned drive, const uint8_t* sqe, uint64_t cycle);
  void prp_list_read(unsigned drive, uint64_t address, const uint8_t* data, unsigned bytes, uint64_t cycle);
  // I/O CQ entries only; status_field is dword 3 bits [31:17]. An entry is
  // taken when the bridge accepts its last beat and posted at its B.
  void cqe_taken(unsigned drive, uint16_t cid, uint16_t status_field, uint64_t cycle);
  void cqe_posted(unsigned drive, uint16_t cid, uint16_t status_field, uint64_t cycle);

  // one inbound write burst as the drive sent it, flattened; enables[i] != 0 for
  // each byte with its strobe set; resp is the B the drive received
  void inbound_write(unsigned drive, uint64_t address, const uint8_t* data, const uint8_t* enables, unsigned bytes,
                     uint8_t resp, uint64_t cycle);

  // the beats of one read of a data window, each with its own resp, as the drive got them
  struct SourceBeat {
    std::array<uint8_t, 128> data{};
    uint8_t resp = 0;
  };
  void source_read(unsigned drive, uint64_t address, const std::vector<SourceBeat>& beats, uint64_t cycle);
  // a range of pages that only WRITE requests of this PASID read, so it needs read permission alone
  bool source_page(uint32_t pasid, uint64_t va, uint64_t bytes = 4096) const;

  // backdoor views of the outside models, set by the environment
  std::function<uint8_t(Port port, uint64_t pa)> memory_byte;
  std::function<bool(unsigned drive, uint32_t nsid, uint64_t lba, uint32_t offset, uint8_t& value)> media_byte;
  uint64_t source_beats_checked() const { return source_beats_checked_; }
  uint64_t source_beats_discarded() const { return source_beats_discarded_; }

  // memory side, reported by the memory models at the B handshake
  void memory_write(Port port, bool translated, uint64_t address, const uint8_t* data, const uint8_t* enables,
                    unsigned bytes, uint64_t aw_cycle, uint64_t b_cycle);
  // a write answered SLVERR or DECERR, of which only a record write matters, as it halts its ring
  void memory_write_refused(Port port, uint64_t address, const uint8_t* data, const uint8_t* enables, unsigned bytes,
                            uint64_t aw_cycle, uint64_t b_cycle);
  // a descriptor read of the ring answered with an error, which halts the ring
  void descriptor_read_refused(unsigned ring, uint64_t cycle);

  // every cycle, the sampled irq_group outputs; IRQ_STATUS clears by the test
  void irq_sampled(uint8_t groups, uint64_t cycle);
  void irq_cleared(unsigned ring, uint64_t cycle);
  // reset clears IRQ_STATUS, so interrupts still due are not raised
  void reset_asserted();

  // the test read a halt from ring STATUS
  void ring_halted(unsigned ring, uint8_t cause, uint64_t cycle);
  // the test read IRQ_STATUS_LO (word 0) or IRQ_STATUS_HI (word 1)
  void irq_status_read(unsigned word, uint32_t value, uint64_t cycle);

  // end of test: every request ended as predicted, every byte landed, doorbells caught up
  void finish(uint64_t cycle);

  // told of every request with a scatter-gather list that gets to its walk, so
  // that the memory models can check its segment reads
  std::function<void(RequestId id, const Prediction& prediction)> on_walk;
  // walker cases of the requests whose record matched, counted per case
  const std::array<uint64_t, kCaseCount>& sgl_cases() const { return sgl_cases_; }
  // SQEs with an SGL data pointer (PSDT 01) checked
  uint64_t sgl_pointer_sqes() const { return sgl_pointer_sqes_; }

  // a replayed command may write bytes that its first issue already landed
  bool rewrite_expected(uint64_t pa) const;
  uint64_t replays_seen() const { return replays_seen_; }

  // earlier frames of va after the agent moved its page, latest move last
  std::vector<uint64_t> old_frames(uint32_t pasid, uint64_t va) const;

  // virtual address of an inbound data byte of a live command, 0 when none
  uint64_t inbound_va(uint64_t address) const;

  bool done(RequestId id) const { return requests_.at(id).completed; }
  // cycle in which a drive first fetched a command of the request, 0 for none
  uint64_t first_fetch(RequestId id) const { return requests_.at(id).first_fetch; }
  size_t open_requests() const;
  uint64_t records_seen() const { return records_seen_; }
  uint64_t bytes_landed() const { return bytes_landed_; }

  // cycles allowed between a record's B (or a halt) and its irq_group bit
  unsigned irq_latency = 16;

 private:
  struct CommandState {
    bool bound = false;
    unsigned tag = 0;
    unsigned generation = 0;
    bool cqe = false;
    bool cqe_taken = false;  // the bridge has the entry, its B may not have arrived
    uint16_t status = 0;
    uint64_t cqe_order = 0;
    unsigned issues = 0;
    bool discarded = false;  // a source beat of this issue came back as an error or as zero data
  };

  struct Request {
    Prediction prediction;
    uint64_t expected_at = 0;
    bool replay_allowed = false;
    bool completed = false;
    bool halted = false;
    uint64_t record_aw = 0;
    uint64_t record_b = 0;
    uint64_t last_data_b = 0;
    std::vector<CommandState> commands;
    std::vector<uint8_t> accepted;  // per destination byte
    std::vector<uint8_t> landed;
    std::vector<bool> covered;      // the byte lies in a command, not in a Bit Bucket
    std::vector<int16_t> source;  // WRITE requests: last checked value read per byte, -1 for none
    bool success = false;
    uint64_t first_fetch = 0;
  };

  struct Live {
    RequestId request = 0;
    size_t command = 0;
    unsigned generation = 0;
  };

  struct Frame {
    RequestId request = 0;
    uint64_t request_offset = 0;
    uint64_t bytes = 0;
    Port port = Port::kMem;
  };

  struct Move {
    uint32_t pasid = 0;
    uint64_t va = 0;
    uint64_t old_pa = 0;
    uint64_t bytes = 0;
  };

  struct IrqEvent {
    unsigned ring = 0;
    uint64_t cycle = 0;
  };

  // a halt caused by a response at a master port rather than by a descriptor
  struct SeenHalt {
    uint8_t cause = kHaltNone;
    uint64_t cycle = 0;
  };

  void set_irq_status(unsigned ring, uint64_t cycle);

  void fail(const std::string& what);
  bool source_value(uint32_t pasid, uint64_t va, uint8_t value) const;
  void check_media(Request& request, RequestId id);
  bool check(bool condition, const std::string& what);
  void add_frame(uint64_t pa, const Frame& frame);
  std::optional<Frame> frame_of(uint64_t pa, uint64_t* offset) const;
  void record_written(Port port, uint64_t address, const uint8_t* data, const uint8_t* enables, unsigned bytes,
                      uint64_t aw_cycle, uint64_t b_cycle, bool refused = false);
  void doorbell_written(uint64_t address, const uint8_t* data, const uint8_t* enables, unsigned bytes);
  void check_record(Request& request, const Record& record, RequestId id);
  Record expected_record(const Request& request) const;
  const CommandState* first_failure(const Request& request) const;
  bool command_done(const Request& request) const;
  bool bind_replay(unsigned drive, uint32_t nsid, uint64_t slba, unsigned tag, unsigned generation,
                   const std::string& where);

  RefModel& model_;
  std::function<void(const std::string&)> on_failure_;
  std::vector<std::string> errors_;
  uint64_t checks_ = 0;

  std::vector<Request> requests_;
  std::map<unsigned, Live> live_;                // by tag
  std::map<uint64_t, Frame> frames_;             // by physical start
  std::map<uint64_t, std::vector<RequestId>> record_targets_;  // by physical address
  std::array<uint64_t, kNumDrives> sq_commands_{};
  std::array<uint64_t, kNumDrives> cq_entries_{};
  std::array<std::optional<uint16_t>, kNumDrives> sq_doorbell_{};
  std::array<std::optional<uint16_t>, kNumDrives> cq_doorbell_{};
  std::map<std::tuple<unsigned, uint32_t, uint64_t>, std::vector<std::pair<RequestId, size_t>>> unbound_;
  std::map<std::tuple<unsigned, uint32_t, uint64_t>, std::vector<std::pair<RequestId, size_t>>> bound_;
  uint64_t replays_seen_ = 0;
  uint64_t cqe_order_ = 0;
  uint64_t records_seen_ = 0;
  uint64_t bytes_landed_ = 0;
  uint64_t source_beats_checked_ = 0;
  uint64_t source_beats_discarded_ = 0;
  std::array<uint64_t, kCaseCount> sgl_cases_{};
  uint64_t sgl_pointer_sqes_ = 0;

  std::vector<Move> moves_;
  std::vector<IrqEvent> irq_expected_;  // record B or halt not yet seen on irq_group
  std::array<bool, kNumRings> irq_status_{};
  std::array<uint64_t, kNumRings> irq_status_since_{};
  std::array<uint64_t, kNumRings> irq_status_cleared_{};
  std::array<std::vector<SeenHalt>, kNumRings> seen_halts_{};
  std::array<uint64_t, 8> irq_cleared_at_{};
  std::array<unsigned, 8> halts_pending_{};  // predicted halts not yet read back, per group
  uint8_t irq_last_ = 0;
};

}  // namespace vgd
