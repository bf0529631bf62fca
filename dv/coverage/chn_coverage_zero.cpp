#include "verilated.h"
#include "verilated_cov.h"

// Clears every counter of the context, but leaves the values that toggles are compared with.
extern "C" void chn_coverage_zero_counts() {
  Verilated::threadContextp()->coveragep()->zero();
}
