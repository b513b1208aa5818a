// ============================================================================
// wd_mhu.sv  Miss handling, migration, snoops and L2 port
// ============================================================================

module wd_mhu
  import wd_pkg::*;
  import wd_mhu_pkg::*;
#(
    parameter bit          STACK_CACHE = 1'b1,
    parameter int unsigned MSHR_DEPTH  = MSHR_ENTRIES,
    parameter int unsigned WB_DEPTH    = WB_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Misses and notices to the requesters
    input  wd_miss_req_t   [NUM_MISS_PORTS-1:0] cache_mhu_miss,
    output wd_miss_rsp_t   [NUM_MISS_PORTS-1:0] mhu_cache_miss_rsp,
    output wd_mshr_wake_t                       mhu_all_wake,
    output logic                                mhu_all_mshr_free,
    output wd_line_inval_t [     NUM_INVAL-1:0] mhu_all_inval,

    // First waiters of installed lines
    input lq_idx_t          [NUM_LD_PIPES+NUM_SC_PORTS-1:0] lq_mhu_miss_idx,
    input logic             [               LQ_ENTRIES-1:0] lq_mhu_settled,
    input wd_line_inval_t                                   cb_mhu_dc_write,
    input wd_cache_wr_rsp_t                                 dc_cb_wr_rsp,
    input wd_line_inval_t                                   cb_mhu_sc_write,
    input wd_cache_wr_rsp_t                                 sc_cb_wr_rsp,
    input logic                                             sq_mhu_atomic_done,
    input wd_resv_t                                         dc_mhu_resv,

    // Non-cacheable accesses
    input  wd_nc_req_t lq_mhu_nc_req,
    output logic       mhu_lq_nc_ready,
    input  wd_nc_req_t sq_mhu_nc_req,
    output logic       mhu_sq_nc_ready,
    output wd_nc_rsp_t mhu_all_nc_rsp,

    // Data cache
    output wd_coh_req_t    mhu_dc_coh_req,
    input  logic           dc_mhu_coh_ready,
    input  wd_coh_rsp_t    dc_mhu_coh_rsp,
    output wd_fill_req_t   mhu_dc_fill,
    input  logic           dc_mhu_fill_ready,
    input  wd_fill_done_t  dc_mhu_fill_done,
    input  wd_victim_t     dc_mhu_victim,
    output wd_line_inval_t mhu_dc_hold,
    output wd_way_hold_t   [MSHR_ENTRIES-1:0] mhu_dc_load_hold,

    // Stack cache
    output wd_coh_req_t   mhu_sc_coh_req,
    input  logic          sc_mhu_coh_ready,
    input  wd_coh_rsp_t   sc_mhu_coh_rsp,
    output wd_fill_req_t  mhu_sc_fill,
    input  logic          sc_mhu_fill_ready,
    input  wd_fill_done_t sc_mhu_fill_done,
    input  wd_victim_t    sc_mhu_victim,
    output wd_way_hold_t  [MSHR_ENTRIES-1:0] mhu_sc_load_hold,

    // L2 channels
    output wd_l2_req_t  mhu_l2_req,
    input  logic        l2_mhu_req_ready,
    input  wd_l2_snp_t  l2_mhu_snp,
    output logic        mhu_l2_snp_ready,
    output wd_l2_srsp_t mhu_l2_srsp,
    input  logic        l2_mhu_srsp_ready,
    input  wd_l2_rsp_t  l2_mhu_rsp,
    output logic        mhu_l2_rsp_ready,
    output wd_l2_ack_t  mhu_l2_ack,
    input  logic        l2_mhu_ack_ready
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  // No port takes a transfer in reset or in the cycle it ends
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Internal connections
  // ==========================================================================

  mshr_lookup_t                     mshr_coh_lookup_dc;
  mshr_lookup_t                     mshr_coh_lookup_sc;
  logic                             coh_mshr_lookup_dc_taken;
  logic                             coh_mshr_lookup_sc_taken;
  lookup_rsp_t                      coh_mshr_lookup_dc_rsp;
  lookup_rsp_t                      coh_mshr_lookup_sc_rsp;
  snoop_probe_t                     snoop_all_probe;
  probe_rsp_t                       mshr_snoop_probe_rsp;
  probe_rsp_t                       wb_snoop_probe_rsp;
  l2_get_t                          mshr_l2_get;
  logic                             l2_mshr_get_taken;
  logic           [ WB_ENTRIES-1:0] wb_mshr_busy;
  line_addr_t     [ WB_ENTRIES-1:0] wb_mshr_line;
  wd_l2_rsp_t                       l2_mshr_grant;
  mshr_ack_t                        mshr_l2_ack;
  logic                             wb_mshr_fill_dc_ok;
  logic                             wb_mshr_fill_sc_ok;
  logic                             mshr_wb_fill_dc_start;
  logic                             mshr_wb_fill_sc_start;
  wd_line_inval_t                   mshr_snoop_fill_dc;
  wd_line_inval_t                   mshr_snoop_fill_sc;
  logic                             mshr_snoop_fill_dc_due;
  logic                             mshr_snoop_fill_sc_due;
  logic                             mshr_wb_dc_victim_silent;
  logic                             mshr_wb_sc_victim_silent;
  logic                             snoop_all_busy;
  logic                             snoop_all_accept;
  answer_t                          snoop_wb_answer;
  line_data_t                       snoop_wb_answer_data;
  logic                             wb_snoop_answer_taken;
  logic                             wb_snoop_evict_due;
  wd_line_inval_t                   snoop_all_inval;
  logic           [SNOOP_SLOTS-1:0] snoop_mshr_open;
  line_addr_t     [SNOOP_SLOTS-1:0] snoop_mshr_line;
  logic                             l2_wb_evict_ack;
  wd_victim_t                       sc_victim;
  wd_fill_done_t                    sc_fill_done;

  // Stack-cache inputs are ignored in a build without it
  assign sc_victim    = STACK_CACHE ? sc_mhu_victim : '0;
  assign sc_fill_done = STACK_CACHE ? sc_mhu_fill_done : '0;

  // ==========================================================================
  // MSHRs
  // ==========================================================================

  // ==========================================================================
  // Commit-buffer writes performed, for first waiters at the store ports
  // ==========================================================================

  wd_line_inval_t   dc_mshr_st_done;
  wd_line_inval_t   sc_mshr_st_done;
  wd_line_inval_t   sc_write;
  wd_cache_wr_rsp_t sc_write_rsp;

  assign sc_write     = STACK_CACHE ? cb_mhu_sc_write : '0;
  assign sc_write_rsp = STACK_CACHE ? sc_cb_wr_rsp : '0;

  wd_mhu_wrtrack u_dc_track (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cb_track_write (cb_mhu_dc_write),
      .cache_track_rsp(dc_cb_wr_rsp),
      .track_mshr_done(dc_mshr_st_done)
  );

  wd_mhu_wrtrack u_sc_track (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cb_track_write (sc_write),
      .cache_track_rsp(sc_write_rsp),
      .track_mshr_done(sc_mshr_st_done)
  );

  // ==========================================================================
  // MSHRs
  // ==========================================================================

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MSHR_ENTRIES-1:0] mshr_all_waiting;
  logic [MSHR_ENTRIES-1:0] mshr_all_release;
  line_addr_t [MSHR_ENTRIES-1:0] mshr_all_line;
  logic [MSHR_ENTRIES-1:0] mshr_all_to_stack;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    mshr_snoop_hold;
  line_addr_t              mshr_snoop_hold_line;
  logic                    mshr_snoop_load_hold;

  wd_mhu_mshr #(
      .STACK_CACHE(STACK_CACHE),
      .ENTRIES    (MSHR_DEPTH)
  ) u_mshr (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .live_i                  (live_q),
      .cache_mshr_miss         (cache_mhu_miss),
      .mshr_cache_miss_rsp     (mhu_cache_miss_rsp),
      .mshr_all_wake           (mhu_all_wake),
      .mshr_all_free           (mhu_all_mshr_free),
      .lq_mshr_miss_idx        (lq_mhu_miss_idx),
      .lq_mshr_settled         (lq_mhu_settled),
      .dc_mshr_st_from_cb      (dc_cb_wr_rsp.valid),
      .dc_mshr_st_done         (dc_mshr_st_done),
      .sc_mshr_st_done         (sc_mshr_st_done),
      .sq_mshr_atomic_done     (sq_mhu_atomic_done),
      .dc_mshr_resv            (dc_mhu_resv),
      .l2_mshr_snp             (l2_mhu_snp),
      .snoop_mshr_accept       (snoop_all_accept),
      .mhu_mshr_line_gone      (mhu_all_inval),
      .mshr_all_waiting        (mshr_all_waiting),
      .mshr_all_release        (mshr_all_release),
      .mshr_all_line           (mshr_all_line),
      .mshr_all_to_stack       (mshr_all_to_stack),
      .mshr_snoop_hold         (mshr_snoop_hold),
      .mshr_snoop_hold_line    (mshr_snoop_hold_line),
      .mshr_snoop_load_hold    (mshr_snoop_load_hold),
      .mshr_dc_load_hold       (mhu_dc_load_hold),
      .mshr_sc_load_hold       (mhu_sc_load_hold),
      .mshr_coh_lookup_dc      (mshr_coh_lookup_dc),
      .coh_mshr_lookup_dc_taken(coh_mshr_lookup_dc_taken),
      .mshr_coh_lookup_sc      (mshr_coh_lookup_sc),
      .coh_mshr_lookup_sc_taken(coh_mshr_lookup_sc_taken),
      .coh_mshr_lookup_dc_rsp  (coh_mshr_lookup_dc_rsp),
      .coh_mshr_lookup_sc_rsp  (coh_mshr_lookup_sc_rsp),
      .snoop_mshr_probe        (snoop_all_probe),
      .mshr_snoop_probe_rsp    (mshr_snoop_probe_rsp),
      .mshr_l2_get             (mshr_l2_get),
      .l2_mshr_get_taken       (l2_mshr_get_taken),
      .wb_mshr_busy            (wb_mshr_busy),
      .wb_mshr_line            (wb_mshr_line),
      .snoop_mshr_open         (snoop_mshr_open),
      .snoop_mshr_line         (snoop_mshr_line),
      .l2_mshr_grant           (l2_mshr_grant),
      .mshr_l2_ack             (mshr_l2_ack),
      .l2_mshr_ack_taken       (l2_mhu_ack_ready),
      .wb_mshr_fill_dc_ok      (wb_mshr_fill_dc_ok && !snoop_all_busy && !snoop_all_accept),
      .wb_mshr_fill_sc_ok      (wb_mshr_fill_sc_ok && !snoop_all_busy && !snoop_all_accept),
      .mshr_wb_fill_dc_start   (mshr_wb_fill_dc_start),
      .mshr_wb_fill_sc_start   (mshr_wb_fill_sc_start),
      .mshr_snoop_fill_dc      (mshr_snoop_fill_dc),
      .mshr_snoop_fill_sc      (mshr_snoop_fill_sc),
      .mshr_snoop_fill_dc_due  (mshr_snoop_fill_dc_due),
      .mshr_snoop_fill_sc_due  (mshr_snoop_fill_sc_due),
      .mhu_dc_fill             (mhu_dc_fill),
      .dc_mhu_fill_ready       (dc_mhu_fill_ready),
      .dc_mhu_fill_done        (dc_mhu_fill_done),
      .mhu_sc_fill             (mhu_sc_fill),
      .sc_mhu_fill_ready       (sc_mhu_fill_ready),
      .sc_mhu_fill_done        (sc_fill_done),
      .dc_mshr_victim          (dc_mhu_victim),
      .sc_mshr_victim          (sc_victim),
      .mshr_wb_dc_victim_silent(mshr_wb_dc_victim_silent),
      .mshr_wb_sc_victim_silent(mshr_wb_sc_victim_silent)
  );

  // The line of the shared hold is always in the data cache. Lines held for
  // loads go to the cache that installed them, by set and way.
  assign mhu_dc_hold.valid = mshr_snoop_hold;
  assign mhu_dc_hold.line  = mshr_snoop_hold_line;

  // ==========================================================================
  // Snoops and coherence ports
  // ==========================================================================

  wd_mhu_snoop #(
      .STACK_CACHE(STACK_CACHE)
  ) u_snoop (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .live_i                  (live_q),
      .l2_mhu_snp              (l2_mhu_snp),
      .mhu_l2_snp_ready        (mhu_l2_snp_ready),
      .mhu_dc_coh_req          (mhu_dc_coh_req),
      .dc_mhu_coh_ready        (dc_mhu_coh_ready),
      .dc_mhu_coh_rsp          (dc_mhu_coh_rsp),
      .mhu_sc_coh_req          (mhu_sc_coh_req),
      .sc_mhu_coh_ready        (sc_mhu_coh_ready),
      .sc_mhu_coh_rsp          (sc_mhu_coh_rsp),
      .mshr_coh_lookup_dc      (mshr_coh_lookup_dc),
      .coh_mshr_lookup_dc_taken(coh_mshr_lookup_dc_taken),
      .mshr_coh_lookup_sc      (mshr_coh_lookup_sc),
      .coh_mshr_lookup_sc_taken(coh_mshr_lookup_sc_taken),
      .coh_mshr_lookup_dc_rsp  (coh_mshr_lookup_dc_rsp),
      .coh_mshr_lookup_sc_rsp  (coh_mshr_lookup_sc_rsp),
      .mshr_snoop_fill_dc      (mshr_snoop_fill_dc),
      .mshr_snoop_fill_sc      (mshr_snoop_fill_sc),
      .sc_snoop_victim         (sc_victim.valid),
      .mshr_snoop_fill_dc_due  (mshr_snoop_fill_dc_due),
      .mshr_snoop_fill_sc_due  (mshr_snoop_fill_sc_due),
      .wb_snoop_fill_dc_ok     (wb_mshr_fill_dc_ok),
      .wb_snoop_fill_sc_ok     (wb_mshr_fill_sc_ok),
      .mshr_snoop_hold         (mshr_snoop_hold),
      .mshr_snoop_hold_line    (mshr_snoop_hold_line),
      .mshr_snoop_load_hold    (mshr_snoop_load_hold),
      .snoop_all_busy          (snoop_all_busy),
      .snoop_all_accept        (snoop_all_accept),
      .snoop_mshr_open         (snoop_mshr_open),
      .snoop_mshr_line         (snoop_mshr_line),
      .snoop_all_probe         (snoop_all_probe),
      .mshr_snoop_probe_rsp    (mshr_snoop_probe_rsp),
      .wb_snoop_probe_rsp      (wb_snoop_probe_rsp),
      .snoop_wb_answer         (snoop_wb_answer),
      .snoop_wb_answer_data    (snoop_wb_answer_data),
      .wb_snoop_answer_taken   (wb_snoop_answer_taken),
      .wb_snoop_evict_due      (wb_snoop_evict_due),
      .snoop_all_inval         (snoop_all_inval)
  );

  // ==========================================================================
  // Writeback buffer and snoop-response channel
  // ==========================================================================

  wd_mhu_wb #(
      .ENTRIES(WB_DEPTH)
  ) u_wb (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .live_i                  (live_q),
      .wb_mshr_fill_dc_ok      (wb_mshr_fill_dc_ok),
      .wb_mshr_fill_sc_ok      (wb_mshr_fill_sc_ok),
      .mshr_wb_fill_dc_start   (mshr_wb_fill_dc_start),
      .mshr_wb_fill_sc_start   (mshr_wb_fill_sc_start),
      .dc_wb_fill_done         (dc_mhu_fill_done.valid),
      .sc_wb_fill_done         (sc_fill_done.valid),
      .dc_wb_victim            (dc_mhu_victim),
      .sc_wb_victim            (sc_victim),
      .mshr_wb_dc_victim_silent(mshr_wb_dc_victim_silent),
      .mshr_wb_sc_victim_silent(mshr_wb_sc_victim_silent),
      .wb_mshr_busy            (wb_mshr_busy),
      .wb_mshr_line            (wb_mshr_line),
      .snoop_wb_open           (snoop_mshr_open),
      .snoop_wb_line           (snoop_mshr_line),
      .snoop_wb_probe          (snoop_all_probe),
      .wb_snoop_probe_rsp      (wb_snoop_probe_rsp),
      .snoop_wb_answer         (snoop_wb_answer),
      .snoop_wb_answer_data    (snoop_wb_answer_data),
      .wb_snoop_answer_taken   (wb_snoop_answer_taken),
      .wb_snoop_evict_due      (wb_snoop_evict_due),
      .mhu_l2_srsp             (mhu_l2_srsp),
      .l2_mhu_srsp_ready       (l2_mhu_srsp_ready),
      .l2_wb_evict_ack         (l2_wb_evict_ack),
      .l2_wb_evict_id          (wb_idx_t'(l2_mhu_rsp.id))
  );

  // ==========================================================================
  // Request channel
  // ==========================================================================

  // Non-cacheable requests go first, each source with one outstanding. A
  // request offered and not taken is offered again.
  typedef enum logic [1:0] {
    SRC_NONE = 2'd0,
    SRC_LQ   = 2'd1,
    SRC_SQ   = 2'd2,
    SRC_GET  = 2'd3
  } req_src_e;

  logic     lq_nc_busy_q;
  logic     sq_nc_busy_q;
  logic     lq_nc_offer;
  logic     sq_nc_offer;
  logic     req_held_q;
  req_src_e req_held_src_q;
  req_src_e req_src;

  assign lq_nc_offer = live_q && lq_mhu_nc_req.valid && !lq_nc_busy_q;
  assign sq_nc_offer = live_q && sq_mhu_nc_req.valid && !sq_nc_busy_q;

  always_comb begin
    if (req_held_q) begin
      req_src = req_held_src_q;
    end else if (lq_nc_offer) begin
      req_src = SRC_LQ;
    end else if (sq_nc_offer) begin
      req_src = SRC_SQ;
    end else if (mshr_l2_get.valid) begin
      req_src = SRC_GET;
    end else begin
      req_src = SRC_NONE;
    end
  end

  // The valid and source bits of the request are not carried to the L2
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wd_l2_req_t nc_request(wd_nc_req_t nc, logic [L2_ID_W-1:0] id);
    wd_l2_req_t req;
    req       = '0;
    req.valid = 1'b1;
    req.op    = nc.write ? L2_NC_WR : L2_NC_RD;
    req.addr  = nc.paddr;
    req.id    = id;
    req.size  = nc.size;
    req.wdata = nc.wdata;
    return req;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    mhu_l2_req = '0;
    case (req_src)
      SRC_LQ: begin
        mhu_l2_req       = nc_request(lq_mhu_nc_req, ID_NC_LQ);
        mhu_l2_req.valid = lq_nc_offer;
      end
      SRC_SQ: begin
        mhu_l2_req       = nc_request(sq_mhu_nc_req, ID_NC_SQ);
        mhu_l2_req.valid = sq_nc_offer;
      end
      SRC_GET: begin
        mhu_l2_req.valid = mshr_l2_get.valid;
        mhu_l2_req.op    = mshr_l2_get.want_m ? L2_GETM : L2_GETS;
        mhu_l2_req.shared_hint = mshr_l2_get.hint;
        mhu_l2_req.addr  = {mshr_l2_get.line, LINE_OFF_W'(0)};
        mhu_l2_req.id    = L2_ID_W'(mshr_l2_get.mshr);
        mhu_l2_req.size  = SIZE_D;
      end
      default: ;
    endcase
  end

  assign mhu_lq_nc_ready   = (req_src == SRC_LQ) && lq_nc_offer && l2_mhu_req_ready;
  assign mhu_sq_nc_ready   = (req_src == SRC_SQ) && sq_nc_offer && l2_mhu_req_ready;
  assign l2_mshr_get_taken = (req_src == SRC_GET) && l2_mhu_req_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q     <= 1'b0;
      req_held_src_q <= SRC_NONE;
    end else begin
      req_held_q     <= mhu_l2_req.valid && !l2_mhu_req_ready;
      req_held_src_q <= req_src;
    end
  end

  // ==========================================================================
  // Response channel
  // ==========================================================================

  // Every MSHR owns its fill buffer, so responses are always taken
  logic rsp_take;
  logic rsp_nc;

  assign mhu_l2_rsp_ready = live_q;
  assign rsp_take         = live_q && l2_mhu_rsp.valid;
  assign rsp_nc           = l2_mhu_rsp.op inside {RSP_NC_DATA, RSP_NC_ACK};

  always_comb begin
    l2_mshr_grant = l2_mhu_rsp;
    l2_mshr_grant.valid = rsp_take && (l2_mhu_rsp.op inside {RSP_GRANT_S, RSP_GRANT_E,
                                                              RSP_GRANT_M});
  end

  assign l2_wb_evict_ack = rsp_take && (l2_mhu_rsp.op == RSP_EVICT_ACK);

  always_comb begin
    mhu_all_nc_rsp       = '0;
    mhu_all_nc_rsp.valid = rsp_take && rsp_nc;
    mhu_all_nc_rsp.to_lq = (l2_mhu_rsp.id == ID_NC_LQ);
    mhu_all_nc_rsp.error = l2_mhu_rsp.error;
    mhu_all_nc_rsp.rdata = l2_mhu_rsp.data[XLEN-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_nc_busy_q <= 1'b0;
      sq_nc_busy_q <= 1'b0;
    end else begin
      if (mhu_lq_nc_ready) begin
        lq_nc_busy_q <= 1'b1;
      end else if (mhu_all_nc_rsp.valid && mhu_all_nc_rsp.to_lq) begin
        lq_nc_busy_q <= 1'b0;
      end
      if (mhu_sq_nc_ready) begin
        sq_nc_busy_q <= 1'b1;
      end else if (mhu_all_nc_rsp.valid && !mhu_all_nc_rsp.to_lq) begin
        sq_nc_busy_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Grant acknowledgements
  // ==========================================================================

  always_comb begin
    mhu_l2_ack       = '0;
    mhu_l2_ack.valid = mshr_l2_ack.valid;
    mhu_l2_ack.id    = L2_ID_W'(mshr_l2_ack.mshr);
  end

  // ==========================================================================
  // Invalidation and eviction notices
  // ==========================================================================

  // The snoop pipeline holds its combine in a cycle with a stack-cache
  // victim, so the two never share the first notice.
  always_comb begin
    mhu_all_inval = '0;
    if (snoop_all_inval.valid) begin
      mhu_all_inval[0] = snoop_all_inval;
    end else if (sc_victim.valid) begin
      mhu_all_inval[0].valid = 1'b1;
      mhu_all_inval[0].line  = sc_victim.line;
    end
    if (dc_mhu_victim.valid) begin
      mhu_all_inval[1].valid = 1'b1;
      mhu_all_inval[1].line  = dc_mhu_victim.line;
    end
  end

endmodule
