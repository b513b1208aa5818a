// ============================================================================
// wd_sc_rd.sv  Stack-cache read port pipeline
// ============================================================================

module wd_sc_rd
  import wd_pkg::*;
  import wd_sc_pkg::*;
#(
    parameter int unsigned SETS = SC_SETS
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests in X, kill in X+1
    input  wd_cache_rd_req_t eau_rd_req,
    input  wd_cache_rd_req_t lq_rd_req,
    input  logic             lq_rd_busy,
    input  logic             eau_rd_kill,
    output logic             rd_top_active,

    // Tag compare
    output line_addr_t rd_lookup_line,
    // The state of a hit way does not matter to a read
    /* verilator lint_off UNUSEDSIGNAL */
    input  sc_lookup_t lookup_rd_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Bank sharing and hazards
    input sc_banks_t                    top_rd_steal_banks,
    input logic                         fill_rd_busy,
    input line_addr_t                   fill_rd_line,
    input sc_types#(SETS)::sc_word_wr_t wr_rd_word_q,

    // Own copy of the data banks
    output sc_types#(SETS)::sc_row_t                rd_data_row,
    output sc_banks_t                               rd_data_banks,
    input  xlen_t                    [SC_BANKS-1:0] data_rd_word,

    // Response and miss in X+1
    output wd_cache_rd_rsp_t rd_lq_rsp,
    output wd_miss_req_t     rd_mhu_miss,
    input  wd_miss_rsp_t     mhu_rd_miss_rsp,

    output sc_types#(SETS)::sc_touch_t rd_tags_touch
);

  typedef sc_types#(SETS) sc_types_t;
  typedef sc_types#(SETS)::sc_row_t sc_row_t;

  // Both doublewords are always returned, so the size is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wd_cache_rd_req_t       req_x;
  /* verilator lint_on UNUSEDSIGNAL */
  line_addr_t             line_x;
  sc_bank_t               word_x;
  sc_banks_t              banks_x;
  sc_row_t                row_x;
  logic                   hit_x;
  logic                   fill_match_x;
  logic                   steal_conflict_x;
  logic                   conflict_x;
  logic                   lq_busy_q;
  logic                   claim_x;

  logic                   valid_q;
  logic                   early_q;
  logic                   hit_q;
  logic                   conflict_q;
  logic             [1:0] bypass;
  line_addr_t             line_q;
  sc_bank_t               word_q;
  wd_ld_tag_t             tag_q;
  sc_way_t                way_q;

  logic                   killed;
  logic                   valid_rsp;
  sc_bank_t               word_next;
  sc_row_t                row_q;

  // ==========================================================================
  // X: request, compare and bank read
  // ==========================================================================

  // A port is claimed by an early request or by the load queue's announcement
  // of the cycle before. The banks follow the claim and never the load queue's
  // valid, which carries the same-cycle recovery kill, so a cancelled read
  // still reads the banks and X+1 drops its result.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_busy_q <= 1'b0;
    end else begin
      lq_busy_q <= lq_rd_busy;
    end
  end

  assign req_x = eau_rd_req.valid ? eau_rd_req : lq_rd_req;
  assign claim_x = eau_rd_req.valid || lq_busy_q;
  assign rd_top_active = claim_x;
  assign line_x = req_x.paddr[PALEN-1:LINE_OFF_W];
  assign word_x = req_x.paddr[LINE_OFF_W-1:SC_WORD_LSB];
  assign banks_x = sc_pair_banks(word_x);
  assign rd_lookup_line = line_x;
  assign row_x = sc_types_t::sc_make_row(sc_types_t::sc_line_set(line_x), lookup_rd_result.way);

  // A line held by the fill path is reported as a conflict, not a miss, so
  // that no second miss is raised for a line whose MSHR is closing.
  assign fill_match_x = fill_rd_busy && (fill_rd_line == line_x);
  assign steal_conflict_x = lookup_rd_result.hit && (|(top_rd_steal_banks & banks_x));
  assign conflict_x = fill_match_x || steal_conflict_x;
  assign hit_x = lookup_rd_result.hit && !conflict_x;

  assign rd_data_row = row_x;
  assign rd_data_banks = (claim_x && lookup_rd_result.hit) ? banks_x : '0;

  // ==========================================================================
  // X to X+1 registers
  // ==========================================================================

  // Only the valid flop sees the load queue's valid. The hit and conflict
  // flags are qualified with it in X+1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      early_q    <= 1'b0;
      hit_q      <= 1'b0;
      conflict_q <= 1'b0;
    end else begin
      valid_q    <= req_x.valid;
      early_q    <= eau_rd_req.valid;
      hit_q      <= hit_x;
      conflict_q <= conflict_x;
    end
  end

  always_ff @(posedge clk_i) begin
    if (claim_x) begin
      line_q <= line_x;
      word_q <= word_x;
      tag_q  <= req_x.tag;
      way_q  <= lookup_rd_result.way;
    end
  end

  // ==========================================================================
  // X+1: response and miss
  // ==========================================================================

  assign killed = early_q && eau_rd_kill;
  assign valid_rsp = valid_q && !killed;
  assign word_next = word_q + 1'b1;
  assign row_q = sc_types_t::sc_make_row(sc_types_t::sc_line_set(line_q), way_q);

  // A doubleword written in X is forwarded, as the bank returns no defined
  // data for a row read and written in one cycle. The compare runs beside the
  // bank access.
  assign bypass[0] = hit_q && wr_rd_word_q.valid && (wr_rd_word_q.row == row_q) &&
                     (wr_rd_word_q.bank == word_q);
  assign bypass[1] = hit_q && wr_rd_word_q.valid && (wr_rd_word_q.row == row_q) &&
                     (wr_rd_word_q.bank == word_next);

  // A killed early read leaves the recency order alone
  assign rd_tags_touch.valid = valid_rsp && hit_q;
  assign rd_tags_touch.set = sc_types_t::sc_line_set(line_q);
  assign rd_tags_touch.way = way_q;

  assign rd_mhu_miss.valid = valid_rsp && !hit_q && !conflict_q;
  assign rd_mhu_miss.line = line_q;
  assign rd_mhu_miss.want_m = 1'b0;
  assign rd_mhu_miss.to_stack = 1'b1;

  assign rd_lq_rsp.valid = valid_rsp;
  assign rd_lq_rsp.hit = valid_q && hit_q;
  assign rd_lq_rsp.conflict = valid_q && conflict_q;
  assign rd_lq_rsp.miss_accepted = rd_mhu_miss.valid && mhu_rd_miss_rsp.accepted;
  assign rd_lq_rsp.mshr = mhu_rd_miss_rsp.mshr;
  assign rd_lq_rsp.data[XLEN-1:0] = bypass[0] ? wr_rd_word_q.data : data_rd_word[word_q];
  assign rd_lq_rsp.data[2*XLEN-1:XLEN] = bypass[1] ? wr_rd_word_q.data : data_rd_word[word_next];
  assign rd_lq_rsp.tag = tag_q;

endmodule
