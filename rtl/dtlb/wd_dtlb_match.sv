// ============================================================================
// wd_dtlb_match.sv  DTLB CAM match and entry select
// ============================================================================

module wd_dtlb_match
  import wd_pkg::*;
#(
    parameter int unsigned ENTRIES = DTLB_ENTRIES
) (
    input  wd_tlb_entry_t [ENTRIES-1:0] entry_i,
    input  logic          [ENTRIES-1:0] valid_i,
    input  logic          [ ASID_W-1:0] asid_i,
    input  logic          [  VPN_W-1:0] vpn_i,
    output logic                        hit_o,
    output logic          [ENTRIES-1:0] select_o,
    output wd_tlb_entry_t               entry_o
);

  // ==========================================================================
  // Compare
  // ==========================================================================

  logic [ENTRIES-1:0] match;

  always_comb begin
    for (int idx = 0; idx < ENTRIES; idx++) begin
      match[idx] = valid_i[idx] &&
          (((entry_i[idx].vpn ^ vpn_i) & wd_dtlb_pkg::vpn_mask(entry_i[idx].level)) == '0) &&
          (entry_i[idx].global_page || (entry_i[idx].asid == asid_i));
    end
  end

  // ==========================================================================
  // One-hot select
  // ==========================================================================

  // Two entries can match only after a page-table change without sfence.vma.
  // The lowest one is taken, so the result is still one of the translations.
  logic [ENTRIES-1:0] first;

  assign first = match & ~(match - ENTRIES'(1));

  always_comb begin
    entry_o = '0;
    for (int idx = 0; idx < ENTRIES; idx++) begin
      if (first[idx]) begin
        entry_o = entry_o | entry_i[idx];
      end
    end
  end

  assign hit_o    = |match;
  assign select_o = first;

endmodule
