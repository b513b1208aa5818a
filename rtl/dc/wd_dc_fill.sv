// ============================================================================
// wd_dc_fill.sv  Data-cache victim choice and line fill engine
// ============================================================================

module wd_dc_fill
  import wd_pkg::*;
  import wd_dc_pkg::*;
#(
    parameter  int unsigned WAYS      = DC_WAYS,
    localparam int unsigned WAY_W     = $clog2(WAYS),
    localparam int unsigned TAG_ROW_W = TAG_W * WAYS,
    localparam int unsigned PLRU_W    = WAYS - 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    // Fill port
    // The valid and the data are read by the shared pipe
    /* verilator lint_off UNUSEDSIGNAL */
    input  wd_fill_req_t  mhu_dc_fill,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          dc_mhu_fill_ready,
    output wd_fill_done_t dc_mhu_fill_done,
    output wd_victim_t    dc_mhu_victim,

    // Lines kept from victim choice
    input wd_line_inval_t                    mhu_dc_hold,
    input wd_way_hold_t   [MSHR_ENTRIES-1:0] mhu_dc_load_hold,
    input logic                              amo_sh_fill_hold,
    input logic                              amo_sh_lr,
    // Only the line of the atomic op is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input sh_op_t                            amo_sh_op,
    /* verilator lint_on UNUSEDSIGNAL */

    // Shared pipe
    input logic               sh_fill_go,
    input logic               sh_fill_coh_go,
    // Only the kind, valid and read flags of the S2 and S3 ops are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input sh_op_t             sh_fill_op_s2,
    input sh_op_t             sh_fill_op_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input set_t               sh_fill_set_s2,
    input tag_t               sh_fill_tag_s2,
    input logic               sh_fill_hit_s2,
    input logic   [WAY_W-1:0] sh_fill_hit_way_s2,
    input logic   [ WAYS-1:0] sh_fill_valid_ways_s2,

    output logic                        fill_sh_valid_s2,
    output logic                        fill_sh_present_s2,
    output logic        [    WAY_W-1:0] fill_sh_way_s2,
    output wd_mesi_e                    fill_sh_victim_state_s2,
    output line_addr_t                  fill_sh_victim_line_s2,
    output logic                        fill_sh_busy,
    output logic                        fill_sh_step,
    output fill_state_e                 fill_sh_state,
    output set_t                        fill_sh_set,
    output logic        [    WAY_W-1:0] fill_sh_way,
    output logic                        fill_sh_tag_write,
    output logic        [TAG_ROW_W-1:0] fill_sh_tag_row,

    // Metadata
    input  wd_mesi_e [DC_SETS-1:0][  WAYS-1:0] state_i,
    input  logic     [DC_SETS-1:0][PLRU_W-1:0] plru_i,
    input  logic     [DC_SETS-1:0][  WAYS-1:0] pin_i,
    output logic                               state_wr_b_valid,
    output set_t                               state_wr_b_set,
    output logic     [  WAY_W-1:0]             state_wr_b_way,
    output wd_mesi_e                           state_wr_b_state,
    output logic                               plru_touch_b_valid,
    output set_t                               plru_touch_b_set,
    output logic     [  WAY_W-1:0]             plru_touch_b_way,

    // Tags and banks
    input logic  [TAG_ROW_W-1:0] tag_sh_rdata,
    input xlen_t [ DC_BANKS-1:0] bank_rdata
);

  // ==========================================================================
  // Way geometry
  // ==========================================================================

  typedef logic [WAY_W-1:0] way_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [TAG_ROW_W-1:0] tag_row_t;
  typedef logic [PLRU_W-1:0] plru_t;

  // Fill lookup result handed to the fill engine
  typedef struct packed {
    logic       valid;
    way_t       way;
    logic       present;
    wd_mesi_e   victim_state;
    line_addr_t victim_line;
    tag_row_t   tag_row;
  } fill_look_t;

  function automatic way_t first_way(way_mask_t mask);
    way_t way;
    way = '0;
    for (int idx = WAYS - 1; idx >= 0; idx--) begin
      if (mask[idx]) begin
        way = WAY_W'(idx);
      end
    end
    return way;
  endfunction

  // Tree pseudo-LRU walked from the root, with the node numbering of wd_dc
  function automatic way_t plru_victim(plru_t bits);
    way_t way;
    way = '0;
    for (int level = 0; level < WAY_W; level++) begin
      for (int node = 0; node < (1 << level); node++) begin
        if ((way >> (WAY_W - level)) == WAY_W'(node)) begin
          way[WAY_W-1-level] = bits[(1<<level)-1+node];
        end
      end
    end
    return way;
  endfunction

  // ==========================================================================
  // S1 ways held for loads
  // ==========================================================================

  // A load hold starts in the cycle after its install and no fill enters S1
  // before then, so the ways of the fill's set held for loads are looked up
  // from the MHU's registered records here and carried into S2. A hold that
  // ends in between only keeps its way one pick longer.
  set_t      fill_set;
  way_mask_t s1_load_held;
  way_mask_t s2_load_held_q;

  assign fill_set = line_set(mhu_dc_fill.line);

  always_comb begin
    s1_load_held = '0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if (mhu_dc_load_hold[idx].valid && (mhu_dc_load_hold[idx].set[SET_W-1:0] == fill_set)) begin
        s1_load_held[mhu_dc_load_hold[idx].way[WAY_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_load_held_q <= '0;
    end else if (sh_fill_go) begin
      s2_load_held_q <= s1_load_held;
    end
  end

  // ==========================================================================
  // S2 fill lookup and victim choice
  // ==========================================================================

  fill_look_t s2_fill;
  way_t       s2_lru_way;
  way_mask_t  s2_unpinned;
  way_mask_t  s2_held;
  way_mask_t  s2_held_any;
  way_mask_t  s2_open;
  way_t       s2_victim_way;
  logic       s2_fill_wait;

  assign s2_lru_way  = plru_victim(plru_i[sh_fill_set_s2]);
  assign s2_unpinned = ~pin_i[sh_fill_set_s2];

  // Ways of the line the MHU holds and of the atomic in the engine, compared
  // beside the fill's own tag. An LR holds its line only from the second
  // cycle after it enters the engine.
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      s2_held[way] = sh_fill_valid_ways_s2[way] &&
          ((mhu_dc_hold.valid && (line_set(mhu_dc_hold.line) == sh_fill_set_s2) &&
            (tag_sh_rdata[way*TAG_W+:TAG_W] == line_tag(mhu_dc_hold.line))) ||
           (amo_sh_fill_hold && (line_set(amo_sh_op.line) == sh_fill_set_s2) &&
            (tag_sh_rdata[way*TAG_W+:TAG_W] == line_tag(amo_sh_op.line))));
    end
  end

  assign s2_held_any = s2_held | s2_load_held_q;
  assign s2_open     = s2_unpinned & ~s2_held_any;

  // Free way first, then the LRU way unless an upgrade is pending on it or
  // its line is held. Held ways are skipped even when every other way is
  // pinned.
  always_comb begin
    if (~&sh_fill_valid_ways_s2) begin
      s2_victim_way = first_way(~sh_fill_valid_ways_s2);
    end else if (s2_open[s2_lru_way]) begin
      s2_victim_way = s2_lru_way;
    end else if (|s2_open) begin
      s2_victim_way = first_way(s2_open);
    end else if (!s2_held_any[s2_lru_way]) begin
      s2_victim_way = s2_lru_way;
    end else begin
      s2_victim_way = first_way(~s2_held_any);
    end
  end

  // A set with every way held gives no victim. The fill leaves the pipe with
  // nothing written and the MHU keeps offering it, so it picks again on its
  // next turn. Load holds end within LOAD_HOLD cycles and no new one can
  // start in this cache while its only fill waits, which bounds the wait.
  assign s2_fill_wait = sh_fill_op_s2.valid && (sh_fill_op_s2.kind == SH_FILL) && !sh_fill_hit_s2
                     && (&sh_fill_valid_ways_s2) && (&s2_held_any);

  always_comb begin
    s2_fill = '0;
    s2_fill.valid = sh_fill_op_s2.valid && (sh_fill_op_s2.kind == SH_FILL) && !s2_fill_wait;
    s2_fill.present = sh_fill_hit_s2;
    s2_fill.way = sh_fill_hit_s2 ? sh_fill_hit_way_s2 : s2_victim_way;
    s2_fill.victim_state = sh_fill_hit_s2 ? MESI_I : state_i[sh_fill_set_s2][s2_victim_way];
    s2_fill.victim_line = {tag_sh_rdata[s2_fill.way*TAG_W+:TAG_W], sh_fill_set_s2};
    s2_fill.tag_row = tag_sh_rdata;
    s2_fill.tag_row[s2_fill.way*TAG_W+:TAG_W] = sh_fill_tag_s2;
  end

  assign fill_sh_valid_s2        = s2_fill.valid;
  assign fill_sh_present_s2      = s2_fill.present;
  assign fill_sh_way_s2          = s2_fill.way;
  assign fill_sh_victim_state_s2 = s2_fill.victim_state;
  assign fill_sh_victim_line_s2  = s2_fill.victim_line;

  // ==========================================================================
  // Fill engine
  // ==========================================================================

  // Only the way, the victim line and the tag row are used after S2
  /* verilator lint_off UNUSEDSIGNAL */
  fill_look_t               fill_q;
  /* verilator lint_on UNUSEDSIGNAL */
  fill_state_e              fill_state_q;
  logic                     fill_busy_q;
  logic                     fill_step_ok;
  logic                     fill_drop;
  logic                     fill_step;
  logic                     tagw_pending_q;
  logic                     tagw_done_q;
  logic                     tagw_fire;
  logic                     fill_install;
  logic                     rd0_fire_q;
  logic        [HALF_W-1:0] victim_half0_q;
  wd_victim_t               victim_q;
  logic                     victim_from_bank_q;

  // Fill steps give way to a coherence lookup in S2 and to coherence reads
  assign fill_step_ok = !(sh_fill_op_s2.valid && (sh_fill_op_s2.kind == SH_COH))
                     && !(sh_fill_op_s3.valid && (sh_fill_op_s3.kind == SH_COH)
                          && sh_fill_op_s3.read);
  // A dirty victim that became the line of an LR after the compare stays in
  // the set, because the LR's snoop hold starts before the victim would be
  // reported. The fill leaves before its second read, as a fill with no
  // victim does, and picks again once the LR is done.
  assign fill_drop = amo_sh_lr && (fill_state_q inside {FILL_RD0, FILL_RD1})
                  && (fill_q.victim_line == amo_sh_op.line);
  assign fill_step = fill_step_ok && !fill_drop
                  && (fill_state_q inside {FILL_RD0, FILL_RD1, FILL_WR0, FILL_WR1});

  assign tagw_fire    = tagw_pending_q && !sh_fill_coh_go
                     && (fill_state_q inside {FILL_WR0, FILL_WR1, FILL_DONE});
  assign fill_install = (fill_state_q == FILL_DONE) && tagw_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_state_q   <= FILL_IDLE;
      fill_busy_q    <= 1'b0;
      tagw_pending_q <= 1'b0;
      tagw_done_q    <= 1'b0;
      rd0_fire_q     <= 1'b0;
    end else begin
      rd0_fire_q <= (fill_state_q == FILL_RD0) && fill_step;
      if (sh_fill_go) begin
        fill_busy_q <= 1'b1;
      end else if (fill_install || s2_fill_wait || fill_drop) begin
        fill_busy_q <= 1'b0;
      end

      if (s2_fill.valid) begin
        tagw_pending_q <= 1'b1;
        tagw_done_q    <= 1'b0;
      end else if (fill_drop) begin
        tagw_pending_q <= 1'b0;
      end else if (tagw_fire) begin
        tagw_pending_q <= 1'b0;
        tagw_done_q    <= 1'b1;
      end

      case (fill_state_q)
        FILL_IDLE: begin
          if (s2_fill.valid) begin
            fill_state_q <= (s2_fill.present || (s2_fill.victim_state != MESI_M)) ? FILL_WR0
                                                                                  : FILL_RD0;
          end
        end
        FILL_RD0:  if (fill_step) fill_state_q <= FILL_RD1;
        FILL_RD1:  if (fill_step) fill_state_q <= FILL_WR0;
        FILL_WR0:  if (fill_step) fill_state_q <= FILL_WR1;
        FILL_WR1:  if (fill_step) fill_state_q <= FILL_DONE;
        FILL_DONE: if (fill_install) fill_state_q <= FILL_IDLE;
        default:   fill_state_q <= FILL_IDLE;
      endcase
      if (fill_drop) begin
        fill_state_q <= FILL_IDLE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_fill.valid) begin
      fill_q <= s2_fill;
    end
    if (rd0_fire_q) begin
      victim_half0_q <= bank_rdata;
    end
  end

  // Victim report: clean victims from S2, dirty ones after the second read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q           <= '0;
      victim_from_bank_q <= 1'b0;
    end else begin
      victim_q.valid     <= 1'b0;
      victim_from_bank_q <= 1'b0;
      if (s2_fill.valid && !s2_fill.present && (s2_fill.victim_state != MESI_M)) begin
        victim_q.valid <= (s2_fill.victim_state != MESI_I);
        victim_q.line  <= s2_fill.victim_line;
        victim_q.state <= s2_fill.victim_state;
      end else if ((fill_state_q == FILL_RD1) && fill_step) begin
        victim_q.valid     <= (state_i[line_set(fill_q.victim_line)][fill_q.way] != MESI_I);
        victim_q.line      <= fill_q.victim_line;
        victim_q.state     <= state_i[line_set(fill_q.victim_line)][fill_q.way];
        victim_from_bank_q <= 1'b1;
      end
    end
  end

  always_comb begin
    dc_mhu_victim      = victim_q;
    dc_mhu_victim.data = victim_from_bank_q ? {bank_rdata, victim_half0_q} : '0;
  end

  always_comb begin
    state_wr_b_valid = 1'b0;
    state_wr_b_set   = fill_set;
    state_wr_b_way   = fill_q.way;
    state_wr_b_state = MESI_I;
    if ((fill_state_q == FILL_RD1) && fill_step) begin
      state_wr_b_valid = 1'b1;
    end
    if (fill_install) begin
      state_wr_b_valid = 1'b1;
      state_wr_b_state = mhu_dc_fill.state;
    end
  end

  assign plru_touch_b_valid     = fill_install;
  assign plru_touch_b_set       = fill_set;
  assign plru_touch_b_way       = fill_q.way;

  assign dc_mhu_fill_ready      = live_i && fill_install;
  assign dc_mhu_fill_done.valid = fill_install;
  assign dc_mhu_fill_done.mshr  = mhu_dc_fill.mshr;
  assign dc_mhu_fill_done.way   = CACHE_WAY_W'(fill_q.way);

  // ==========================================================================
  // Shared pipe view
  // ==========================================================================

  assign fill_sh_busy           = fill_busy_q;
  assign fill_sh_step           = fill_step;
  assign fill_sh_state          = fill_state_q;
  assign fill_sh_set            = fill_set;
  assign fill_sh_way            = fill_q.way;
  assign fill_sh_tag_write      = tagw_fire;
  assign fill_sh_tag_row        = fill_q.tag_row;

endmodule
