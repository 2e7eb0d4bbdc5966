#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "../agent/page_table.h"
#include "../ref/ref_model.h"
#include "env.h"

namespace vgd {

// registers the driver programs
constexpr uint32_t kRegCaps = 0x0004;
constexpr uint32_t kRegCtrl = 0x0008;

inline uint32_t ring_reg(unsigned ring, uint32_t offset) { return 0x1000 + 0x40 * ring + offset; }
inline uint32_t drive_reg(unsigned drive, uint32_t offset) { return 0x3000 + 0x80 * drive + offset; }

struct DriverConfig {
  uint64_t aperture = 0x0000'00f0'0000'0000ULL;
  uint64_t hbm_base = 0x0000'0010'0000'0000ULL;
  uint64_t hbm_limit = 0x0000'0018'0000'0000ULL;
  uint64_t ring_area = 0x0000'0017'0000'0000ULL;  // inside the HBM window, 2 MiB per ring
  uint64_t drive_bars = 0x0000'00e0'0000'0000ULL;  // drive d at + 0x10000 d
  uint8_t drive_mask = 0xff;
  unsigned lba_shift = 9;
  uint32_t ns_count = 4;
  unsigned depth = 128;
  unsigned mdts = 0;
  unsigned abort_limit = 3;
  uint32_t timeout = 0;  // drive TIMEOUT, cycles
  uint16_t requester_base = 0x0100;  // drive d is requester_base + 8 d
  uint8_t sgl_pointer_mask = 0;      // FORMAT[24]: drives given SGL data pointers
};

struct RingConfig {
  unsigned size_log2 = 8;
  uint32_t pasid = 17;
  unsigned weight = 1;
  unsigned credit = 64;
  bool irq = true;
  bool write_head = true;  // false keeps a doorbell written before the setup
};

// queue and recovery settings of one drive, written while it is disabled
struct DriveTuning {
  unsigned depth = 128;
  unsigned abort_limit = 3;
  uint32_t timeout = 0;
};

// The host driver: programs the registers the way software would, lays the
// drives' queues over the aperture, and posts descriptors into ring memory.
class Driver {
 public:
  explicit Driver(Env& env) : env_(env) {}

  void bring_up(const DriverConfig& config = {});
  void enable_drive(unsigned drive);
  void disable_drive(unsigned drive);
  void tune_drive(unsigned drive, const DriveTuning& tuning);
  // FORMAT[24] of a disabled drive
  void set_sgl_pointers(unsigned drive, bool on);
  uint32_t format_value(unsigned drive, unsigned abort_limit) const;
  void setup_ring(unsigned ring, const RingConfig& config = {});
  // the ring's size and the prediction's view of it, with no register access
  void prepare_ring(unsigned ring, const RingConfig& config = {});
  const DriverConfig& config() const { return config_; }

  uint64_t ring_base(unsigned ring) const { return config_.ring_area + uint64_t{ring} * 0x20'0000; }
  uint16_t tail(unsigned ring) const { return tails_[ring]; }

  // writes the descriptor at the ring tail (memory only) and returns the scoreboard's id
  unsigned post(unsigned ring, const Descriptor& descriptor);
  // writes a descriptor over ring index index without moving the tail
  unsigned replace(unsigned ring, uint16_t index, const Descriptor& descriptor);
  void doorbell(unsigned ring);
  // polls ring STATUS until the ring halts, tells the scoreboard, returns the cause
  uint8_t wait_halt(unsigned ring, uint64_t max_cycles);
  void clear_halt(unsigned ring);
  // clears the ring's IRQ_STATUS bit and tells the scoreboard
  void clear_interrupt(unsigned ring);
  // reads IRQ_STATUS_LO and IRQ_STATUS_HI for the scoreboard to check, and returns both
  uint64_t read_irq_status();
  unsigned submit(unsigned ring, const Descriptor& descriptor) {
    unsigned id = post(ring, descriptor);
    doorbell(ring);
    return id;
  }

  // maps [va, va + bytes) page by page onto consecutive frames at pa
  void map(uint32_t pasid, uint64_t va, uint64_t pa, uint64_t bytes, PageSize size);

  bool local(uint64_t pa) const { return pa >= config_.hbm_base && pa < config_.hbm_limit; }

  // wait for the scoreboard to see these requests end
  void wait(const std::vector<unsigned>& ids, uint64_t max_cycles);

  // direct checks through the agent's page table, independent of the scoreboard:
  // every destination byte holds the drive's contents and was written once, and
  // the record is the reference model's
  void check_data(unsigned id, bool once = true);
  void check_media(unsigned id);

  // fills a mapped source range with a pattern of non-zero bytes, through the page table
  void fill_source(uint32_t pasid, uint64_t va, uint64_t bytes, uint32_t seed);
  static uint8_t source_byte(uint32_t seed, uint64_t va);
  void check_record(unsigned id);
  void check_record(unsigned id, const Record& want);

  uint64_t drive_bar(unsigned drive) const { return config_.drive_bars + uint64_t{drive} * 0x10000; }
  uint64_t chunk(unsigned drive) const {
    return config_.aperture + ((uint64_t{1016} + drive) << 17) + 0x10000;
  }

 private:
  Env& env_;
  DriverConfig config_;
  std::array<uint16_t, 64> tails_{};
  std::array<unsigned, 64> sizes_{};
  uint8_t sgl_pointers_ = 0;
};

}  // namespace vgd
