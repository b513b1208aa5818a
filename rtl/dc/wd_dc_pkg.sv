// ============================================================================
// wd_dc_pkg.sv  Data-cache geometry, shared-pipe ops and helpers
// ============================================================================

package wd_dc_pkg;

  import wd_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================

  // The way count is a parameter of wd_dc, so the way, row, tag-row and
  // pseudo-LRU types are declared in the modules that take it.
  localparam int unsigned SET_W = $clog2(DC_SETS);
  localparam int unsigned FULL_WAY_W = $clog2(DC_WAYS);
  localparam int unsigned BANK_W = $clog2(DC_BANKS);
  localparam int unsigned DW_W = 3;
  localparam int unsigned TAG_W = PALEN - 12;
  localparam int unsigned HALF_W = LINE_W / 2;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [DC_BANKS-1:0] bank_mask_t;
  typedef logic [TAG_W-1:0] tag_t;

  // ==========================================================================
  // Shared lookup pipe
  // ==========================================================================

  typedef enum logic [2:0] {
    SH_COH  = 3'd0,
    SH_FILL = 3'd1,
    SH_WR   = 3'd2,
    SH_RD   = 3'd3
  } sh_kind_e;

  // One op on the shared tag port. WR writes the doubleword (read, merge and
  // write when byte_en is not full); RD reads it for an atomic.
  typedef struct packed {
    logic            valid;
    sh_kind_e        kind;
    line_addr_t      line;
    logic [DW_W-1:0] dw;
    logic [7:0]      byte_en;
    xlen_t           data;
    logic            from_amo;
    logic            is_sc;
    logic            check_lost;
    logic            snoop;
    logic            read;
    logic            inv;
    logic            down;
  } sh_op_t;

  // Line fill steps
  typedef enum logic [2:0] {
    FILL_IDLE = 3'd0,
    FILL_RD0  = 3'd1,
    FILL_RD1  = 3'd2,
    FILL_WR0  = 3'd3,
    FILL_WR1  = 3'd4,
    FILL_DONE = 3'd5
  } fill_state_e;

  // Outcome of a WR or RD op for the atomic engine, one cycle after S2
  typedef struct packed {
    logic      valid;
    logic      done;
    logic      sc_fail;
    logic      miss_accepted;
    mshr_idx_t mshr;
    xlen_t     rdata;
  } sh_result_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Each helper takes the whole line address and keeps one field of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t line_set(line_addr_t line);
    return line[SET_W-1:0];
  endfunction

  function automatic tag_t line_tag(line_addr_t line);
    return line[LINE_ADDR_W-1:SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Index of the one set bit. A build with fewer ways passes its mask with
  // the missing ways clear and keeps the low bits of the result.
  function automatic logic [FULL_WAY_W-1:0] way_encode(logic [DC_WAYS-1:0] mask);
    logic [FULL_WAY_W-1:0] way;
    way = '0;
    for (int idx = 0; idx < DC_WAYS; idx++) begin
      if (mask[idx]) begin
        way = way | FULL_WAY_W'(idx);
      end
    end
    return way;
  endfunction

  // An access of this size from this offset runs into the next doubleword
  function automatic logic crosses_dw(logic [2:0] offset, wd_size_e size);
    case (size)
      SIZE_B:  return 1'b0;
      SIZE_H:  return offset == 3'd7;
      SIZE_W:  return offset > 3'd4;
      default: return offset != 3'd0;
    endcase
  endfunction

endpackage
