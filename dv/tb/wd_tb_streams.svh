// ============================================================================
// wd_tb_streams.svh  Large programs, sustained throughput and build checks
// ============================================================================

class wd_tb_streams extends wd_tb_translation;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      default: super.dispatch(name);
    endcase
  endtask

endclass
