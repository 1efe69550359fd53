// =============================================================================
// sx_tb_exit.cpp : assertion count and exit status
// =============================================================================

#include <cstdio>
#include <cstdlib>

#include "verilated.h"

extern "C" int sx_tb_assert_errors();
extern "C" void sx_tb_exit(int code);

// Assertion failures are counted by the runtime, which runs on past them
// because the bench is started with a high +verilator+error+limit.
int sx_tb_assert_errors()
{
    return Verilated::threadContextp()->errorCount();
}

// $finish always leaves with status zero, so a failing test ends here.
void sx_tb_exit(int code)
{
    std::fflush(stdout);
    std::fflush(stderr);
    std::exit(code);
}
