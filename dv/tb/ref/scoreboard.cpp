#include "scoreboard.h"

#include <algorithm>
#include <stdexcept>

#include "hex.h"

namespace vgd {

namespace {

uint64_t little(const uint8_t* bytes, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) value |= static_cast<uint64_t>(bytes[i]) << (8 * i);
  return value;
}

constexpr uint8_t kOkay = 0;
constexpr uint8_t kSlverr = 2;
constexpr unsigned kSourceBeatBytes = 128;
constexpr uint8_t kDecerr = 3;
constexpr uint64_t kApertureBytes = 1ULL << 27;
constexpr uint16_t kDnr = 1u << 14;  // in the 15-bit status field

}  // namespace

void Scoreboard::fail(const std::string& what) {
  errors_.push_back(what);
  if (on_failure_) {
    on_failure_(what);
    return;
  }
  throw std::runtime_error("scoreboard: " + what);
}

bool Scoreboard::check(bool condition, const std::string& what) {
  ++checks_;
  if (!condition) fail(what);
  return condition;
}

// stimulus

Scoreboard::RequestId Scoreboard::expect(unsigned ring, const Descriptor& descriptor, uint64_t cycle) {
  const RequestId id = static_cast<RequestId>(requests_.size());
  Request request;
  request.prediction = model_.predict(ring, descriptor);
  request.expected_at = cycle;
  request.commands.resize(request.prediction.commands.size());
  request.accepted.assign(request.prediction.extent, 0);
  request.landed.assign(request.prediction.extent, 0);
  request.covered.assign(request.prediction.extent, false);
  for (const Command& command : request.prediction.commands)
    std::fill_n(request.covered.begin() + static_cast<std::ptrdiff_t>(command.request_offset), command.length, true);
  if (request.prediction.write) request.source.assign(request.prediction.extent, -1);
  requests_.push_back(std::move(request));

  // a WRITE request's placements are its source, which nothing may write
  const Prediction& p = requests_.back().prediction;
  for (const Placement& placement : p.placements)
    if (!p.write) add_frame(placement.pa, Frame{id, placement.request_offset, placement.bytes, placement.port});
  for (size_t i = 0; i < p.commands.size(); ++i) {
    const Command& command = p.commands[i];
    unbound_[{command.drive, command.nsid, command.slba}].push_back({id, i});
  }
  if (p.record) record_targets_[p.record_pa].push_back(id);
  if (p.halt != kHaltNone) ++halts_pending_[p.group];

  // earlier frames of moved pages
  for (const Move& move : moves_) {
    if (move.pasid == p.descriptor.pasid && !p.write) {
      for (const Placement& placement : p.placements) {
        const uint64_t start = std::max(placement.va, move.va);
        const uint64_t end = std::min(placement.va + placement.bytes, move.va + move.bytes);
        if (start >= end) continue;
        const uint64_t pa = move.old_pa + (start - move.va);
        add_frame(pa, Frame{id, placement.request_offset + (start - placement.va), end - start, model_.route(pa)});
      }
    }
    if (p.record && model_.setup().rings[p.ring].pasid == move.pasid && p.descriptor.cpl_va - move.va < move.bytes)
      record_targets_[move.old_pa + (p.descriptor.cpl_va - move.va)].push_back(id);
  }
  if (p.sgl && !p.segment_beats.empty() && on_walk) on_walk(id, p);
  return id;
}

void Scoreboard::add_frame(uint64_t pa, const Frame& frame) { frames_[pa] = frame; }

std::optional<Scoreboard::Frame> Scoreboard::frame_of(uint64_t pa, uint64_t* offset) const {
  auto it = frames_.upper_bound(pa);
  if (it == frames_.begin()) return std::nullopt;
  --it;
  if (pa - it->first >= it->second.bytes) return std::nullopt;
  *offset = pa - it->first;
  return it->second;
}

void Scoreboard::remapped(uint32_t pasid, uint64_t va, uint64_t old_pa, uint64_t bytes) {
  moves_.push_back(Move{pasid, va, old_pa, bytes});
  remapped(pasid, va);
}

void Scoreboard::remapped(uint32_t pasid, uint64_t va) {
  const Translation now = model_.pages().translate(pasid, va);
  if (!now.usable_for_write()) return;

  for (RequestId id = 0; id < requests_.size(); ++id) {
    Request& request = requests_[id];
    if (request.completed) continue;
    const Prediction& p = request.prediction;

    if (p.descriptor.pasid == pasid && !p.write) {
      for (const Placement& placement : p.placements) {
        const uint64_t start = std::max(placement.va, now.page_va);
        const uint64_t end = std::min(placement.va + placement.bytes, now.page_end());
        if (start >= end) continue;
        add_frame(now.physical(start),
                  Frame{id, placement.request_offset + (start - placement.va), end - start, model_.route(now.physical(start))});
      }
    }
    if (p.record && model_.setup().rings[p.ring].pasid == pasid && now.page_va <= p.descriptor.cpl_va &&
        p.descriptor.cpl_va < now.page_end())
      record_targets_[now.physical(p.descriptor.cpl_va)].push_back(id);
  }
}

void Scoreboard::record_page_changed(uint32_t pasid, uint64_t va) {
  for (RequestId id = 0; id < requests_.size(); ++id) {
    Request& request = requests_[id];
    Prediction& p = request.prediction;
    if (request.completed || !p.consumed || (p.halt != kHaltNone && p.halt != kHaltRecordFault)) continue;
    if (model_.setup().rings[p.ring].pasid != pasid || (p.descriptor.cpl_va >> 12) != (va >> 12)) continue;

    for (auto& [address, targets] : record_targets_)
      targets.erase(std::remove(targets.begin(), targets.end(), id), targets.end());
    if (p.halt != kHaltNone) --halts_pending_[p.group];
    model_.place_record(p);
    if (p.record) record_targets_[p.record_pa].push_back(id);
    if (p.halt != kHaltNone) ++halts_pending_[p.group];
  }
}

// drive side

void Scoreboard::sqe_fetched(unsigned drive, const uint8_t* sqe, uint64_t cycle) {
  const uint32_t dword0 = static_cast<uint32_t>(little(sqe, 4));
  const unsigned cid = dword0 >> 16;
  const unsigned tag = cid & (kNumTags - 1);
  const unsigned generation = cid >> 10;
  const uint32_t nsid = static_cast<uint32_t>(little(sqe + 4, 4));
  const uint64_t prp1 = little(sqe + 24, 8);
  const uint64_t prp2 = little(sqe + 32, 8);
  const uint64_t slba = little(sqe + 40, 8);
  const uint32_t blocks = static_cast<uint32_t>(little(sqe + 48, 2)) + 1;
  const std::string where = "drive " + std::to_string(drive) + " tag " + std::to_string(tag) + ": ";

  // dword 0: opcode as the descriptor's, PSDT by FORMAT[24], no fused operation
  const bool sgl_pointer = drive < kNumDrives && model_.setup().drives[drive].sgl_pointers;
  auto check_opcode = [&](const Request& request) {
    const unsigned want = (request.prediction.write ? kOpcodeWrite : kOpcodeRead) | (sgl_pointer ? 0x4000u : 0u);
    check((dword0 & 0xffff) == want,
          where + "SQE dword 0 low half " + hex(dword0 & 0xffff) + ", want " + hex(want) +
              (sgl_pointer ? " (PSDT 01, FORMAT[24] set)" : " (PSDT 0)"));
  };
  // PRP1 and PRP2, or one Data Block descriptor of the command's whole range
  auto check_pointer = [&](const Command& command, const std::string& what) {
    const uint64_t want1 = command.prp1(model_.setup(), tag);
    check(prp1 == want1, where + what + "PRP1 " + hex(prp1) + ", want " + hex(want1));
    if (!sgl_pointer) {
      const uint64_t want2 = command.prp2(model_.setup(), tag);
      check(prp2 == want2, where + what + "PRP2 " + hex(prp2) + ", want " + hex(want2));
      return;
    }
    ++sgl_pointer_sqes_;
    const uint32_t length = static_cast<uint32_t>(little(sqe + 32, 4));
    const uint32_t dword9 = static_cast<uint32_t>(little(sqe + 36, 4));
    check(length == command.length,
          where + what + "SGL Data Block length " + std::to_string(length) + ", want " + std::to_string(command.length));
    check(dword9 == 0, where + what + "SGL dword 9 " + hex(dword9) + ", want zero (Data Block, sub-type address)");
  };
  bool zero = true;
  for (unsigned i = 8; i < 24; ++i) zero = zero && sqe[i] == 0;
  for (unsigned i = 50; i < 64; ++i) zero = zero && sqe[i] == 0;
  check(zero, where + "SQE reserved dwords not zero");

  auto bucket = unbound_.find({drive, nsid, slba});
  if (bucket == unbound_.end() || bucket->second.empty()) {
    if (bind_replay(drive, nsid, slba, tag, generation, where)) {
      const Live& live = live_[tag];
      check_opcode(requests_[live.request]);
      const Command& command = requests_[live.request].prediction.commands[live.command];
      check(blocks == command.blocks, where + "replay SQE blocks " + std::to_string(blocks) + ", want " +
                                          std::to_string(command.blocks));
      check_pointer(command, "replay ");
      return;
    }
    fail(where + "SQE for nsid " + std::to_string(nsid) + " slba " + hex(slba) + " matches no predicted command");
    return;
  }
  const auto [id, index] = bucket->second.front();
  bucket->second.erase(bucket->second.begin());
  if (bucket->second.empty()) unbound_.erase(bucket);
  bound_[{drive, nsid, slba}].push_back({id, index});

  Request& request = requests_[id];
  const Command& command = request.prediction.commands[index];
  check_opcode(request);
  check(blocks == command.blocks,
        where + "SQE blocks " + std::to_string(blocks) + ", want " + std::to_string(command.blocks));
  check_pointer(command, "");
  if (tag >= kControlTagFirst)
    check(command.window_offset() + command.length <= kWindowBytes / 2,
          where + "control tag given a command reaching the upper half of its window");

  auto live = live_.find(tag);
  if (live != live_.end()) {
    const CommandState& old = requests_[live->second.request].commands[live->second.command];
    check(old.cqe || old.cqe_taken, where + "tag reused before its command's completion entry");
  }
  live_[tag] = Live{id, index, generation};

  CommandState& state = request.commands[index];
  if (request.first_fetch == 0) request.first_fetch = cycle;
  state.bound = true;
  state.tag = tag;
  state.generation = generation;
  state.issues = 1;
  ++sq_commands_[drive];
}

// a replay is the same command again on its tag with the next generation, once
// the first issue is done. Every byte the first issue landed was accepted, and
// the counts restart so that the last issue must land exactly what it was given.
bool Scoreboard::bind_replay(unsigned drive, uint32_t nsid, uint64_t slba, unsigned tag, unsigned generation,
                             const std::string& where) {
  auto bucket = bound_.find({drive, nsid, slba});
  if (bucket == bound_.end()) return false;
  for (const auto& [id, index] : bucket->second) {
    Request& request = requests_[id];
    CommandState& state = request.commands[index];
    if (request.completed || state.tag != tag) continue;
    const std::string at = where + "replay of request " + std::to_string(id) + " command " + std::to_string(index) + ": ";
    check(state.cqe || state.cqe_taken, at + "re-issued before its completion entry");

    // replay causes seen from outside: a retryable status, or accepted bytes
    // that never landed (discarded for a mark or answered with an error B)
    const bool retryable = state.status != 0 && (state.status & kDnr) == 0;
    bool lost = false;
    const Command& issued = request.prediction.commands[index];
    for (uint64_t offset = issued.request_offset; offset < issued.request_offset + issued.length; ++offset)
      lost = lost || request.landed[offset] < request.accepted[offset];
    lost = lost || state.discarded;
    check(retryable || lost || request.replay_allowed,
          at + "re-issued after status " + hex(state.status) + " with every accepted byte landed");
    check(generation == ((state.generation + 1) & 63),
          at + "generation " + std::to_string(generation) + ", want " + std::to_string((state.generation + 1) & 63));
    const Command& command = request.prediction.commands[index];
    for (uint64_t offset = command.request_offset; offset < command.request_offset + command.length; ++offset) {
      if (request.landed[offset] > request.accepted[offset]) {
        fail(at + "byte " + hex(offset) + " landed " + std::to_string(request.landed[offset]) + " times, accepted " +
             std::to_string(request.accepted[offset]));
        break;
      }
      request.landed[offset] = 0;
      request.accepted[offset] = 0;
    }
    state.generation = generation;
    state.cqe = false;
    state.cqe_taken = false;
    state.status = 0;
    state.discarded = false;
    if (request.prediction.write)
      std::fill(request.source.begin() + static_cast<std::ptrdiff_t>(command.request_offset),
                request.source.begin() + static_cast<std::ptrdiff_t>(command.request_offset + command.length), -1);
    state.issues++;
    live_[tag] = Live{id, index, generation};
    ++sq_commands_[drive];
    ++replays_seen_;
    return true;
  }
  return false;
}

uint64_t Scoreboard::inbound_va(uint64_t address) const {
  const uint64_t offset = address - model_.setup().aperture;
  if (offset >= kApertureBytes) return 0;
  auto live = live_.find(static_cast<unsigned>(offset >> 17));
  if (live == live_.end()) return 0;
  const Command& command = requests_[live->second.request].prediction.commands[live->second.command];
  const uint64_t within = offset & (kWindowBytes - 1);
  if (within < command.window_offset() || within >= command.window_offset() + command.length) return 0;
  return command.va + (within - command.window_offset());
}

std::vector<uint64_t> Scoreboard::old_frames(uint32_t pasid, uint64_t va) const {
  std::vector<uint64_t> frames;
  for (const Move& move : moves_)
    if (move.pasid == pasid && va - move.va < move.bytes) frames.push_back(move.old_pa + (va - move.va));
  return frames;
}

bool Scoreboard::rewrite_expected(uint64_t pa) const {
  uint64_t within = 0;
  const std::optional<Frame> frame = frame_of(pa, &within);
  if (!frame) return false;
  const Request& request = requests_[frame->request];
  const uint64_t offset = frame->request_offset + within;
  for (size_t i = 0; i < request.commands.size(); ++i) {
    const Command& command = request.prediction.commands[i];
    if (offset - command.request_offset < command.length) return request.commands[i].issues > 1;
  }
  return false;
}

void Scoreboard::prp_list_read(unsigned drive, uint64_t address, const uint8_t* data, unsigned bytes, uint64_t cycle) {
  (void)cycle;
  const BridgeSetup& setup = model_.setup();
  for (unsigned i = 0; i + 8 <= bytes; i += 8) {
    const uint64_t offset = address + i - setup.aperture;
    const unsigned window = static_cast<unsigned>(offset >> 17);
    const uint64_t chunk = offset & (kWindowBytes - 1);
    if (!check(window >= kControlTagFirst && chunk >= 0x18000,
               "drive " + std::to_string(drive) + " PRP list read at " + hex(address + i) + " outside the list chunks"))
      return;
    const unsigned tag = (window - kControlTagFirst) * 128 + static_cast<unsigned>((chunk - 0x18000) / 256);
    const unsigned entry = static_cast<unsigned>(((chunk - 0x18000) % 256) / 8);
    auto live = live_.find(tag);
    if (!check(live != live_.end(), "PRP list of tag " + std::to_string(tag) + " read with no command bound"))
      return;
    const Command& command = requests_[live->second.request].prediction.commands[live->second.command];
    const uint64_t want = command.prp_list(setup, tag)[entry];
    const uint64_t seen = little(data + i, 8);
    check(seen == want, "tag " + std::to_string(tag) + " PRP list entry " + std::to_string(entry) + " " + hex(seen) +
                            ", want " + hex(want));
  }
}

// The record and the tag's next command may come before the entry's B when
// the drive holds BREADY low, so they are checked against the taken entry.
// Data writes are checked at their own B, which comes before the entry's B,
// so the command stays open for them until the entry is posted.
void Scoreboard::cqe_taken(unsigned drive, uint16_t cid, uint16_t status_field, uint64_t cycle) {
  (void)drive;
  (void)cycle;
  auto live = live_.find(cid & (kNumTags - 1));
  if (live == live_.end() || live->second.generation != static_cast<unsigned>(cid >> 10)) return;  // stale
  CommandState& state = requests_[live->second.request].commands[live->second.command];
  if (state.cqe || state.cqe_taken) return;  // duplicate
  state.cqe_taken = true;
  state.status = status_field;
  state.cqe_order = ++cqe_order_;
}

void Scoreboard::cqe_posted(unsigned drive, uint16_t cid, uint16_t status_field, uint64_t cycle) {
  (void)cycle;
  ++cq_entries_[drive];
  auto live = live_.find(cid & (kNumTags - 1));
  if (live == live_.end() || live->second.generation != static_cast<unsigned>(cid >> 10)) return;  // stale
  CommandState& state = requests_[live->second.request].commands[live->second.command];
  if (state.cqe) return;  // duplicate
  state.cqe = true;
  if (state.cqe_taken) return;
  state.status = status_field;
  state.cqe_order = ++cqe_order_;
}

void Scoreboard::inbound_write(unsigned drive, uint64_t address, const uint8_t* data, const uint8_t* enables,
                               unsigned bytes, uint8_t resp, uint64_t cycle) {
  (void)cycle;
  const BridgeSetup& setup = model_.setup();
  const std::string where = "inbound write " + hex(address) + " from drive " + std::to_string(drive) + ": ";

  if (address - setup.aperture >= kApertureBytes) {
    check(resp == kDecerr, where + "outside the aperture answered " + std::to_string(resp) + ", want DECERR");
    return;
  }
  const uint64_t offset = address - setup.aperture;
  const unsigned tag = static_cast<unsigned>(offset >> 17);
  const uint32_t window_offset = static_cast<uint32_t>(offset & (kWindowBytes - 1));
  if (tag >= kControlTagFirst && window_offset >= kWindowBytes / 2) return;  // queue chunk, seen through cqe_posted

  auto live = live_.find(tag);
  const Command* command = nullptr;
  Request* request = nullptr;
  if (live != live_.end()) {
    request = &requests_[live->second.request];
    command = &request->prediction.commands[live->second.command];
    const CommandState& state = request->commands[live->second.command];
    const bool in_range = window_offset >= command->window_offset() &&
                          window_offset + bytes <= command->window_offset() + command->length;
    if (command->drive != drive || !in_range || state.cqe) command = nullptr;
  }

  if (command == nullptr) {
    check(resp != kOkay, where + "no live command of this drive covers it, answered OKAY");
    return;
  }
  if (request->prediction.write) {
    check(resp == kSlverr, where + "write to a WRITE command's data window answered " + std::to_string(resp) +
                               ", want SLVERR");
    return;
  }
  if (!check(resp == kOkay, where + "data for a live command answered " + std::to_string(resp))) return;

  for (unsigned i = 0; i < bytes; ++i) {
    if (enables[i] == 0) continue;
    const uint64_t request_offset = command->request_offset + (window_offset + i - command->window_offset());
    const uint8_t want = request->prediction.value(request_offset);
    if (data[i] != want) {
      fail(where + "drive model sent byte " + hex(data[i]) + " at request offset " + hex(request_offset) +
           ", the drive contents are " + hex(want));
      return;
    }
    uint8_t& count = request->accepted[request_offset];
    if (count < 255) ++count;
  }
}

// source reads

bool Scoreboard::source_value(uint32_t pasid, uint64_t va, uint8_t value) const {
  if (!memory_byte) return false;
  const Translation now = model_.pages().translate(pasid, va);
  if (now.usable_for_read() && memory_byte(model_.route(now.physical(va)), now.physical(va)) == value) return true;
  // a page moved while its reads were in flight may still be read at its old frame
  for (const Move& move : moves_) {
    if (move.pasid != pasid || va - move.va >= move.bytes) continue;
    const uint64_t pa = move.old_pa + (va - move.va);
    if (memory_byte(model_.route(pa), pa) == value) return true;
  }
  return false;
}

void Scoreboard::source_read(unsigned drive, uint64_t address, const std::vector<SourceBeat>& beats, uint64_t cycle) {
  (void)cycle;
  const BridgeSetup& setup = model_.setup();
  const std::string where = "source read " + hex(address) + " by drive " + std::to_string(drive) + ": ";
  auto zero = [](const SourceBeat& beat) {
    return std::all_of(beat.data.begin(), beat.data.end(), [](uint8_t b) { return b == 0; });
  };
  auto refused = [&](const std::string& why, uint8_t want) {
    for (size_t n = 0; n < beats.size(); ++n)
      if (!check(beats[n].resp == want && zero(beats[n]),
                 where + why + ", beat " + std::to_string(n) + " answered " + std::to_string(beats[n].resp) +
                     (zero(beats[n]) ? "" : " with data") + ", want " + std::to_string(want) + " and zero data"))
        return;
  };

  const uint64_t offset = address - setup.aperture;
  if (offset >= kApertureBytes) {
    refused("outside the aperture", kDecerr);
    return;
  }
  const unsigned tag = static_cast<unsigned>(offset >> 17);
  const uint32_t window_offset = static_cast<uint32_t>(offset & (kWindowBytes - 1));
  const uint64_t bytes = uint64_t{kSourceBeatBytes} * beats.size();
  auto live = live_.find(tag);
  if (live == live_.end()) {
    refused("no live command", kSlverr);
    return;
  }
  Request& request = requests_[live->second.request];
  const Command& command = request.prediction.commands[live->second.command];
  CommandState& state = request.commands[live->second.command];
  const bool in_range = window_offset >= command.window_offset() &&
                        window_offset + bytes <= command.window_offset() + command.length;
  if (command.drive != drive || state.cqe || !request.prediction.write || !in_range || window_offset % 128 != 0) {
    refused("not a read the Source reads table allows", kSlverr);
    return;
  }

  for (size_t n = 0; n < beats.size(); ++n) {
    const SourceBeat& beat = beats[n];
    const uint64_t first = command.request_offset + (window_offset + kSourceBeatBytes * n - command.window_offset());
    const std::string at = where + "request offset " + hex(first) + ": ";
    ++source_beats_checked_;
    if (beat.resp != kOkay) {
      check(beat.resp == kSlverr && zero(beat), at + "error beat answered " + std::to_string(beat.resp) +
                                                    (zero(beat) ? "" : " with data") + ", want SLVERR with zero data");
      state.discarded = true;
      ++source_beats_discarded_;
      continue;
    }
    const uint64_t beat_va = command.va + (window_offset + kSourceBeatBytes * n - command.window_offset());
    bool matches = true;
    for (unsigned i = 0; i < kSourceBeatBytes && matches; ++i)
      matches = source_value(request.prediction.descriptor.pasid, beat_va + i, beat.data[i]);
    if (!matches && zero(beat)) {
      // a beat of a command marked for replay
      state.discarded = true;
      ++source_beats_discarded_;
      continue;
    }
    if (!matches) {
      for (unsigned i = 0; i < kSourceBeatBytes; ++i) {
        const uint64_t va = beat_va + i;
        if (source_value(request.prediction.descriptor.pasid, va, beat.data[i])) continue;
        fail(at + "byte " + std::to_string(i) + " (va " + hex(va) + ") read as " + hex(beat.data[i]) +
             ", which the source holds under no translation of its page");
        return;
      }
    }
    for (unsigned i = 0; i < kSourceBeatBytes; ++i) request.source[first + i] = beat.data[i];
  }
}

bool Scoreboard::source_page(uint32_t pasid, uint64_t va, uint64_t bytes) const {
  const uint64_t page = va & ~0xfffULL;
  const uint64_t page_end = va + bytes;
  bool source = false;
  for (const Request& request : requests_) {
    const Prediction& p = request.prediction;
    // a request predicted to fault still asks for its pages, so its whole range counts
    const uint64_t length = p.bytes != 0 ? p.bytes : (uint64_t{p.descriptor.nlb} + 1) << p.lba_shift;
    if (p.descriptor.pasid != pasid || p.halt == kHaltCplFault || !p.consumed) continue;
    if (p.sgl) {
      for (const Placement& placement : p.placements) {
        if (page_end <= (placement.va & ~0xfffULL) || page >= placement.va + placement.bytes) continue;
        if (!p.write) return false;
        source = true;
      }
      continue;
    }
    if (p.expected.detail != 0) continue;
    const uint64_t start = p.descriptor.dst_va & ~0xfffULL;
    const uint64_t end = p.descriptor.dst_va + length;
    if (page_end <= start || page >= end) continue;
    if (!p.write) return false;
    source = true;
  }
  return source;
}

// every block of a successful WRITE request holds what the bridge returned for it
void Scoreboard::check_media(Request& request, RequestId id) {
  const Prediction& p = request.prediction;
  const std::string where = "request " + std::to_string(id) + " WRITE SUCCESS: ";
  if (!check(static_cast<bool>(media_byte), where + "no view of the drive's media")) return;
  for (uint64_t offset = 0; offset < p.bytes; ++offset) {
    const uint64_t lba = p.descriptor.slba + (offset >> p.lba_shift);
    const uint32_t within = static_cast<uint32_t>(offset & ((1ULL << p.lba_shift) - 1));
    uint8_t value = 0;
    const bool written = media_byte(p.descriptor.drive, p.descriptor.nsid, lba, within, value);
    const int16_t read = request.source[offset];
    if (!written || read < 0 || value != read) {
      fail(where + "byte " + hex(offset) + " (lba " + hex(lba) + ") " +
           (!written ? "never written to the drive" :
            read < 0 ? "never read with data in the command's last issue" :
                       "holds " + hex(value) + " on the drive, the source read gave " + hex(static_cast<uint8_t>(read))));
      return;
    }
  }
  ++checks_;
}

// memory side

void Scoreboard::memory_write(Port port, bool translated, uint64_t address, const uint8_t* data,
                              const uint8_t* enables, unsigned bytes, uint64_t aw_cycle, uint64_t b_cycle) {
  const std::string where = std::string(port_name(port)) + " write " + hex(address) + ": ";
  if (port == Port::kUp && !translated) {
    doorbell_written(address, data, enables, bytes);
    return;
  }

  // a record is one 16-byte write to a predicted record address
  for (unsigned i = 0; i < bytes; i += 16) {
    if (enables[i] == 0 || record_targets_.count(address + i) == 0) continue;
    record_written(port, address + i, data + i, enables + i, std::min(16U, bytes - i), aw_cycle, b_cycle);
    return;
  }

  for (unsigned i = 0; i < bytes; ++i) {
    if (enables[i] == 0) continue;
    uint64_t within = 0;
    const std::optional<Frame> frame = frame_of(address + i, &within);
    if (!frame) {
      fail(where + "byte at " + hex(address + i) + " belongs to no request");
      return;
    }
    Request& request = requests_[frame->request];
    const uint64_t request_offset = frame->request_offset + within;
    const std::string at = where + "request " + std::to_string(frame->request) + " offset " + hex(request_offset) + ": ";

    if (!check(frame->port == port, at + "sent to the wrong port")) return;
    if (!check(!request.completed, at + "data acknowledged after the request's record")) return;
    const uint8_t want = request.prediction.value(request_offset);
    if (!check(data[i] == want, at + "value " + hex(data[i]) + ", want " + hex(want))) return;

    // a drive learns of acceptance from its B, which may lag the write to memory, so landed
    // and accepted counts are compared at the end of the test
    uint8_t& landed = request.landed[request_offset];
    if (landed < 255) ++landed;
    request.last_data_b = std::max(request.last_data_b, b_cycle);
    ++bytes_landed_;
  }
}

const Scoreboard::CommandState* Scoreboard::first_failure(const Request& request) const {
  const CommandState* first = nullptr;
  for (const CommandState& state : request.commands)
    if ((state.cqe || state.cqe_taken) && state.status != 0 && (first == nullptr || state.cqe_order < first->cqe_order))
      first = &state;
  return first;
}

Record Scoreboard::expected_record(const Request& request) const {
  Record record = request.prediction.expected;
  if (record.status == kInvalid || (request.prediction.sgl && record.status != kSuccess)) return record;
  if (const CommandState* failure = first_failure(request)) {
    record.status = kDriveError;
    record.nvme_status = static_cast<uint16_t>(failure->status & 0x7fff);
  }
  return record;
}

void Scoreboard::check_record(Request& request, const Record& record, RequestId id) {
  const Prediction& p = request.prediction;
  const std::string where =
      "request " + std::to_string(id) + (p.write ? " (WRITE, " : " (READ, ") + std::to_string(p.commands.size()) +
      " commands, " + std::to_string(request.commands.empty() ? 0 : request.commands.front().issues) +
      " issues of the first) record: ";
  const Record want = expected_record(request);

  // statuses the specification leaves to timing
  bool accepted = record == want;
  if (!accepted && want.status == kDriveError && p.expected.status == kTranslationFault) {
    Record fault = want;
    fault.status = kTranslationFault;
    fault.nvme_status = 0;
    accepted = record == fault;
  }
  // a list error and a failing command or a faulting data page race
  for (const Record& other : p.alternatives) accepted = accepted || record == other;
  if (!accepted && p.sgl && want.status != kSuccess) {
    if (const CommandState* failure = first_failure(request)) {
      Record drive_error = want;
      drive_error.status = kDriveError;
      drive_error.detail = 0;
      drive_error.nvme_status = static_cast<uint16_t>(failure->status & 0x7fff);
      accepted = record == drive_error;
    }
  }
  if (!accepted && request.replay_allowed && want.status != kInvalid) {
    Record replay = want;
    replay.status = kReplayExhausted;
    replay.nvme_status = 0;
    accepted = record == replay;
  }
  check(accepted, where + "seen " + record.text() + ", want " + want.text());

  std::string unbound;
  for (size_t i = 0; i < p.required_commands; ++i)
    if (!request.commands[i].bound) unbound += (unbound.empty() ? "" : ", ") + std::to_string(i);
  check(unbound.empty(), where + record.text() + " written with commands " + unbound + " of " +
                             std::to_string(request.commands.size()) + " never submitted");
  for (size_t i = 0; i < request.commands.size(); ++i)
    check(!request.commands[i].bound || request.commands[i].cqe || request.commands[i].cqe_taken,
          where + "written before command " + std::to_string(i) + "'s completion entry");

  // commands that were never submitted may not come after the record
  for (size_t i = p.required_commands; i < request.commands.size(); ++i) {
    if (request.commands[i].bound) continue;
    const Command& command = p.commands[i];
    auto bucket = unbound_.find({command.drive, command.nsid, command.slba});
    if (bucket == unbound_.end()) continue;
    auto& list = bucket->second;
    list.erase(std::remove(list.begin(), list.end(), std::make_pair(id, i)), list.end());
    if (list.empty()) unbound_.erase(bucket);
  }

  request.success = record.status == kSuccess;
  if (p.write && request.success) check_media(request, id);
  if (accepted && p.sgl)
    for (unsigned c = 0; c < kCaseCount; ++c) sgl_cases_[c] += p.cases[c] ? 1 : 0;
}

void Scoreboard::memory_write_refused(Port port, uint64_t address, const uint8_t* data, const uint8_t* enables,
                                      unsigned bytes, uint64_t aw_cycle, uint64_t b_cycle) {
  for (unsigned i = 0; i < bytes; i += 16) {
    if (enables[i] == 0 || record_targets_.count(address + i) == 0) continue;
    record_written(port, address + i, data + i, enables + i, std::min(16U, bytes - i), aw_cycle, b_cycle, true);
    return;
  }
}

void Scoreboard::descriptor_read_refused(unsigned ring, uint64_t cycle) {
  seen_halts_[ring].push_back(SeenHalt{kHaltFetchError, cycle});
  set_irq_status(ring, cycle);
  irq_expected_.push_back(IrqEvent{ring, cycle});
}

void Scoreboard::record_written(Port port, uint64_t address, const uint8_t* data, const uint8_t* enables,
                                unsigned bytes, uint64_t aw_cycle, uint64_t b_cycle, bool refused) {
  const std::string where = std::string(port_name(port)) + " record at " + hex(address) + ": ";
  bool whole = bytes == 16;
  for (unsigned i = 0; i < bytes; ++i) whole = whole && enables[i] != 0;
  check(whole, where + "not one whole 16-byte write");
  if (bytes < 16) return;

  const Record record = Record::parse(data);
  std::vector<RequestId>& targets = record_targets_[address];
  RequestId id = 0;
  bool found = false;
  for (RequestId candidate : targets) {
    if (!requests_[candidate].completed && requests_[candidate].prediction.expected.cpl_tag == record.cpl_tag) {
      id = candidate;
      found = true;
      break;
    }
  }
  if (!check(found, where + "no open request with cpl_tag " + std::to_string(record.cpl_tag) + " (a second record?)"))
    return;

  Request& request = requests_[id];
  check(port == request.prediction.record_port || request.prediction.record_pa != address,
        where + "sent to the wrong port");
  check(request.last_data_b < aw_cycle, where + "AW in cycle " + std::to_string(aw_cycle) +
                                            " before the last data B in cycle " + std::to_string(request.last_data_b));
  check_record(request, record, id);
  request.completed = true;
  request.record_aw = aw_cycle;
  request.record_b = b_cycle;
  ++records_seen_;

  // a refused record raises no interrupt of its own, but its RECORD_ERROR halt
  // sets the ring's bit whatever the interrupt enable
  const unsigned ring = request.prediction.ring;
  if (refused) seen_halts_[ring].push_back(SeenHalt{kHaltRecordError, b_cycle});
  if (request.prediction.interrupt || refused) {
    set_irq_status(ring, b_cycle);
    irq_expected_.push_back(IrqEvent{ring, b_cycle});
  }
}

void Scoreboard::set_irq_status(unsigned ring, uint64_t cycle) {
  if (!irq_status_[ring]) irq_status_since_[ring] = cycle;
  irq_status_[ring] = true;
}

void Scoreboard::doorbell_written(uint64_t address, const uint8_t* data, const uint8_t* enables, unsigned bytes) {
  const BridgeSetup& setup = model_.setup();
  for (unsigned drive = 0; drive < kNumDrives; ++drive) {
    const DriveSetup& d = setup.drives[drive];
    const uint64_t targets[] = {d.sq_doorbell, d.cq_doorbell, d.asq_doorbell, d.acq_doorbell};
    for (unsigned kind = 0; kind < 4; ++kind) {
      const uint64_t offset = targets[kind] - address;
      if (!d.enabled || offset >= bytes || offset + 4 > bytes) continue;
      const bool whole = enables[offset] && enables[offset + 1] && enables[offset + 2] && enables[offset + 3];
      check(whole, "doorbell " + hex(targets[kind]) + " written without all four byte enables");
      const uint16_t value = static_cast<uint16_t>(little(data + offset, 2));
      std::optional<uint16_t>* last = kind == 0 ? &sq_doorbell_[drive] : kind == 1 ? &cq_doorbell_[drive] : nullptr;
      if (last != nullptr) {
        check(value != last->value_or(0), "doorbell " + hex(targets[kind]) + " written again with the same index " +
                                              std::to_string(value));
        check(value < d.depth, "doorbell " + hex(targets[kind]) + " index " + std::to_string(value) +
                                   " beyond the queue depth");
        *last = value;
      }
      return;
    }
  }
  fail("untranslated m_up write to " + hex(address) + " is no doorbell");
}

// interrupts and halts

void Scoreboard::irq_sampled(uint8_t groups, uint64_t cycle) {
  for (unsigned group = 0; group < 8; ++group) {
    if (((groups >> group) & 1) == 0) continue;
    bool allowed = cycle <= irq_cleared_at_[group] + irq_latency;
    for (unsigned ring = group * 8; ring < group * 8 + 8; ++ring) allowed = allowed || irq_status_[ring];
    allowed = allowed || halts_pending_[group] != 0;
    if (((irq_last_ >> group) & 1) == 0)
      check(allowed, "irq_group[" + std::to_string(group) + "] rose in cycle " + std::to_string(cycle) +
                         " with no record or halt to report");
  }

  for (auto it = irq_expected_.begin(); it != irq_expected_.end();) {
    const unsigned group = it->ring / 8;
    if ((groups >> group) & 1) {
      it = irq_expected_.erase(it);
    } else if (cycle > it->cycle + irq_latency) {
      fail("irq_group[" + std::to_string(group) + "] still low " + std::to_string(cycle - it->cycle) +
           " cycles after ring " + std::to_string(it->ring) + "'s record or halt");
      it = irq_expected_.erase(it);
    } else {
      ++it;
    }
  }
  irq_last_ = groups;
}

void Scoreboard::reset_asserted() {
  irq_expected_.clear();
  irq_status_.fill(false);
  halts_pending_.fill(0);
}

void Scoreboard::irq_cleared(unsigned ring, uint64_t cycle) {
  irq_status_[ring] = false;
  irq_cleared_at_[ring / 8] = cycle;
  irq_status_cleared_[ring] = cycle;
}

// a bit set by an event more than irq_latency cycles before the read must read
// one, and a bit may read one only for an event not yet cleared, or one cleared
// within irq_latency cycles of the read.
void Scoreboard::irq_status_read(unsigned word, uint32_t value, uint64_t cycle) {
  for (unsigned bit = 0; bit < 32; ++bit) {
    const unsigned ring = 32 * word + bit;
    const bool set = (value >> bit) & 1;
    const std::string where = "IRQ_STATUS bit of ring " + std::to_string(ring) + " read " + (set ? "1" : "0");
    if (irq_status_[ring] && irq_status_since_[ring] + irq_latency < cycle)
      check(set, where + ", but its record or halt came in cycle " + std::to_string(irq_status_since_[ring]));
    if (set && !irq_status_[ring]) {
      bool pending = halts_pending_[ring / 8] != 0 || irq_status_cleared_[ring] + irq_latency >= cycle;
      check(pending, where + " with no record or halt to report");
    }
  }
}

void Scoreboard::ring_halted(unsigned ring, uint8_t cause, uint64_t cycle) {
  // a halt seen at a master port comes first, as the first halt names the cause
  std::vector<SeenHalt>& seen = seen_halts_[ring];
  if (!seen.empty()) {
    check(cause == seen.front().cause, "ring " + std::to_string(ring) + " halted with cause " + std::to_string(cause) +
                                           ", want " + std::to_string(seen.front().cause) + " from the response in cycle " +
                                           std::to_string(seen.front().cycle));
    seen.clear();
    return;
  }
  for (Request& request : requests_) {
    if (request.prediction.ring != ring || request.completed || request.prediction.halt == kHaltNone) continue;
    check(cause == request.prediction.halt, "ring " + std::to_string(ring) + " halted with cause " +
                                                std::to_string(cause) + ", want " +
                                                std::to_string(request.prediction.halt));
    request.completed = true;
    request.halted = true;
    --halts_pending_[request.prediction.group];
    set_irq_status(ring, cycle);
    irq_expected_.push_back(IrqEvent{ring, cycle});
    return;
  }
  fail("ring " + std::to_string(ring) + " halted with cause " + std::to_string(cause) + " that no request predicts");
}

size_t Scoreboard::open_requests() const {
  size_t count = 0;
  for (const Request& request : requests_) count += request.completed ? 0 : 1;
  return count;
}

void Scoreboard::finish(uint64_t cycle) {
  (void)cycle;
  for (RequestId id = 0; id < requests_.size(); ++id) {
    const Request& request = requests_[id];
    const Prediction& p = request.prediction;
    const std::string what = "request " + std::to_string(id) + " (ring " + std::to_string(p.ring) + ", cpl_tag " +
                             std::to_string(p.descriptor.cpl_tag) + ")";
    if (p.waits_for_page)
      check(!request.completed && !request.halted,
            what + " ended, but a page it needs is answered with success and too little permission, or not at "
                   "all with PRG_TIMEOUT 0, so it should still wait");
    else if (p.halt != kHaltNone)
      check(request.halted, what + " should have halted its ring with cause " + std::to_string(p.halt));
    else
      check(request.completed, what + " never wrote its record");

    // every byte lands no more often than it was accepted, and exactly so for a success
    for (uint64_t offset = 0; offset < request.landed.size() && !p.write; ++offset) {
      if (!request.covered[offset]) continue;
      const bool over = request.landed[offset] > request.accepted[offset];
      const bool short_of = request.success &&
                            (request.accepted[offset] == 0 || request.landed[offset] != request.accepted[offset]);
      if (over || short_of) {
        fail(what + (request.success ? " SUCCESS" : "") + " with byte " + hex(offset) + " accepted " +
             std::to_string(request.accepted[offset]) + " times and landed " +
             std::to_string(request.landed[offset]) + " times");
        break;
      }
    }
  }
  check(unbound_.empty(), std::to_string(unbound_.size()) + " predicted commands were never fetched");
  for (unsigned ring = 0; ring < kNumRings; ++ring)
    if (!seen_halts_[ring].empty())
      check(false, "ring " + std::to_string(ring) + " should have halted with cause " +
                       std::to_string(seen_halts_[ring].front().cause) + " after the error response in cycle " +
                       std::to_string(seen_halts_[ring].front().cycle));

  const BridgeSetup& setup = model_.setup();
  for (unsigned drive = 0; drive < kNumDrives; ++drive) {
    const unsigned depth = setup.drives[drive].depth;
    if (sq_commands_[drive] != 0)
      check(sq_doorbell_[drive].value_or(0) == sq_commands_[drive] % depth,
            "drive " + std::to_string(drive) + " last SQ doorbell " + std::to_string(sq_doorbell_[drive].value_or(0)) +
                ", want " + std::to_string(sq_commands_[drive] % depth));
    if (cq_entries_[drive] != 0)
      check(cq_doorbell_[drive].value_or(0) == cq_entries_[drive] % depth,
            "drive " + std::to_string(drive) + " last CQ doorbell " + std::to_string(cq_doorbell_[drive].value_or(0)) +
                ", want " + std::to_string(cq_entries_[drive] % depth));
  }
  check(irq_expected_.empty(), std::to_string(irq_expected_.size()) + " interrupts never seen");

  for (unsigned c = 0; c < kCaseCount; ++c)
    if (sgl_cases_[c] != 0)
      std::printf("COVER sgl.%s %llu\n", sgl_case_name(c), static_cast<unsigned long long>(sgl_cases_[c]));
  if (sgl_pointer_sqes_ != 0)
    std::printf("COVER sgl.pointer_sqe %llu\n", static_cast<unsigned long long>(sgl_pointer_sqes_));
}

}  // namespace vgd
