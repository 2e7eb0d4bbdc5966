#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>

#include "Vvgd_formal_tb.h"
#include "verilated.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  auto top = std::make_unique<Vvgd_formal_tb>(context.get());

  unsigned long cycles = 200000;
  for (int i = 1; i < argc; i++) {
    if (std::string(argv[i]) == "--cycles" && i + 1 < argc) cycles = std::strtoul(argv[++i], nullptr, 10);
  }

  unsigned long cycle = 0;
  for (; cycle < cycles && !context->gotFinish() && !context->gotError(); cycle++) {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
  }
  top->final();
  if (context->gotError()) {
    std::printf("stopped by a failed assertion in cycle %lu\n", cycle);
    return 1;
  }
  std::printf("ran %lu cycles\n", cycle);
  return 0;
}
