// ============================================================================
// wd_sc_fill.sv  Stack-cache line fill and victim eviction
// ============================================================================

module wd_sc_fill
  import wd_pkg::*;
  import wd_sc_pkg::*;
#(
    parameter int unsigned SETS = SC_SETS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic top_fill_active,

    // Fill port
    input  wd_fill_req_t  mhu_fill_req,
    output logic          fill_mhu_ready,
    output wd_fill_done_t fill_mhu_done,
    output wd_victim_t    fill_mhu_victim,

    // Fill held, and its line
    input  logic       coh_fill_busy,
    input  logic       wr_fill_pending,
    input  logic       wr_fill_complete,
    output logic       fill_all_busy,
    output line_addr_t fill_all_line,

    // Way choice
    // Only presence and way matter to the pick
    /* verilator lint_off UNUSEDSIGNAL */
    input  sc_lookup_t lookup_fill_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output sc_types#(SETS)::sc_set_t    fill_tags_victim_set,
    output sc_ways_t                    fill_tags_held,
    input  sc_types#(SETS)::sc_victim_t tags_fill_victim,
    input  wd_way_hold_t                [MSHR_ENTRIES-1:0] mhu_fill_load_hold,

    // Victim read
    output sc_types#(SETS)::sc_steal_t                fill_top_steal,
    input  xlen_t                      [SC_BANKS-1:0] top_fill_word,

    // Line write, state and recency
    output logic                           fill_data_valid,
    output sc_types#(SETS)::sc_row_t       fill_data_row,
    output line_data_t                     fill_data_line,
    output sc_types#(SETS)::sc_state_upd_t fill_tags_inv,
    output sc_types#(SETS)::sc_install_t   fill_tags_install,
    output sc_types#(SETS)::sc_touch_t     fill_tags_touch
);

  typedef sc_types#(SETS) sc_types_t;
  typedef sc_types#(SETS)::sc_set_t sc_set_t;

  typedef enum logic {
    FILL_VICTIM = 1'b0,
    FILL_WRITE  = 1'b1
  } fill_phase_e;

  logic        valid_q;
  fill_phase_e phase_q;
  logic        wr_turn_q;
  line_addr_t  line_q;
  wd_mesi_e    state_q;
  line_data_t  data_q;
  mshr_idx_t   mshr_q;
  sc_way_t     way_q;
  logic        victim_valid_q;
  line_addr_t  victim_line_q;
  wd_mesi_e    victim_state_q;

  sc_set_t     set;
  logic        accept;
  logic        pick;
  logic        write;
  logic        in_place;
  sc_way_t     way;
  logic        victim_valid;

  assign set = sc_types_t::sc_line_set(line_q);

  // ==========================================================================
  // Acceptance
  // ==========================================================================

  // Victim pick and line write always run in back-to-back cycles unless a
  // coherence lookup holds the pick, so a new fill is taken during the write.
  // A fill taken while a commit-buffer write waits gives the write the next
  // turn, to keep a stream of fills from holding the write stage forever.
  assign write = valid_q && (phase_q == FILL_WRITE);
  assign fill_mhu_ready = top_fill_active && (!valid_q || write) && !(wr_turn_q && wr_fill_pending);
  assign accept = mhu_fill_req.valid && fill_mhu_ready;

  assign fill_all_busy = valid_q;
  assign fill_all_line = line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      phase_q <= FILL_VICTIM;
    end else begin
      if (accept || write) begin
        valid_q <= accept;
      end
      if (accept) begin
        phase_q <= FILL_VICTIM;
      end else if (pick) begin
        phase_q <= FILL_WRITE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_turn_q <= 1'b0;
    end else if (wr_fill_complete) begin
      wr_turn_q <= 1'b0;
    end else if (accept && wr_fill_pending) begin
      wr_turn_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      line_q  <= mhu_fill_req.line;
      state_q <= mhu_fill_req.state;
      data_q  <= mhu_fill_req.data;
      mshr_q  <= mhu_fill_req.mshr;
    end
  end

  // ==========================================================================
  // Victim pick
  // ==========================================================================

  // Ways of the fill's set held for loads, from the MHU's records of the
  // previous cycle, so that the pick reads a register. A hold starts in the
  // cycle after its install, so the way written in the cycle a fill is taken
  // counts as held for that fill's first pick.
  line_addr_t held_line;
  sc_ways_t   held_d;
  sc_ways_t   held_q;

  assign held_line = accept ? mhu_fill_req.line : line_q;

  always_comb begin
    held_d = '0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if (mhu_fill_load_hold[idx].valid
          && (mhu_fill_load_hold[idx].set[sc_types_t::SET_W-1:0]
              == sc_types_t::sc_line_set(held_line))) begin
        held_d[mhu_fill_load_hold[idx].way[SC_WAY_W-1:0]] = 1'b1;
      end
    end
    if (write && (sc_types_t::sc_line_set(held_line) == set)) begin
      held_d[way_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (accept || valid_q) begin
      held_q <= held_d;
    end
  end

  assign fill_tags_held = held_q;

  // A line already present (held in S during an upgrade) is rewritten in
  // place and gives no victim. A set whose ways are all held for loads gives
  // none either, so the pick waits until a hold ends.
  assign pick                 = valid_q && (phase_q == FILL_VICTIM) && !coh_fill_busy
                             && (lookup_fill_result.hit || !tags_fill_victim.held);
  assign fill_tags_victim_set = set;
  assign in_place             = lookup_fill_result.hit;
  assign way                  = in_place ? lookup_fill_result.way : tags_fill_victim.way;
  assign victim_valid         = !in_place && (tags_fill_victim.state != MESI_I);

  // The banks are taken in every pick cycle, victim or not, to keep the
  // compare off the read ports' conflict path.
  assign fill_top_steal.valid = pick;
  assign fill_top_steal.row   = sc_types_t::sc_make_row(set, way);
  assign fill_top_steal.banks = '1;

  assign fill_tags_inv.valid  = pick && victim_valid;
  assign fill_tags_inv.set    = set;
  assign fill_tags_inv.way    = way;
  assign fill_tags_inv.state  = MESI_I;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_valid_q <= 1'b0;
    end else if (pick) begin
      victim_valid_q <= victim_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      way_q          <= way;
      victim_line_q  <= {tags_fill_victim.tag, set};
      victim_state_q <= tags_fill_victim.state;
    end
  end

  // ==========================================================================
  // Line write, install and victim
  // ==========================================================================

  assign fill_data_valid = write;
  assign fill_data_row = sc_types_t::sc_make_row(set, way_q);
  assign fill_data_line = data_q;

  assign fill_tags_install.valid = write;
  assign fill_tags_install.set = set;
  assign fill_tags_install.way = way_q;
  assign fill_tags_install.tag = sc_types_t::sc_line_tag(line_q);
  assign fill_tags_install.state = state_q;

  assign fill_tags_touch.valid = write;
  assign fill_tags_touch.set = set;
  assign fill_tags_touch.way = way_q;

  assign fill_mhu_done.valid = write;
  assign fill_mhu_done.mshr = mshr_q;
  assign fill_mhu_done.way = CACHE_WAY_W'(way_q);

  assign fill_mhu_victim.valid = write && victim_valid_q;
  assign fill_mhu_victim.line = victim_line_q;
  assign fill_mhu_victim.state = victim_state_q;
  assign fill_mhu_victim.data = line_data_t'(top_fill_word);

endmodule
