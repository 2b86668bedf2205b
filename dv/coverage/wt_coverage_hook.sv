// Writes the coverage counters when a C++ harness deletes its model.
module wt_coverage_hook;
  /*verilator no_inline_module*/

  // The harness neither calls final() nor writes coverage, and its context outlives the model, so
  // we write from the destructor while the counters still exist.
`systemc_header
#include "verilated_cov.h"
`systemc_dtor
  vlSymsp->_vm_contextp__->coveragep()->write();
`verilog

  // keeps the instance from being optimized away
  /*verilator coverage_off*/
  initial $c("");
  /*verilator coverage_on*/
endmodule

bind `WT_COVERAGE_TOP wt_coverage_hook coverage_hook ();
