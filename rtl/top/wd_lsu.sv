// ============================================================================
// wd_lsu.sv  Load-store subsystem top level
// ============================================================================

module wd_lsu
  import wd_pkg::*;
#(
  parameter bit TRACK_ALL_GPRS = 1'b1,
  parameter bit STACK_CACHE    = 1'b1,
  parameter bit FED            = 1'b1
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // Decode and allocation
  input  logic                         core_lsu_dec_valid_d,
  output logic                         lsu_core_dec_ready_d,
  input  wd_dec_uop_t [DEC_WIDTH-1:0]  core_lsu_dec_uop_d,
  output wd_alloc_t   [DEC_WIDTH-1:0]  lsu_core_alloc_d,

  // Elimination and claim
  output wd_elim_t    [DEC_WIDTH-1:0]  lsu_core_elim_t2,
  output wd_claim_t   [DEC_WIDTH-1:0]  lsu_core_claim_d4,

  // Issue
  input  wd_ld_issue_t [NUM_LD_PIPES-1:0] core_lsu_ld_issue,
  output logic         [NUM_LD_PIPES-1:0] lsu_core_ld_issue_ready,
  input  wd_st_issue_t                 core_lsu_st_issue,
  output logic                         lsu_core_st_issue_ready,

  // Results
  output wd_result_t  [NUM_RESULTS-1:0] lsu_core_result,
  output wd_st_done_t                  lsu_core_st_done,

  // Writeback, commit, flush and replay
  input  wd_learn_t   [NUM_WB_PORTS-1:0] core_lsu_wb,
  input  wd_commit_t                   core_lsu_commit,
  input  wd_recover_t                  core_lsu_recover,
  input  wd_flush_t                    core_lsu_flush,
  output wd_replay_t                   lsu_core_replay,
  output wd_start_req_t                lsu_core_start_req,
  input  logic                         core_lsu_start_grant,

  // System and registers
  input  wd_sys_t                      core_lsu_sys,
  input  wd_sfence_t                   core_lsu_sfence,
  output logic                         lsu_core_sfence_done,
  input  wd_reg_req_t                  core_lsu_reg_req,
  output wd_reg_rsp_t                  lsu_core_reg_rsp,
  output logic                         lsu_core_buserr_irq,

  // Page walk
  output wd_ptw_req_t                  lsu_ptw_req,
  input  logic                         ptw_lsu_req_ready,
  input  wd_ptw_rsp_t                  ptw_lsu_rsp,

  // L2 channels
  output wd_l2_req_t                   lsu_l2_req,
  input  logic                         l2_lsu_req_ready,
  input  wd_l2_snp_t                   l2_lsu_snp,
  output logic                         lsu_l2_snp_ready,
  output wd_l2_srsp_t                  lsu_l2_srsp,
  input  logic                         l2_lsu_srsp_ready,
  input  wd_l2_rsp_t                   l2_lsu_rsp,
  output logic                         lsu_l2_rsp_ready,
  output wd_l2_ack_t                   lsu_l2_ack,
  input  logic                         l2_lsu_ack_ready
);

  // ==========================================================================
  // Decode acceptance and allocation
  // ==========================================================================

  logic                          lq_top_dec_ready_d;
  logic                          sq_top_dec_ready_d;
  logic                          dec_fire_d;
  wd_alloc_t [DEC_WIDTH-1:0]     lq_top_alloc_d;
  wd_alloc_t [DEC_WIDTH-1:0]     sq_top_alloc_d;
  lq_ptr_t   [DEC_WIDTH-1:0]     lq_top_tail_d;
  sq_ptr_t   [DEC_WIDTH-1:0]     sq_top_tail_d;
  fed_ptr_t  [DEC_WIDTH-1:0]     eau_top_fed_tail_d;
  wd_alloc_t [DEC_WIDTH-1:0]     alloc_d;
  wd_tails_t [DEC_WIDTH-1:0]     tails_d;

  // A group presented in a recovery or flush cycle is on the squashed path
  assign lsu_core_dec_ready_d = lq_top_dec_ready_d & sq_top_dec_ready_d &
                                ~core_lsu_recover.valid & ~core_lsu_flush.valid;
  assign dec_fire_d           = core_lsu_dec_valid_d & lsu_core_dec_ready_d;

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      alloc_d[slot].ld_valid = lq_top_alloc_d[slot].ld_valid;
      alloc_d[slot].lq_idx   = lq_top_alloc_d[slot].lq_idx;
      alloc_d[slot].st_valid = sq_top_alloc_d[slot].st_valid;
      alloc_d[slot].sq_idx   = sq_top_alloc_d[slot].sq_idx;
      tails_d[slot].lq       = lq_top_tail_d[slot];
      tails_d[slot].sq       = sq_top_tail_d[slot];
      tails_d[slot].fed      = eau_top_fed_tail_d[slot];
    end
  end

  assign lsu_core_alloc_d = alloc_d;

  // ==========================================================================
  // Learn sources
  // ==========================================================================

  wd_learn_t [NUM_RESULTS-1:0] lq_rvt_learn;
  wd_learn_t                   sq_rvt_learn;
  wd_learn_t [NUM_LEARN-1:0]   learn;

  always_comb begin
    for (int port = 0; port < NUM_WB_PORTS; port++) begin
      learn[port] = core_lsu_wb[port];
    end
    for (int port = 0; port < NUM_RESULTS; port++) begin
      learn[NUM_WB_PORTS+port] = lq_rvt_learn[port];
    end
    learn[NUM_LEARN-1] = sq_rvt_learn;
  end

  // ==========================================================================
  // Internal nets
  // ==========================================================================

  wd_ctrl_t                          regs_all_ctrl;
  wd_kill_t                          rvt_all_kill;
  lq_ptr_t    [NUM_CKPTS-1:0]        rvt_lq_ckpt_tails_next;
  sq_ptr_t    [NUM_CKPTS-1:0]        rvt_sq_ckpt_tails_next;
  wd_t2_mem_t [DEC_WIDTH-1:0]        rvt_eau_mem_t2;
  wd_evt_rvt_t                       rvt_regs_evt;
  wd_evt_eau_t                       eau_regs_evt;

  // early address unit
  wd_claim_ld_t [DEC_WIDTH-1:0]      eau_lq_claim_d4;
  wd_cache_rd_req_t [NUM_SC_PORTS-1:0] eau_sc_rd_req;
  logic [NUM_SC_PORTS-1:0]           eau_sc_rd_kill;
  logic [NUM_SC_PORTS-1:0]           lq_eau_sc_busy;
  wd_early_dc_req_t                  eau_lq_dc_req;
  logic                              lq_eau_dc_ready;
  wd_cb_probe_t [DEC_WIDTH-1:0]      eau_cb_probe_d4;
  logic [DEC_WIDTH-1:0]              cb_eau_probe_hit_d4;

  // translation
  wd_dtlb_req_t [NUM_LD_PIPES-1:0]   lq_dtlb_req;
  wd_dtlb_rsp_t [NUM_LD_PIPES-1:0]   dtlb_lq_rsp;
  wd_dtlb_req_t                      sq_dtlb_req;
  wd_dtlb_rsp_t                      dtlb_sq_rsp;
  wd_utlb_refill_req_t               eau_dtlb_refill_req;
  wd_utlb_refill_rsp_t               dtlb_eau_refill_rsp;
  wd_tlb_flush_t                     dtlb_eau_flush;
  logic [TLB_GEN_W-1:0]              dtlb_eau_gen;
  logic                              dtlb_all_wake;
  logic                              sq_dtlb_drained;
  logic                              sq_lq_drained;

  // load pipes and caches
  wd_dc_rd_index_t [NUM_LD_PIPES-1:0]  lq_dc_index_e2;
  wd_cache_rd_req_t [NUM_LD_PIPES-1:0] lq_dc_req_e3;
  wd_cache_rd_rsp_t [NUM_LD_PIPES-1:0] dc_lq_rsp_e4;
  wd_cache_rd_req_t [NUM_SC_PORTS-1:0] lq_sc_rd_req;
  wd_cache_rd_rsp_t [NUM_SC_PORTS-1:0] sc_lq_rd_rsp;

  // store queue and commit buffer
  wd_fwd_req_t [NUM_LD_PIPES-1:0]    lq_sq_fwd_req_e3;
  wd_fwd_rsp_t [NUM_LD_PIPES-1:0]    sq_lq_fwd_rsp_e4;
  wd_st_resolve_t                    sq_all_resolve;
  wd_st_data_t                       sq_lq_data;
  logic [1:0]                        sq_eau_to_cb;
  logic [SQ_IDX_W:0]                 sq_eau_inflight;
  logic                              sq_eau_empty;
  wd_cache_wr_req_t                  cb_dc_wr_req;
  logic                              dc_cb_wr_ready;
  wd_cache_wr_rsp_t                  dc_cb_wr_rsp;
  wd_cache_wr_req_t                  cb_sc_wr_req;
  logic                              sc_cb_wr_ready;
  wd_cache_wr_rsp_t                  sc_cb_wr_rsp;
  wd_amo_req_t                       sq_dc_amo_req;
  logic                              dc_sq_amo_ready;
  wd_amo_rsp_t                       dc_sq_amo_rsp;
  logic                              sq_dc_resv_clear;
  wd_buserr_t                        sq_regs_buserr;
  wd_start_req_t                     lq_top_start_req;
  wd_start_req_t                     sq_top_start_req;

  // miss handling
  wd_miss_req_t [NUM_MISS_PORTS-1:0] cache_mhu_miss;
  wd_miss_rsp_t [NUM_MISS_PORTS-1:0] mhu_cache_miss_rsp;
  wd_mshr_wake_t                     mhu_all_wake;
  logic                              mhu_all_mshr_free;
  wd_line_inval_t [NUM_INVAL-1:0]    mhu_all_inval;
  wd_nc_req_t                        lq_mhu_nc_req;
  logic                              mhu_lq_nc_ready;
  wd_nc_req_t                        sq_mhu_nc_req;
  logic                              mhu_sq_nc_ready;
  wd_nc_rsp_t                        mhu_all_nc_rsp;
  lq_idx_t [NUM_LD_PIPES+NUM_SC_PORTS-1:0] lq_mhu_miss_idx;
  logic [LQ_ENTRIES-1:0]             lq_mhu_settled;
  wd_line_inval_t                    cb_mhu_dc_write;
  wd_line_inval_t                    cb_mhu_sc_write;
  wd_coh_req_t                       mhu_dc_coh_req;
  logic                              dc_mhu_coh_ready;
  wd_coh_rsp_t                       dc_mhu_coh_rsp;
  wd_fill_req_t                      mhu_dc_fill;
  logic                              dc_mhu_fill_ready;
  wd_fill_done_t                     dc_mhu_fill_done;
  wd_victim_t                        dc_mhu_victim;
  wd_resv_t                          dc_mhu_resv;
  wd_line_inval_t                    mhu_dc_hold;
  wd_way_hold_t [MSHR_ENTRIES-1:0]   mhu_dc_load_hold;
  wd_coh_req_t                       mhu_sc_coh_req;
  logic                              sc_mhu_coh_ready;
  wd_coh_rsp_t                       sc_mhu_coh_rsp;
  wd_fill_req_t                      mhu_sc_fill;
  logic                              sc_mhu_fill_ready;
  wd_fill_done_t                     sc_mhu_fill_done;
  wd_victim_t                        sc_mhu_victim;
  wd_way_hold_t [MSHR_ENTRIES-1:0]   mhu_sc_load_hold;

  // Only the oldest uncommitted uop may ask to start, so the two never overlap
  assign lsu_core_start_req = lq_top_start_req.valid ? lq_top_start_req : sq_top_start_req;

  // ==========================================================================
  // Tracker and checkpoints
  // ==========================================================================

  wd_rvt #(
    .TRACK_ALL_GPRS (TRACK_ALL_GPRS)
  ) u_rvt (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .core_rvt_dec_fire_d    (dec_fire_d),
    .core_rvt_dec_uop_d     (core_lsu_dec_uop_d),
    .alloc_rvt_alloc_d      (alloc_d),
    .alloc_rvt_tails_d      (tails_d),
    .all_rvt_learn          (learn),
    .core_rvt_commit        (core_lsu_commit),
    .core_rvt_recover       (core_lsu_recover),
    .core_rvt_flush         (core_lsu_flush),
    .regs_rvt_ctrl          (regs_all_ctrl),
    .rvt_all_kill           (rvt_all_kill),
    .rvt_lq_ckpt_tails_next (rvt_lq_ckpt_tails_next),
    .rvt_sq_ckpt_tails_next (rvt_sq_ckpt_tails_next),
    .rvt_core_elim_t2       (lsu_core_elim_t2),
    .rvt_eau_mem_t2         (rvt_eau_mem_t2),
    .rvt_regs_evt           (rvt_regs_evt)
  );

  // ==========================================================================
  // Early address unit and disambiguator
  // ==========================================================================

  wd_eau #(
    .FED         (FED),
    .STACK_CACHE (STACK_CACHE)
  ) u_eau (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .core_eau_dec_fire_d  (dec_fire_d),
    .core_eau_dec_uop_d   (core_lsu_dec_uop_d),
    .alloc_eau_tails_d    (tails_d),
    .eau_top_fed_tail_d   (eau_top_fed_tail_d),
    .rvt_eau_mem_t2       (rvt_eau_mem_t2),
    .rvt_eau_kill         (rvt_all_kill),
    .core_eau_commit      (core_lsu_commit),
    .core_eau_sys         (core_lsu_sys),
    .regs_eau_ctrl        (regs_all_ctrl),
    .dtlb_eau_sfence_done (lsu_core_sfence_done),
    .eau_dtlb_refill_req  (eau_dtlb_refill_req),
    .dtlb_eau_refill_rsp  (dtlb_eau_refill_rsp),
    .dtlb_eau_flush       (dtlb_eau_flush),
    .dtlb_eau_gen         (dtlb_eau_gen),
    .eau_core_claim_d4    (lsu_core_claim_d4),
    .eau_lq_claim_d4      (eau_lq_claim_d4),
    .eau_sc_rd_req        (eau_sc_rd_req),
    .eau_sc_rd_kill       (eau_sc_rd_kill),
    .lq_eau_sc_busy       (lq_eau_sc_busy),
    .eau_lq_dc_req        (eau_lq_dc_req),
    .lq_eau_dc_ready      (lq_eau_dc_ready),
    .sq_eau_resolve       (sq_all_resolve),
    .sq_eau_to_cb         (sq_eau_to_cb),
    .sq_eau_inflight      (sq_eau_inflight),
    .sq_eau_empty         (sq_eau_empty),
    .eau_cb_probe_d4      (eau_cb_probe_d4),
    .cb_eau_probe_hit_d4  (cb_eau_probe_hit_d4),
    .eau_regs_evt         (eau_regs_evt)
  );

  // ==========================================================================
  // Load queue
  // ==========================================================================

  wd_lq #(
    .STACK_CACHE (STACK_CACHE)
  ) u_lq (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .core_lq_dec_valid_d     (core_lsu_dec_valid_d),
    .core_lq_dec_fire_d      (dec_fire_d),
    .core_lq_dec_uop_d       (core_lsu_dec_uop_d),
    .lq_top_dec_ready_d      (lq_top_dec_ready_d),
    .lq_top_alloc_d          (lq_top_alloc_d),
    .lq_top_tail_d           (lq_top_tail_d),
    .alloc_lq_tails_d        (tails_d),
    .core_lq_ld_issue        (core_lsu_ld_issue),
    .lq_core_ld_issue_ready  (lsu_core_ld_issue_ready),
    .eau_lq_claim_d4         (eau_lq_claim_d4),
    .eau_lq_dc_req           (eau_lq_dc_req),
    .lq_eau_dc_ready         (lq_eau_dc_ready),
    .lq_eau_sc_busy          (lq_eau_sc_busy),
    .lq_dtlb_req             (lq_dtlb_req),
    .dtlb_lq_rsp             (dtlb_lq_rsp),
    .dtlb_lq_wake            (dtlb_all_wake),
    .lq_dc_index_e2          (lq_dc_index_e2),
    .lq_dc_req_e3            (lq_dc_req_e3),
    .dc_lq_rsp_e4            (dc_lq_rsp_e4),
    .lq_sc_rd_req            (lq_sc_rd_req),
    .sc_lq_rd_rsp            (sc_lq_rd_rsp),
    .lq_sq_fwd_req_e3        (lq_sq_fwd_req_e3),
    .sq_lq_fwd_rsp_e4        (sq_lq_fwd_rsp_e4),
    .sq_lq_resolve           (sq_all_resolve),
    .sq_lq_data              (sq_lq_data),
    .sq_lq_drained           (sq_lq_drained),
    .mhu_lq_wake             (mhu_all_wake),
    .mhu_lq_mshr_free        (mhu_all_mshr_free),
    .mhu_lq_inval            (mhu_all_inval),
    .lq_mhu_nc_req           (lq_mhu_nc_req),
    .mhu_lq_nc_ready         (mhu_lq_nc_ready),
    .mhu_lq_nc_rsp           (mhu_all_nc_rsp),
    .lq_mhu_miss_idx         (lq_mhu_miss_idx),
    .lq_mhu_settled          (lq_mhu_settled),
    .rvt_lq_kill             (rvt_all_kill),
    .rvt_lq_ckpt_tails_next  (rvt_lq_ckpt_tails_next),
    .core_lq_recover         (core_lsu_recover),
    .core_lq_flush_valid     (core_lsu_flush.valid),
    .core_lq_commit          (core_lsu_commit),
    .lq_core_result          (lsu_core_result),
    .lq_rvt_learn            (lq_rvt_learn),
    .lq_core_replay          (lsu_core_replay),
    .lq_core_start_req       (lq_top_start_req),
    .core_lq_start_grant     (core_lsu_start_grant)
  );

  // ==========================================================================
  // Store queue and commit buffer
  // ==========================================================================

  wd_sq #(
    .STACK_CACHE (STACK_CACHE)
  ) u_sq (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .core_sq_dec_valid_d     (core_lsu_dec_valid_d),
    .core_sq_dec_fire_d      (dec_fire_d),
    .core_sq_dec_uop_d       (core_lsu_dec_uop_d),
    .sq_top_dec_ready_d      (sq_top_dec_ready_d),
    .sq_top_alloc_d          (sq_top_alloc_d),
    .sq_top_tail_d           (sq_top_tail_d),
    .core_sq_st_issue        (core_lsu_st_issue),
    .sq_core_st_issue_ready  (lsu_core_st_issue_ready),
    .sq_core_st_done         (lsu_core_st_done),
    .sq_rvt_learn            (sq_rvt_learn),
    .sq_dtlb_req             (sq_dtlb_req),
    .dtlb_sq_rsp             (dtlb_sq_rsp),
    .dtlb_sq_wake            (dtlb_all_wake),
    .sq_dtlb_drained         (sq_dtlb_drained),
    .lq_sq_fwd_req_e3        (lq_sq_fwd_req_e3),
    .sq_lq_fwd_rsp_e4        (sq_lq_fwd_rsp_e4),
    .sq_all_resolve          (sq_all_resolve),
    .sq_lq_data              (sq_lq_data),
    .sq_lq_drained           (sq_lq_drained),
    .sq_eau_to_cb            (sq_eau_to_cb),
    .sq_eau_inflight         (sq_eau_inflight),
    .sq_eau_empty            (sq_eau_empty),
    .eau_cb_probe_d4         (eau_cb_probe_d4),
    .cb_eau_probe_hit_d4     (cb_eau_probe_hit_d4),
    .cb_dc_wr_req            (cb_dc_wr_req),
    .dc_cb_wr_ready          (dc_cb_wr_ready),
    .dc_cb_wr_rsp            (dc_cb_wr_rsp),
    .cb_sc_wr_req            (cb_sc_wr_req),
    .sc_cb_wr_ready          (sc_cb_wr_ready),
    .sc_cb_wr_rsp            (sc_cb_wr_rsp),
    .sq_dc_amo_req           (sq_dc_amo_req),
    .dc_sq_amo_ready         (dc_sq_amo_ready),
    .dc_sq_amo_rsp           (dc_sq_amo_rsp),
    .sq_dc_resv_clear        (sq_dc_resv_clear),
    .mhu_sq_wake             (mhu_all_wake),
    .mhu_sq_mshr_free        (mhu_all_mshr_free),
    .mhu_sq_inval            (mhu_all_inval),
    .sq_mhu_nc_req           (sq_mhu_nc_req),
    .mhu_sq_nc_ready         (mhu_sq_nc_ready),
    .mhu_sq_nc_rsp           (mhu_all_nc_rsp),
    .rvt_sq_kill             (rvt_all_kill),
    .rvt_sq_ckpt_tails_next  (rvt_sq_ckpt_tails_next),
    .core_sq_recover         (core_lsu_recover),
    .core_sq_flush_valid     (core_lsu_flush.valid),
    .core_sq_commit          (core_lsu_commit),
    .sq_core_start_req       (sq_top_start_req),
    .core_sq_start_grant     (core_lsu_start_grant),
    .sq_regs_buserr          (sq_regs_buserr)
  );

  // ==========================================================================
  // Caches
  // ==========================================================================

  if (STACK_CACHE) begin : g_sc
    wd_sc u_sc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .eau_sc_rd_req     (eau_sc_rd_req),
      .eau_sc_rd_kill    (eau_sc_rd_kill),
      .lq_sc_rd_req      (lq_sc_rd_req),
      .lq_sc_busy        (lq_eau_sc_busy),
      .sc_lq_rd_rsp      (sc_lq_rd_rsp),
      .cb_sc_wr_req      (cb_sc_wr_req),
      .sc_cb_wr_ready    (sc_cb_wr_ready),
      .sc_cb_wr_rsp      (sc_cb_wr_rsp),
      .sc_mhu_miss       (cache_mhu_miss[NUM_MISS_PORTS-1:3]),
      .mhu_sc_miss_rsp   (mhu_cache_miss_rsp[NUM_MISS_PORTS-1:3]),
      .mhu_sc_coh_req    (mhu_sc_coh_req),
      .sc_mhu_coh_ready  (sc_mhu_coh_ready),
      .sc_mhu_coh_rsp    (sc_mhu_coh_rsp),
      .mhu_sc_fill       (mhu_sc_fill),
      .sc_mhu_fill_ready (sc_mhu_fill_ready),
      .sc_mhu_fill_done  (sc_mhu_fill_done),
      .sc_mhu_victim     (sc_mhu_victim),
      .mhu_sc_load_hold  (mhu_sc_load_hold)
    );
  end else begin : g_no_sc
    // Requests toward the absent stack cache are left unread
    /* verilator lint_off UNUSEDSIGNAL */
    logic sc_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign sc_unused = ^{eau_sc_rd_req, eau_sc_rd_kill, lq_sc_rd_req, cb_sc_wr_req,
                         mhu_cache_miss_rsp[NUM_MISS_PORTS-1:3], mhu_sc_coh_req, mhu_sc_fill,
                         mhu_sc_load_hold};
    assign sc_lq_rd_rsp                        = '0;
    assign sc_cb_wr_ready                      = 1'b0;
    assign sc_cb_wr_rsp                        = '0;
    assign cache_mhu_miss[NUM_MISS_PORTS-1:3]  = '0;
    assign sc_mhu_coh_ready                    = 1'b0;
    assign sc_mhu_coh_rsp                      = '0;
    assign sc_mhu_fill_ready                   = 1'b0;
    assign sc_mhu_fill_done                    = '0;
    assign sc_mhu_victim                       = '0;
  end

  wd_dc u_dc (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .lq_dc_index_e2    (lq_dc_index_e2),
    .lq_dc_req_e3      (lq_dc_req_e3),
    .dc_lq_rsp_e4      (dc_lq_rsp_e4),
    .cb_dc_wr_req      (cb_dc_wr_req),
    .dc_cb_wr_ready    (dc_cb_wr_ready),
    .dc_cb_wr_rsp      (dc_cb_wr_rsp),
    .sq_dc_amo_req     (sq_dc_amo_req),
    .dc_sq_amo_ready   (dc_sq_amo_ready),
    .dc_sq_amo_rsp     (dc_sq_amo_rsp),
    .sq_dc_resv_clear  (sq_dc_resv_clear),
    .mhu_dc_inval      (mhu_all_inval),
    .dc_mhu_miss       (cache_mhu_miss[2:0]),
    .mhu_dc_miss_rsp   (mhu_cache_miss_rsp[2:0]),
    .mhu_dc_coh_req    (mhu_dc_coh_req),
    .dc_mhu_coh_ready  (dc_mhu_coh_ready),
    .dc_mhu_coh_rsp    (dc_mhu_coh_rsp),
    .mhu_dc_fill       (mhu_dc_fill),
    .dc_mhu_fill_ready (dc_mhu_fill_ready),
    .dc_mhu_fill_done  (dc_mhu_fill_done),
    .dc_mhu_victim     (dc_mhu_victim),
    .dc_mhu_resv       (dc_mhu_resv),
    .mhu_dc_hold       (mhu_dc_hold),
    .mhu_dc_load_hold  (mhu_dc_load_hold)
  );

  // ==========================================================================
  // Translation
  // ==========================================================================

  wd_dtlb u_dtlb (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .lq_dtlb_req          (lq_dtlb_req),
    .dtlb_lq_rsp          (dtlb_lq_rsp),
    .sq_dtlb_req          (sq_dtlb_req),
    .dtlb_sq_rsp          (dtlb_sq_rsp),
    .eau_dtlb_refill_req  (eau_dtlb_refill_req),
    .dtlb_eau_refill_rsp  (dtlb_eau_refill_rsp),
    .dtlb_all_wake        (dtlb_all_wake),
    .dtlb_eau_flush       (dtlb_eau_flush),
    .dtlb_eau_gen         (dtlb_eau_gen),
    .core_dtlb_sys        (core_lsu_sys),
    .core_dtlb_sfence     (core_lsu_sfence),
    .dtlb_core_sfence_done(lsu_core_sfence_done),
    .sq_dtlb_drained      (sq_dtlb_drained),
    .dtlb_ptw_req         (lsu_ptw_req),
    .ptw_dtlb_req_ready   (ptw_lsu_req_ready),
    .ptw_dtlb_rsp         (ptw_lsu_rsp)
  );

  // ==========================================================================
  // Miss handling and L2 port
  // ==========================================================================

  // Commit-buffer writes taken by each store port, by line
  assign cb_mhu_dc_write.valid = cb_dc_wr_req.valid && dc_cb_wr_ready;
  assign cb_mhu_dc_write.line  = cb_dc_wr_req.paddr[PALEN-1:LINE_OFF_W];
  assign cb_mhu_sc_write.valid = cb_sc_wr_req.valid && sc_cb_wr_ready;
  assign cb_mhu_sc_write.line  = cb_sc_wr_req.paddr[PALEN-1:LINE_OFF_W];

  wd_mhu #(
    .STACK_CACHE (STACK_CACHE)
  ) u_mhu (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cache_mhu_miss     (cache_mhu_miss),
    .mhu_cache_miss_rsp (mhu_cache_miss_rsp),
    .mhu_all_wake       (mhu_all_wake),
    .mhu_all_mshr_free  (mhu_all_mshr_free),
    .mhu_all_inval      (mhu_all_inval),
    .lq_mhu_miss_idx    (lq_mhu_miss_idx),
    .lq_mhu_settled     (lq_mhu_settled),
    .cb_mhu_dc_write    (cb_mhu_dc_write),
    .dc_cb_wr_rsp       (dc_cb_wr_rsp),
    .cb_mhu_sc_write    (cb_mhu_sc_write),
    .sc_cb_wr_rsp       (sc_cb_wr_rsp),
    .sq_mhu_atomic_done (lsu_core_st_done.valid && lsu_core_st_done.has_data),
    .dc_mhu_resv        (dc_mhu_resv),
    .lq_mhu_nc_req      (lq_mhu_nc_req),
    .mhu_lq_nc_ready    (mhu_lq_nc_ready),
    .sq_mhu_nc_req      (sq_mhu_nc_req),
    .mhu_sq_nc_ready    (mhu_sq_nc_ready),
    .mhu_all_nc_rsp     (mhu_all_nc_rsp),
    .mhu_dc_coh_req     (mhu_dc_coh_req),
    .dc_mhu_coh_ready   (dc_mhu_coh_ready),
    .dc_mhu_coh_rsp     (dc_mhu_coh_rsp),
    .mhu_dc_fill        (mhu_dc_fill),
    .dc_mhu_fill_ready  (dc_mhu_fill_ready),
    .dc_mhu_fill_done   (dc_mhu_fill_done),
    .dc_mhu_victim      (dc_mhu_victim),
    .mhu_dc_hold        (mhu_dc_hold),
    .mhu_dc_load_hold   (mhu_dc_load_hold),
    .mhu_sc_coh_req     (mhu_sc_coh_req),
    .sc_mhu_coh_ready   (sc_mhu_coh_ready),
    .sc_mhu_coh_rsp     (sc_mhu_coh_rsp),
    .mhu_sc_fill        (mhu_sc_fill),
    .sc_mhu_fill_ready  (sc_mhu_fill_ready),
    .sc_mhu_fill_done   (sc_mhu_fill_done),
    .sc_mhu_victim      (sc_mhu_victim),
    .mhu_sc_load_hold   (mhu_sc_load_hold),
    .mhu_l2_req         (lsu_l2_req),
    .l2_mhu_req_ready   (l2_lsu_req_ready),
    .l2_mhu_snp         (l2_lsu_snp),
    .mhu_l2_snp_ready   (lsu_l2_snp_ready),
    .mhu_l2_srsp        (lsu_l2_srsp),
    .l2_mhu_srsp_ready  (l2_lsu_srsp_ready),
    .l2_mhu_rsp         (l2_lsu_rsp),
    .mhu_l2_rsp_ready   (lsu_l2_rsp_ready),
    .mhu_l2_ack         (lsu_l2_ack),
    .l2_mhu_ack_ready   (l2_lsu_ack_ready)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  wd_regs #(
    .TRACK_ALL_GPRS (TRACK_ALL_GPRS),
    .STACK_CACHE    (STACK_CACHE),
    .FED            (FED)
  ) u_regs (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .core_regs_req       (core_lsu_reg_req),
    .regs_core_rsp       (lsu_core_reg_rsp),
    .rvt_regs_evt        (rvt_regs_evt),
    .eau_regs_evt        (eau_regs_evt),
    .sq_regs_buserr      (sq_regs_buserr),
    .regs_all_ctrl       (regs_all_ctrl),
    .regs_core_buserr_irq(lsu_core_buserr_irq)
  );

endmodule
