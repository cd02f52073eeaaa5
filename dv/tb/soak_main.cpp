// Soak run of tb_top

#include <memory>

#include "Vtb_top.h"
#include "verilated.h"

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);

    // Let $fatal and failed assertions end the run like $finish, as in the coverage build, so
    // both builds give a test the same verdict
    contextp->fatalOnError(false);
    contextp->commandArgs(argc, argv);

    const std::unique_ptr<Vtb_top> topp{new Vtb_top{contextp.get(), ""}};
    while (!contextp->gotFinish()) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }

    topp->final();
    return contextp->gotError() ? 1 : 0;
}
