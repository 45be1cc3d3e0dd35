#include <memory>

#include "verilated.h"
#include "verilated_cov.h"

#define KMR_STRING(text) #text
#define KMR_HEADER(model) KMR_STRING(model.h)
#include KMR_HEADER(KMR_MODEL)

// The coverage data is written before the final blocks run, because the final block of each
// hierarchical block deletes its model and with it the counters of its coverage points.
int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);
    contextp->commandArgs(argc, argv);
    const std::unique_ptr<KMR_MODEL> topp{new KMR_MODEL{contextp.get(), ""}};

    while (!contextp->gotFinish()) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }

    contextp->coveragep()->write();
    contextp->coveragep()->clear();
    topp->final();
    contextp->statsPrintSummary();
    return 0;
}
