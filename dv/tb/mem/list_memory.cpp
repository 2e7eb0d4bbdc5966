#include "list_memory.h"

#include <algorithm>
#include <cstdio>

#include "hex.h"

namespace vgd {

ListMemory::ListMemory(MemModel& hbm, MemModel& host, const PageTable& pages)
    : hbm_(hbm), host_(host), pages_(pages) {}

void ListMemory::answer_reads() {
  auto respond = [this](uint64_t address) {
    auto frame = frames_.find(address >> 12);
    if (frame == frames_.end()) return kRespOkay;
    return response(frame->second.pasid, frame->second.va + (address & 0xfff));
  };
  hbm_.read_response = respond;
  host_.read_response = respond;
}

void ListMemory::error(uint64_t cycle, const std::string& what) {
  errors_.push_back("[" + std::to_string(cycle) + "] segment read: " + what);
}

void ListMemory::add_page(uint32_t pasid, uint64_t va) {
  const Translation t = pages_.translate(pasid, va);
  const uint64_t page = va & ~uint64_t{0xfff};
  if (t.present) frames_[t.physical(page) >> 12] = Frame{pasid, page};
}

bool ListMemory::list_page(uint32_t pasid, uint64_t va) const {
  const uint64_t page = va & ~uint64_t{0xfff};
  for (const auto& entry : frames_)
    if (entry.second.pasid == pasid && entry.second.va == page) return true;
  return false;
}

void ListMemory::write_bytes(uint32_t pasid, uint64_t va, const uint8_t* bytes, uint64_t count) {
  for (uint64_t i = 0; i < count; ++i) {
    const Translation t = pages_.translate(pasid, va + i);
    if (!t.present) {
      errors_.push_back("list byte at " + hex(va + i) + " written to an unmapped page");
      return;
    }
    const uint64_t pa = t.physical(va + i);
    memory_of(pa).store().fill(pa, bytes + i, 1);
  }
}

void ListMemory::write(uint32_t pasid, uint64_t va, const std::vector<SglEntry>& entries) {
  for (size_t n = 0; n < entries.size(); ++n) {
    const auto bytes = entries[n].bytes();
    write_bytes(pasid, va + 16 * n, bytes.data(), bytes.size());
  }
}

void ListMemory::moved(uint32_t pasid, uint64_t va, uint64_t old_pa, uint64_t bytes) {
  if (!list_page(pasid, va)) return;
  const Translation now = pages_.translate(pasid, va);
  for (uint64_t o = 0; o < bytes; ++o) {
    const uint8_t value = memory_of(old_pa + o).store().read(old_pa + o);
    memory_of(now.physical(va + o)).store().fill(now.physical(va + o), &value, 1);
  }
  for (uint64_t o = 0; o < bytes; o += 4096) frames_[now.physical(va + o) >> 12] = Frame{pasid, (va + o) & ~uint64_t{0xfff}};
}

void ListMemory::fail_beat(uint32_t pasid, uint64_t beat_va, uint8_t resp) {
  const uint64_t beat = beat_va & ~uint64_t{127};
  responses_[{pasid, beat}] = resp;
}

uint8_t ListMemory::response(uint32_t pasid, uint64_t beat_va) const {
  auto it = responses_.find({pasid, beat_va & ~uint64_t{127}});
  return it == responses_.end() ? kRespOkay : it->second;
}

void ListMemory::expect(unsigned request, uint32_t pasid, const std::vector<uint64_t>& beats) {
  // reads carry no request, so a beat that two open walks may read cannot be told apart
  for (const auto& [other, walk] : walks_) {
    if (walk.pasid != pasid || (walk.next == walk.beats.size() && !walk.outstanding)) continue;
    for (uint64_t beat : beats)
      if (std::find(walk.beats.begin() + static_cast<std::ptrdiff_t>(walk.next), walk.beats.end(), beat) !=
          walk.beats.end()) {
        errors_.push_back("list beat " + hex(beat) + " of request " + std::to_string(request) +
                          " is also a beat of open request " + std::to_string(other) + "; lay lists out apart");
        return;
      }
  }
  Walk walk;
  walk.pasid = pasid;
  walk.beats = beats;
  walks_[request] = walk;
}

unsigned ListMemory::beats_read(unsigned request) const {
  auto it = walks_.find(request);
  return it == walks_.end() ? 0 : static_cast<unsigned>(it->second.next);
}

std::vector<uint64_t> ListMemory::read_cycles(unsigned request) const {
  auto it = walks_.find(request);
  return it == walks_.end() ? std::vector<uint64_t>{} : it->second.cycles;
}

std::vector<uint64_t> ListMemory::return_cycles(unsigned request) const {
  auto it = walks_.find(request);
  return it == walks_.end() ? std::vector<uint64_t>{} : it->second.returns;
}

bool ListMemory::walk_idle(unsigned request) const {
  auto it = walks_.find(request);
  return it == walks_.end() || !it->second.outstanding;
}

// A beat is read only once every descriptor before it in list order has been
// received and their total is below the request's length, so a walk's reads
// come one at a time and in the order of its beats.
void ListMemory::read_issued(bool upstream, const MemRead& read, uint64_t cycle) {
  ++reads;
  const std::string port = upstream ? "m_up" : "m_mem";
  const std::string where = port + " " + hex(read.address) + ": ";
  if (read.len != 0 || read.size != 7 || read.burst != 1)
    error(cycle, where + "AxLEN " + std::to_string(read.len) + " AxSIZE " + std::to_string(read.size) + " AxBURST " +
                     std::to_string(read.burst) + ", want one INCR beat of 128 bytes");
  if (read.address % 128 != 0) error(cycle, where + "not 128-byte aligned");
  if (upstream && read.user != 2) error(cycle, where + "ARUSER " + std::to_string(read.user) + ", want 2'b10");
  if (upstream == local(read.address))
    error(cycle, where + (upstream ? "inside the local window, so it belongs on m_mem" : "outside the local window"));

  InFlight flight;
  flight.upstream = upstream;
  flight.address = read.address;
  auto frame = frames_.find(read.address >> 12);
  if (frame == frames_.end()) {
    error(cycle, where + "not on a list page");
    in_flight_.push_back(flight);
    return;
  }
  const uint32_t pasid = frame->second.pasid;
  const uint64_t va = frame->second.va + (read.address & 0xfff);

  for (auto& [request, walk] : walks_) {
    if (walk.pasid != pasid || walk.outstanding || walk.next >= walk.beats.size() || walk.beats[walk.next] != va)
      continue;
    walk.outstanding = true;
    ++walk.next;
    walk.cycles.push_back(cycle);
    walk.returns.push_back(0);
    flight.request = request;
    flight.walk = true;
    in_flight_.push_back(flight);
    return;
  }

  // name every walk that holds the beat and say why it may not read it now
  std::string why;
  for (const auto& [request, walk] : walks_) {
    if (walk.pasid != pasid) continue;
    for (size_t k = 0; k < walk.beats.size(); ++k) {
      if (walk.beats[k] != va) continue;
      why += (why.empty() ? "" : "; ") + std::string("request ") + std::to_string(request) + " beat " +
             std::to_string(k) + " of " + std::to_string(walk.beats.size()) + ", " +
             (walk.outstanding ? "while beat " + std::to_string(walk.next - 1) + " is still outstanding"
                               : "when beat " + std::to_string(walk.next) + " is next");
    }
  }
  if (why.empty()) {
    for (const auto& [request, walk] : walks_)
      if (walk.pasid == pasid && walk.next == walk.beats.size() && !walk.beats.empty() &&
          (walk.beats.back() >> 12) == (va >> 12))
        why += (why.empty() ? "" : "; ") + std::string("request ") + std::to_string(request) +
               " has read every beat up to the request's length or its error";
    if (why.empty()) why = "no walk reads this beat";
  }
  error(cycle, where + "list beat " + hex(va) + " read out of turn (" + why + ")");
  in_flight_.push_back(flight);
}

void ListMemory::read_returned(bool upstream, const MemRead& read, uint8_t resp, uint64_t cycle) {
  if (resp != kRespOkay) ++error_reads;
  for (auto it = in_flight_.begin(); it != in_flight_.end(); ++it) {
    if (it->upstream != upstream || it->address != read.address) continue;
    if (it->walk) {
      auto walk = walks_.find(it->request);
      if (walk != walks_.end()) {
        walk->second.outstanding = false;
        walk->second.returns.back() = cycle;
      }
    }
    in_flight_.erase(it);
    return;
  }
}

void ListMemory::reset() {
  walks_.clear();
  in_flight_.clear();
}

}  // namespace vgd
