// ============================================================================
// wd_sc_coh.sv  Stack-cache coherence port pipeline
// ============================================================================

module wd_sc_coh
  import wd_pkg::*;
  import wd_sc_pkg::*;
#(
    parameter int unsigned SETS = SC_SETS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic top_coh_active,

    // Coherence port
    // Snoops and migrations are served alike, so the snoop flag is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wd_coh_req_t mhu_coh_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        coh_mhu_ready,
    output wd_coh_rsp_t coh_mhu_rsp,

    // Lookup stage
    output logic       coh_all_busy,
    output line_addr_t coh_lookup_line,
    input  sc_lookup_t lookup_coh_result,

    // Line read and state change
    output sc_types#(SETS)::sc_steal_t                    coh_top_steal,
    input  xlen_t                          [SC_BANKS-1:0] top_coh_word,
    output sc_types#(SETS)::sc_state_upd_t                coh_tags_upd
);

  typedef sc_types#(SETS) sc_types_t;

  line_addr_t line_q;
  logic       read_q;
  logic       inv_q;
  logic       down_q;
  logic       lookup_valid_q;
  logic       rsp_valid_q;
  logic       rsp_hit_q;
  logic       rsp_read_q;
  wd_mesi_e   rsp_state_q;
  logic       accept;
  logic       line_read;

  // The response register below sits SC_COH_LATENCY cycles after acceptance
  if (SC_COH_LATENCY != 2) begin : g_latency_check
    $error("wd_sc_coh answers two cycles after acceptance");
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================

  // The pipeline never stalls, so a request is taken every cycle
  assign coh_mhu_ready = top_coh_active;
  assign accept        = mhu_coh_req.valid && coh_mhu_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      line_q <= mhu_coh_req.line;
      read_q <= mhu_coh_req.read;
      inv_q  <= mhu_coh_req.inv;
      down_q <= mhu_coh_req.down;
    end
  end

  // ==========================================================================
  // Lookup, line read and state change
  // ==========================================================================

  assign coh_all_busy = lookup_valid_q;
  assign coh_lookup_line = line_q;

  // A dirty line is read even without the read flag, so that its data can
  // never be dropped by a request that found it clean when it was issued.
  assign line_read           = lookup_valid_q && lookup_coh_result.hit &&
                               (read_q || (lookup_coh_result.state == MESI_M));
  // The banks are taken in every lookup cycle, hit or not, so that the
  // conflict seen by a read port never waits for this compare.
  assign coh_top_steal.valid = lookup_valid_q;
  assign coh_top_steal.row = sc_types_t::sc_make_row(
      sc_types_t::sc_line_set(line_q), lookup_coh_result.way
  );
  assign coh_top_steal.banks = '1;

  assign coh_tags_upd.valid = lookup_valid_q && lookup_coh_result.hit && (inv_q || down_q);
  assign coh_tags_upd.set = sc_types_t::sc_line_set(line_q);
  assign coh_tags_upd.way = lookup_coh_result.way;
  assign coh_tags_upd.state = inv_q ? MESI_I : MESI_S;

  // ==========================================================================
  // Response
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_hit_q   <= 1'b0;
      rsp_read_q  <= 1'b0;
      rsp_state_q <= MESI_I;
    end else begin
      rsp_valid_q <= lookup_valid_q;
      rsp_read_q  <= line_read;
      if (lookup_valid_q) begin
        rsp_hit_q   <= lookup_coh_result.hit;
        rsp_state_q <= lookup_coh_result.state;
      end
    end
  end

  assign coh_mhu_rsp.valid = rsp_valid_q;
  assign coh_mhu_rsp.hit   = rsp_hit_q;
  assign coh_mhu_rsp.state = rsp_state_q;
  assign coh_mhu_rsp.data  = rsp_read_q ? line_data_t'(top_coh_word) : '0;

endmodule
