// ============================================================================
// wd_model_pkg.sv  Transaction-level reference model
// ============================================================================

package wd_model_pkg;

`include "wd_model_mem.svh"
`include "wd_model_tracker.svh"
`include "wd_model_atomic.svh"

  // ==========================================================================
  // Store-to-load forwarding
  // ==========================================================================

  // One older store inside a 16-byte window, oldest first in a list
  typedef struct {
    int          offset;
    int          size;
    logic [63:0] data;
  } wd_model_store_t;

  // Each load byte takes the youngest older store that writes it, and the
  // memory image supplies the rest
  function automatic logic [63:0] wd_model_forward(logic [127:0] window,
                                                   wd_model_store_t stores[$], int offset,
                                                   int size);
    logic [63:0] value = '0;
    for (int i = 0; i < size; i++) begin
      int byte_index = offset + i;
      value[8*i+:8] = window[8*byte_index+:8];
      foreach (stores[s])
        if (byte_index >= stores[s].offset && byte_index < stores[s].offset + stores[s].size)
          value[8*i+:8] = stores[s].data[8*(byte_index-stores[s].offset)+:8];
    end
    return value;
  endfunction

endpackage
