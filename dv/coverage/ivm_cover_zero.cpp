// ============================================================================
// ivm_cover_zero.cpp
// Coverage counter reset called from the testbench
// ============================================================================

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void ivm_coverage_zero() { Verilated::threadContextp()->coveragep()->zero(); }
