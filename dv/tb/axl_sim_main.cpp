// -----------------------------------------------------------------------------------------------
// axl_sim_main -- simulation loop of every Verilator simulator of the testbench (top level and
//                 unit testbenches), in place of Verilator's --main.
// Function : runs the model until $finish, then its final blocks, like --main; in addition the
//            coverage data file is written on every way the simulation ends: $finish, a failed
//            assertion or $fatal (Verilator's fatal path calls the exit callbacks before it
//            exits with status 1), and SIGTERM or SIGINT (the test runner's time-out: the loop
//            stops at the next time step and ends as on $finish, with a non-zero status).
//            A run that stops early thus still contributes the code it executed.
// Model    : the build folder holds axl_sim_top.h, written by dv/run_tests.py, which includes
//            the model header and defines AXL_SIM_TOP as the model class.
// Exit     : 0 after $finish without an error; 1 after an error, a stop or a signal.
// -----------------------------------------------------------------------------------------------
#include <csignal>
#include <memory>

#include "verilated.h"
#include "axl_sim_top.h"

namespace {

volatile std::sig_atomic_t g_stop_signal = 0;
bool g_coverage_written = false;

void on_signal(int sig) { g_stop_signal = sig; }

// Writes the coverage data once, on whichever way the run ends first.
void write_coverage(void*) {
#if VM_COVERAGE
  if (!g_coverage_written) {
    g_coverage_written = true;
    Verilated::threadContextp()->coveragep()->write();
  }
#endif
}

}  // namespace

int main(int argc, char** argv, char**) {
  Verilated::debug(0);
  const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
  contextp->threads(1);
  contextp->commandArgs(argc, argv);
  const std::unique_ptr<AXL_SIM_TOP> topp{new AXL_SIM_TOP{contextp.get(), ""}};

  // A failed assertion or $fatal leaves through vl_fatal, which runs the exit callbacks.
  Verilated::addExitCb(write_coverage, nullptr);
  std::signal(SIGTERM, on_signal);
  std::signal(SIGINT, on_signal);

  while (!contextp->gotFinish() && !g_stop_signal) {
    topp->eval();
    if (!topp->eventsPending()) break;
    contextp->time(topp->nextTimeSlot());
  }
  if (g_stop_signal) {
    VL_PRINTF("%%Error: simulation stopped by signal %d at time %lu\n",
              static_cast<int>(g_stop_signal), static_cast<unsigned long>(contextp->time()));
  }

  topp->final();
  write_coverage(nullptr);
  contextp->statsPrintSummary();
  return (g_stop_signal || contextp->gotError()) ? 1 : 0;
}
