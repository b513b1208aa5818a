// ============================================================================
// wd_sc_wr.sv  Stack-cache commit-buffer write stage
// ============================================================================

module wd_sc_wr
  import wd_pkg::*;
  import wd_sc_pkg::*;
#(
    parameter int unsigned SETS = SC_SETS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic top_wr_active,

    // Commit-buffer port
    // The byte offset inside the doubleword is carried by the byte enables
    /* verilator lint_off UNUSEDSIGNAL */
    input  wd_cache_wr_req_t cb_wr_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             wr_cb_ready,
    output wd_cache_wr_rsp_t wr_cb_rsp,

    // Shared tag compare
    output line_addr_t wr_lookup_line,
    input  sc_lookup_t lookup_wr_result,

    // Coherence and fill take precedence
    input  logic coh_wr_busy,
    input  logic fill_wr_busy,
    output logic wr_fill_pending,
    output logic wr_fill_complete,

    // Old doubleword for a partial write
    output sc_types#(SETS)::sc_steal_t                wr_top_steal,
    input  xlen_t                      [SC_BANKS-1:0] top_wr_word,

    // Bank write, state and recency
    output sc_types#(SETS)::sc_word_wr_t   wr_data_word,
    output sc_types#(SETS)::sc_state_upd_t wr_tags_upd,
    output sc_types#(SETS)::sc_touch_t     wr_tags_touch,

    // Write miss
    output wd_miss_req_t wr_mhu_miss,
    input  wd_miss_rsp_t mhu_wr_miss_rsp
);

  typedef sc_types#(SETS) sc_types_t;
  typedef sc_types#(SETS)::sc_set_t sc_set_t;
  typedef sc_types#(SETS)::sc_row_t sc_row_t;

  typedef enum logic {
    WR_LOOKUP = 1'b0,
    WR_MERGE  = 1'b1
  } wr_phase_e;

  typedef struct packed {
    line_addr_t line;
    sc_bank_t   word;
    logic [7:0] byte_en;
    xlen_t      data;
  } wr_entry_t;

  logic       valid_q;
  wr_phase_e  phase_q;
  wr_entry_t  stage_q;
  logic       skid_valid_q;
  wr_entry_t  skid_q;
  logic       rsp_valid_q;
  logic       rsp_done_q;
  line_addr_t rsp_line_q;

  wr_entry_t  request;
  sc_set_t    set;
  sc_row_t    row;
  logic       accept;
  logic       stage_free;
  logic       stage_load;
  logic       act;
  logic       writable;
  logic       full;
  logic       start_merge;
  logic       write;
  logic       miss;
  logic       complete;
  xlen_t      old_word;
  xlen_t      merged_word;

  assign set             = sc_types_t::sc_line_set(stage_q.line);
  assign row             = sc_types_t::sc_make_row(set, lookup_wr_result.way);
  assign wr_lookup_line  = stage_q.line;

  // ==========================================================================
  // Acceptance, stage and skid entry
  // ==========================================================================

  // The skid entry keeps the ready a flop output, while the stage still takes
  // a write every cycle when each one completes at once.
  assign wr_cb_ready     = top_wr_active && !skid_valid_q;
  assign accept          = cb_wr_req.valid && wr_cb_ready;

  assign request.line    = cb_wr_req.paddr[PALEN-1:LINE_OFF_W];
  assign request.word    = cb_wr_req.paddr[LINE_OFF_W-1:SC_WORD_LSB];
  assign request.byte_en = cb_wr_req.byte_en;
  assign request.data    = cb_wr_req.data;

  assign stage_free      = !valid_q || complete;
  assign stage_load      = stage_free && (skid_valid_q || accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      phase_q      <= WR_LOOKUP;
      skid_valid_q <= 1'b0;
    end else begin
      if (stage_free) begin
        valid_q      <= skid_valid_q || accept;
        skid_valid_q <= 1'b0;
      end else if (accept) begin
        skid_valid_q <= 1'b1;
      end
      phase_q <= start_merge ? WR_MERGE : WR_LOOKUP;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_load) begin
      stage_q <= skid_valid_q ? skid_q : request;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && !stage_free) begin
      skid_q <= request;
    end
  end

  assign wr_fill_pending = valid_q;
  assign wr_fill_complete = complete;

  // ==========================================================================
  // Decision
  // ==========================================================================

  // The stage acts only in cycles with no coherence lookup and no fill in
  // progress. A merge interrupted by either starts again from the lookup.
  assign act = valid_q && !coh_wr_busy && !fill_wr_busy;
  assign writable = lookup_wr_result.hit &&
                    ((lookup_wr_result.state == MESI_E) || (lookup_wr_result.state == MESI_M));
  assign full = &stage_q.byte_en;

  assign start_merge = act && writable && !full && (phase_q == WR_LOOKUP);
  assign write = act && writable && (full || (phase_q == WR_MERGE));
  assign miss = act && !writable;
  assign complete = write || miss;

  // ==========================================================================
  // Read, merge and write
  // ==========================================================================

  // The bank is taken for every partial write in its lookup cycle, writable or
  // not, to keep the compare off the read ports' conflict path.
  assign wr_top_steal.valid = act && !full && (phase_q == WR_LOOKUP);
  assign wr_top_steal.row = row;
  assign wr_top_steal.banks = sc_banks_t'(1) << stage_q.word;

  assign old_word = top_wr_word[stage_q.word];

  always_comb begin
    for (int byte_index = 0; byte_index < XLEN / 8; byte_index++) begin
      merged_word[byte_index*8+:8] = stage_q.byte_en[byte_index] ?
                                     stage_q.data[byte_index*8+:8] :
                                     old_word[byte_index*8+:8];
    end
  end

  assign wr_data_word.valid = write;
  assign wr_data_word.row = row;
  assign wr_data_word.bank = stage_q.word;
  assign wr_data_word.data = full ? stage_q.data : merged_word;

  assign wr_tags_upd.valid = write && (lookup_wr_result.state == MESI_E);
  assign wr_tags_upd.set = set;
  assign wr_tags_upd.way = lookup_wr_result.way;
  assign wr_tags_upd.state = MESI_M;

  assign wr_tags_touch.valid = write;
  assign wr_tags_touch.set = set;
  assign wr_tags_touch.way = lookup_wr_result.way;

  // ==========================================================================
  // Response and miss
  // ==========================================================================

  // Both leave a cycle after the decision, from flops, to keep the tag
  // compare off the combinational miss path through the MHU.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_done_q  <= 1'b0;
    end else begin
      rsp_valid_q <= complete;
      rsp_done_q  <= write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (miss) begin
      rsp_line_q <= stage_q.line;
    end
  end

  assign wr_mhu_miss.valid       = rsp_valid_q && !rsp_done_q;
  assign wr_mhu_miss.line        = rsp_line_q;
  assign wr_mhu_miss.want_m      = 1'b1;
  assign wr_mhu_miss.to_stack    = 1'b1;

  assign wr_cb_rsp.valid         = rsp_valid_q;
  assign wr_cb_rsp.done          = rsp_done_q;
  assign wr_cb_rsp.miss_accepted = wr_mhu_miss.valid && mhu_wr_miss_rsp.accepted;
  assign wr_cb_rsp.mshr          = mhu_wr_miss_rsp.mshr;

endmodule
