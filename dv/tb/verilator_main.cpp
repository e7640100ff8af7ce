// Simulation loop of the Verilator builds, used in place of --main

#include <memory>

#include "verilated.h"
#include "verilated_cov.h"

// The build writes this header, which includes the model's own and names its
// class (ND_MODEL)
#include "verilator_model.h"

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);
    const std::unique_ptr<ND_MODEL> model{new ND_MODEL{context.get(), ""}};

    // Run to $finish or until no event is left. The counts of time 0 are
    // kept, because Verilator counts the line of a combinational block whose
    // loop it has unrolled and split only in the settle evaluation at time 0.
    while (!context->gotFinish()) {
        model->eval();
        if (!model->eventsPending()) break;
        context->time(model->nextTimeSlot());
    }

    // Counters go out before the final blocks run. The final block of a
    // hierarchical block's wrapper deletes the block's model, whose counters
    // the coverage context still points to, so a later write reads freed
    // memory. Only counts made in final blocks are lost, and the RTL has none.
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    model->final();

    context->statsPrintSummary();
    return 0;
}
