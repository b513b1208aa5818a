// ============================================================================
// wd_tb_pkg.sv  Testbench classes
// ============================================================================

package wd_tb_pkg;

  import wd_pkg::*;
  import wd_model_pkg::*;

  typedef class wd_tb_core;
  typedef class wd_tb_l2;

`include "wd_tb_log.svh"
`include "wd_tb_trace.svh"
`include "wd_tb_uop.svh"
`include "wd_tb_judge.svh"
`include "wd_tb_ptw.svh"
`include "wd_tb_l2.svh"
`include "wd_tb_core.svh"
`include "wd_tb_gen.svh"
`include "wd_tb_env.svh"
`include "wd_tb_tests.svh"
`include "wd_tb_directed.svh"
`include "wd_tb_coherence.svh"
`include "wd_tb_translation.svh"
`include "wd_tb_streams.svh"
`include "wd_tb_closure.svh"
`include "wd_tb_kill.svh"
`include "wd_tb_recovery.svh"
`include "wd_tb_mutants.svh"
`include "wd_tb_atomic.svh"
`include "wd_tb_killmeet.svh"
`include "wd_tb_rules.svh"
`include "wd_tb_review.svh"
`include "wd_tb_snoopgap.svh"
`include "wd_tb_spec.svh"
`include "wd_tb_review2.svh"
`include "wd_tb_amospin.svh"
`include "wd_tb_lrsc.svh"
`include "wd_tb_evict.svh"
`include "wd_tb_loadhold.svh"
`include "wd_tb_victim.svh"
`include "wd_tb_system.svh"
`include "wd_tb_ordering.svh"
`include "wd_tb_review3.svh"

endpackage
