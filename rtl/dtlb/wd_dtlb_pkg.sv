// ============================================================================
// wd_dtlb_pkg.sv  DTLB page-size masks and permission check
// ============================================================================

package wd_dtlb_pkg;

  import wd_pkg::*;

  localparam int unsigned LEVEL_BITS = 9;

  // PTE bit positions
  localparam int unsigned PTE_V = 0;
  localparam int unsigned PTE_R = 1;
  localparam int unsigned PTE_W = 2;
  localparam int unsigned PTE_X = 3;
  localparam int unsigned PTE_U = 4;
  localparam int unsigned PTE_G = 5;
  localparam int unsigned PTE_A = 6;
  localparam int unsigned PTE_D = 7;
  localparam int unsigned PTE_PPN_LO = 10;
  localparam int unsigned PTE_PPN_W = 44;
  localparam int unsigned PTE_RSVD = PTE_PPN_LO + PTE_PPN_W;

  // VPN bits compared for a page of this size
  function automatic logic [VPN_W-1:0] vpn_mask(wd_pg_e level);
    logic [VPN_W-1:0] mask;
    mask = '1;
    case (level)
      PG_2M:   mask[1*LEVEL_BITS-1:0] = '0;
      PG_1G:   mask[2*LEVEL_BITS-1:0] = '0;
      PG_512G: mask[3*LEVEL_BITS-1:0] = '0;
      default: mask = '1;
    endcase
    return mask;
  endfunction

  // Physical page of a VPN inside a (super)page
  function automatic logic [PPN_W-1:0] page_ppn(logic [PPN_W-1:0] ppn, logic [PPN_W-1:0] vpn_low,
                                                wd_pg_e level);
    logic [PPN_W-1:0] keep;
    keep = PPN_W'(vpn_mask(level));
    return (ppn & keep) | (vpn_low & ~keep);
  endfunction

  // Page fault from the leaf bits (A and D are never set by hardware)
  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
    logic a;
    logic d;
  } leaf_perm_t;

  function automatic logic perm_fault(leaf_perm_t perm, logic is_store, wd_priv_e priv, logic sum,
                                      logic mxr);
    logic fault;
    fault = 1'b0;
    if (priv == PRIV_U && !perm.u) begin
      fault = 1'b1;
    end
    if (priv == PRIV_S && perm.u && !sum) begin
      fault = 1'b1;
    end
    if (is_store) begin
      if (!perm.w || !perm.d) begin
        fault = 1'b1;
      end
    end else if (!(perm.r || (perm.x && mxr))) begin
      fault = 1'b1;
    end
    if (!perm.a) begin
      fault = 1'b1;
    end
    return fault;
  endfunction

endpackage
