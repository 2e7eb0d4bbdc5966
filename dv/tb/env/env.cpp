#include "env.h"

#include <cstdio>
#include <map>

#include "Vvgd_top.h"
#include "agent_model.h"
#include "drive.h"
#include "hex.h"
#include "link.h"
#include "list_memory.h"
#include "lite.h"
#include "mem.h"
#include "ref_model.h"
#include "scoreboard.h"
#include "verilated.h"

#if VM_TRACE
#include "verilated_fst_c.h"
#endif

namespace vgd {

namespace {

AxiMasterPins mem_pins(Vvgd_top& d) {
  return AxiMasterPins{&d.m_mem_awvalid, &d.m_mem_awready, &d.m_mem_awid,   &d.m_mem_awaddr, &d.m_mem_awlen,
                       &d.m_mem_awsize,  &d.m_mem_awburst, nullptr,         &d.m_mem_wvalid, &d.m_mem_wready,
                       &d.m_mem_wdata,   &d.m_mem_wstrb,   &d.m_mem_wlast,  &d.m_mem_bvalid, &d.m_mem_bready,
                       &d.m_mem_bid,     &d.m_mem_bresp,   &d.m_mem_arvalid, &d.m_mem_arready, &d.m_mem_arid,
                       &d.m_mem_araddr,  &d.m_mem_arlen,   &d.m_mem_arsize, &d.m_mem_arburst, nullptr,
                       &d.m_mem_rvalid,  &d.m_mem_rready,  &d.m_mem_rid,    &d.m_mem_rdata,  &d.m_mem_rresp,
                       &d.m_mem_rlast};
}

AxiMasterPins up_pins(Vvgd_top& d) {
  return AxiMasterPins{&d.m_up_awvalid, &d.m_up_awready, &d.m_up_awid,    &d.m_up_awaddr,  &d.m_up_awlen,
                       &d.m_up_awsize,  &d.m_up_awburst, &d.m_up_awuser,  &d.m_up_wvalid,  &d.m_up_wready,
                       &d.m_up_wdata,   &d.m_up_wstrb,   &d.m_up_wlast,   &d.m_up_bvalid,  &d.m_up_bready,
                       &d.m_up_bid,     &d.m_up_bresp,   &d.m_up_arvalid, &d.m_up_arready, &d.m_up_arid,
                       &d.m_up_araddr,  &d.m_up_arlen,   &d.m_up_arsize,  &d.m_up_arburst, &d.m_up_aruser,
                       &d.m_up_rvalid,  &d.m_up_rready,  &d.m_up_rid,     &d.m_up_rdata,   &d.m_up_rresp,
                       &d.m_up_rlast};
}

}  // namespace

// the environment's own hooks, put back before the final drain because a
// test's hooks may capture the test's locals
struct Env::Hooks {
  struct Memory {
    std::function<void(const MemWrite&)> write_address, write_issue, write_ack;
    std::function<void(const MemRead&)> read;
    std::function<void(const MemRead&, uint8_t)> read_done;
    std::function<void(uint64_t, uint32_t)> doorbell;
  };
  struct DriveHooks {
    std::function<void(const Sqe&, uint64_t)> fetch;
    std::function<void(const Drive::Completed&)> complete;
    std::function<void(const Sqe&, const Cqe&)> admin;
    std::function<void(uint64_t, const uint8_t*, unsigned)> list_read;
    std::function<void(const Cqe&)> cqe;
    std::function<void(uint64_t, const uint8_t*, const uint8_t*, unsigned, uint8_t)> write_response;
    std::function<bool(const Sqe&, uint16_t&, bool&)> status;
    std::function<void(uint64_t, const std::vector<Beat>&)> source_read;
    std::function<void(uint64_t, unsigned)> source_issue;
  };
  Memory hbm, host;
  std::vector<DriveHooks> drives;
};

namespace {

void save_memory(Env::Hooks::Memory& saved, const MemModel& memory) {
  saved.write_address = memory.on_write_address;
  saved.write_issue = memory.on_write_issue;
  saved.write_ack = memory.on_write_ack;
  saved.read = memory.on_read;
  saved.read_done = memory.on_read_done;
  saved.doorbell = memory.on_doorbell;
}

void restore_memory(const Env::Hooks::Memory& saved, MemModel& memory) {
  memory.on_write_address = saved.write_address;
  memory.on_write_issue = saved.write_issue;
  memory.on_write_ack = saved.write_ack;
  memory.on_read = saved.read;
  memory.on_read_done = saved.read_done;
  memory.on_doorbell = saved.doorbell;
}

}  // namespace

void Env::save_hooks() {
  hooks_ = std::make_unique<Hooks>();
  save_memory(hooks_->hbm, *hbm_);
  save_memory(hooks_->host, *host_);
  for (auto& drive : drives_)
    hooks_->drives.push_back({drive->on_fetch, drive->on_complete, drive->on_admin, drive->on_list_read,
                              drive->on_cqe, drive->on_write_response, drive->status_hook,
                              drive->on_source_read, drive->on_source_issue});
}

void Env::restore_hooks() {
  restore_memory(hooks_->hbm, *hbm_);
  restore_memory(hooks_->host, *host_);
  for (size_t d = 0; d < drives_.size(); ++d) {
    const Hooks::DriveHooks& saved = hooks_->drives[d];
    Drive& drive = *drives_[d];
    drive.on_fetch = saved.fetch;
    drive.on_complete = saved.complete;
    drive.on_admin = saved.admin;
    drive.on_list_read = saved.list_read;
    drive.on_cqe = saved.cqe;
    drive.on_write_response = saved.write_response;
    drive.status_hook = saved.status;
    drive.on_source_read = saved.source_read;
    drive.on_source_issue = saved.source_issue;
    drive.fault_hook = nullptr;
    drive.on_admin_fetch = nullptr;
  }
  on_memory_ack = nullptr;
}

Env::Env(const EnvOptions& options) : options_(options), rng_(options.seed) {
  context_ = std::make_unique<VerilatedContext>();
  std::vector<std::string> args = {"vgd_top_tb"};
  bool have_reset = false;
  bool have_seed = false;
  for (const auto& arg : options_.plusargs) {
    args.push_back(arg);
    have_reset |= arg.rfind("+verilator+rand+reset+", 0) == 0;
    have_seed |= arg.rfind("+verilator+seed+", 0) == 0;
  }
  // random start state unless the command line says otherwise
  if (!have_reset) args.push_back("+verilator+rand+reset+2");
  if (!have_seed) args.push_back("+verilator+seed+" + std::to_string(options_.seed % 0x7fffffff + 1));
  std::vector<const char*> argv;
  for (auto& a : args) argv.push_back(a.c_str());
  context_->commandArgs(static_cast<int>(argv.size()), argv.data());
  context_->fatalOnError(false);
  context_->fatalOnVpiError(false);
  dut_ = std::make_unique<Vvgd_top>(context_.get(), "top");
  // the Q-channel controller holds its request high until it wants a stop
  dut_->qreqn = 1;
  // the clock starts low, so the first step is a rising edge
  dut_->clk = 0;

#if VM_TRACE
  if (options_.trace) {
    context_->traceEverOn(true);
    auto* trace = new VerilatedFstC;
    dut_->trace(trace, 99);
    trace->open(("build/top/" + options_.test + ".fst").c_str());
    trace_ = trace;
  }
#endif

  // outside models
  lite_ = std::make_unique<LiteMaster>(cycle_, rng_());
  MemConfig hbm_config;
  hbm_config.name = "m_mem";
  hbm_ = std::make_unique<MemModel>(cycle_, mem_pins(*dut_), hbm_config, rng_());
  MemConfig host_config;
  host_config.name = "m_up";
  host_config.doorbells = true;
  host_config.write_latency = 60;
  host_config.read_latency = 120;
  host_ = std::make_unique<MemModel>(cycle_, up_pins(*dut_), host_config, rng_());
  link_ = std::make_unique<Link>(cycle_, 8, rng_());
  // Write path: at most 64 reads of the aperture outstanding, 4 in the read-only build
  link_->read_limit = write_path_build ? 64 : 4;
  for (unsigned d = 0; d < 8; ++d) {
    DriveConfig config;
    config.index = d;
    drives_.push_back(std::make_unique<Drive>(cycle_, *link_, config, rng_()));
  }
  AgentOptions agent_options;
  agent_options.latency = 20;
  agent_options.latency_jitter = 10;
  agent_ = std::make_unique<Agent>(cycle_, rng_, agent_options);
  ref_ = std::make_unique<RefModel>(BridgeSetup{}, agent_->pages());
  scoreboard_ = std::make_unique<Scoreboard>(*ref_);
  lists_ = std::make_unique<ListMemory>(*hbm_, *host_, agent_->pages());
  lists_->answer_reads();

  auto on_failure = [this](const std::string& what) { fail(what); };
  agent_->set_failure_handler(on_failure);
  scoreboard_->set_failure_handler(on_failure);
  connect_scoreboard();
  // segment pages are translated and requested for reading only, like sources
  agent_->source_page = [this](uint32_t pasid, uint64_t va) {
    return scoreboard_->source_page(pasid, va) || lists_->list_page(pasid, va);
  };

  // memory side to the scoreboard and the agent
  auto hook_memory = [this](MemModel& memory, bool upstream) {
    Port port = upstream ? Port::kUp : Port::kMem;
    // a replayed command writes its bytes again
    memory.rewrite_expected = [this](uint64_t pa) { return scoreboard_attached_ && scoreboard_->rewrite_expected(pa); };
    memory.on_write_address = [this, upstream](const MemWrite& w) {
      if (upstream && w.user == 0) return;
      agent_->write_issued(upstream, w.address, w.span(), cycle_);
    };
    memory.on_write_ack = [this, upstream, port](const MemWrite& w) {
      bool translated = !upstream || w.user == 2;
      if (upstream && w.user != 0 && w.user != 2) fail("m_up AxUSER " + std::to_string(w.user));
      std::vector<uint8_t> data;
      std::vector<uint8_t> enables;
      w.flatten(data, enables);
      if (translated) agent_->write_acknowledged(upstream, w.address, w.span(), cycle_);
      if (on_memory_ack) on_memory_ack(port, w);
      if (!scoreboard_attached_) return;
      // a refused write did not land
      if (w.resp != kRespOkay) {
        if (translated)
          scoreboard_->memory_write_refused(port, w.address, data.data(), enables.data(),
                                            static_cast<unsigned>(data.size()), w.aw_cycle, w.b_cycle);
        return;
      }
      scoreboard_->memory_write(port, translated, w.address, data.data(), enables.data(),
                                static_cast<unsigned>(data.size()), w.aw_cycle, w.b_cycle);
    };
  };
  hook_memory(*hbm_, false);
  hook_memory(*host_, true);

  // segment and source reads: one 128-byte beat each, AxUSER 2'b10 upstream,
  // and held against invalidations like writes until the beat returns
  auto hook_reads = [this](MemModel& memory, bool upstream) {
    auto source = [this, upstream](const MemRead& r) {
      return upstream || r.address - descriptor_base_ >= descriptor_bytes_;
    };
    memory.on_read = [this, upstream, source](const MemRead& r) {
      if (!source(r)) return;
      if (lists_->holds(r.address)) {
        lists_->read_issued(upstream, r, cycle_);
        agent_->read_issued(upstream, r.address, 128, cycle_);
        return;
      }
      const std::string where = std::string(upstream ? "m_up" : "m_mem") + " source read " + hex(r.address) + ": ";
      if (!write_path_build) fail(where + "the read-only build issues no source read");
      if (r.len != 0 || r.size != 7 || r.burst != 1)
        fail(where + "AxLEN " + std::to_string(r.len) + " AxSIZE " + std::to_string(r.size) + " AxBURST " +
             std::to_string(r.burst) + ", want one INCR beat of 128 bytes");
      if (r.address % 128 != 0) fail(where + "not 128-byte aligned");
      if (upstream && r.user != 2) fail(where + "AxUSER " + std::to_string(r.user) + ", want 2'b10 (translated)");
      if (!upstream && (r.address < ref_->setup().hbm_base || r.address >= ref_->setup().hbm_limit))
        fail(where + "outside the local window");
      if (upstream && r.address >= ref_->setup().hbm_base && r.address < ref_->setup().hbm_limit)
        fail(where + "inside the local window, so it belongs on m_mem");
      ++(upstream ? source_reads_.up : source_reads_.mem);
      if (source_reads_.first_cycle == 0) source_reads_.first_cycle = cycle_;
      agent_->read_issued(upstream, r.address, 128, cycle_);
    };
    memory.on_read_done = [this, upstream, source](const MemRead& r, uint8_t resp) {
      if (!source(r)) {
        // the driver gives each ring an equal share of the descriptor area
        if (resp != kRespOkay && scoreboard_attached_)
          scoreboard_->descriptor_read_refused(
              static_cast<unsigned>((r.address - descriptor_base_) / (descriptor_bytes_ / kNumRings)), cycle_);
        return;
      }
      if (lists_->holds(r.address)) {
        lists_->read_returned(upstream, r, resp, cycle_);
        agent_->read_returned(upstream, r.address, 128, cycle_);
        return;
      }
      ++source_reads_.returned;
      if (resp != kRespOkay) ++source_reads_.errors;
      source_reads_.last_cycle = cycle_;
      agent_->read_returned(upstream, r.address, 128, cycle_);
    };
  };
  hook_reads(*hbm_, false);
  hook_reads(*host_, true);

  // doorbells by address to the drive that owns them
  host_->on_doorbell = [this](uint64_t address, uint32_t value) {
    for (auto& drive : drives_) {
      if (drive->owns_doorbell(address)) {
        drive->doorbell(address - drive->config().bar, value & 0xffff);
        return;
      }
    }
    fail("doorbell write to " + hex(address) + " that no drive owns");
  };

  // drive side to the scoreboard
  for (unsigned d = 0; d < 8; ++d) {
    Drive& drive = *drives_[d];
    drive.on_fetch = [this, d](const Sqe& sqe, uint64_t when) {
      if (scoreboard_attached_) scoreboard_->sqe_fetched(d, sqe.raw.data(), when);
    };
    drive.on_list_read = [this, d](uint64_t address, const uint8_t* data, unsigned bytes) {
      if (scoreboard_attached_) scoreboard_->prp_list_read(d, address, data, bytes, cycle_);
    };
    drive.on_cqe = [this, d](const Cqe& cqe) {
      if (scoreboard_attached_) scoreboard_->cqe_posted(d, cqe.cid, cqe.status, cycle_);
    };
    drive.on_cqe_taken = [this, d](const Cqe& cqe) {
      if (scoreboard_attached_) scoreboard_->cqe_taken(d, cqe.cid, cqe.status, cycle_);
    };
    drive.on_write_response = [this, d](uint64_t address, const uint8_t* data, const uint8_t* enables,
                                        unsigned bytes, uint8_t resp) {
      if (scoreboard_attached_) scoreboard_->inbound_write(d, address, data, enables, bytes, resp, cycle_);
    };
    drive.on_source_read = [this, d](uint64_t address, const std::vector<Beat>& beats) {
      if (!scoreboard_attached_) return;
      std::vector<Scoreboard::SourceBeat> copy(beats.size());
      for (size_t n = 0; n < beats.size(); ++n) {
        copy[n].data = beats[n].data;
        copy[n].resp = beats[n].resp;
      }
      scoreboard_->source_read(d, address, copy, cycle_);
    };
  }

  // drives post before the link drives s_axi in the same cycle
  add(*lite_);
  for (auto& drive : drives_) add(*drive);
  add(*link_);
  add(*hbm_);
  add(*host_);
  add(*agent_);
  save_hooks();
}

Env::~Env() {
#if VM_TRACE
  if (trace_) {
    static_cast<VerilatedFstC*>(trace_)->close();
    delete static_cast<VerilatedFstC*>(trace_);
  }
#endif
  if (dut_) dut_->final();
}

void Env::add(ClockedModel& model) { models_.push_back(&model); }

void Env::eval_and_check() {
  dut_->eval();
  if (context_->gotError()) {
    context_->gotError(false);
    fail("DUT assertion failed, message in the log above");
  }
}

void Env::step(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) {
    if (cycle_ >= options_.max_cycles) fail("test watchdog at " + std::to_string(options_.max_cycles) + " cycles");
    for (ClockedModel* model : models_) model->drive(*dut_);
    eval_and_check();
    // transfers offered in reset are ignored, so the models see none of them
    if (!in_reset_) check_ready_out_of_reset();
    if (in_reset_) {
      // the ports act as before reset until R4, and stay quiet from there to D2
      // even though rst_n is already high for the last three cycles
      if (reset_edges_ >= reset_settle_edges) check_quiet_in_reset();
    } else {
      for (ClockedModel* model : models_) model->sample(*dut_);
    }
    if (!in_reset_ && irq_to_scoreboard && scoreboard_attached_) scoreboard_->irq_sampled(dut_->irq_group, cycle_);
    if (options_.log_axi && !in_reset_) log_handshakes();
    dut_->clk = 1;
    eval_and_check();
#if VM_TRACE
    if (trace_) static_cast<VerilatedFstC*>(trace_)->dump(cycle_ * 10);
#endif
    dut_->clk = 0;
    eval_and_check();
#if VM_TRACE
    if (trace_) static_cast<VerilatedFstC*>(trace_)->dump(cycle_ * 10 + 5);
#endif
    ++cycle_;
    if (in_reset_) {
      ++reset_edges_;
      if (dut_->rst_n && ++release_edges_ == reset_release_edges) in_reset_ = false;
    }
    context_->time(cycle_ * 10);
    collect_model_errors();
  }
}

void Env::log_handshakes() {
  Vvgd_top& d = *dut_;
  auto line = [this](const char* port, const char* channel, uint64_t id, uint64_t address, unsigned len, unsigned size,
                     unsigned user) {
    std::printf("[%llu] %s %s id %llu addr %s len %u size %u user 0x%x\n", static_cast<unsigned long long>(cycle_),
                port, channel, static_cast<unsigned long long>(id), hex(address).c_str(), len, size, user);
  };
  if (d.s_axi_awvalid && d.s_axi_awready)
    line("s_axi", "AW", d.s_axi_awid, d.s_axi_awaddr, d.s_axi_awlen, d.s_axi_awsize, d.s_axi_awuser);
  if (d.s_axi_arvalid && d.s_axi_arready)
    line("s_axi", "AR", d.s_axi_arid, d.s_axi_araddr, d.s_axi_arlen, d.s_axi_arsize, d.s_axi_aruser);
  if (d.m_mem_awvalid && d.m_mem_awready)
    line("m_mem", "AW", d.m_mem_awid, d.m_mem_awaddr, d.m_mem_awlen, d.m_mem_awsize, 0);
  if (d.m_mem_arvalid && d.m_mem_arready)
    line("m_mem", "AR", d.m_mem_arid, d.m_mem_araddr, d.m_mem_arlen, d.m_mem_arsize, 0);
  if (d.m_up_awvalid && d.m_up_awready)
    line("m_up", "AW", d.m_up_awid, d.m_up_awaddr, d.m_up_awlen, d.m_up_awsize, d.m_up_awuser);
  if (d.m_up_arvalid && d.m_up_arready)
    line("m_up", "AR", d.m_up_arid, d.m_up_araddr, d.m_up_arlen, d.m_up_arsize, d.m_up_aruser);
}

// inputs the bridge must take whenever they are offered out of reset
void Env::check_ready_out_of_reset() {
  Vvgd_top& d = *dut_;
  // no ready is demanded while the bridge is stopped on the Q-channel, nor in the
  // cycle in which qacceptn rises, where a transfer can be taken but need not be
  const bool stopped = !d.qacceptn || !qacceptn_last_;
  qacceptn_last_ = d.qacceptn;
  const bool tcpl_offered = tcpl_valid_last_;
  tcpl_valid_last_ = d.ats_tcpl_valid;
  if (stopped) return;
  // a completion offered to a gated ATC waits one cycle (Power)
  if (tcpl_offered && !d.ats_tcpl_ready) fail("ats_tcpl_ready low in the second cycle of a completion");
  if ((d.m_mem_bvalid && !d.m_mem_bready) || (d.m_mem_rvalid && !d.m_mem_rready)) fail("m_mem response refused");
  if ((d.m_up_bvalid && !d.m_up_bready) || (d.m_up_rvalid && !d.m_up_rready)) fail("m_up response refused");
}

void Env::check_quiet_in_reset() {
  Vvgd_top& d = *dut_;
  const std::pair<const char*, bool> outputs[] = {
      {"s_axil_awready", d.s_axil_awready}, {"s_axil_wready", d.s_axil_wready},
      {"s_axil_bvalid", d.s_axil_bvalid},   {"s_axil_arready", d.s_axil_arready},
      {"s_axil_rvalid", d.s_axil_rvalid},   {"s_axi_awready", d.s_axi_awready},
      {"s_axi_wready", d.s_axi_wready},     {"s_axi_bvalid", d.s_axi_bvalid},
      {"s_axi_arready", d.s_axi_arready},   {"s_axi_rvalid", d.s_axi_rvalid},
      {"m_mem_awvalid", d.m_mem_awvalid},   {"m_mem_wvalid", d.m_mem_wvalid},
      {"m_mem_bready", d.m_mem_bready},     {"m_mem_arvalid", d.m_mem_arvalid},
      {"m_mem_rready", d.m_mem_rready},     {"m_up_awvalid", d.m_up_awvalid},
      {"m_up_wvalid", d.m_up_wvalid},       {"m_up_bready", d.m_up_bready},
      {"m_up_arvalid", d.m_up_arvalid},     {"m_up_rready", d.m_up_rready},
      {"ats_treq_valid", d.ats_treq_valid}, {"ats_tcpl_ready", d.ats_tcpl_ready},
      {"ats_inv_ready", d.ats_inv_ready},   {"ats_invcpl_valid", d.ats_invcpl_valid},
      {"ats_prq_valid", d.ats_prq_valid},   {"ats_prgrsp_ready", d.ats_prgrsp_ready},
      {"irq_group", d.irq_group != 0},     {"qdeny", d.qdeny},
      {"qacceptn low", !d.qacceptn},       {"qactive low", !d.qactive},
  };
  const std::string when = dut_->rst_n ? " in reset after rst_n rose" : " in reset";
  for (const auto& output : outputs)
    if (output.second) fail(std::string(output.first) + when);
}

void Env::collect_model_errors() {
  auto first = [this](const std::vector<std::string>& errors) {
    if (!errors.empty()) fail(errors.front());
  };
  first(hbm_->errors());
  first(host_->errors());
  first(link_->errors());
  first(lists_->errors());
  for (auto& drive : drives_) first(drive->errors());
}

void Env::assert_reset() {
  dut_->rst_n = 0;
  dut_->qreqn = 1;
  qacceptn_last_ = true;
  tcpl_valid_last_ = false;
  in_reset_ = true;
  reset_edges_ = 0;
  release_edges_ = 0;
  for (ClockedModel* model : models_) model->reset();
  lists_->reset();
  if (scoreboard_attached_) scoreboard_->reset_asserted();
}

void Env::raise_rst_n() {
  if (!in_reset_ || dut_->rst_n) fail("rst_n raised outside a reset");
  if (reset_edges_ < reset_min_cycles)
    fail("rst_n held low for " + std::to_string(reset_edges_) + " cycles, fewer than " +
         std::to_string(reset_min_cycles));
  dut_->rst_n = 1;
}

void Env::release_reset() {
  raise_rst_n();
  while (in_reset_) step();
}

void Env::reset(unsigned cycles) {
  if (cycles < reset_min_cycles) cycles = reset_min_cycles;
  assert_reset();
  step(cycles);
  release_reset();
}

void Env::run_until(const std::function<bool()>& pred, uint64_t max_cycles, const std::string& what) {
  uint64_t start = cycle_;
  while (!pred()) {
    if (cycle_ - start >= max_cycles)
      fail("watchdog: " + what + " not reached within " + std::to_string(max_cycles) + " cycles");
    step();
  }
}

void Env::run_while_busy(uint64_t max_cycles, const std::string& what) {
  run_until(
      [this] {
        for (ClockedModel* model : models_)
          if (!model->idle()) return false;
        return true;
      },
      max_cycles, what);
}

void Env::reg_write(uint32_t address, uint32_t data) {
  bool done = false;
  uint8_t resp = 0;
  lite_->post_write(address, data, [&](uint32_t, uint8_t r) {
    done = true;
    resp = r;
  });
  run_until([&] { return done; }, 1000, "register write " + hex(address));
  check(resp == kRespOkay, "register write " + hex(address) + " answered " + std::to_string(resp));
}

uint32_t Env::reg_read(uint32_t address, uint32_t* resp_out) {
  bool done = false;
  uint8_t resp = 0;
  uint32_t value = 0;
  lite_->post_read(address, [&](uint32_t v, uint8_t r) {
    done = true;
    resp = r;
    value = v;
  });
  run_until([&] { return done; }, 1000, "register read " + hex(address));
  if (resp_out)
    *resp_out = resp;
  else
    check(resp == kRespOkay, "register read " + hex(address) + " answered " + std::to_string(resp));
  return value;
}

void Env::check(bool condition, const std::string& what) {
  ++checks_;
  if (!condition) fail(what);
}

void Env::fail(const std::string& what) {
  if (failure_.empty()) failure_ = "[" + std::to_string(cycle_) + "] " + what;
  throw TestFailure(failure_);
}

void Env::note(const std::string& what) { std::printf("[%llu] %s\n", static_cast<unsigned long long>(cycle_), what.c_str()); }

void Env::finish() {
  restore_hooks();
  // let doorbells and late responses settle before the final checks
  run_while_busy(200'000, "outside models to go idle at the end of the test");
  step(2'000);
  collect_model_errors();
  if (scoreboard_attached_) {
    scoreboard_->finish(cycle_);
    if (!scoreboard_->errors().empty()) fail(scoreboard_->errors().front());
  }
  check(!context_->gotError(), "DUT assertion failed");
}

void Env::detach_scoreboard() { scoreboard_attached_ = false; }

void Env::restart_scoreboard() {
  checks_ += scoreboard_->checks();
  BridgeSetup setup = ref_->setup();
  scoreboard_.reset();
  ref_ = std::make_unique<RefModel>(setup, agent_->pages());
  scoreboard_ = std::make_unique<Scoreboard>(*ref_);
  scoreboard_->set_failure_handler([this](const std::string& what) { fail(what); });
  lists_->clear_walks();
  connect_scoreboard();
}

void Env::connect_scoreboard() {
  scoreboard_->memory_byte = [this](Port port, uint64_t pa) {
    return (port == Port::kMem ? hbm_ : host_)->store().read(pa);
  };
  scoreboard_->media_byte = [this](unsigned drive, uint32_t nsid, uint64_t lba, uint32_t offset, uint8_t& value) {
    return drive < drives_.size() && drives_[drive]->media_byte(nsid, lba, offset, value);
  };
  ref_->written_block = [this](unsigned drive, uint32_t nsid, uint64_t lba) -> const std::vector<uint8_t>* {
    return drive < drives_.size() ? drives_[drive]->written_block(nsid, lba) : nullptr;
  };
  ref_->memory_byte = [this](Port port, uint64_t pa) {
    return (port == Port::kMem ? hbm_ : host_)->store().read(pa);
  };
  ref_->segment_response = [this](uint32_t pasid, uint64_t beat_va) { return lists_->response(pasid, beat_va); };
  scoreboard_->on_walk = [this](Scoreboard::RequestId id, const Prediction& p) {
    lists_->expect(id, p.descriptor.pasid, p.segment_beats);
  };
}

// registry

namespace {
std::map<std::string, TestBody>& registry() {
  static std::map<std::string, TestBody> tests;
  return tests;
}
}  // namespace

TestRegistration::TestRegistration(const char* name, TestBody body) { registry()[name] = std::move(body); }

int run_main(int argc, char** argv) {
  EnvOptions options;
  bool list = false;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--test" && i + 1 < argc)
      options.test = argv[++i];
    else if (arg == "--seed" && i + 1 < argc)
      options.seed = std::stoull(argv[++i]);
    else if (arg == "--max-cycles" && i + 1 < argc)
      options.max_cycles = std::stoull(argv[++i]);
    else if (arg == "--trace")
      options.trace = true;
    else if (arg == "--log-axi")
      options.log_axi = true;
    else if (arg == "--list")
      list = true;
    else if (arg[0] == '+')
      options.plusargs.push_back(arg);
    else {
      std::fprintf(stderr, "unknown argument %s\n", arg.c_str());
      return 2;
    }
  }
  if (list) {
    for (auto& entry : registry()) std::printf("%s\n", entry.first.c_str());
    return 0;
  }
  auto it = registry().find(options.test);
  if (it == registry().end()) {
    std::printf("FAIL %s %llu no such test\n", options.test.c_str(), static_cast<unsigned long long>(options.seed));
    return 1;
  }

  std::string reason;
  uint64_t cycles = 0;
  uint64_t checks = 0;
  try {
    Env env(options);
    try {
      it->second(env);
      env.finish();
    } catch (const TestFailure&) {
    }
    reason = env.failure();
    cycles = env.cycle();
    checks = env.checks() + env.scoreboard().checks();
    if (reason.empty() && checks == 0) reason = "no check ran";
  } catch (const std::exception& error) {
    reason = std::string("exception: ") + error.what();
  }

  if (reason.empty()) {
    std::printf("PASS %s %llu (%llu cycles, %llu checks)\n", options.test.c_str(),
                static_cast<unsigned long long>(options.seed), static_cast<unsigned long long>(cycles),
                static_cast<unsigned long long>(checks));
    return 0;
  }
  std::printf("FAIL %s %llu %s\n", options.test.c_str(), static_cast<unsigned long long>(options.seed), reason.c_str());
  return 1;
}

}  // namespace vgd

int main(int argc, char** argv) { return vgd::run_main(argc, argv); }
