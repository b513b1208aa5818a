// ============================================================================
// wd_eau_utlb.sv  Micro-TLB of the early address unit
// ============================================================================

module wd_eau_utlb
  import wd_pkg::*;
#(
    parameter int unsigned ENTRIES = UTLB_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Only mode and ASID are taken from satp
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_sys_t core_utlb_sys,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lookups, D+3
    input  wd_dtlb_req_t [DEC_WIDTH-1:0] eau_utlb_req_d3,
    output wd_dtlb_rsp_t [DEC_WIDTH-1:0] utlb_eau_rsp_d3,

    // Refill and flush
    output wd_utlb_refill_req_t                 eau_dtlb_refill_req,
    input  wd_utlb_refill_rsp_t                 dtlb_eau_refill_rsp,
    input  wd_tlb_flush_t                       dtlb_eau_flush,
    input  logic                [TLB_GEN_W-1:0] dtlb_eau_gen
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned LEVEL_BITS = 9;
  localparam int unsigned SUPER_W = 3 * LEVEL_BITS;

  typedef logic [VPN_W-1:0] vpn_t;
  typedef logic [ENTRIES-1:0] utlb_mask_t;

  // The victim pointer wraps by overflow
  if (ENTRIES < 2 || ENTRIES > UTLB_ENTRIES || (ENTRIES & (ENTRIES - 1)) != 0) begin : g_size_check
    $error("wd_eau_utlb: ENTRIES must be a power of two from 2 to %0d", UTLB_ENTRIES);
  end

  // VPN bits a page of this level compares
  function automatic vpn_t level_mask(wd_pg_e level);
    return {VPN_W{1'b1}} << (LEVEL_BITS * level);
  endfunction

  function automatic logic vpn_match(vpn_t a, vpn_t b, wd_pg_e level);
    return ((a ^ b) & level_mask(level)) == '0;
  endfunction

  // Coarser of two page levels
  function automatic wd_pg_e level_max(wd_pg_e a, wd_pg_e b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // Entries
  // ==========================================================================

  utlb_mask_t                  valid_q;
  wd_tlb_entry_t [ENTRIES-1:0] entry_q;
  logic          [ENTRY_W-1:0] victim_q;

  // ==========================================================================
  // Mode
  // ==========================================================================

  wd_satp_mode_e               satp_mode;
  logic          [ ASID_W-1:0] satp_asid;
  logic                        mode_bare;
  logic                        mode_sv39;
  logic                        mode_sv48;

  assign satp_mode = wd_satp_mode_e'(core_utlb_sys.satp[XLEN-1-:4]);
  assign satp_asid = core_utlb_sys.satp[XLEN-5-:ASID_W];
  assign mode_bare = (core_utlb_sys.priv == PRIV_M) || (satp_mode == SATP_BARE);
  assign mode_sv39 = !mode_bare && (satp_mode == SATP_SV39);
  assign mode_sv48 = !mode_bare && (satp_mode == SATP_SV48);

  // ==========================================================================
  // Lookup
  // ==========================================================================

  logic [DEC_WIDTH-1:0] lookup_miss;

  for (genvar slot = 0; slot < DEC_WIDTH; slot++) begin : g_lookup
    xlen_t                       vaddr;
    vpn_t                        vpn;
    logic                        canonical;
    utlb_mask_t                  match;
    wd_tlb_entry_t               hit_entry;
    logic          [SUPER_W-1:0] super_mask;
    logic          [  PPN_W-1:0] ppn;
    logic                        misaligned;
    logic                        perm_fail;
    logic                        translated_fault;

    assign vaddr = eau_utlb_req_d3[slot].vaddr;
    assign vpn   = vaddr[12+:VPN_W];

    // Upper bits must repeat the top bit of the translated range
    always_comb begin
      canonical = 1'b0;
      if (mode_sv39) begin
        canonical = (&vaddr[XLEN-1:38]) || !(|vaddr[XLEN-1:38]);
      end else if (mode_sv48) begin
        canonical = (&vaddr[XLEN-1:47]) || !(|vaddr[XLEN-1:47]);
      end
    end

    always_comb begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        match[entry] = valid_q[entry] &&
                       (entry_q[entry].global_page || (entry_q[entry].asid == satp_asid)) &&
                       vpn_match(entry_q[entry].vpn, vpn, entry_q[entry].level);
      end
    end

    always_comb begin
      hit_entry = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        hit_entry |= match[entry] ? entry_q[entry] : '0;
      end
    end

    // Page select
    assign super_mask = ~({SUPER_W{1'b1}} << (LEVEL_BITS * hit_entry.level));
    assign ppn        = (hit_entry.ppn & ~PPN_W'(super_mask)) |
                        (PPN_W'(vpn[SUPER_W-1:0]) & PPN_W'(super_mask));
    assign misaligned = |(hit_entry.ppn[SUPER_W-1:0] & super_mask);

    // Permissions
    always_comb begin
      perm_fail = !hit_entry.a || misaligned;
      if (eau_utlb_req_d3[slot].is_store) begin
        perm_fail |= !hit_entry.w || !hit_entry.d;
      end else begin
        perm_fail |= !(hit_entry.r || (core_utlb_sys.mxr && hit_entry.x));
      end
      if (core_utlb_sys.priv == PRIV_U) begin
        perm_fail |= !hit_entry.u;
      end else if (hit_entry.u) begin
        perm_fail |= !core_utlb_sys.sum;
      end
    end

    assign translated_fault = !canonical || (|match && perm_fail);

    always_comb begin
      utlb_eau_rsp_d3[slot].valid = eau_utlb_req_d3[slot].valid;
      if (mode_bare) begin
        utlb_eau_rsp_d3[slot].hit          = 1'b1;
        utlb_eau_rsp_d3[slot].paddr        = vaddr[PALEN-1:0];
        utlb_eau_rsp_d3[slot].page_fault   = 1'b0;
        utlb_eau_rsp_d3[slot].access_fault = |vaddr[XLEN-1:PALEN];
      end else begin
        // A fault that needs no entry counts as a hit, so no refill is asked for
        utlb_eau_rsp_d3[slot].hit          = (|match) || !canonical;
        utlb_eau_rsp_d3[slot].paddr        = {ppn, vaddr[11:0]};
        utlb_eau_rsp_d3[slot].page_fault   = translated_fault;
        utlb_eau_rsp_d3[slot].access_fault = 1'b0;
      end
      utlb_eau_rsp_d3[slot].noncache = utlb_eau_rsp_d3[slot].paddr[PA_IO_BIT];
    end

    assign lookup_miss[slot] = eau_utlb_req_d3[slot].valid && !utlb_eau_rsp_d3[slot].hit;
  end

  // ==========================================================================
  // Refill request
  // ==========================================================================

  // One lookup a cycle goes to the DTLB, the oldest miss first. A page asked
  // for in either of the last two cycles is not asked for again.
  wd_utlb_refill_req_t refill_req_d;
  logic                refill_sent_valid_q;
  vpn_t                refill_sent_vpn_q;

  always_comb begin
    refill_req_d = '0;
    for (int slot = DEC_WIDTH - 1; slot >= 0; slot--) begin
      if (lookup_miss[slot]) begin
        refill_req_d.valid = 1'b1;
        refill_req_d.vpn   = eau_utlb_req_d3[slot].vaddr[12+:VPN_W];
      end
    end
    refill_req_d.gen = dtlb_eau_gen;
    if ((eau_dtlb_refill_req.valid && (eau_dtlb_refill_req.vpn == refill_req_d.vpn)) ||
        (refill_sent_valid_q && (refill_sent_vpn_q == refill_req_d.vpn))) begin
      refill_req_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eau_dtlb_refill_req <= '0;
      refill_sent_valid_q <= 1'b0;
      refill_sent_vpn_q   <= '0;
    end else begin
      eau_dtlb_refill_req <= refill_req_d;
      refill_sent_valid_q <= eau_dtlb_refill_req.valid;
      refill_sent_vpn_q   <= eau_dtlb_refill_req.vpn;
    end
  end

  // ==========================================================================
  // Install
  // ==========================================================================

  wd_tlb_entry_t fill;
  utlb_mask_t    overlap;
  logic          install;
  utlb_mask_t    fill_sel;
  utlb_mask_t    free_sel;

  assign fill = dtlb_eau_refill_rsp.entry;

  // A second copy of a page would make two entries hit, so it is dropped
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      overlap[entry] = valid_q[entry] &&
                       (entry_q[entry].global_page || fill.global_page ||
                        (entry_q[entry].asid == fill.asid)) &&
                       vpn_match(entry_q[entry].vpn, fill.vpn,
                                 level_max(entry_q[entry].level, fill.level));
    end
  end

  assign install = dtlb_eau_refill_rsp.valid && dtlb_eau_refill_rsp.hit &&
                   (dtlb_eau_refill_rsp.gen == dtlb_eau_gen) && !dtlb_eau_flush.valid &&
                   !(|overlap);
  assign free_sel = ~valid_q & (valid_q + utlb_mask_t'(1));

  always_comb begin
    fill_sel = '0;
    if (install) begin
      fill_sel = (|free_sel) ? free_sel : (utlb_mask_t'(1) << victim_q);
    end
  end

  // ==========================================================================
  // Flush
  // ==========================================================================

  utlb_mask_t drop;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      drop[entry] = 1'b0;
      if (dtlb_eau_flush.valid) begin
        if (dtlb_eau_flush.all || (!dtlb_eau_flush.addr_valid && !dtlb_eau_flush.asid_valid)) begin
          drop[entry] = 1'b1;
        end else if (dtlb_eau_flush.addr_valid) begin
          // Matching pages go whatever their ASID, which is more than asked for
          drop[entry] = vpn_match(entry_q[entry].vpn, dtlb_eau_flush.vpn, entry_q[entry].level);
        end else begin
          drop[entry] = !entry_q[entry].global_page && (entry_q[entry].asid == dtlb_eau_flush.asid);
        end
      end
    end
  end

  // ==========================================================================
  // Update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else begin
      valid_q <= (valid_q & ~drop) | fill_sel;
      if (install && !(|free_sel)) begin
        victim_q <= victim_q + ENTRY_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (fill_sel[entry]) begin
        entry_q[entry] <= fill;
      end
    end
  end

endmodule
