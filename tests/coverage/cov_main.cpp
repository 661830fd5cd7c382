// Simulation loop of the coverage builds: the loop of Verilator's --main, except
// that a failing check ($fatal, $stop) ends the run instead of aborting it, so the
// coverage data of a failing test is still written; the exit status is 1 then.

#include "verilated.h"
#define COV_STR2(x) #x
#define COV_STR(x) COV_STR2(x)
#include COV_STR(COV_TOP.h)

int main(int argc, char** argv, char**) {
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
    topp->final();
    contextp->coveragep()->write();
    contextp->statsPrintSummary();
    return contextp->gotError() ? 1 : 0;
}
