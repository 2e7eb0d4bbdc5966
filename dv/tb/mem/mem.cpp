#include "mem.h"

#include <algorithm>
#include <cstdio>

#include "Vvgd_top.h"

namespace vgd {

uint64_t MemWrite::strobed_bytes() const {
  uint64_t total = 0;
  for (const Beat& beat : beats) total += beat.strobe_count();
  return total;
}

uint64_t MemWrite::first_byte() const {
  for (size_t n = 0; n < beats.size(); ++n)
    for (unsigned i = 0; i < kBeatBytes; ++i)
      if (beats[n].lane(i)) return (beat_address[n] & ~uint64_t{kBeatBytes - 1}) + i;
  return address;
}

uint64_t MemWrite::end_byte() const {
  for (size_t n = beats.size(); n-- > 0;)
    for (unsigned i = kBeatBytes; i-- > 0;)
      if (beats[n].lane(i)) return (beat_address[n] & ~uint64_t{kBeatBytes - 1}) + i + 1;
  return address;
}

uint64_t MemWrite::span() const {
  uint64_t last = incr_beat_address(address, size, len);
  uint64_t bytes = uint64_t{1} << size;
  return (last & ~(bytes - 1)) + bytes - address;
}

void MemWrite::flatten(std::vector<uint8_t>& data, std::vector<uint8_t>& enables) const {
  uint64_t total = span();
  data.assign(total, 0);
  enables.assign(total, 0);
  for (size_t n = 0; n < beats.size(); ++n) {
    uint64_t base = beat_address[n] & ~uint64_t{kBeatBytes - 1};
    for (unsigned i = 0; i < kBeatBytes; ++i) {
      uint64_t a = base + i;
      if (!beats[n].lane(i) || a < address || a >= address + total) continue;
      data[a - address] = beats[n].data[i];
      enables[a - address] = 1;
    }
  }
}

// store

MemStore::Page& MemStore::page(uint64_t address) {
  auto& slot = pages_[address >> 12];
  if (!slot) slot = std::make_unique<Page>();
  return *slot;
}

const MemStore::Page* MemStore::find(uint64_t address) const {
  auto it = pages_.find(address >> 12);
  return it == pages_.end() ? nullptr : it->second.get();
}

uint8_t MemStore::read(uint64_t address) const {
  const Page* p = find(address);
  return p ? p->data[address & 4095] : 0;
}

void MemStore::read_block(uint64_t address, uint8_t* bytes, uint64_t count) const {
  for (uint64_t i = 0; i < count; ++i) bytes[i] = read(address + i);
}

void MemStore::fill(uint64_t address, const uint8_t* bytes, uint64_t count) {
  for (uint64_t i = 0; i < count; ++i) page(address + i).data[(address + i) & 4095] = bytes[i];
}

bool MemStore::written(uint64_t address) const { return write_count(address) != 0; }

unsigned MemStore::write_count(uint64_t address) const {
  const Page* p = find(address);
  return p ? p->writes[address & 4095] : 0;
}

uint32_t MemStore::ack_cycle(uint64_t address) const {
  const Page* p = find(address);
  return p ? p->ack_cycle[address & 4095] : 0;
}

// model

MemModel::MemModel(const uint64_t& cycle, const AxiMasterPins& pins, MemConfig config, uint64_t seed)
    : ClockedModel(cycle), pins_(pins), config_(std::move(config)), rng_(seed) {}

void MemModel::error(const std::string& what) {
  char prefix[64];
  std::snprintf(prefix, sizeof prefix, "[%llu] ", static_cast<unsigned long long>(cycle));
  errors_.push_back(prefix + config_.name + ": " + what);
}

bool MemModel::chance(double probability) {
  if (probability <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
}

unsigned MemModel::latency(unsigned base) {
  if (config_.latency_jitter == 0) return base;
  return base + static_cast<unsigned>(rng_() % (config_.latency_jitter + 1));
}

void MemModel::allow_rewrite(uint64_t address, uint64_t bytes) { rewrite_.emplace_back(address, address + bytes); }

bool MemModel::rewrite_allowed(uint64_t address) const {
  for (auto& range : rewrite_)
    if (address >= range.first && address < range.second) return true;
  return rewrite_expected && rewrite_expected(address);
}

void MemModel::inject_write_error(uint64_t address, uint64_t bytes, unsigned count) {
  write_errors_.push_back({address, bytes, count});
}

void MemModel::inject_read_error(uint64_t address, uint64_t bytes, unsigned count, uint8_t resp) {
  read_errors_.push_back({address, bytes, count, resp});
}

uint8_t MemModel::take_injection(std::vector<Injection>& list, uint64_t address, uint64_t bytes) {
  for (auto& injection : list) {
    if (injection.count == 0) continue;
    if (address < injection.address + injection.bytes && injection.address < address + bytes) {
      --injection.count;
      return injection.resp;
    }
  }
  return kRespOkay;
}

void MemModel::reset() {
  writes_.clear();
  early_w_.clear();
  reads_.clear();
  b_serial_ = 0;
  r_serial_ = 0;
  aw_ready_ = w_ready_ = ar_ready_ = false;
}

bool MemModel::idle() const { return writes_.empty() && reads_.empty() && early_w_.empty(); }

MemModel::PendingWrite* MemModel::find_write(uint64_t serial) {
  for (auto& w : writes_)
    if (w.serial == serial) return &w;
  return nullptr;
}

MemModel::PendingRead* MemModel::find_read(uint64_t serial) {
  for (auto& r : reads_)
    if (r.serial == serial) return &r;
  return nullptr;
}

// oldest write of each ID that is complete and due; one of them at random
MemModel::PendingWrite* MemModel::pick_write_response() {
  std::vector<PendingWrite*> candidates;
  std::vector<uint8_t> seen;
  for (auto& w : writes_) {
    uint8_t id = w.write.id;
    if (std::find(seen.begin(), seen.end(), id) != seen.end()) continue;
    seen.push_back(id);
    if (w.complete && w.ready_cycle <= cycle) candidates.push_back(&w);
    if (!config_.reorder) break;
  }
  if (candidates.empty()) return nullptr;
  return candidates[rng_() % candidates.size()];
}

MemModel::PendingRead* MemModel::pick_read_response() {
  std::vector<PendingRead*> candidates;
  std::vector<uint8_t> seen;
  for (auto& r : reads_) {
    uint8_t id = r.read.id;
    if (std::find(seen.begin(), seen.end(), id) != seen.end()) continue;
    seen.push_back(id);
    if (r.ready_cycle <= cycle) candidates.push_back(&r);
    if (!config_.reorder) break;
  }
  if (candidates.empty()) return nullptr;
  return candidates[rng_() % candidates.size()];
}

void MemModel::drive(Vvgd_top&) {
  aw_ready_ = writes_.size() < config_.max_writes && !chance(config_.aw_stall);
  w_ready_ = early_w_.size() < 32 && !chance(config_.w_stall);
  ar_ready_ = reads_.size() < config_.max_reads && !chance(config_.ar_stall);
  *pins_.awready = aw_ready_;
  *pins_.wready = w_ready_;
  *pins_.arready = ar_ready_;

  // write response, held once presented
  if (!b_serial_ && !chance(config_.b_stall)) {
    PendingWrite* w = pick_write_response();
    if (w) b_serial_ = w->serial;
  }
  PendingWrite* b = b_serial_ ? find_write(b_serial_) : nullptr;
  *pins_.bvalid = b != nullptr;
  *pins_.bid = b ? b->write.id : 0;
  *pins_.bresp = b ? b->write.resp : 0;

  // read data, one burst at a time
  if (!r_serial_ && !chance(config_.r_stall)) {
    PendingRead* r = pick_read_response();
    if (r) r_serial_ = r->serial;
  }
  PendingRead* r = r_serial_ ? find_read(r_serial_) : nullptr;
  *pins_.rvalid = r != nullptr;
  if (r) {
    const MemRead& read = r->read;
    uint64_t address = incr_beat_address(read.address, read.size, r->beats_sent);
    uint8_t bytes[kBeatBytes];
    store_.read_block(address & ~uint64_t{kBeatBytes - 1}, bytes, kBeatBytes);
    bytes_to_wide(bytes, *pins_.rdata);
    *pins_.rid = read.id;
    *pins_.rresp = r->resp;
    *pins_.rlast = r->beats_sent == read.len;
  } else {
    *pins_.rid = 0;
    *pins_.rresp = 0;
    *pins_.rlast = 0;
  }
}

void MemModel::commit(MemWrite& write) {
  bool doorbell = config_.doorbells && write.user == 0;
  if (doorbell) {
    if (write.strobed_bytes() != 4 || write.beats.size() != 1) {
      error("doorbell write of " + std::to_string(write.strobed_bytes()) + " bytes");
      return;
    }
    uint64_t first = write.first_byte();
    uint32_t value = 0;
    for (unsigned i = 0; i < 4; ++i) value |= uint32_t{write.beats[0].data[(first + i) & (kBeatBytes - 1)]} << (8 * i);
    ++doorbells;
    if (on_doorbell) on_doorbell(first, value);
    return;
  }
  if (write.resp != kRespOkay) return;
  for (size_t n = 0; n < write.beats.size(); ++n) {
    uint64_t base = write.beat_address[n] & ~uint64_t{kBeatBytes - 1};
    const Beat& beat = write.beats[n];
    for (unsigned i = 0; i < kBeatBytes; ++i) {
      if (!beat.lane(i)) continue;
      uint64_t address = base + i;
      MemStore::Page& page = store_.page(address);
      unsigned offset = address & 4095;
      if (page.writes[offset] != 0 && !rewrite_allowed(address)) {
        char text[96];
        std::snprintf(text, sizeof text, "byte 0x%llx written again", static_cast<unsigned long long>(address));
        error(text);
      }
      page.data[offset] = beat.data[i];
      page.ack_cycle[offset] = static_cast<uint32_t>(cycle);
      if (page.writes[offset] < 255) ++page.writes[offset];
    }
  }
  write_bytes += write.strobed_bytes();
}

void MemModel::sample(Vvgd_top&) {
  // write address
  if (*pins_.awvalid && !aw_ready_) ++aw_stall_cycles;
  if (*pins_.awvalid && aw_ready_) {
    PendingWrite pending;
    pending.serial = ++serial_;
    MemWrite& w = pending.write;
    w.id = *pins_.awid;
    w.address = *pins_.awaddr;
    w.len = *pins_.awlen;
    w.size = *pins_.awsize;
    w.burst = *pins_.awburst;
    w.user = pins_.awuser ? *pins_.awuser : 0;
    w.aw_cycle = cycle;
    if (w.burst != 1) error("write burst type " + std::to_string(w.burst) + " is not INCR");
    if (w.size > 7) error("write size above the bus width");
    uint64_t last = incr_beat_address(w.address, w.size, w.len);
    if ((w.address >> 12) != (last >> 12)) error("write burst crosses 4 KiB");
    for (unsigned n = 0; n <= w.len; ++n) w.beat_address.push_back(incr_beat_address(w.address, w.size, n));
    if (on_write_address) on_write_address(w);
    bool doorbell = config_.doorbells && w.user == 0;
    if (doorbell && w.size != 2) error("doorbell AxSIZE " + std::to_string(w.size) + ", want 2");
    if (!doorbell && w.size != 7) error("AxSIZE " + std::to_string(w.size) + ", want 7");
    writes_.push_back(std::move(pending));
    ++write_bursts;
  }

  // write data, matched to the oldest burst still short of beats
  if (*pins_.wvalid && !w_ready_) ++w_stall_cycles;
  if (*pins_.wvalid && w_ready_) {
    Beat beat;
    wide_to_bytes(*pins_.wdata, beat.data.data());
    strb_from_wide(*pins_.wstrb, beat.strb);
    beat.last = *pins_.wlast;
    early_w_.push_back(beat);
  }
  while (!early_w_.empty()) {
    PendingWrite* target = nullptr;
    for (auto& w : writes_)
      if (w.beats_seen <= w.write.len) {
        target = &w;
        break;
      }
    if (!target) break;
    Beat beat = early_w_.front();
    early_w_.pop_front();
    MemWrite& w = target->write;
    unsigned n = target->beats_seen++;
    uint64_t address = w.beat_address[n];
    unsigned bytes = 1u << w.size;
    unsigned low = address & (kBeatBytes - 1);
    unsigned high = ((address & ~uint64_t{bytes - 1}) & (kBeatBytes - 1)) + bytes;
    for (unsigned i = 0; i < kBeatBytes; ++i)
      if (beat.lane(i) && (i < low || i >= high)) {
        error("write strobe outside the beat's byte lanes");
        break;
      }
    bool last = n == w.len;
    if (beat.last != last) error("WLAST does not match AWLEN");
    w.beats.push_back(beat);
    if (last) {
      target->complete = true;
      w.last_w_cycle = cycle;
      target->ready_cycle = cycle + latency(config_.write_latency);
      bool doorbell = config_.doorbells && w.user == 0;
      if (!doorbell) w.resp = take_injection(write_errors_, w.first_byte(), w.end_byte() - w.first_byte());
      if (on_write_issue) on_write_issue(w);
    }
  }

  // write response
  if (b_serial_ && *pins_.bready) {
    PendingWrite* w = find_write(b_serial_);
    w->write.b_cycle = cycle;
    commit(w->write);
    if (on_write_ack) on_write_ack(w->write);
    uint64_t serial = b_serial_;
    writes_.erase(std::find_if(writes_.begin(), writes_.end(), [&](const PendingWrite& p) { return p.serial == serial; }));
    b_serial_ = 0;
  }

  // read address
  if (*pins_.arvalid && !ar_ready_) ++ar_stall_cycles;
  if (*pins_.arvalid && ar_ready_) {
    PendingRead pending;
    pending.serial = ++serial_;
    MemRead& r = pending.read;
    r.id = *pins_.arid;
    r.address = *pins_.araddr;
    r.len = *pins_.arlen;
    r.size = *pins_.arsize;
    r.burst = *pins_.arburst;
    r.user = pins_.aruser ? *pins_.aruser : 0;
    r.ar_cycle = cycle;
    if (r.burst != 1) error("read burst type " + std::to_string(r.burst) + " is not INCR");
    uint64_t last = incr_beat_address(r.address, r.size, r.len);
    if ((r.address >> 12) != (last >> 12)) error("read burst crosses 4 KiB");
    pending.ready_cycle = cycle + latency(config_.read_latency);
    uint64_t end = last + (uint64_t{1} << r.size);
    pending.resp = take_injection(read_errors_, r.address, end - r.address);
    if (pending.resp == kRespOkay && read_response) pending.resp = read_response(r.address);
    if (pending.resp != kRespOkay) ++read_error_bursts;
    if (on_read) on_read(r);
    reads_.push_back(pending);
    ++read_bursts;
    max_reads_outstanding = std::max(max_reads_outstanding, static_cast<unsigned>(reads_.size()));
  }

  // read data
  if (r_serial_ && *pins_.rready) {
    PendingRead* r = find_read(r_serial_);
    ++read_beats;
    if (r->beats_sent++ == r->read.len) {
      uint64_t serial = r_serial_;
      if (on_read_done) on_read_done(r->read, r->resp);
      reads_.erase(std::find_if(reads_.begin(), reads_.end(), [&](const PendingRead& p) { return p.serial == serial; }));
      r_serial_ = 0;
    }
  }
}

}  // namespace vgd
