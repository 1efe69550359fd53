// =============================================================================
// sx_cov_main.cpp : coverage file name for each simulation run
// =============================================================================

#include <cstdlib>
#include <string>
#include <unistd.h>
#include <vector>

#include "verilated.h"
#include "verilated_cov.h"

#undef main

int sx_cov_main_inner(int argc, char** argv, char** env);

static bool sx_cov_returned = false;

// Benches that end through std::exit never reach the write at the end of the
// generated main. Their model is still alive then, so the data is written
// here instead.
static void sx_cov_write_at_exit() {
  if (!sx_cov_returned && Verilated::lastContextp() != nullptr) {
    Verilated::lastContextp()->coveragep()->write();
  }
}

// Without SX_COV_DIR the run writes coverage.dat as usual
int main(int argc, char** argv, char** env) {
  std::atexit(sx_cov_write_at_exit);

  std::vector<char*> args(argv, argv + argc);
  static std::string file;
  const char* dir = std::getenv("SX_COV_DIR");
  if (dir != nullptr) {
    std::string name = argv[0];
    name = name.substr(name.rfind('/') + 1);
    file = std::string("+verilator+coverage+file+") + dir + "/" + name + "-" +
           std::to_string(getpid()) + ".dat";
    args.push_back(&file[0]);
  }
  args.push_back(nullptr);

  const int code = sx_cov_main_inner(static_cast<int>(args.size()) - 1, args.data(), env);
  sx_cov_returned = true;
  return code;
}
