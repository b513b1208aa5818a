// ============================================================================
// wd_tb_closure.svh  Coverage closure tests
// ============================================================================

class wd_tb_closure extends wd_tb_streams;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      default: super.dispatch(name);
    endcase
  endtask

endclass
