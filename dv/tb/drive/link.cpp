#include "link.h"

#include <algorithm>
#include <cstdio>

#include "Vvgd_top.h"

namespace vgd {

Link::Link(const uint64_t& cycle, unsigned sources, uint64_t seed)
    : ClockedModel(cycle), sources_(sources), rng_(seed), write_queue_(sources), read_queue_(sources), next_id_(sources) {}

void Link::error(const std::string& what) {
  char prefix[40];
  std::snprintf(prefix, sizeof prefix, "[%llu] link: ", static_cast<unsigned long long>(cycle));
  errors_.push_back(prefix + what);
}

bool Link::chance(double probability) {
  if (probability <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
}

LinkWrite Link::make_write(uint64_t address, unsigned bytes, uint16_t user,
                           const std::function<uint8_t(unsigned)>& byte_at) {
  LinkWrite write;
  write.address = address;
  write.size = 7;
  write.user = user;
  uint64_t end = address + bytes;
  for (uint64_t beat_base = address & ~uint64_t{kBeatBytes - 1}; beat_base < end; beat_base += kBeatBytes) {
    Beat beat;
    for (unsigned i = 0; i < kBeatBytes; ++i) {
      uint64_t a = beat_base + i;
      if (a < address || a >= end) continue;
      beat.set_lane(i);
      beat.data[i] = byte_at(static_cast<unsigned>(a - address));
    }
    write.beats.push_back(beat);
  }
  write.beats.back().last = true;
  return write;
}

void Link::post_write(unsigned source, LinkWrite write) {
  if (write.beats.empty() || write.beats.size() > 256) error("write of " + std::to_string(write.beats.size()) + " beats");
  write_queue_.at(source).push_back(std::move(write));
}

void Link::post_read(unsigned source, LinkRead read) { read_queue_.at(source).push_back(std::move(read)); }

void Link::drop(unsigned source) {
  write_queue_.at(source).clear();
  read_queue_.at(source).clear();
}

void Link::reset() {
  for (auto& q : write_queue_) q.clear();
  for (auto& q : read_queue_) q.clear();
  aw_valid_ = w_valid_ = ar_valid_ = false;
  aw_ = nullptr;
  w_queue_.clear();
  w_beat_ = 0;
  b_wait_.clear();
  r_wait_.clear();
  credit_ = 0;
}

bool Link::idle() const {
  for (auto& q : write_queue_)
    if (!q.empty()) return false;
  for (auto& q : read_queue_)
    if (!q.empty()) return false;
  if (aw_valid_ || ar_valid_ || !w_queue_.empty()) return false;
  return b_wait_.empty() && r_wait_.empty();
}

int Link::next_source(const std::vector<std::deque<LinkWrite>>& queues, unsigned& pointer) {
  for (unsigned k = 0; k < sources_; ++k) {
    unsigned s = (pointer + k) % sources_;
    if (!queues[s].empty()) {
      pointer = (s + 1) % sources_;
      return static_cast<int>(s);
    }
  }
  return -1;
}

int Link::next_read_source() {
  for (unsigned k = 0; k < sources_; ++k) {
    unsigned s = (read_pointer_ + k) % sources_;
    if (!read_queue_[s].empty()) {
      read_pointer_ = (s + 1) % sources_;
      return static_cast<int>(s);
    }
  }
  return -1;
}

void Link::drive(Vvgd_top& dut) {
  // write address; the burst's data may go out from the same cycle, since a
  // master must not wait for AWREADY before WVALID
  if (!aw_valid_ && w_queue_.size() < max_aw_ahead && !chance(aw_gap)) {
    int s = next_source(write_queue_, write_pointer_);
    if (s >= 0) {
      uint8_t id = static_cast<uint8_t>(s * 16 + (next_id_[s]++ % ids_per_source));
      b_wait_.push_back(WaitB{id, std::move(write_queue_[s].front()), false, false});
      write_queue_[s].pop_front();
      aw_ = &b_wait_.back();
      w_queue_.emplace_back(id, aw_);
      aw_valid_ = true;
    }
  }
  dut.s_axi_awvalid = aw_valid_;
  dut.s_axi_awid = aw_valid_ ? aw_->id : 0;
  dut.s_axi_awaddr = aw_valid_ ? aw_->write.address : 0;
  dut.s_axi_awlen = aw_valid_ ? aw_->write.beats.size() - 1 : 0;
  dut.s_axi_awsize = aw_valid_ ? aw_->write.size : 0;
  dut.s_axi_awburst = aw_valid_ ? 1 : 0;
  dut.s_axi_awuser = aw_valid_ ? aw_->write.user : 0;

  // write data in AW order, paced by the rate limit
  if (bytes_per_cycle > 0) credit_ = std::min(credit_ + bytes_per_cycle, 4.0 * kBeatBytes);
  if (!w_valid_ && !w_queue_.empty() && !chance(w_gap)) {
    const LinkWrite& write = w_queue_.front().second->write;
    const Beat& beat = write.beats[w_beat_];
    // only data is paced; completion entries ride along
    if (bytes_per_cycle <= 0 || !write.payload || credit_ >= beat.strobe_count()) w_valid_ = true;
  }
  if (w_valid_) {
    const Beat& beat = w_queue_.front().second->write.beats[w_beat_];
    bytes_to_wide(beat.data.data(), dut.s_axi_wdata);
    strb_to_wide(beat.strb, dut.s_axi_wstrb);
    dut.s_axi_wlast = beat.last;
  } else {
    dut.s_axi_wstrb[0] = dut.s_axi_wstrb[1] = dut.s_axi_wstrb[2] = dut.s_axi_wstrb[3] = 0;
    dut.s_axi_wlast = 0;
  }
  dut.s_axi_wvalid = w_valid_;

  // read address
  if (!ar_valid_ && !chance(ar_gap)) {
    int s = next_read_source();
    if (s >= 0) {
      ar_ = std::move(read_queue_[s].front());
      read_queue_[s].pop_front();
      ar_id_ = static_cast<uint8_t>(s * 16 + 8 + (next_id_[s]++ % std::max(1u, std::min(read_ids, 8u))));
      ar_valid_ = true;
    }
  }
  dut.s_axi_arvalid = ar_valid_;
  dut.s_axi_arid = ar_valid_ ? ar_id_ : 0;
  dut.s_axi_araddr = ar_valid_ ? ar_.address : 0;
  dut.s_axi_arlen = ar_valid_ ? ar_.len : 0;
  dut.s_axi_arsize = ar_valid_ ? ar_.size : 0;
  dut.s_axi_arburst = ar_valid_ ? 1 : 0;
  dut.s_axi_aruser = ar_valid_ ? ar_.user : 0;

  b_ready_ = !chance(b_stall);
  r_ready_ = !chance(r_stall);
  dut.s_axi_bready = b_ready_;
  dut.s_axi_rready = r_ready_;
}

void Link::check_taken(WaitB& wait) {
  if (!wait.address_done || !wait.data_done || !wait.write.taken) return;
  auto taken = std::move(wait.write.taken);
  wait.write.taken = nullptr;
  taken();
}

void Link::sample(Vvgd_top& dut) {
  ++cycles;
  if (!dut.s_axi_wready) ++wready_low_cycles;

  if (aw_valid_ && !dut.s_axi_awready) ++aw_blocked_cycles;
  if (aw_valid_ && dut.s_axi_awready) {
    aw_->address_done = true;
    check_taken(*aw_);
    aw_valid_ = false;
    ++writes_issued;
  }

  if (w_valid_) {
    ++w_valid_cycles;
    if (!dut.s_axi_wready) ++w_blocked_cycles;
  }
  if (w_valid_ && dut.s_axi_wready) {
    WaitB* wait = w_queue_.front().second;
    const Beat& beat = wait->write.beats[w_beat_];
    write_bytes += beat.strobe_count();
    if (wait->write.payload) payload_bytes += beat.strobe_count();
    if (bytes_per_cycle > 0 && wait->write.payload) credit_ -= beat.strobe_count();
    ++w_beats;
    w_valid_ = false;
    if (++w_beat_ == wait->write.beats.size()) {
      wait->data_done = true;
      check_taken(*wait);
      w_beat_ = 0;
      w_queue_.pop_front();
    }
  }

  // B and R come back in acceptance order over all IDs
  if (dut.s_axi_bvalid && b_ready_) {
    uint8_t id = dut.s_axi_bid;
    if (b_wait_.empty()) {
      error("B for ID " + std::to_string(id) + " with no write outstanding");
    } else if (b_wait_.front().id != id) {
      error("B for ID " + std::to_string(id) + " while the oldest write is ID " + std::to_string(b_wait_.front().id));
    } else if (!b_wait_.front().data_done || !b_wait_.front().address_done) {
      error("B for ID " + std::to_string(id) + " before its AW and last W beat");
    } else {
      uint8_t resp = dut.s_axi_bresp;
      if (resp != kRespOkay) ++slverr_writes;
      auto done = std::move(b_wait_.front().write.done);
      b_wait_.pop_front();
      if (done) done(resp);
    }
  }

  if (dut.s_axi_rvalid && !r_ready_) ++r_stalled_cycles;
  if (ar_valid_ && !dut.s_axi_arready) ++ar_blocked_cycles;
  if (ar_valid_ && dut.s_axi_arready) {
    last_ar_cycle = cycle;
    ++ar_handshakes;
    r_wait_.push_back(ReadIssued{ar_id_, std::move(ar_), {}, 0});
    max_reads_outstanding = std::max(max_reads_outstanding, static_cast<unsigned>(r_wait_.size()));
    if (read_limit != 0 && r_wait_.size() > read_limit)
      error("AR accepted with " + std::to_string(r_wait_.size() - 1) + " reads outstanding, limit " +
            std::to_string(read_limit));
    ar_valid_ = false;
  }

  if (dut.s_axi_rvalid && r_ready_) {
    uint8_t id = dut.s_axi_rid;
    if (r_wait_.empty()) {
      error("R for ID " + std::to_string(id) + " with no read outstanding");
    } else if (r_wait_.front().id != id) {
      error("R for ID " + std::to_string(id) + " while the oldest read is ID " + std::to_string(r_wait_.front().id));
    } else {
      ReadIssued& issued = r_wait_.front();
      Beat beat;
      wide_to_bytes(dut.s_axi_rdata, beat.data.data());
      beat.last = dut.s_axi_rlast;
      beat.resp = dut.s_axi_rresp;
      if (dut.s_axi_rresp != kRespOkay) issued.resp = dut.s_axi_rresp;
      ++r_beats;
      if (beat.resp == kRespOkay) ++r_okay_beats;
      issued.beats.push_back(beat);
      bool expected_last = issued.beats.size() == issued.read.len + 1u;
      if (beat.last != expected_last) error("RLAST does not match ARLEN for ID " + std::to_string(id));
      if (beat.last || issued.beats.size() > issued.read.len) {
        ReadIssued finished = std::move(issued);
        r_wait_.pop_front();
        if (finished.read.done) finished.read.done(finished.beats, finished.resp);
      }
    }
  }
}

}  // namespace vgd
