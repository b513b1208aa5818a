// ============================================================================
// wd_dc_shared.sv  Shared tag port pipe and line fill engine
// ============================================================================

module wd_dc_shared
  import wd_pkg::*;
  import wd_dc_pkg::*;
#(
    parameter  int unsigned WAYS      = DC_WAYS,
    localparam int unsigned WAY_W     = $clog2(WAYS),
    localparam int unsigned ROW_W     = SET_W + WAY_W + 1,
    localparam int unsigned TAG_ROW_W = TAG_W * WAYS,
    localparam int unsigned PLRU_W    = WAYS - 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    // Coherence and fill
    input  wd_coh_req_t   mhu_dc_coh_req,
    output logic          dc_mhu_coh_ready,
    output wd_coh_rsp_t   dc_mhu_coh_rsp,
    input  wd_fill_req_t  mhu_dc_fill,
    output logic          dc_mhu_fill_ready,
    output wd_fill_done_t dc_mhu_fill_done,
    output wd_victim_t    dc_mhu_victim,

    // Lines kept from victim choice
    input wd_line_inval_t                    mhu_dc_hold,
    input wd_way_hold_t   [MSHR_ENTRIES-1:0] mhu_dc_load_hold,

    // Store drain
    input  wd_cache_wr_req_t cb_dc_wr_req,
    output logic             dc_cb_wr_ready,
    output wd_cache_wr_rsp_t dc_cb_wr_rsp,

    // Atomic engine
    input  sh_op_t         amo_sh_op,
    output logic           sh_amo_op_ready,
    input  logic           amo_sh_due,
    input  logic           amo_sh_fill_hold,
    input  logic           amo_sh_lr,
    output sh_result_t     sh_amo_result,
    input  logic           amo_sh_res_valid,
    input  line_addr_t     amo_sh_res_line,
    input  logic           amo_sh_lost,
    output wd_line_inval_t sh_amo_snoop_inv,
    output wd_line_inval_t sh_amo_line_change,
    output wd_line_inval_t sh_amo_evict,

    // Store and atomic miss port
    output wd_miss_req_t dc_mhu_miss_st,
    input  wd_miss_rsp_t mhu_dc_miss_rsp_st,

    // Metadata
    input  wd_mesi_e [DC_SETS-1:0][  WAYS-1:0] state_i,
    input  logic     [DC_SETS-1:0][PLRU_W-1:0] plru_i,
    input  logic     [DC_SETS-1:0][  WAYS-1:0] pin_i,
    output logic                               state_wr_a_valid,
    output set_t                               state_wr_a_set,
    output logic     [  WAY_W-1:0]             state_wr_a_way,
    output wd_mesi_e                           state_wr_a_state,
    output logic                               state_wr_b_valid,
    output set_t                               state_wr_b_set,
    output logic     [  WAY_W-1:0]             state_wr_b_way,
    output wd_mesi_e                           state_wr_b_state,
    output logic                               plru_touch_a_valid,
    output set_t                               plru_touch_a_set,
    output logic     [  WAY_W-1:0]             plru_touch_a_way,
    output logic                               plru_touch_b_valid,
    output set_t                               plru_touch_b_set,
    output logic     [  WAY_W-1:0]             plru_touch_b_way,
    output logic                               pin_set_valid,
    output set_t                               pin_set_set,
    output logic     [  WAY_W-1:0]             pin_set_way,

    // Shared tag copy and tag writes
    output logic                 tag_sh_en,
    output logic                 tag_sh_we,
    output set_t                 tag_sh_set,
    input  logic [TAG_ROW_W-1:0] tag_sh_rdata,
    output logic                 tag_write,
    output logic [TAG_ROW_W-1:0] tag_write_row,

    // Banks
    output bank_mask_t                           bank_sh_busy,
    output bank_mask_t                           bank_sh_en,
    output bank_mask_t                           bank_sh_we,
    output logic       [DC_BANKS-1:0][ROW_W-1:0] bank_sh_row,
    output xlen_t      [DC_BANKS-1:0]            bank_sh_wdata,
    input  xlen_t      [DC_BANKS-1:0]            bank_rdata
);

  // ==========================================================================
  // Way geometry
  // ==========================================================================

  typedef logic [WAY_W-1:0] way_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [TAG_ROW_W-1:0] tag_row_t;

  function automatic row_t bank_row(set_t set, way_t way, logic half);
    return {set, way, half};
  endfunction

  // ==========================================================================
  // Stage records
  // ==========================================================================

  typedef struct packed {
    sh_op_t   op;
    way_t     way;
    logic     hit;
    wd_mesi_e state;
    logic     ok;
    logic     partial;
    logic     sc_fail;
    logic     miss;
    logic     present_s;
  } s3_t;

  typedef struct packed {
    logic     valid;
    logic     hit;
    wd_mesi_e state;
  } s4_t;

  // ==========================================================================
  // S1 admission
  // ==========================================================================

  sh_op_t      s2_q;
  s3_t         s3_q;
  s4_t         s4_q;
  sh_op_t      s1_op;
  sh_op_t      cb_op;
  sh_op_t      coh_op;
  sh_op_t      fill_op;
  logic        coh_open;
  logic        coh_go;
  logic        fill_go;
  logic        other_ok;
  logic        amo_go;
  logic        cb_go;
  logic        s2_next_all;
  logic        s2_next_one;
  logic        fill_busy;
  logic        fill_last_q;
  logic        other_wants;
  logic        amo_due;
  fill_state_e fill_state;

  // Banks the op now in S2 still needs in the next cycle
  assign s2_next_all = s2_q.valid && (s2_q.kind == SH_COH) && s2_q.read;
  assign s2_next_one = s2_q.valid && (s2_q.kind == SH_WR) && (s2_q.byte_en != 8'hff);

  function automatic logic bank_clash(bank_t bank);
    return s2_next_all || (s2_next_one && (s2_q.dw[BANK_W-1:0] == bank));
  endfunction

  // An atomic op on its turn goes first. Coherence requests come next and
  // wait at most three cycles for the banks and that turn. The ready looks at
  // no field of the request, so that the MHU may build its request from the
  // stack cache's ready without a combinational loop.
  assign amo_due  = amo_sh_due && !fill_busy;
  assign coh_open = live_i && !s2_next_all && !s2_next_one && !amo_due;
  assign coh_go   = mhu_dc_coh_req.valid && coh_open;

  // Fills and core ops take turns, so that a stream of fills cannot hold off the
  // commit buffer or an atomic. No fill starts while the atomic engine holds
  // the pipe for an atomic.
  assign other_wants = amo_sh_op.valid || cb_dc_wr_req.valid;
  assign fill_go  = live_i && !mhu_dc_coh_req.valid && mhu_dc_fill.valid && !fill_busy
                 && !(fill_last_q && other_wants) && !amo_sh_fill_hold;
  assign other_ok = live_i && !mhu_dc_coh_req.valid && !fill_busy
                 && (!mhu_dc_fill.valid || fill_last_q || amo_sh_fill_hold);
  assign amo_go = (other_ok || (live_i && amo_due)) && amo_sh_op.valid
               && !bank_clash(amo_sh_op.dw[BANK_W-1:0]);
  assign cb_go = other_ok && !amo_sh_op.valid && cb_dc_wr_req.valid && !bank_clash(
      cb_dc_wr_req.paddr[4:3]
  );

  assign dc_mhu_coh_ready = coh_open;
  assign sh_amo_op_ready = amo_go;
  assign dc_cb_wr_ready = other_ok && !amo_sh_op.valid && !bank_clash(cb_dc_wr_req.paddr[4:3]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_last_q <= 1'b0;
    end else if (fill_go) begin
      fill_last_q <= 1'b1;
    end else if (amo_go || cb_go) begin
      fill_last_q <= 1'b0;
    end
  end

  always_comb begin
    coh_op        = '0;
    coh_op.valid  = 1'b1;
    coh_op.kind   = SH_COH;
    coh_op.line   = mhu_dc_coh_req.line;
    coh_op.snoop  = mhu_dc_coh_req.snoop;
    coh_op.read   = mhu_dc_coh_req.read;
    coh_op.inv    = mhu_dc_coh_req.inv;
    coh_op.down   = mhu_dc_coh_req.down;

    fill_op       = '0;
    fill_op.valid = 1'b1;
    fill_op.kind  = SH_FILL;
    fill_op.line  = mhu_dc_fill.line;

    cb_op         = '0;
    cb_op.valid   = 1'b1;
    cb_op.kind    = SH_WR;
    cb_op.line    = cb_dc_wr_req.paddr[PALEN-1:LINE_OFF_W];
    cb_op.dw      = cb_dc_wr_req.paddr[5:3];
    cb_op.byte_en = cb_dc_wr_req.byte_en;
    cb_op.data    = cb_dc_wr_req.data;

    s1_op         = '0;
    if (coh_go) begin
      s1_op = coh_op;
    end else if (fill_go) begin
      s1_op = fill_op;
    end else if (amo_go) begin
      s1_op = amo_sh_op;
    end else if (cb_go) begin
      s1_op = cb_op;
    end
  end

  // ==========================================================================
  // S2 tag compare
  // ==========================================================================

  set_t      s2_set;
  tag_t      s2_tag;
  way_mask_t s2_valid_ways;
  way_mask_t s2_hit_mask;
  logic      s2_hit;
  way_t      s2_hit_way;
  wd_mesi_e  s2_hit_state;
  logic      s2_me;
  logic      s2_sc_ok;
  logic      s2_lost;
  logic      s2_wr_ok;
  logic      s2_rd_ok;
  logic      s2_full;

  assign s2_set = line_set(s2_q.line);
  assign s2_tag = line_tag(s2_q.line);

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      s2_valid_ways[way] = (state_i[s2_set][way] != MESI_I);
      s2_hit_mask[way]   = s2_valid_ways[way] && (tag_sh_rdata[way*TAG_W+:TAG_W] == s2_tag);
    end
  end

  assign s2_hit       = |s2_hit_mask;
  assign s2_hit_way   = WAY_W'(way_encode(DC_WAYS'(s2_hit_mask)));
  assign s2_hit_state = s2_hit ? state_i[s2_set][s2_hit_way] : MESI_I;
  assign s2_me        = (s2_hit_state == MESI_M) || (s2_hit_state == MESI_E);
  assign s2_full      = (s2_q.byte_en == 8'hff);
  assign s2_sc_ok     = !s2_q.is_sc || (amo_sh_res_valid && (amo_sh_res_line == s2_q.line));
  assign s2_lost      = s2_q.check_lost && amo_sh_lost;
  assign s2_wr_ok     = s2_q.valid && (s2_q.kind == SH_WR) && s2_me && s2_sc_ok && !s2_lost;
  assign s2_rd_ok     = s2_q.valid && (s2_q.kind == SH_RD) && s2_me;

  // ==========================================================================
  // Victim choice and fill engine
  // ==========================================================================

  logic       s2_fill_valid;
  logic       s2_fill_present;
  way_t       s2_fill_way;
  wd_mesi_e   s2_fill_victim_state;
  line_addr_t s2_fill_victim_line;
  logic       fill_step;
  set_t       fill_set;
  way_t       fill_way;
  logic       tagw_fire;
  tag_row_t   fill_tag_row;

  wd_dc_fill #(
      .WAYS(WAYS)
  ) u_fill (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .live_i                 (live_i),
      .mhu_dc_fill            (mhu_dc_fill),
      .dc_mhu_fill_ready      (dc_mhu_fill_ready),
      .dc_mhu_fill_done       (dc_mhu_fill_done),
      .dc_mhu_victim          (dc_mhu_victim),
      .mhu_dc_hold            (mhu_dc_hold),
      .mhu_dc_load_hold       (mhu_dc_load_hold),
      .amo_sh_fill_hold       (amo_sh_fill_hold),
      .amo_sh_lr              (amo_sh_lr),
      .amo_sh_op              (amo_sh_op),
      .sh_fill_go             (fill_go),
      .sh_fill_coh_go         (coh_go),
      .sh_fill_op_s2          (s2_q),
      .sh_fill_op_s3          (s3_q.op),
      .sh_fill_set_s2         (s2_set),
      .sh_fill_tag_s2         (s2_tag),
      .sh_fill_hit_s2         (s2_hit),
      .sh_fill_hit_way_s2     (s2_hit_way),
      .sh_fill_valid_ways_s2  (s2_valid_ways),
      .fill_sh_valid_s2       (s2_fill_valid),
      .fill_sh_present_s2     (s2_fill_present),
      .fill_sh_way_s2         (s2_fill_way),
      .fill_sh_victim_state_s2(s2_fill_victim_state),
      .fill_sh_victim_line_s2 (s2_fill_victim_line),
      .fill_sh_busy           (fill_busy),
      .fill_sh_step           (fill_step),
      .fill_sh_state          (fill_state),
      .fill_sh_set            (fill_set),
      .fill_sh_way            (fill_way),
      .fill_sh_tag_write      (tagw_fire),
      .fill_sh_tag_row        (fill_tag_row),
      .state_i                (state_i),
      .plru_i                 (plru_i),
      .pin_i                  (pin_i),
      .state_wr_b_valid       (state_wr_b_valid),
      .state_wr_b_set         (state_wr_b_set),
      .state_wr_b_way         (state_wr_b_way),
      .state_wr_b_state       (state_wr_b_state),
      .plru_touch_b_valid     (plru_touch_b_valid),
      .plru_touch_b_set       (plru_touch_b_set),
      .plru_touch_b_way       (plru_touch_b_way),
      .tag_sh_rdata           (tag_sh_rdata),
      .bank_rdata             (bank_rdata)
  );

  // ==========================================================================
  // S2 state, LRU and events
  // ==========================================================================

  always_comb begin
    state_wr_a_valid = 1'b0;
    state_wr_a_set   = s2_set;
    state_wr_a_way   = s2_hit_way;
    state_wr_a_state = s2_hit_state;
    if (s2_q.valid && (s2_q.kind == SH_COH) && s2_hit) begin
      if (s2_q.inv) begin
        state_wr_a_valid = 1'b1;
        state_wr_a_state = MESI_I;
      end else if (s2_q.down) begin
        state_wr_a_valid = 1'b1;
        state_wr_a_state = MESI_S;
      end
    end
    if (s2_wr_ok) begin
      state_wr_a_valid = 1'b1;
      state_wr_a_state = MESI_M;
    end

    // A clean victim or an upgraded copy is dropped before the new data lands
    if (s2_fill_valid && (s2_fill_present || (s2_fill_victim_state != MESI_M))) begin
      state_wr_a_valid = 1'b1;
      state_wr_a_way   = s2_fill_way;
      state_wr_a_state = MESI_I;
    end
  end

  assign plru_touch_a_valid = s2_wr_ok || s2_rd_ok;
  assign plru_touch_a_set   = s2_set;
  assign plru_touch_a_way   = s2_hit_way;

  always_comb begin
    sh_amo_snoop_inv        = '0;
    sh_amo_snoop_inv.valid  = s2_q.valid && (s2_q.kind == SH_COH) && s2_q.snoop && s2_q.inv;
    sh_amo_snoop_inv.line   = s2_q.line;

    sh_amo_line_change      = '0;
    sh_amo_line_change.line = s2_q.line;
    if (s2_q.valid && (s2_q.kind == SH_COH) && s2_hit && (s2_q.inv || s2_q.down)) begin
      sh_amo_line_change.valid = 1'b1;
    end
    if (s2_fill_valid && !s2_fill_present && (s2_fill_victim_state != MESI_I)) begin
      sh_amo_line_change.valid = 1'b1;
      sh_amo_line_change.line  = s2_fill_victim_line;
    end

    sh_amo_evict       = '0;
    sh_amo_evict.valid = s2_fill_valid && !s2_fill_present && (s2_fill_victim_state != MESI_I);
    sh_amo_evict.line  = s2_fill_victim_line;
  end

  // ==========================================================================
  // Pipe registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
    end else begin
      s2_q <= s1_op;

      s3_q.op <= s2_q;
      s3_q.way <= s2_hit_way;
      s3_q.hit <= s2_hit;
      s3_q.state <= s2_hit_state;
      s3_q.ok <= s2_wr_ok || s2_rd_ok;
      s3_q.partial <= !s2_full;
      s3_q.sc_fail <= s2_q.valid && (s2_q.kind == SH_WR) && !s2_sc_ok;
      s3_q.miss      <= s2_q.valid && ((s2_q.kind == SH_WR) || (s2_q.kind == SH_RD))
                     && !s2_me && s2_sc_ok && !s2_q.check_lost;
      s3_q.present_s <= (s2_hit_state == MESI_S);

      s4_q.valid <= s3_q.op.valid && (s3_q.op.kind == SH_COH);
      s4_q.hit <= s3_q.hit;
      s4_q.state <= s3_q.state;
    end
  end

  // ==========================================================================
  // S3 partial write, miss and responses
  // ==========================================================================

  set_t  s3_set;
  bank_t s3_bank;
  xlen_t s3_merged;
  logic  s3_wr;
  logic  s3_rd;

  assign s3_set  = line_set(s3_q.op.line);
  assign s3_bank = s3_q.op.dw[BANK_W-1:0];
  assign s3_wr   = s3_q.op.valid && (s3_q.op.kind == SH_WR);
  assign s3_rd   = s3_q.op.valid && (s3_q.op.kind == SH_RD);

  always_comb begin
    for (int byte_idx = 0; byte_idx < 8; byte_idx++) begin
      s3_merged[byte_idx*8+:8] = s3_q.op.byte_en[byte_idx] ? s3_q.op.data[byte_idx*8+:8]
                                                            : bank_rdata[s3_bank][byte_idx*8+:8];
    end
  end

  always_comb begin
    dc_mhu_miss_st          = '0;
    dc_mhu_miss_st.valid    = (s3_wr || s3_rd) && s3_q.miss;
    dc_mhu_miss_st.line     = s3_q.op.line;
    dc_mhu_miss_st.want_m   = 1'b1;
    dc_mhu_miss_st.to_stack = 1'b0;
  end

  // An accepted upgrade pins its way until the fill replaces the S copy
  assign pin_set_valid = dc_mhu_miss_st.valid && s3_q.present_s && mhu_dc_miss_rsp_st.accepted;
  assign pin_set_set   = s3_set;
  assign pin_set_way   = s3_q.way;

  always_comb begin
    dc_cb_wr_rsp                = '0;
    dc_cb_wr_rsp.valid          = s3_wr && !s3_q.op.from_amo;
    dc_cb_wr_rsp.done           = s3_q.ok;
    dc_cb_wr_rsp.miss_accepted  = s3_q.miss && mhu_dc_miss_rsp_st.accepted;
    dc_cb_wr_rsp.mshr           = mhu_dc_miss_rsp_st.mshr;

    sh_amo_result               = '0;
    sh_amo_result.valid         = (s3_wr || s3_rd) && s3_q.op.from_amo;
    sh_amo_result.done          = s3_q.ok || s3_q.sc_fail;
    sh_amo_result.sc_fail       = s3_q.sc_fail;
    sh_amo_result.miss_accepted = s3_q.miss && mhu_dc_miss_rsp_st.accepted;
    sh_amo_result.mshr          = mhu_dc_miss_rsp_st.mshr;
    sh_amo_result.rdata         = bank_rdata[s3_bank];
  end

  // ==========================================================================
  // S3 and S4 coherence data
  // ==========================================================================

  logic [HALF_W-1:0] coh_half0_q;

  always_ff @(posedge clk_i) begin
    if (s3_q.op.valid && (s3_q.op.kind == SH_COH) && s3_q.op.read) begin
      coh_half0_q <= bank_rdata;
    end
  end

  always_comb begin
    dc_mhu_coh_rsp       = '0;
    dc_mhu_coh_rsp.valid = s4_q.valid;
    dc_mhu_coh_rsp.hit   = s4_q.hit;
    dc_mhu_coh_rsp.state = s4_q.hit ? s4_q.state : MESI_I;
    dc_mhu_coh_rsp.data  = {bank_rdata, coh_half0_q};
  end

  // ==========================================================================
  // Tag port
  // ==========================================================================

  assign tag_sh_en     = s1_op.valid || tagw_fire;
  assign tag_sh_we     = tagw_fire;
  assign tag_sh_set    = tagw_fire ? fill_set : line_set(s1_op.line);
  assign tag_write     = tagw_fire;
  assign tag_write_row = fill_tag_row;

  // ==========================================================================
  // Bank requests
  // ==========================================================================

  // Banks that loads may not use this cycle, from registered facts only
  always_comb begin
    bank_sh_busy = '0;
    if (fill_step
        || (s2_q.valid && (s2_q.kind == SH_COH) && s2_q.read)
        || (s3_q.op.valid && (s3_q.op.kind == SH_COH) && s3_q.op.read)) begin
      bank_sh_busy = '1;
    end
    if (s2_q.valid && ((s2_q.kind == SH_WR) || (s2_q.kind == SH_RD))) begin
      bank_sh_busy[s2_q.dw[BANK_W-1:0]] = 1'b1;
    end
    if (s3_wr && s3_q.ok && s3_q.partial) begin
      bank_sh_busy[s3_bank] = 1'b1;
    end
  end

  always_comb begin
    bank_sh_en    = '0;
    bank_sh_we    = '0;
    bank_sh_row   = '0;
    bank_sh_wdata = '0;

    // fill steps own all four banks
    if (fill_step) begin
      for (int bank = 0; bank < DC_BANKS; bank++) begin
        bank_sh_en[bank] = 1'b1;
        bank_sh_we[bank] = (fill_state == FILL_WR0) || (fill_state == FILL_WR1);
        bank_sh_row[bank] =
            bank_row(fill_set, fill_way, (fill_state == FILL_RD1) || (fill_state == FILL_WR1));
        bank_sh_wdata[bank] = (fill_state == FILL_WR1)
                            ? mhu_dc_fill.data[HALF_W+bank*XLEN+:XLEN]
                            : mhu_dc_fill.data[bank*XLEN+:XLEN];
      end
    end

    // S2 coherence read of the lower half, or the doubleword of a WR or RD
    if (s2_q.valid && (s2_q.kind == SH_COH) && s2_q.read) begin
      for (int bank = 0; bank < DC_BANKS; bank++) begin
        bank_sh_en[bank]  = 1'b1;
        bank_sh_row[bank] = bank_row(s2_set, s2_hit_way, 1'b0);
      end
    end
    if (s2_q.valid && ((s2_q.kind == SH_WR) || (s2_q.kind == SH_RD))) begin
      bank_sh_en[s2_q.dw[BANK_W-1:0]]    = (s2_q.kind == SH_RD) || !s2_full || s2_wr_ok;
      bank_sh_we[s2_q.dw[BANK_W-1:0]]    = s2_wr_ok && s2_full;
      bank_sh_row[s2_q.dw[BANK_W-1:0]]   = bank_row(s2_set, s2_hit_way, s2_q.dw[DW_W-1]);
      bank_sh_wdata[s2_q.dw[BANK_W-1:0]] = s2_q.data;
    end

    // S3 coherence read of the upper half, or the write of a merged doubleword
    if (s3_q.op.valid && (s3_q.op.kind == SH_COH) && s3_q.op.read) begin
      for (int bank = 0; bank < DC_BANKS; bank++) begin
        bank_sh_en[bank]  = 1'b1;
        bank_sh_row[bank] = bank_row(s3_set, s3_q.way, 1'b1);
      end
    end
    if (s3_wr && s3_q.ok && s3_q.partial) begin
      bank_sh_en[s3_bank]    = 1'b1;
      bank_sh_we[s3_bank]    = 1'b1;
      bank_sh_row[s3_bank]   = bank_row(s3_set, s3_q.way, s3_q.op.dw[DW_W-1]);
      bank_sh_wdata[s3_bank] = s3_merged;
    end
  end

endmodule
