// ============================================================================
// wd_dc_pkg.sv  Data-cache geometry, shared-pipe ops and helpers
// ============================================================================

package wd_dc_pkg;

  import wd_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int unsigned SET_W = $clog2(DC_SETS);
  localparam int unsigned WAY_W = $clog2(DC_WAYS);
  localparam int unsigned BANK_W = $clog2(DC_BANKS);
  localparam int unsigned DW_W = 3;
  localparam int unsigned ROW_W = SET_W + WAY_W + 1;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned TAG_W = PALEN - 12;
  localparam int unsigned TAG_ROW_W = TAG_W * DC_WAYS;
  localparam int unsigned PLRU_W = DC_WAYS - 1;
  localparam int unsigned HALF_W = LINE_W / 2;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [DC_WAYS-1:0] way_mask_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [DC_BANKS-1:0] bank_mask_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [TAG_ROW_W-1:0] tag_row_t;
  typedef logic [PLRU_W-1:0] plru_t;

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

  // Outcome of a WR or RD op for the atomic engine, one cycle after S2
  typedef struct packed {
    logic      valid;
    logic      done;
    logic      sc_fail;
    logic      miss_accepted;
    mshr_idx_t mshr;
    xlen_t     rdata;
  } sh_result_t;

  // Fill lookup result handed to the fill engine
  typedef struct packed {
    logic       valid;
    way_t       way;
    logic       present;
    wd_mesi_e   victim_state;
    line_addr_t victim_line;
    tag_row_t   tag_row;
  } fill_look_t;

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

  function automatic row_t bank_row(set_t set, way_t way, logic half);
    return {set, way, half};
  endfunction

  function automatic way_t way_encode(way_mask_t mask);
    way_t way;
    way = '0;
    for (int idx = 0; idx < DC_WAYS; idx++) begin
      if (mask[idx]) begin
        way = way | WAY_W'(idx);
      end
    end
    return way;
  endfunction

  function automatic way_t first_way(way_mask_t mask);
    way_t way;
    way = '0;
    for (int idx = DC_WAYS - 1; idx >= 0; idx--) begin
      if (mask[idx]) begin
        way = WAY_W'(idx);
      end
    end
    return way;
  endfunction

  // Tree pseudo-LRU: node 0 is the root, a set bit points the victim upward
  function automatic plru_t plru_touch(plru_t bits, way_t way);
    plru_t next;
    next    = bits;
    next[0] = ~way[2];
    if (way[2]) begin
      next[2] = ~way[1];
    end else begin
      next[1] = ~way[1];
    end
    next[3+way[2:1]] = ~way[0];
    return next;
  endfunction

  function automatic way_t plru_victim(plru_t bits);
    logic upper;
    logic mid;
    upper = bits[0];
    mid   = upper ? bits[2] : bits[1];
    return {upper, mid, bits[3+{upper, mid}]};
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
