// ============================================================================
// wd_tb_kill.svh  Tests that kill table mutants
// ============================================================================

class wd_tb_kill extends wd_tb_closure;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      default: super.dispatch(name);
    endcase
  endtask

endclass
