// ============================================================================
// wd_dc.sv  32 KB 8-way banked L1 data cache
// ============================================================================

module wd_dc
  import wd_pkg::*;
  import wd_dc_pkg::*;
#(
    parameter int unsigned WAYS = DC_WAYS
) (
    input logic clk_i,
    input logic rst_ni,

    // Load pipes
    input  wd_dc_rd_index_t  [NUM_LD_PIPES-1:0] lq_dc_index_e2,
    input  wd_cache_rd_req_t [NUM_LD_PIPES-1:0] lq_dc_req_e3,
    output wd_cache_rd_rsp_t [NUM_LD_PIPES-1:0] dc_lq_rsp_e4,

    // Store drain
    input  wd_cache_wr_req_t cb_dc_wr_req,
    output logic             dc_cb_wr_ready,
    output wd_cache_wr_rsp_t dc_cb_wr_rsp,

    // Atomics
    input  wd_amo_req_t                    sq_dc_amo_req,
    output logic                           dc_sq_amo_ready,
    output wd_amo_rsp_t                    dc_sq_amo_rsp,
    input  logic                           sq_dc_resv_clear,
    input  wd_line_inval_t [NUM_INVAL-1:0] mhu_dc_inval,

    // Miss ports 0 to 2
    output wd_miss_req_t [2:0] dc_mhu_miss,
    input  wd_miss_rsp_t [2:0] mhu_dc_miss_rsp,

    // Coherence, fill and victim
    input  wd_coh_req_t   mhu_dc_coh_req,
    output logic          dc_mhu_coh_ready,
    output wd_coh_rsp_t   dc_mhu_coh_rsp,
    input  wd_fill_req_t  mhu_dc_fill,
    output logic          dc_mhu_fill_ready,
    output wd_fill_done_t dc_mhu_fill_done,
    output wd_victim_t    dc_mhu_victim,
    output wd_resv_t      dc_mhu_resv,

    // Line kept from victim choice
    input wd_line_inval_t                    mhu_dc_hold,
    input wd_way_hold_t   [MSHR_ENTRIES-1:0] mhu_dc_load_hold
);

  localparam int unsigned TAG_COPIES = NUM_LD_PIPES + 1;
  localparam int unsigned SH_COPY = NUM_LD_PIPES;
  localparam int unsigned ST_PORT = 2;

  // ==========================================================================
  // Way geometry
  // ==========================================================================

  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned ROW_W = SET_W + WAY_W + 1;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned TAG_ROW_W = TAG_W * WAYS;
  localparam int unsigned PLRU_W = WAYS - 1;

  typedef logic [WAY_W-1:0] way_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [TAG_ROW_W-1:0] tag_row_t;
  typedef logic [PLRU_W-1:0] plru_t;

  // The tree pseudo-LRU needs a power of two, and more ways than the
  // package's would widen the tag row past one macro.
  if (WAYS < 2 || WAYS > DC_WAYS || (WAYS & (WAYS - 1)) != 0) begin : g_ways_check
    $error("wd_dc: WAYS must be a power of two from 2 to %0d", DC_WAYS);
  end

  function automatic row_t bank_row(set_t set, way_t way, logic half);
    return {set, way, half};
  endfunction

  // Tree pseudo-LRU: node 0 is the root, the children of node n are 2n+1 and
  // 2n+2, and a set bit points the victim upward. The nodes of one level are
  // numbered by the way bits above that level.
  function automatic plru_t plru_touch(plru_t bits, way_t way);
    plru_t next;
    next = bits;
    for (int level = 0; level < WAY_W; level++) begin
      for (int node = 0; node < (1 << level); node++) begin
        if ((way >> (WAY_W - level)) == WAY_W'(node)) begin
          next[(1<<level)-1+node] = ~way[WAY_W-1-level];
        end
      end
    end
    return next;
  endfunction

  // ==========================================================================
  // Reset release
  // ==========================================================================

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Nets
  // ==========================================================================

  wd_mesi_e       [   DC_SETS-1:0][WAYS-1:0] state_q;
  plru_t          [   DC_SETS-1:0]           plru_q;
  way_mask_t      [   DC_SETS-1:0]           pin_q;

  logic                                      state_wr_a_valid;
  set_t                                      state_wr_a_set;
  way_t                                      state_wr_a_way;
  wd_mesi_e                                  state_wr_a_state;
  logic                                      state_wr_b_valid;
  set_t                                      state_wr_b_set;
  way_t                                      state_wr_b_way;
  wd_mesi_e                                  state_wr_b_state;
  logic                                      plru_touch_a_valid;
  set_t                                      plru_touch_a_set;
  way_t                                      plru_touch_a_way;
  logic                                      plru_touch_b_valid;
  set_t                                      plru_touch_b_set;
  way_t                                      plru_touch_b_way;
  logic                                      pin_set_valid;
  set_t                                      pin_set_set;
  way_t                                      pin_set_way;

  logic                                      tag_sh_en;
  logic                                      tag_sh_we;
  set_t                                      tag_sh_set;
  logic                                      tag_write;
  tag_row_t                                  tag_write_row;
  tag_row_t       [TAG_COPIES-1:0]           tag_rdata;

  bank_mask_t                                bank_sh_busy;
  bank_mask_t                                bank_sh_en;
  bank_mask_t                                bank_sh_we;
  row_t           [  DC_BANKS-1:0]           bank_sh_row;
  xlen_t          [  DC_BANKS-1:0]           bank_sh_wdata;
  xlen_t          [  DC_BANKS-1:0]           bank_rdata;
  logic           [  DC_BANKS-1:0]           bank_en;
  logic           [  DC_BANKS-1:0]           bank_we;
  row_t           [  DC_BANKS-1:0]           bank_addr;
  xlen_t          [  DC_BANKS-1:0]           bank_wdata;

  sh_op_t                                    amo_sh_op;
  logic                                      sh_amo_op_ready;
  sh_result_t                                sh_amo_result;
  logic                                      amo_sh_due;
  logic                                      amo_sh_fill_hold;
  logic                                      amo_sh_res_valid;
  line_addr_t                                amo_sh_res_line;
  logic                                      amo_sh_lost;
  wd_line_inval_t                            sh_amo_snoop_inv;
  wd_line_inval_t                            sh_amo_line_change;
  wd_line_inval_t                            sh_amo_evict;

  // ==========================================================================
  // Load pipes
  // ==========================================================================

  typedef struct packed {
    logic index_valid;
    logic blocked;
  } ld_e3_t;

  typedef struct packed {
    logic       valid;
    logic       hit;
    logic       conflict;
    bank_t      bank_lo;
    bank_t      bank_hi;
    set_t       set;
    way_t       way;
    line_addr_t line;
    wd_ld_tag_t tag;
  } ld_e4_t;

  ld_e3_t     [NUM_LD_PIPES-1:0]               ld_e3_q;
  ld_e4_t     [NUM_LD_PIPES-1:0]               ld_e4_q;
  logic       [NUM_LD_PIPES-1:0]               ld_hit_e3;
  way_t       [NUM_LD_PIPES-1:0]               ld_way_e3;
  bank_mask_t [NUM_LD_PIPES-1:0]               ld_needs_e3;
  row_t       [NUM_LD_PIPES-1:0][DC_BANKS-1:0] ld_row_e3;
  logic       [NUM_LD_PIPES-1:0]               ld_claim_e3;
  logic       [NUM_LD_PIPES-1:0]               ld_conflict_e3;
  bank_mask_t [NUM_LD_PIPES-1:0]               ld_use_e3;

  for (genvar pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin : g_ld
    wd_cache_rd_req_t       req;
    set_t                   set;
    tag_t                   tag;
    way_mask_t              hit_mask;
    logic             [2:0] dw_lo;
    logic             [2:0] dw_hi;
    logic                   crosses;
    logic                   index_ok;
    logic                   pair_conflict;

    assign req = lq_dc_req_e3[pipe];
    assign set = req.paddr[LINE_OFF_W+:SET_W];
    assign tag = req.paddr[PALEN-1:12];

    // E2 tag read, lost to a tag write in the same cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ld_e3_q[pipe] <= '0;
      end else begin
        ld_e3_q[pipe].index_valid <= lq_dc_index_e2[pipe].valid;
        ld_e3_q[pipe].blocked     <= lq_dc_index_e2[pipe].valid && tag_write;
      end
    end

    wd_ram_1p #(
        .DEPTH(DC_SETS),
        .WIDTH(TAG_ROW_W)
    ) u_tag (
        .clk_i  (clk_i),
        .en_i   (tag_write || lq_dc_index_e2[pipe].valid),
        .we_i   (tag_write),
        .addr_i (tag_write ? tag_sh_set : lq_dc_index_e2[pipe].vaddr_low[LINE_OFF_W+:SET_W]),
        .wdata_i(tag_write_row),
        .rdata_o(tag_rdata[pipe])
    );

    // E3 compare
    always_comb begin
      for (int way = 0; way < WAYS; way++) begin
        hit_mask[way] = (state_q[set][way] != MESI_I) && (tag_rdata[pipe][way*TAG_W+:TAG_W] == tag);
      end
    end

    assign index_ok        = ld_e3_q[pipe].index_valid && !ld_e3_q[pipe].blocked;
    assign ld_hit_e3[pipe] = index_ok && |hit_mask;
    assign ld_way_e3[pipe] = WAY_W'(way_encode(DC_WAYS'(hit_mask)));

    // Banks of the addressed doubleword and, when the access crosses, the next
    assign dw_lo           = req.paddr[5:3];
    assign dw_hi           = dw_lo + 3'd1;
    assign crosses         = crosses_dw(req.paddr[2:0], req.size) && (dw_lo != 3'd7);

    always_comb begin
      ld_needs_e3[pipe]                    = '0;
      ld_needs_e3[pipe][dw_lo[BANK_W-1:0]] = 1'b1;
      ld_needs_e3[pipe][dw_hi[BANK_W-1:0]] |= crosses;
      for (int bank = 0; bank < DC_BANKS; bank++) begin
        ld_row_e3[pipe][bank] = bank_row(set, ld_way_e3[pipe], dw_lo[DW_W-1]);
      end
      if (crosses) begin
        ld_row_e3[pipe][dw_hi[BANK_W-1:0]] = bank_row(set, ld_way_e3[pipe], dw_hi[DW_W-1]);
      end
    end

    // Pipe 1 may share a bank with pipe 0 only on the same row
    if (pipe == 0) begin : g_first
      assign pair_conflict = 1'b0;
    end else begin : g_second
      always_comb begin
        pair_conflict = 1'b0;
        for (int bank = 0; bank < DC_BANKS; bank++) begin
          if (ld_needs_e3[pipe][bank] && ld_use_e3[0][bank]
              && (ld_row_e3[pipe][bank] != ld_row_e3[0][bank])) begin
            pair_conflict = 1'b1;
          end
        end
      end
    end

    // The banks are claimed from the tag compare alone and never from the
    // request valid, which carries the same-cycle recovery kill. A cancelled
    // load still reads its banks, and E4 drops the data with the valid.
    assign ld_claim_e3[pipe]    = ld_hit_e3[pipe] && !(|(ld_needs_e3[pipe] & bank_sh_busy))
                               && !pair_conflict;
    assign ld_use_e3[pipe] = ld_claim_e3[pipe] ? ld_needs_e3[pipe] : '0;
    assign ld_conflict_e3[pipe] = req.valid && !ld_claim_e3[pipe] && (!index_ok || ld_hit_e3[pipe]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ld_e4_q[pipe] <= '0;
      end else begin
        ld_e4_q[pipe].valid    <= req.valid;
        ld_e4_q[pipe].hit      <= ld_hit_e3[pipe];
        ld_e4_q[pipe].conflict <= ld_conflict_e3[pipe];
        ld_e4_q[pipe].bank_lo  <= dw_lo[BANK_W-1:0];
        ld_e4_q[pipe].bank_hi  <= dw_hi[BANK_W-1:0];
        ld_e4_q[pipe].set      <= set;
        ld_e4_q[pipe].way      <= ld_way_e3[pipe];
        ld_e4_q[pipe].line     <= req.paddr[PALEN-1:LINE_OFF_W];
        ld_e4_q[pipe].tag      <= req.tag;
      end
    end

    // E4 response and miss
    always_comb begin
      dc_mhu_miss[pipe] = '0;
      dc_mhu_miss[pipe].valid    = ld_e4_q[pipe].valid && !ld_e4_q[pipe].hit
                                && !ld_e4_q[pipe].conflict;
      dc_mhu_miss[pipe].line = ld_e4_q[pipe].line;
      dc_mhu_miss[pipe].want_m = 1'b0;
      dc_mhu_miss[pipe].to_stack = 1'b0;

      dc_lq_rsp_e4[pipe] = '0;
      dc_lq_rsp_e4[pipe].valid = ld_e4_q[pipe].valid;
      dc_lq_rsp_e4[pipe].hit = ld_e4_q[pipe].hit && !ld_e4_q[pipe].conflict;
      dc_lq_rsp_e4[pipe].conflict = ld_e4_q[pipe].conflict;
      dc_lq_rsp_e4[pipe].miss_accepted = dc_mhu_miss[pipe].valid && mhu_dc_miss_rsp[pipe].accepted;
      dc_lq_rsp_e4[pipe].mshr = mhu_dc_miss_rsp[pipe].mshr;
      dc_lq_rsp_e4[pipe].data = {
        bank_rdata[ld_e4_q[pipe].bank_hi], bank_rdata[ld_e4_q[pipe].bank_lo]
      };
      dc_lq_rsp_e4[pipe].tag = ld_e4_q[pipe].tag;
    end
  end

  // ==========================================================================
  // Shared tag copy
  // ==========================================================================

  wd_ram_1p #(
      .DEPTH(DC_SETS),
      .WIDTH(TAG_ROW_W)
  ) u_tag_sh (
      .clk_i  (clk_i),
      .en_i   (tag_sh_en),
      .we_i   (tag_sh_we),
      .addr_i (tag_sh_set),
      .wdata_i(tag_write_row),
      .rdata_o(tag_rdata[SH_COPY])
  );

  // ==========================================================================
  // Data banks
  // ==========================================================================

  // The shared pipe never asks for a bank it has not reserved, and loads only
  // use banks the shared pipe left free or share one row between them.
  always_comb begin
    for (int bank = 0; bank < DC_BANKS; bank++) begin
      bank_en[bank]    = 1'b0;
      bank_we[bank]    = 1'b0;
      bank_addr[bank]  = ld_row_e3[0][bank];
      bank_wdata[bank] = bank_sh_wdata[bank];
      if (bank_sh_en[bank]) begin
        bank_en[bank]   = 1'b1;
        bank_we[bank]   = bank_sh_we[bank];
        bank_addr[bank] = bank_sh_row[bank];
      end else if (ld_use_e3[0][bank]) begin
        bank_en[bank]   = 1'b1;
        bank_addr[bank] = ld_row_e3[0][bank];
      end else if (ld_use_e3[1][bank]) begin
        bank_en[bank]   = 1'b1;
        bank_addr[bank] = ld_row_e3[1][bank];
      end
    end
  end

  for (genvar bank = 0; bank < DC_BANKS; bank++) begin : g_bank
    wd_ram_1p #(
        .DEPTH(ROWS),
        .WIDTH(XLEN)
    ) u_data (
        .clk_i  (clk_i),
        .en_i   (bank_en[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(bank_wdata[bank]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // ==========================================================================
  // MESI state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < DC_SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          state_q[set][way] <= MESI_I;
        end
      end
    end else begin
      if (state_wr_a_valid) begin
        state_q[state_wr_a_set][state_wr_a_way] <= state_wr_a_state;
      end
      if (state_wr_b_valid) begin
        state_q[state_wr_b_set][state_wr_b_way] <= state_wr_b_state;
      end
    end
  end

  // ==========================================================================
  // Pseudo-LRU
  // ==========================================================================

  plru_t [DC_SETS-1:0] plru_d;

  always_comb begin
    for (int set = 0; set < DC_SETS; set++) begin
      plru_d[set] = plru_q[set];
      for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
        if (ld_e4_q[pipe].valid && ld_e4_q[pipe].hit && !ld_e4_q[pipe].conflict
            && (ld_e4_q[pipe].set == SET_W'(set))) begin
          plru_d[set] = plru_touch(plru_d[set], ld_e4_q[pipe].way);
        end
      end
      if (plru_touch_a_valid && (plru_touch_a_set == SET_W'(set))) begin
        plru_d[set] = plru_touch(plru_d[set], plru_touch_a_way);
      end
      if (plru_touch_b_valid && (plru_touch_b_set == SET_W'(set))) begin
        plru_d[set] = plru_touch(plru_d[set], plru_touch_b_way);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plru_q <= '0;
    end else begin
      plru_q <= plru_d;
    end
  end

  // ==========================================================================
  // Upgrade pins
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_q <= '0;
    end else begin
      if (pin_set_valid) begin
        pin_q[pin_set_set][pin_set_way] <= 1'b1;
      end
      if (state_wr_a_valid && (state_wr_a_state == MESI_I)) begin
        pin_q[state_wr_a_set][state_wr_a_way] <= 1'b0;
      end
      if (state_wr_b_valid) begin
        pin_q[state_wr_b_set][state_wr_b_way] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Shared pipe and fills
  // ==========================================================================

  wd_dc_shared #(
      .WAYS(WAYS)
  ) u_shared (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_i            (live_q),
      .mhu_dc_coh_req    (mhu_dc_coh_req),
      .dc_mhu_coh_ready  (dc_mhu_coh_ready),
      .dc_mhu_coh_rsp    (dc_mhu_coh_rsp),
      .mhu_dc_fill       (mhu_dc_fill),
      .dc_mhu_fill_ready (dc_mhu_fill_ready),
      .dc_mhu_fill_done  (dc_mhu_fill_done),
      .dc_mhu_victim     (dc_mhu_victim),
      .mhu_dc_hold       (mhu_dc_hold),
      .mhu_dc_load_hold  (mhu_dc_load_hold),
      .cb_dc_wr_req      (cb_dc_wr_req),
      .dc_cb_wr_ready    (dc_cb_wr_ready),
      .dc_cb_wr_rsp      (dc_cb_wr_rsp),
      .amo_sh_op         (amo_sh_op),
      .sh_amo_op_ready   (sh_amo_op_ready),
      .amo_sh_due        (amo_sh_due),
      .amo_sh_fill_hold  (amo_sh_fill_hold),
      .amo_sh_lr         (dc_mhu_resv.look),
      .sh_amo_result     (sh_amo_result),
      .amo_sh_res_valid  (amo_sh_res_valid),
      .amo_sh_res_line   (amo_sh_res_line),
      .amo_sh_lost       (amo_sh_lost),
      .sh_amo_snoop_inv  (sh_amo_snoop_inv),
      .sh_amo_line_change(sh_amo_line_change),
      .sh_amo_evict      (sh_amo_evict),
      .dc_mhu_miss_st    (dc_mhu_miss[ST_PORT]),
      .mhu_dc_miss_rsp_st(mhu_dc_miss_rsp[ST_PORT]),
      .state_i           (state_q),
      .plru_i            (plru_q),
      .pin_i             (pin_q),
      .state_wr_a_valid  (state_wr_a_valid),
      .state_wr_a_set    (state_wr_a_set),
      .state_wr_a_way    (state_wr_a_way),
      .state_wr_a_state  (state_wr_a_state),
      .state_wr_b_valid  (state_wr_b_valid),
      .state_wr_b_set    (state_wr_b_set),
      .state_wr_b_way    (state_wr_b_way),
      .state_wr_b_state  (state_wr_b_state),
      .plru_touch_a_valid(plru_touch_a_valid),
      .plru_touch_a_set  (plru_touch_a_set),
      .plru_touch_a_way  (plru_touch_a_way),
      .plru_touch_b_valid(plru_touch_b_valid),
      .plru_touch_b_set  (plru_touch_b_set),
      .plru_touch_b_way  (plru_touch_b_way),
      .pin_set_valid     (pin_set_valid),
      .pin_set_set       (pin_set_set),
      .pin_set_way       (pin_set_way),
      .tag_sh_en         (tag_sh_en),
      .tag_sh_we         (tag_sh_we),
      .tag_sh_set        (tag_sh_set),
      .tag_sh_rdata      (tag_rdata[SH_COPY]),
      .tag_write         (tag_write),
      .tag_write_row     (tag_write_row),
      .bank_sh_busy      (bank_sh_busy),
      .bank_sh_en        (bank_sh_en),
      .bank_sh_we        (bank_sh_we),
      .bank_sh_row       (bank_sh_row),
      .bank_sh_wdata     (bank_sh_wdata),
      .bank_rdata        (bank_rdata)
  );

  // ==========================================================================
  // Atomics
  // ==========================================================================

  wd_dc_amo u_amo (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_i            (live_q),
      .sq_dc_amo_req     (sq_dc_amo_req),
      .dc_sq_amo_ready   (dc_sq_amo_ready),
      .dc_sq_amo_rsp     (dc_sq_amo_rsp),
      .sq_dc_resv_clear  (sq_dc_resv_clear),
      .dc_mhu_resv       (dc_mhu_resv),
      .amo_sh_op         (amo_sh_op),
      .sh_amo_op_ready   (sh_amo_op_ready),
      .sh_amo_result     (sh_amo_result),
      .amo_sh_res_valid  (amo_sh_res_valid),
      .amo_sh_res_line   (amo_sh_res_line),
      .amo_sh_lost       (amo_sh_lost),
      .sh_amo_snoop_inv  (sh_amo_snoop_inv),
      .sh_amo_line_change(sh_amo_line_change),
      .sh_amo_evict      (sh_amo_evict),
      .amo_sh_due        (amo_sh_due),
      .amo_sh_fill_hold  (amo_sh_fill_hold),
      .sh_amo_fill_done  (dc_mhu_fill_done),
      .mhu_amo_fill_state(mhu_dc_fill.state),
      .mhu_dc_inval      (mhu_dc_inval)
  );

endmodule
