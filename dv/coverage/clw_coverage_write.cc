#include "verilated.h"
#include "verilated_cov.h"

// The harness owns its context and never writes coverage itself, so the bound
// module's final block calls this to save it under +verilator+coverage+file+.
extern "C" void clw_coverage_write() { Verilated::threadContextp()->coveragep()->write(); }
