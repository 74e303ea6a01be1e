// Simulation error count

#include "verilated.h"

// Return the failed assertions, $error and $stop calls of the run so far
extern "C" int otf_tb_error_count() { return Verilated::threadContextp()->errorCount(); }
