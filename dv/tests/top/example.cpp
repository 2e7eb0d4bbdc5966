#include "agent_model.h"
#include "driver.h"
#include "env.h"
#include "scoreboard.h"

#include "Vvgd_top.h"

namespace vgd {

namespace {

constexpr uint64_t kDst = 0x7f20'0000'0000ULL;
constexpr uint64_t kCpl = 0x7f20'00ff'f000ULL;

Descriptor example() {
  Descriptor d;
  d.opcode = kOpcodeRead;
  d.flags = 1;
  d.drive = 3;
  d.nsid = 1;
  d.slba = 0x40000;
  d.nlb = 255;
  d.pasid = 17;
  d.dst_va = kDst;
  d.cpl_va = kCpl;
  d.cpl_tag = 9;
  return d;
}

void run_example(Env& env, PageSize size, bool host) {
  env.reset();
  Driver driver(env);
  driver.bring_up();
  RingConfig ring;
  ring.pasid = 17;
  driver.setup_ring(5, ring);

  uint64_t frames = host ? 0x0000'0040'0000'0000ULL : driver.config().hbm_base + 0x0400'0000;
  driver.map(17, kDst, frames, 128 * 1024, size);
  driver.map(17, kCpl, frames + 0x0100'0000, 4096, PageSize::k4K);

  unsigned id = driver.submit(5, example());
  driver.wait({id}, 400'000);
  driver.check_data(id);
  driver.check_record(id);

  // ring 5 is in group 0; the interrupt clears with its status bit
  env.run_until([&] { return env.dut().irq_group & 1; }, 64, "irq_group[0] after the record");
  env.check(env.reg_read(0x0040) == (1u << 5), "IRQ_STATUS_LO is not ring 5 alone");
  env.reg_write(0x0040, 1u << 5);
  env.scoreboard().irq_cleared(5, env.cycle());
  env.run_until([&] { return (env.dut().irq_group & 1) == 0; }, 64, "irq_group[0] to clear");
  env.check(env.reg_read(0x1000 + 0x40 * 5 + 0x24) == 0, "ring 5 STATUS not zero after the request");
}

}  // namespace

VGD_TEST(example_descriptor) { run_example(env, PageSize::k4K, false); }
VGD_TEST(example_descriptor_64k) { run_example(env, PageSize::k64K, false); }
VGD_TEST(example_descriptor_2m) { run_example(env, PageSize::k2M, false); }
VGD_TEST(example_descriptor_host) { run_example(env, PageSize::k4K, true); }

}  // namespace vgd
