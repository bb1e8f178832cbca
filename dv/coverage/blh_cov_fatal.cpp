// Coverage on a failing stop

#include "verilated.h"
#include "verilated_cov.h"

#include <cstdio>
#include <cstdlib>

// Replaces Verilator's vl_fatal, which $stop, $fatal and the error limit end in. The stock
// version exits before main() writes the coverage file, so a failing run would leave no data.
void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) VL_MT_UNSAFE {
    static bool stopping = false;
    (void)hier;
    VerilatedContext* const contextp = Verilated::threadContextp();
    contextp->gotError(true);
    contextp->gotFinish(true);

    // Report as the stock version does
    if (filename && filename[0]) {
        VL_PRINTF("%%Error: %s:%d: %s\n", filename, linenum, msg);
    } else {
        VL_PRINTF("%%Error: %s\n", msg);
    }
    Verilated::runFlushCallbacks();

    // Write the coverage gathered so far, once, since writing can fail fatally too
    if (!stopping) {
        stopping = true;
        VL_PRINTF("Writing coverage before the exit\n");
        contextp->coveragep()->write();
    }

    // Exit with a failure, flushing every open file of the testbench
    VL_PRINTF("Aborting...\n");
    Verilated::runFlushCallbacks();
    Verilated::runExitCallbacks();
    std::exit(1);
}
