#include "drive.h"

#include <algorithm>
#include <cstdio>
#include <limits>

#include "pattern.h"

namespace vgd {

uint32_t Sqe::dword(unsigned n) const {
  return uint32_t{raw[4 * n]} | (uint32_t{raw[4 * n + 1]} << 8) | (uint32_t{raw[4 * n + 2]} << 16) |
         (uint32_t{raw[4 * n + 3]} << 24);
}

uint64_t Sqe::qword(unsigned byte_offset) const {
  return uint64_t{dword(byte_offset / 4)} | (uint64_t{dword(byte_offset / 4 + 1)} << 32);
}

void Sqe::set_dword(unsigned n, uint32_t value) {
  for (unsigned i = 0; i < 4; ++i) raw[4 * n + i] = static_cast<uint8_t>(value >> (8 * i));
}

std::array<uint8_t, 16> Cqe::bytes() const {
  std::array<uint8_t, 16> b{};
  uint32_t dw[4] = {dw0, 0, uint32_t{sq_head} | (uint32_t{sq_id} << 16),
                    uint32_t{cid} | (phase ? 1u << 16 : 0) | (uint32_t{status} << 17)};
  for (unsigned n = 0; n < 4; ++n)
    for (unsigned i = 0; i < 4; ++i) b[4 * n + i] = static_cast<uint8_t>(dw[n] >> (8 * i));
  return b;
}

Drive::Drive(const uint64_t& cycle, Link& link, DriveConfig config, uint64_t seed)
    : ClockedModel(cycle), link_(link), config_(config), rng_(seed) {}

void Drive::error(const std::string& what) {
  char prefix[48];
  std::snprintf(prefix, sizeof prefix, "[%llu] drive %u: ", static_cast<unsigned long long>(cycle), config_.index);
  errors_.push_back(prefix + what);
}

void Drive::reset() {
  sq_tail_ = sq_fetch_ = sq_head_ = fetches_ = fetches_in_io_ = 0;
  cq_tail_ = cq_head_ = 0;
  cq_phase_ = true;
  asq_tail_ = asq_fetch_ = asq_head_ = 0;
  acq_tail_ = acq_head_ = 0;
  acq_phase_ = true;
  aborts_outstanding_ = 0;
  commands_.clear();
  injections_.clear();
  read_queue_.clear();
  reads_out_ = 0;
  duplicate_ = stale_ = 0;
  ++epoch_;
}

bool Drive::idle() const {
  if (silent_) return true;
  return commands_.empty() && fetches_ == 0 && sq_fetch_ == sq_tail_ && asq_fetch_ == asq_tail_;
}

void Drive::stop() {
  silent_ = true;
  link_.drop(config_.index);
}

void Drive::controller_reset() {
  link_.drop(config_.index);
  reset();
}

void Drive::read_aperture(uint64_t address, unsigned beats,
                          std::function<void(const std::vector<Beat>&, uint8_t)> done) {
  LinkRead read;
  read.address = address;
  read.len = static_cast<uint8_t>(beats - 1);
  read.size = 7;
  read.user = config_.requester;
  read.done = std::move(done);
  link_.post_read(config_.index, std::move(read));
}

void Drive::write_aperture(uint64_t address, unsigned bytes, uint8_t fill, std::function<void(uint8_t)> done) {
  LinkWrite write = Link::make_write(address, bytes, config_.requester, [fill](unsigned offset) {
    return static_cast<uint8_t>(fill ^ offset);
  });
  write.done = std::move(done);
  link_.post_write(config_.index, std::move(write));
}

void Drive::unsolicited_admin_cqe(uint16_t cid) {
  Command command;
  command.admin = true;
  command.sqe.set_dword(0, uint32_t{cid} << 16);
  command.stage = Stage::cqe;
  commands_[++serial_] = command;
}

void Drive::post_extra_cqe(uint16_t cid) {
  Cqe cqe;
  cqe.sq_head = static_cast<uint16_t>(sq_head_);
  cqe.sq_id = config_.io_queue_id;
  cqe.cid = cid;
  cqe.phase = cq_phase_;
  auto bytes = cqe.bytes();
  LinkWrite write = Link::make_write(config_.cq_base + uint64_t{cq_tail_} * 16, 16, config_.requester,
                                     [&](unsigned offset) { return bytes[offset]; });
  write.payload = false;
  watch(write, epoch_);
  uint64_t epoch = epoch_;
  auto acknowledged = std::move(write.done);
  write.done = [this, cqe, epoch, acknowledged](uint8_t resp) {
    acknowledged(resp);
    if (epoch == epoch_ && on_cqe) on_cqe(cqe);
  };
  link_.post_write(config_.index, std::move(write));
  cq_tail_ = (cq_tail_ + 1) % config_.cq_depth;
  if (cq_tail_ == 0) cq_phase_ = !cq_phase_;
}

void Drive::inject_status(uint16_t status, unsigned count, bool write_data) {
  for (unsigned i = 0; i < count; ++i) injections_.push_back({status, write_data});
}

void Drive::doorbell(uint64_t offset, uint32_t value) {
  ++doorbell_writes;
  uint64_t index = (offset - 0x1000) / 4;
  unsigned qid = static_cast<unsigned>(index / 2);
  bool head = index & 1;
  if (qid == 0) {
    unsigned depth = head ? config_.acq_depth : config_.asq_depth;
    if (value >= depth) error("admin doorbell value " + std::to_string(value) + " out of range");
    if (head) {
      acq_head_ = value % depth;
    } else {
      ++admin_sq_doorbells;
      asq_tail_ = value % depth;
    }
  } else if (qid == config_.io_queue_id) {
    unsigned depth = head ? config_.cq_depth : config_.sq_depth;
    if (value >= depth) error("doorbell value " + std::to_string(value) + " out of range");
    if (head)
      cq_head_ = value % depth;
    else
      sq_tail_ = value % depth;
  } else {
    error("doorbell for queue " + std::to_string(qid));
  }
}

uint64_t Drive::transfer_bytes(const Sqe& sqe) const { return uint64_t{sqe.nlb() + 1} << config_.lba_shift; }

void Drive::fetch() {
  if (fetch_paused) return;
  // one read per batch of entries, never past the tail, the queue end or a 512-byte line
  auto issue = [&](bool admin, uint64_t base, unsigned& next, unsigned tail, unsigned depth) {
    unsigned available = (tail + depth - next) % depth;
    unsigned count = std::min({available, std::max(1u, config_.fetch_batch), depth - next, 8 - (next % 8)});
    uint64_t address = base + uint64_t{next} * 64;
    next = (next + count) % depth;
    ++fetches_;
    if (admin)
      ++admin_sq_reads;
    else
      fetches_in_io_ += count;
    LinkRead read;
    read.address = address;
    read.len = static_cast<uint8_t>(((address % kBeatBytes) + 64 * count - 1) / kBeatBytes);
    read.size = 7;
    read.user = config_.requester;
    uint64_t epoch = epoch_;
    read.done = [this, admin, address, count, epoch](const std::vector<Beat>& beats, uint8_t resp) {
      if (epoch != epoch_) return;
      --fetches_;
      if (!admin) fetches_in_io_ -= count;
      if (resp != kRespOkay) {
        ++slverr_responses;
        if (admin) ++admin_sq_reads_refused;
        if (config_.refusals_expected) return;
        char text[80];
        std::snprintf(text, sizeof text, "SQE read at 0x%llx answered %u", static_cast<unsigned long long>(address), resp);
        error(text);
        return;
      }
      for (unsigned k = 0; k < count; ++k) {
        Command command;
        command.admin = admin;
        uint64_t offset = (address % kBeatBytes) + 64 * k;
        std::copy_n(beats[offset / kBeatBytes].data.begin() + offset % kBeatBytes, 64, command.sqe.raw.begin());
        command.fetch_cycle = cycle;
        if (admin)
          asq_head_ = (asq_head_ + 1) % config_.asq_depth;
        else
          sq_head_ = (sq_head_ + 1) % config_.sq_depth;
        if (on_fetch && !admin) on_fetch(command.sqe, cycle);
        if (!admin) ++commands_fetched;
        uint64_t serial = ++serial_;
        auto& stored = commands_[serial] = command;
        if (admin)
          handle_admin(stored);
        else
          start(stored);
        if (stored.stage == Stage::list) read_list(serial);
      }
    };
    link_.post_read(config_.index, std::move(read));
  };

  while (fetches_ < config_.fetch_depth && asq_fetch_ != asq_tail_)
    issue(true, config_.asq_base, asq_fetch_, asq_tail_, config_.asq_depth);
  while (fetches_ < config_.fetch_depth && sq_fetch_ != sq_tail_)
    issue(false, config_.sq_base, sq_fetch_, sq_tail_, config_.sq_depth);
}

void Drive::start(Command& command) {
  const Sqe& sqe = command.sqe;
  command.due = cycle + config_.latency + (config_.latency_jitter ? rng_() % (config_.latency_jitter + 1) : 0);
  command.stage = Stage::wait;

  if (!injections_.empty()) {
    command.status = injections_.front().status;
    command.write_data = injections_.front().write_data;
    injections_.pop_front();
  } else if (status_hook) {
    uint16_t status = 0;
    bool write_data = true;
    if (status_hook(sqe, status, write_data)) {
      command.status = status;
      command.write_data = write_data;
    }
  }
  Fault fault;
  if (fault_hook && fault_hook(sqe, fault)) {
    command.status = fault.status;
    command.write_data = fault.write_data && !fault.hang;
    command.drop_cqe = fault.drop_cqe;
    command.cqe_delay = fault.cqe_delay;
    if (fault.hang) command.due = std::numeric_limits<uint64_t>::max();
  }

  if (sqe.opcode() != kNvmeRead && sqe.opcode() != kNvmeWrite) {
    error("I/O opcode " + std::to_string(sqe.opcode()));
    command.status = nvme_status(0, 0x01, true);
    command.write_data = false;
    return;
  }
  if (sqe.nsid() == 0 || sqe.nsid() > config_.nsid_count) {
    command.status = nvme_status(0, 0x0b, true);
    command.write_data = false;
    return;
  }

  // PSDT 01 (dword 0 bits [15:14]) exactly when FORMAT[24] is set
  const unsigned psdt = (sqe.dword(0) >> 14) & 3;
  const bool sgl = psdt == 1;
  if (psdt > 1 || sgl != config_.sgl_pointers) {
    char text[96];
    std::snprintf(text, sizeof text, "I/O command CID 0x%04x with PSDT %u, FORMAT[24] %s", sqe.cid(), psdt,
                  config_.sgl_pointers ? "set" : "clear");
    error(text);
  }
  uint64_t total = transfer_bytes(sqe);
  uint64_t page = config_.memory_page;
  if (sgl) {
    // one Data Block for the whole range: address, length, identifier 0x00
    ++sgl_commands;
    const uint64_t address = sqe.qword(24);
    const uint32_t length = sqe.dword(8);
    if (length != total || sqe.dword(9) != 0) {
      char text[128];
      std::snprintf(text, sizeof text, "CID 0x%04x SGL Data Block length %u dword 9 0x%08x, want %llu and zero",
                    sqe.cid(), length, sqe.dword(9), static_cast<unsigned long long>(total));
      error(text);
    }
    command.pages.push_back(address);
    for (uint64_t next = (address & ~(page - 1)) + page; next < address + total; next += page)
      command.pages.push_back(next);
    if (config_.probe_prp_list) probe_list(sqe);
    return;
  }

  // memory pages of the transfer from PRP1 and PRP2
  uint64_t first = page - (sqe.prp1() % page);
  command.pages.push_back(sqe.prp1());
  if (total <= first) return;
  if (sqe.prp2() % page != 0 && total <= first + page) error("PRP2 is not page aligned");
  if (total <= first + page) {
    command.pages.push_back(sqe.prp2());
    return;
  }
  if (sqe.prp2() % 8 != 0) error("PRP list pointer is not 8-byte aligned");
  command.stage = Stage::list;
}

// a command with an SGL data pointer has no PRP list, so its tag's list slot is refused
void Drive::probe_list(const Sqe& sqe) {
  const unsigned tag = sqe.cid() & 1023;
  const uint64_t address = config_.aperture + ((uint64_t{1016} + tag / 128) << 17) + 0x18000 + 256ULL * (tag % 128);
  uint64_t epoch = epoch_;
  const uint16_t cid = sqe.cid();
  read_aperture(address, 1, [this, epoch, address, cid](const std::vector<Beat>& beats, uint8_t resp) {
    if (epoch != epoch_) return;
    ++list_probes;
    for (const auto& entry : commands_)
      if (!entry.second.admin && entry.second.sqe.cid() == cid && entry.second.stage != Stage::cqe &&
          entry.second.stage != Stage::done) {
        ++list_probes_live;
        break;
      }
    bool zero = true;
    for (const Beat& beat : beats)
      for (uint8_t byte : beat.data) zero = zero && byte == 0;
    if (resp == kRespSlverr && zero) {
      ++list_probes_refused;
      return;
    }
    char text[128];
    std::snprintf(text, sizeof text, "PRP list read 0x%llx of a PSDT 01 command answered %u%s, want SLVERR",
                  static_cast<unsigned long long>(address), resp, zero ? "" : " with data");
    error(text);
  });
}

void Drive::read_list(uint64_t serial) {
  Command& command = commands_.at(serial);
  const Sqe& sqe = command.sqe;
  uint64_t page = config_.memory_page;
  uint64_t total = transfer_bytes(sqe);
  uint64_t first = page - (sqe.prp1() % page);
  unsigned entries = static_cast<unsigned>((total - first + page - 1) / page);
  uint64_t start = sqe.prp2();
  uint64_t end = start + uint64_t{entries} * 8;
  if ((start / page) != ((end - 1) / page)) error("PRP list crosses a memory page");

  // full-width aligned beats covering the entries
  uint64_t beat_start = start & ~uint64_t{kBeatBytes - 1};
  unsigned beats = static_cast<unsigned>((end - beat_start + kBeatBytes - 1) / kBeatBytes);
  LinkRead read;
  read.address = beat_start;
  read.len = static_cast<uint8_t>(beats - 1);
  read.size = 7;
  read.user = config_.requester;
  uint64_t epoch = epoch_;
  ++command.list_reads;
  read.done = [this, serial, start, entries, beat_start, epoch](const std::vector<Beat>& data, uint8_t resp) {
    if (epoch != epoch_) return;
    auto it = commands_.find(serial);
    if (it == commands_.end()) return;
    Command& c = it->second;
    if (c.stage != Stage::list) return;
    if (resp != kRespOkay) {
      ++slverr_responses;
      c.status = nvme_status(0, 0x06);  // internal error, data not transferred
      c.write_data = false;
      c.stage = Stage::wait;
      return;
    }
    if (on_list_read) {
      std::vector<uint8_t> flat(data.size() * kBeatBytes);
      for (size_t n = 0; n < data.size(); ++n) std::copy(data[n].data.begin(), data[n].data.end(), flat.begin() + n * kBeatBytes);
      on_list_read(beat_start, flat.data(), static_cast<unsigned>(flat.size()));
    }
    for (unsigned e = 0; e < entries; ++e) {
      uint64_t offset = start + 8 * e - beat_start;
      uint64_t value = 0;
      for (unsigned i = 0; i < 8; ++i)
        value |= uint64_t{data[(offset + i) / kBeatBytes].data[(offset + i) % kBeatBytes]} << (8 * i);
      if (value % config_.memory_page != 0) error("PRP list entry is not page aligned");
      c.pages.push_back(value);
    }
    c.stage = Stage::wait;
  };
  link_.post_read(config_.index, std::move(read));
}

void Drive::write_data(Command& command) {
  const Sqe& sqe = command.sqe;
  uint64_t total = transfer_bytes(sqe);
  uint64_t page = config_.memory_page;
  struct Piece {
    uint64_t address;
    unsigned bytes;
    uint64_t offset;
  };
  std::vector<Piece> pieces;
  uint64_t done = 0;
  for (size_t k = 0; k < command.pages.size() && done < total; ++k) {
    uint64_t address = command.pages[k];
    uint64_t segment = std::min<uint64_t>(total - done, page - (address % page));
    uint64_t o = 0;
    while (o < segment) {
      uint64_t a = address + o;
      uint64_t room = std::min<uint64_t>({segment - o, config_.max_burst, 4096 - (a & 4095)});
      uint64_t bytes = room;
      if (config_.random_split && room > 32) {
        bytes = 32 * (1 + rng_() % (room / 32));
        if (bytes > room) bytes = room;
      }
      pieces.push_back({a, static_cast<unsigned>(bytes), done + o});
      o += bytes;
    }
    done += segment;
  }
  if (done < total) error("PRP entries cover less than the transfer");
  if (config_.reorder) std::shuffle(pieces.begin(), pieces.end(), rng_);

  uint32_t nsid = sqe.nsid();
  uint64_t slba = sqe.slba();
  unsigned shift = config_.lba_shift;
  uint64_t epoch = epoch_;
  for (const Piece& piece : pieces) {
    uint64_t base = piece.offset;
    LinkWrite write = Link::make_write(piece.address, piece.bytes, config_.requester, [&](unsigned offset) {
      uint64_t o = base + offset;
      return block_byte(nsid, slba + (o >> shift), static_cast<uint32_t>(o & ((1u << shift) - 1)));
    });
    watch(write, epoch);
    link_.post_write(config_.index, std::move(write));
    bytes_written += piece.bytes;
  }
}

bool Drive::media_byte(uint32_t nsid, uint64_t lba, uint32_t offset, uint8_t& value) const {
  auto it = media_.find({nsid, lba});
  if (it == media_.end() || offset >= it->second.size()) return false;
  value = it->second[offset];
  return true;
}

const std::vector<uint8_t>* Drive::written_block(uint32_t nsid, uint64_t lba) const {
  auto it = media_.find({nsid, lba});
  return it == media_.end() ? nullptr : &it->second;
}

uint8_t Drive::block_byte(uint32_t nsid, uint64_t lba, uint32_t offset) const {
  uint8_t value = 0;
  if (media_byte(nsid, lba, offset, value)) return value;
  return lba_byte(config_.index, nsid, lba, offset);
}

// the source reads of an NVMe Write, cut at memory pages and 4 KiB like the data writes
void Drive::read_data(uint64_t serial) {
  Command& command = commands_.at(serial);
  const Sqe& sqe = command.sqe;
  uint64_t total = transfer_bytes(sqe);
  uint64_t page = config_.memory_page;
  command.buffer.assign(total, 0);
  std::vector<SourceRead> pieces;
  uint64_t done = 0;
  for (size_t k = 0; k < command.pages.size() && done < total; ++k) {
    uint64_t address = command.pages[k];
    uint64_t segment = std::min<uint64_t>(total - done, page - (address % page));
    uint64_t o = 0;
    while (o < segment) {
      uint64_t a = address + o;
      uint64_t size = config_.read_bytes;
      if (config_.mixed_reads) size = 128u << (rng_() % 3);
      if (config_.any_read_beats) size = 128u * (1 + rng_() % 4);
      uint64_t bytes = std::min<uint64_t>({segment - o, size, 4096 - (a & 4095)});
      pieces.push_back({serial, a, static_cast<unsigned>(bytes), done + o});
      o += bytes;
    }
    done += segment;
  }
  if (done < total) error("PRP entries cover less than the transfer");
  if (config_.reorder) std::shuffle(pieces.begin(), pieces.end(), rng_);
  command.reads_pending = static_cast<unsigned>(pieces.size());
  command.read_failed = false;
  for (const SourceRead& piece : pieces) read_queue_.push_back(piece);
}

void Drive::issue_reads() {
  while (reads_out_ < config_.max_reads && !read_queue_.empty()) {
    SourceRead piece = read_queue_.front();
    read_queue_.pop_front();
    unsigned beats = static_cast<unsigned>(((piece.address % kBeatBytes) + piece.bytes + kBeatBytes - 1) / kBeatBytes);
    LinkRead read;
    read.address = piece.address;
    read.len = static_cast<uint8_t>(beats - 1);
    read.size = 7;
    read.user = config_.requester;
    uint64_t epoch = epoch_;
    read.done = [this, piece, epoch](const std::vector<Beat>& data, uint8_t) {
      if (epoch != epoch_) return;
      --reads_out_;
      source_done(piece.serial, piece, data);
    };
    link_.post_read(config_.index, std::move(read));
    if (on_source_issue) on_source_issue(piece.address, beats);
    ++reads_out_;
    ++source_reads;
    max_reads_outstanding = std::max(max_reads_outstanding, reads_out_);
  }
}

// An error beat must carry zero data. The drive keeps the data of a command
// only when every beat came back OKAY, and otherwise ends it with Data
// Transfer Error, which is retryable (DNR clear).
void Drive::source_done(uint64_t serial, const SourceRead& read, const std::vector<Beat>& beats) {
  bool failed = false;
  for (size_t n = 0; n < beats.size(); ++n) {
    const Beat& beat = beats[n];
    if (beat.resp == kRespOkay) continue;
    failed = true;
    bool zero = std::all_of(beat.data.begin(), beat.data.end(), [](uint8_t b) { return b == 0; });
    if (!zero) {
      char text[96];
      std::snprintf(text, sizeof text, "source read 0x%llx beat %zu answered %u with non-zero data",
                    static_cast<unsigned long long>(read.address), n, beat.resp);
      error(text);
    }
  }
  if (failed)
    ++source_read_errors;
  else
    source_bytes += read.bytes;
  if (on_source_read) on_source_read(read.address, beats);

  auto it = commands_.find(serial);
  if (it == commands_.end()) return;
  Command& command = it->second;
  if (command.stage != Stage::reading) return;
  uint64_t beat_base = read.address & ~uint64_t{kBeatBytes - 1};
  for (unsigned i = 0; i < read.bytes; ++i) {
    uint64_t a = read.address + i;
    size_t n = static_cast<size_t>((a - beat_base) / kBeatBytes);
    if (n < beats.size()) command.buffer[read.offset + i] = beats[n].data[a % kBeatBytes];
  }
  command.read_failed = command.read_failed || failed;
  if (--command.reads_pending != 0) return;

  if (command.read_failed) {
    if (command.status == 0) command.status = kStatusTransferError;
  } else {
    unsigned shift = config_.lba_shift;
    uint64_t blocks = command.buffer.size() >> shift;
    for (uint64_t b = 0; b < blocks; ++b) {
      auto first = command.buffer.begin() + static_cast<std::ptrdiff_t>(b << shift);
      media_[{command.sqe.nsid(), command.sqe.slba() + b}].assign(first, first + (1u << shift));
    }
    blocks_written += blocks;
  }
  command.cqe_due = cycle + command.cqe_delay;
  command.stage = Stage::cqe;
}

// report the burst with its response once the B arrives
void Drive::watch(LinkWrite& write, uint64_t epoch) {
  uint64_t address = write.address;
  unsigned bytes = 0;
  std::vector<uint8_t> data;
  std::vector<uint8_t> enables;
  uint64_t beat_base = address & ~uint64_t{kBeatBytes - 1};
  for (size_t n = 0; n < write.beats.size(); ++n)
    for (unsigned i = 0; i < kBeatBytes; ++i) {
      uint64_t a = beat_base + n * kBeatBytes + i;
      if (a < address) continue;
      data.push_back(write.beats[n].data[i]);
      enables.push_back(write.beats[n].lane(i));
    }
  while (!enables.empty() && !enables.back()) {
    enables.pop_back();
    data.pop_back();
  }
  bytes = static_cast<unsigned>(data.size());
  write.done = [this, epoch, address, bytes, data = std::move(data), enables = std::move(enables)](uint8_t resp) {
    if (epoch != epoch_) return;
    if (resp != kRespOkay) ++slverr_responses;
    if (on_write_response) on_write_response(address, data.data(), enables.data(), bytes, resp);
  };
}

bool Drive::post_cqe(Command& command) {
  bool admin = command.admin;
  unsigned depth = admin ? config_.acq_depth : config_.cq_depth;
  unsigned& tail = admin ? acq_tail_ : cq_tail_;
  unsigned head = admin ? acq_head_ : cq_head_;
  bool& phase = admin ? acq_phase_ : cq_phase_;
  uint64_t base = admin ? config_.acq_base : config_.cq_base;
  unsigned extra = (!admin && (duplicate_ || stale_)) ? 1 : 0;
  unsigned used = (tail + depth - head) % depth;
  if (used + 1 + extra > depth - 1) return false;

  Cqe cqe;
  cqe.dw0 = command.dw0;
  cqe.sq_head = static_cast<uint16_t>(admin ? asq_head_ : sq_head_);
  cqe.sq_id = admin ? 0 : config_.io_queue_id;
  cqe.cid = command.sqe.cid();
  cqe.status = command.status;

  auto emit = [&](Cqe entry) {
    entry.phase = phase;
    auto bytes = entry.bytes();
    LinkWrite write = Link::make_write(base + uint64_t{tail} * 16, 16, config_.requester,
                                       [&](unsigned offset) { return bytes[offset]; });
    write.payload = false;
    watch(write, epoch_);
    if (!admin) {
      // the entry counts as taken at its last beat and as posted at its B, after the data ahead of it
      uint64_t epoch = epoch_;
      write.taken = [this, entry, epoch] {
        if (epoch == epoch_ && on_cqe_taken) on_cqe_taken(entry);
      };
      auto acknowledged = std::move(write.done);
      write.done = [this, entry, epoch, acknowledged](uint8_t resp) {
        acknowledged(resp);
        if (epoch == epoch_ && on_cqe) on_cqe(entry);
      };
    }
    link_.post_write(config_.index, std::move(write));
    tail = (tail + 1) % depth;
    if (tail == 0) phase = !phase;
  };
  cqe.phase = phase;
  emit(cqe);
  if (!admin && duplicate_) {
    --duplicate_;
    emit(cqe);
  } else if (!admin && stale_) {
    --stale_;
    Cqe old = cqe;
    old.cid = static_cast<uint16_t>(cqe.cid ^ 0x8000);  // generation moved on
    emit(old);
  }

  if (admin) {
    if (on_admin) on_admin(command.sqe, cqe);
  } else {
    ++commands_completed;
    if (on_complete) on_complete(Completed{command.sqe, cqe, command.fetch_cycle, cycle});
  }
  return true;
}

void Drive::handle_admin(Command& command) {
  command.due = cycle + config_.abort_latency;
  command.stage = Stage::wait;
  if (on_admin_fetch) on_admin_fetch(command.sqe, cycle);
  if (command.sqe.opcode() != kAdminAbort) return;
  ++aborts_received;
  ++aborts_outstanding_;
  max_aborts_outstanding = std::max(max_aborts_outstanding, aborts_outstanding_);
  if (!config_.answer_aborts) command.due = std::numeric_limits<uint64_t>::max();
  if (aborts_outstanding_ > config_.abort_limit + 1) {
    command.status = kStatusAbortLimit;
    command.dw0 = 1;
    command.due = cycle;
  }
}

void Drive::drive(Vvgd_top&) {
  if (silent_) return;
  fetch();
  issue_reads();

  for (auto it = commands_.begin(); it != commands_.end();) {
    Command& command = it->second;
    if (command.stage == Stage::wait && cycle >= command.due && !(hold_data && !command.admin)) {
      if (command.admin) {
        if (command.sqe.opcode() == kAdminAbort && command.status == 0) {
          uint32_t target = command.sqe.dword(10);
          uint16_t sqid = target & 0xffff;
          uint16_t cid = target >> 16;
          command.dw0 = 1;
          for (auto& entry : commands_) {
            Command& victim = entry.second;
            if (victim.admin || victim.sqe.cid() != cid || sqid != config_.io_queue_id) continue;
            if (victim.stage == Stage::cqe || victim.stage == Stage::done || victim.aborted) continue;
            if (!config_.abort_victim) continue;
            command.dw0 = 0;
            victim.aborted = true;
            if (victim.stage != Stage::data) victim.write_data = false;
            victim.status = kStatusAbortRequested;
            victim.drop_cqe = false;
            victim.cqe_due = 0;
            victim.stage = Stage::cqe;
          }
        }
        command.stage = Stage::cqe;
      } else {
        command.stage = Stage::data;
      }
    }
    if (command.stage == Stage::data && command.sqe.opcode() == kNvmeWrite && command.write_data) {
      command.stage = Stage::reading;
      read_data(it->first);
    }
    if (command.stage == Stage::data) {
      if (command.write_data) write_data(command);
      command.cqe_due = cycle + command.cqe_delay;
      command.stage = Stage::cqe;
    }
    if (command.stage == Stage::cqe && command.drop_cqe) {
      ++cqes_dropped;
      ++commands_completed;
      command.stage = Stage::done;
    }
    if (command.stage == Stage::cqe && !(hold_cqes_ && !command.admin) && cycle >= command.cqe_due) {
      if (post_cqe(command)) {
        if (command.admin && command.sqe.opcode() == kAdminAbort) {
          --aborts_outstanding_;
          ++aborts_completed;
        }
        command.stage = Stage::done;
      }
    }
    if (command.stage == Stage::done)
      it = commands_.erase(it);
    else
      ++it;
  }
}

}  // namespace vgd
