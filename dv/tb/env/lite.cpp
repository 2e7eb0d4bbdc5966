#include "lite.h"

#include "Vvgd_top.h"

namespace vgd {

void LiteMaster::post_write(uint32_t address, uint32_t data, std::function<void(uint32_t, uint8_t)> done) {
  Op op;
  op.write = true;
  op.address = address;
  op.data = data;
  op.done = std::move(done);
  post(std::move(op));
}

void LiteMaster::post_read(uint32_t address, std::function<void(uint32_t, uint8_t)> done) {
  Op op;
  op.address = address;
  op.done = std::move(done);
  post(std::move(op));
}

void LiteMaster::reset() {
  active_ = false;
  queue_.clear();
}

void LiteMaster::drive(Vvgd_top& dut) {
  if (!active_ && !queue_.empty()) {
    current_ = std::move(queue_.front());
    queue_.pop_front();
    active_ = true;
    address_done_ = false;
    data_done_ = false;
  }
  bool write = active_ && current_.write;
  bool read = active_ && !current_.write;
  dut.s_axil_awvalid = write && !address_done_;
  dut.s_axil_awaddr = write ? current_.address : 0;
  dut.s_axil_awprot = 0;
  dut.s_axil_wvalid = write && !data_done_;
  dut.s_axil_wdata = write ? current_.data : 0;
  dut.s_axil_wstrb = write ? current_.strobe : 0;
  dut.s_axil_arvalid = read && !address_done_;
  dut.s_axil_araddr = read ? current_.address : 0;
  dut.s_axil_arprot = 0;
  response_ready_ = std::uniform_real_distribution<double>(0, 1)(rng_) >= ready_stall;
  dut.s_axil_bready = response_ready_;
  dut.s_axil_rready = response_ready_;
}

void LiteMaster::sample(Vvgd_top& dut) {
  if (!active_) return;
  if (current_.write) {
    if (dut.s_axil_awvalid && dut.s_axil_awready) {
      address_done_ = true;
      address_cycle = cycle;
    }
    if (dut.s_axil_wvalid && dut.s_axil_wready) {
      data_done_ = true;
      data_cycle = cycle;
    }
    if (dut.s_axil_bvalid && response_ready_) {
      uint8_t resp = dut.s_axil_bresp;
      active_ = false;
      ++transfers;
      if (current_.done) current_.done(0, resp);
    }
  } else {
    if (dut.s_axil_arvalid && dut.s_axil_arready) {
      address_done_ = true;
      address_cycle = cycle;
    }
    if (dut.s_axil_rvalid && response_ready_) {
      uint32_t data = dut.s_axil_rdata;
      uint8_t resp = dut.s_axil_rresp;
      active_ = false;
      ++transfers;
      if (current_.done) current_.done(data, resp);
    }
  }
}

}  // namespace vgd
