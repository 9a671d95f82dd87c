#include <memory>

#include "verilated.h"
#include "verilated_cov.h"
#include "Vcel_tb_top.h"

int main(int argc, char** argv, char**) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);
    contextp->commandArgs(argc, argv);
    const std::unique_ptr<Vcel_tb_top> topp{new Vcel_tb_top{contextp.get(), ""}};

    while (!contextp->gotFinish()) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }

    // The coverage data is written before the final processes, because the final process of a
    // hierarchical block deletes its model and with it the counters that the data points to.
#if VM_COVERAGE
    contextp->coveragep()->write();
#endif
    topp->final();
    contextp->statsPrintSummary();
    return 0;
}
