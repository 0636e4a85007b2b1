// Replaces vl_fatal in coverage builds so that a failing test still writes its coverage file
#include "verilated.h"
#include "verilated_cov.h"

#include <cstdlib>

void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) {
    (void)hier;
    VerilatedContext* const contextp = Verilated::threadContextp();
    contextp->gotError(true);
    contextp->gotFinish(true);
    VL_PRINTF("%%Error: %s:%d: %s\n", filename, linenum, msg);
    Verilated::runFlushCallbacks();
    VL_PRINTF("Aborting...\n");
    contextp->coveragep()->write();
    Verilated::runFlushCallbacks();
    Verilated::runExitCallbacks();
    std::exit(1);
}
