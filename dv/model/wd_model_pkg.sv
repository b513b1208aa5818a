// ============================================================================
// wd_model_pkg.sv  Transaction-level reference model
// ============================================================================

package wd_model_pkg;

`include "wd_model_mem.svh"
`include "wd_model_tracker.svh"

endpackage
