// Error count of the running simulation, for the verdict of the Verilator testbenches

#include "verilated.h"

// Every failed assertion, $error and $stop of the run so far, also those that +verilator+error+limit+N lets pass
extern "C" int otf_tb_error_count() { return Verilated::threadContextp()->errorCount(); }
