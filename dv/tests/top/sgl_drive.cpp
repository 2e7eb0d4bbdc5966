#include "sgl_common.h"

namespace vgd {

// Drives 0 to 3 take SGL data pointers (FORMAT[24]), drives 4 to 7 PRPs, for
// requests with and without a list. Each PSDT 01 command's PRP list slot is
// read once by its drive and must be refused.
VGD_TEST(sgl_drive_pointers) {
  DriverConfig config;
  config.sgl_pointer_mask = 0x0f;
  SglBench bench(env, config, {3, 4});
  for (unsigned d = 0; d < 4; ++d) env.drive(d).config().probe_prp_list = true;
  const uint32_t format = env.reg_read(drive_reg(0, 0x30));
  env.check(((format >> 24) & 1) == 1, "FORMAT[24] of drive 0 reads " + hex(format));

  std::vector<unsigned> ids;
  uint16_t tag = 0;
  const bool writes = Env::write_path_build;
  for (unsigned d = 0; d < 8; ++d) {
    const unsigned ring = bench.rings[d % 2];
    // one, two and five pages without a list, the last with a PRP list for a PRP drive
    for (uint64_t bytes : {2048ULL, 6144ULL, 20480ULL}) {
      const bool write = writes && tag % 3 == 0;
      const uint64_t va = write ? bench.lists.buffer(bytes, PageSize::k4K, d % 2 != 0, 1024)
                                : bench.buffers.destination(bytes, PageSize::k4K, d % 2 != 0, 1024);
      if (write) bench.driver.fill_source(kSglPasid, va, bytes, bench.seed++);
      Descriptor desc = read_descriptor(d, write ? 2 : 1, 0x1000 + 0x100 * tag, static_cast<uint16_t>(bytes / 512 - 1),
                                        va, bench.buffers.completion(), tag, kSglPasid);
      if (write) desc.opcode = kOpcodeWrite;
      ids.push_back(bench.driver.post(ring, desc));
      ++tag;
    }
    // a list of three Data Blocks of up to five pages each
    for (unsigned n = 0; n < 2; ++n) {
      const bool write = writes && n == 1;
      ScatterOptions options;
      options.max_blocks = 40;
      options.bucket_percent = write ? 0 : 15;
      const auto entries = bench.lists.scatter(48 * 512, options);
      if (write) bench.fill(entries);
      const SglList list = bench.lists.chain(SglBuilder::split(entries, 3));
      ids.push_back(bench.driver.post(ring, bench.request(list, d, 0x8'0000 + 0x100 * tag, 48 * 512, tag, write)));
      ++tag;
    }
  }

  bench.doorbells();
  bench.driver.wait(ids, 600'000);
  bench.check(ids);
  env.step(2000);

  uint64_t probes = 0;
  for (unsigned d = 0; d < 8; ++d) {
    const Drive& drive = env.drive(d);
    const std::string name = "drive " + std::to_string(d) + ": ";
    if (d < 4) {
      env.check(drive.sgl_commands == drive.commands_fetched && drive.sgl_commands != 0,
                name + std::to_string(drive.sgl_commands) + " PSDT 01 commands of " +
                    std::to_string(drive.commands_fetched));
      env.check(drive.list_probes == drive.sgl_commands && drive.list_probes_refused == drive.list_probes,
                name + std::to_string(drive.list_probes_refused) + " of " + std::to_string(drive.list_probes) +
                    " PRP list reads refused, " + std::to_string(drive.sgl_commands) + " sent");
      // in the read-write build a list read can return behind source reads, after its command ended
      env.check(drive.list_probes_live != 0 && (Env::write_path_build || drive.list_probes_live == drive.list_probes),
                name + std::to_string(drive.list_probes_live) + " of " + std::to_string(drive.list_probes) +
                    " PRP list reads answered before their command's completion entry");
      probes += drive.list_probes;
    } else {
      env.check(drive.sgl_commands == 0, name + "PSDT 01 with FORMAT[24] clear");
    }
  }
  const uint32_t rejects = env.reg_read(kRegRejectCount);
  env.check(rejects == probes, "REJECT_COUNT " + std::to_string(rejects) + ", want " + std::to_string(probes) +
                                   " refused PRP list reads");
  env.check(env.reg_read(kRegEventStatus) & kEventRefused, "EVENT_STATUS[2] not set by the refused reads");
  env.check(env.scoreboard().sgl_pointer_sqes() != 0, "no SGL data pointer was checked");
}

}  // namespace vgd
