// ============================================================================
// wd_fed_pkg.sv  Disambiguator entry and interface types
// ============================================================================

package wd_fed_pkg;

  import wd_pkg::*;

  localparam int unsigned LINE_END_W = LINE_OFF_W + 1;
  localparam int unsigned BYTE_CNT_W = 4;

  // Entry given to one decode slot
  typedef struct packed {
    logic                 valid;
    logic [FED_IDX_W-1:0] idx;
  } wd_fed_alloc_t;

  // Bytes [first, last) of one line
  typedef struct packed {
    line_addr_t            line;
    logic [LINE_OFF_W-1:0] first;
    logic [LINE_END_W-1:0] last;
  } wd_fed_span_t;

  typedef struct packed {
    logic         valid;
    wd_fed_span_t span;
  } wd_fed_range_t;

  // Store translated in the front end; high holds the part past a line end
  typedef struct packed {
    logic                 valid;
    logic [FED_IDX_W-1:0] idx;
    wd_fed_range_t        low;
    wd_fed_range_t        high;
  } wd_fed_resolve_t;

  // Bytes a store of this size writes
  function automatic logic [BYTE_CNT_W-1:0] size_bytes(wd_size_e size);
    return BYTE_CNT_W'(1) << size;
  endfunction

  // True when two spans share a byte
  function automatic logic span_overlap(wd_fed_span_t a, wd_fed_span_t b);
    return (a.line == b.line) && (LINE_END_W'(a.first) < b.last) && (LINE_END_W'(b.first) < a.last);
  endfunction

endpackage
