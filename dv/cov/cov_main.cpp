#include <memory>

#include "verilated.h"
#include "verilated_cov.h"

#define COV_STRING(x) #x
#define COV_HEADER(x) COV_STRING(x.h)
#include COV_HEADER(COV_TOP)

// same loop as verilator's own main, except that $stop, $fatal and a failed assertion end the run
// without aborting, so a failing test still writes its coverage data
int main(int argc, char** argv) {
  Verilated::debug(0);
  const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
  contextp->threads(1);
  contextp->fatalOnError(false);
  contextp->commandArgs(argc, argv);
  const std::unique_ptr<COV_TOP> topp{new COV_TOP{contextp.get(), ""}};

  while (!contextp->gotFinish()) {
    topp->eval();
    if (!topp->eventsPending()) break;
    contextp->time(topp->nextTimeSlot());
  }

  const bool finished = contextp->gotFinish();
  topp->final();
  contextp->coveragep()->write();
  return (contextp->gotError() || !finished) ? 1 : 0;
}
