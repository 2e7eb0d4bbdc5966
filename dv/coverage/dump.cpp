#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// The coverage wrapper calls this from the model's destructor, while the counters still exist.
// The context forgets the model's points afterwards, because they point into the model.
void vgd_coverage_dump(VerilatedContext* context) {
  static int serial = 0;
  const char* dir = std::getenv("VGD_COVERAGE_DIR");
  VerilatedCovContext* coverage = context->coveragep();
  if (dir == nullptr || *dir == '\0') {
    coverage->clear();
    return;
  }
  // name the database after the program's path below the build folder, so that each testbench and build is known
  char exe[4096];
  const ssize_t length = readlink("/proc/self/exe", exe, sizeof(exe) - 1);
  std::string program = "model";
  if (length > 0) {
    program.assign(exe, static_cast<size_t>(length));
    const char* build = std::getenv("VGD_COVERAGE_BUILD");
    const std::string prefix = build != nullptr ? std::string(build) + "/" : std::string();
    if (!prefix.empty() && program.rfind(prefix, 0) == 0) {
      program = program.substr(prefix.size());
    } else {
      program = program.substr(program.rfind('/') + 1);
    }
    for (char& c : program) {
      if (c == '/') c = '-';
    }
  }
  const std::string base =
      std::string(dir) + "/" + program + "." + std::to_string(getpid()) + "." + std::to_string(serial++);

  // every point with its instances merged
  coverage->forcePerInstance(false);
  coverage->write(base + ".dat");

  // cover properties per instance, so that each bound checker counts on its own
  coverage->forcePerInstance(true);
  coverage->write(base + ".inst.tmp");
  coverage->forcePerInstance(false);
  std::ifstream in(base + ".inst.tmp");
  std::ofstream out(base + ".inst");
  const std::string user_type = std::string("\001t\002user");
  std::string line;
  while (std::getline(in, line)) {
    if (line.rfind("#", 0) == 0 || line.find(user_type) != std::string::npos) out << line << '\n';
  }
  in.close();
  std::remove((base + ".inst.tmp").c_str());
  coverage->clear();
}
