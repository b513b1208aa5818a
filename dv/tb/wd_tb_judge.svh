// ============================================================================
// wd_tb_judge.svh  Hook for outcomes that the trace cannot fix
// ============================================================================

// A test that lets the block choose between legal outcomes judges the
// completions it owns. A judged uop has its expected exception and rd value
// rewritten, so that the commit checks of the core model agree with it.
class wd_tb_judge;

  // Returns 1 when the judge has checked the completion's data itself
  virtual function bit store_done(wd_tb_uop uop, wd_st_done_t done, longint cycle);
    return 0;
  endfunction

endclass
