// Coverage file of a Verilator coverage build, written from the final block of fj_coverage_dump
#if VM_COVERAGE
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void fj_coverage_write() {
  VerilatedContext* context = Verilated::threadContextp();
  const std::string prefix = "+coverage_file=";
  std::string file = context->commandArgsPlusMatch("coverage_file=");
  file = file.rfind(prefix, 0) == 0 ? file.substr(prefix.size()) : "coverage.dat";
  context->coveragep()->write(file.c_str());
}
#endif
