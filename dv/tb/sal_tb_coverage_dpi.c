/* Only Verilator builds this file's code, as C++. The simulator sees an empty file. */
#ifdef VERILATOR
#include "verilated.h"
#include "verilated_cov.h"

/* The receiver's hierarchical block frees its model in its final block, and
   the coverage file is written after the final blocks. The file is written
   here before $finish and its points are dropped, so the later write has
   nothing left to read and goes nowhere. */
extern "C" void sal_tb_coverage_write(void) {
  VerilatedContext *context = Verilated::threadContextp();
  context->coveragep()->write(context->coverageFilename());
  context->coveragep()->clear();
  context->coverageFilename("/dev/null");
}
#endif
