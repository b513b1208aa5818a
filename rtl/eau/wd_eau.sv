// ============================================================================
// wd_eau.sv  Early address unit: translation, claim and early issue
// ============================================================================

module wd_eau
  import wd_pkg::*;
  import wd_fed_pkg::*;
  import wd_eau_pkg::*;
#(
    parameter bit          FED         = 1'b1,
    parameter bit          STACK_CACHE = 1'b1,
    parameter int unsigned UTLB_DEPTH  = UTLB_ENTRIES,
    parameter int unsigned EIQ_DEPTH   = EIQ_ENTRIES,
    parameter int unsigned FED_DEPTH   = FED_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode, of which only valid, op, size and ROB tag are read
    input  logic                        core_eau_dec_fire_d,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wd_dec_uop_t [DEC_WIDTH-1:0] core_eau_dec_uop_d,
    input  wd_tails_t   [DEC_WIDTH-1:0] alloc_eau_tails_d,
    /* verilator lint_on UNUSEDSIGNAL */
    output fed_ptr_t    [DEC_WIDTH-1:0] eau_top_fed_tail_d,

    // Tracker, kill and commit, partly read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_t2_mem_t [DEC_WIDTH-1:0] rvt_eau_mem_t2,
    input wd_kill_t                   rvt_eau_kill,
    input wd_commit_t                 core_eau_commit,
    /* verilator lint_on UNUSEDSIGNAL */

    // System and translation
    input  wd_sys_t                             core_eau_sys,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wd_ctrl_t                            regs_eau_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                dtlb_eau_sfence_done,
    output wd_utlb_refill_req_t                 eau_dtlb_refill_req,
    input  wd_utlb_refill_rsp_t                 dtlb_eau_refill_rsp,
    input  wd_tlb_flush_t                       dtlb_eau_flush,
    input  logic                [TLB_GEN_W-1:0] dtlb_eau_gen,

    // Claim, D+4
    output wd_claim_t    [DEC_WIDTH-1:0] eau_core_claim_d4,
    output wd_claim_ld_t [DEC_WIDTH-1:0] eau_lq_claim_d4,

    // Early reads
    output wd_cache_rd_req_t [NUM_SC_PORTS-1:0] eau_sc_rd_req,
    output logic             [NUM_SC_PORTS-1:0] eau_sc_rd_kill,
    input  logic             [NUM_SC_PORTS-1:0] lq_eau_sc_busy,
    output wd_early_dc_req_t                    eau_lq_dc_req,
    input  logic                                lq_eau_dc_ready,

    // Store queue and commit buffer, unread without the disambiguator
    /* verilator lint_off UNUSEDSIGNAL */
    input  wd_st_resolve_t                 sq_eau_resolve,
    input  logic           [          1:0] sq_eau_to_cb,
    input  logic           [   SQ_IDX_W:0] sq_eau_inflight,
    input  logic                           sq_eau_empty,
    input  logic           [DEC_WIDTH-1:0] cb_eau_probe_hit_d4,
    /* verilator lint_on UNUSEDSIGNAL */
    output wd_cb_probe_t   [DEC_WIDTH-1:0] eau_cb_probe_d4,

    // Events
    output wd_evt_eau_t eau_regs_evt
);

  localparam int unsigned PIPE_STAGES = 3;

  function automatic sq_idx_t sq_idx_dec(sq_idx_t idx);
    return (idx == '0) ? sq_idx_t'(SQ_ENTRIES - 1) : idx - sq_idx_t'(1);
  endfunction

  function automatic logic [CNT_W-1:0] count_bits(logic [DEC_WIDTH-1:0] bits);
    logic [CNT_W-1:0] sum;
    sum = '0;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      sum = sum + CNT_W'(bits[slot]);
    end
    return sum;
  endfunction

  // ==========================================================================
  // Kill
  // ==========================================================================

  logic     kill_any;
  rob_tag_t kill_age;
  rob_tag_t oldest_start_q;

  // Kills are aged against the oldest tag at the start of the cycle. The
  // commit port gives the oldest tag after this cycle's commits, and a branch
  // that commits in its own recovery cycle would otherwise make its younger
  // entries look older than itself.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_start_q <= '0;
    end else if (core_eau_commit.oldest_valid) begin
      oldest_start_q <= core_eau_commit.oldest_tag;
    end
  end

  assign kill_any = rvt_eau_kill.recover || rvt_eau_kill.flush;
  assign kill_age = rob_age(rvt_eau_kill.rob_tag, oldest_start_q);

  function automatic logic squashed(rob_tag_t tag, rob_tag_t oldest, rob_tag_t age_limit,
                                    logic recover, logic flush);
    return flush || (recover && (rob_age(tag, oldest) > age_limit));
  endfunction

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic                          dec_alloc_en;
  logic          [DEC_WIDTH-1:0] dec_sq_uop;
  logic          [DEC_WIDTH-1:0] dec_tlbsys;
  sq_idx_t       [DEC_WIDTH-1:0] dec_sq_idx;
  wd_fed_alloc_t [DEC_WIDTH-1:0] dec_fed_alloc;
  fed_ptr_t      [DEC_WIDTH-1:0] dec_fed_tail;
  wd_eau_dec_t   [DEC_WIDTH-1:0] dec_info;

  // A group that meets a kill is younger than it and is not allocated
  assign dec_alloc_en = core_eau_dec_fire_d && !kill_any;

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      wd_op_e op;
      op = core_eau_dec_uop_d[slot].op;
      dec_sq_uop[slot] = core_eau_dec_uop_d[slot].valid &&
                         (op inside {OP_STORE, OP_AMO, OP_LR, OP_SC, OP_FENCE});
      dec_tlbsys[slot] = core_eau_dec_uop_d[slot].valid && (op == OP_TLBSYS);
      dec_sq_idx[slot] = sq_idx_dec(alloc_eau_tails_d[slot].sq[SQ_IDX_W-1:0]);
    end
  end

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      dec_info[slot].valid        = core_eau_dec_uop_d[slot].valid;
      dec_info[slot].sq_uop       = dec_sq_uop[slot];
      dec_info[slot].sq_addressed = dec_sq_uop[slot] && (core_eau_dec_uop_d[slot].op != OP_FENCE);
      dec_info[slot].sq_idx       = dec_sq_idx[slot];
      dec_info[slot].fed_entry    = dec_fed_alloc[slot];
      dec_info[slot].fed_tail     = dec_fed_tail[slot];
    end
  end

  assign eau_top_fed_tail_d = dec_fed_tail;

  // Decode facts travel beside the tracker's T1 and T2 to D+3
  wd_eau_dec_t [PIPE_STAGES-1:0][DEC_WIDTH-1:0] dec_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_pipe_q <= '0;
    end else if (kill_any) begin
      dec_pipe_q <= '0;
    end else begin
      dec_pipe_q[0] <= dec_alloc_en ? dec_info : '0;
      for (int stage = 1; stage < PIPE_STAGES; stage++) begin
        dec_pipe_q[stage] <= dec_pipe_q[stage-1];
      end
    end
  end

  // ==========================================================================
  // Hold-off for sfence.vma and satp writes
  // ==========================================================================

  logic     holdoff_q;
  rob_tag_t holdoff_tag_q;
  logic     holdoff_set;
  rob_tag_t holdoff_new_tag;
  logic     holdoff_clear;

  always_comb begin
    holdoff_new_tag = '0;
    for (int slot = DEC_WIDTH - 1; slot >= 0; slot--) begin
      if (dec_tlbsys[slot]) begin
        holdoff_new_tag = core_eau_dec_uop_d[slot].rob_tag;
      end
    end
  end

  assign holdoff_set = dec_alloc_en && (|dec_tlbsys);
  assign holdoff_clear = dtlb_eau_sfence_done || squashed(
      holdoff_tag_q, oldest_start_q, kill_age, rvt_eau_kill.recover, rvt_eau_kill.flush
  );

  // The oldest pending uop is tracked. Younger ones are flushed by the core
  // when it completes, so its done ends the hold-off.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_q     <= 1'b0;
      holdoff_tag_q <= '0;
    end else if (holdoff_set) begin
      holdoff_q <= 1'b1;
      if (!holdoff_q || holdoff_clear) begin
        holdoff_tag_q <= holdoff_new_tag;
      end
    end else if (holdoff_clear) begin
      holdoff_q <= 1'b0;
    end
  end

  // ==========================================================================
  // D+3: translation and port pick
  // ==========================================================================

  wd_eau_dec_t  [DEC_WIDTH-1:0]                 dec_d3;
  logic         [DEC_WIDTH-1:0]                 live_d3;
  logic         [DEC_WIDTH-1:0]                 valid_d3;
  logic         [DEC_WIDTH-1:0]                 known_d3;
  logic         [DEC_WIDTH-1:0]                 ld_known_d3;
  logic         [DEC_WIDTH-1:0]                 line_cross_d3;
  logic         [DEC_WIDTH-1:0][LINE_END_W-1:0] end_off_d3;
  wd_dtlb_req_t [DEC_WIDTH-1:0]                 utlb_req_d3;
  wd_dtlb_rsp_t [DEC_WIDTH-1:0]                 utlb_rsp_d3;

  assign dec_d3 = dec_pipe_q[PIPE_STAGES-1];

  // Translation, the port pick and the disambiguator see D+3 uops without the
  // kill of this cycle. The kill clears them on the way into D+4 and drops
  // their stack-cache reads.

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      live_d3[slot] = rvt_eau_mem_t2[slot].valid && dec_d3[slot].valid;
      valid_d3[slot] = live_d3[slot] && !kill_any;
      known_d3[slot] = live_d3[slot] && rvt_eau_mem_t2[slot].addr_known;
      // AMO and LR leave T2 as loads, and an AMO may carry an address
      ld_known_d3[slot] = known_d3[slot] && rvt_eau_mem_t2[slot].is_load &&
                          (rvt_eau_mem_t2[slot].res_cause != RES_INELIGIBLE);
      end_off_d3[slot]    = LINE_END_W'(rvt_eau_mem_t2[slot].vaddr[LINE_OFF_W-1:0]) +
                            LINE_END_W'(size_bytes(rvt_eau_mem_t2[slot].size));
      line_cross_d3[slot] = end_off_d3[slot] > LINE_END_W'(LINE_BYTES);

      utlb_req_d3[slot].valid    = known_d3[slot] && (rvt_eau_mem_t2[slot].is_load || rvt_eau_mem_t2[slot].is_store);
      utlb_req_d3[slot].vaddr = rvt_eau_mem_t2[slot].vaddr;
      utlb_req_d3[slot].is_store = rvt_eau_mem_t2[slot].is_store;
    end
  end

  wd_eau_utlb #(
      .ENTRIES(UTLB_DEPTH)
  ) u_utlb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .core_utlb_sys      (core_eau_sys),
      .eau_utlb_req_d3    (utlb_req_d3),
      .utlb_eau_rsp_d3    (utlb_rsp_d3),
      .eau_dtlb_refill_req(eau_dtlb_refill_req),
      .dtlb_eau_refill_rsp(dtlb_eau_refill_rsp),
      .dtlb_eau_flush     (dtlb_eau_flush),
      .dtlb_eau_gen       (dtlb_eau_gen)
  );

  // Stack-cache port pick from virtual-address facts
  logic          [NUM_SC_PORTS-1:0]                eiq_sc_pick;
  logic          [NUM_SC_PORTS-1:0]                eiq_sc_take;
  wd_eiq_entry_t [NUM_SC_PORTS-1:0]                eiq_sc_entry;
  logic          [   DEC_WIDTH-1:0]                port_cand_d3;
  logic          [   DEC_WIDTH-1:0]                port_valid_d3;
  logic          [   DEC_WIDTH-1:0][SC_PORT_W-1:0] port_idx_d3;
  logic          [   DEC_WIDTH-1:0][   RANK_W-1:0] eiq_rank_d3;

  always_comb begin
    logic [NUM_SC_PORTS-1:0] avail;
    logic [      RANK_W-1:0] rank;
    avail = ~lq_eau_sc_busy & ~eiq_sc_pick;
    rank  = '0;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      port_cand_d3[slot]  = STACK_CACHE && ld_known_d3[slot] &&
                            rvt_eau_mem_t2[slot].stack_base && !line_cross_d3[slot] &&
                            regs_eau_ctrl.early_en && !holdoff_q;
      port_valid_d3[slot] = 1'b0;
      port_idx_d3[slot] = '0;
      for (int port = NUM_SC_PORTS - 1; port >= 0; port--) begin
        if (port_cand_d3[slot] && avail[port]) begin
          port_valid_d3[slot] = 1'b1;
          port_idx_d3[slot]   = SC_PORT_W'(port);
        end
      end
      if (port_valid_d3[slot]) begin
        avail[port_idx_d3[slot]] = 1'b0;
      end
      eiq_rank_d3[slot] = rank;
      if (ld_known_d3[slot] && !port_valid_d3[slot]) begin
        rank = rank + RANK_W'(1);
      end
    end
  end

  // Stack-cache requests for D+4, the EIQ first because its loads are older
  wd_cache_rd_req_t [NUM_SC_PORTS-1:0] sc_req_d;
  wd_eau_sc_src_t   [NUM_SC_PORTS-1:0] sc_src_d;
  wd_eau_sc_src_t   [NUM_SC_PORTS-1:0] sc_src_q;

  always_comb begin
    for (int port = 0; port < NUM_SC_PORTS; port++) begin
      sc_req_d[port] = '0;
      sc_src_d[port] = '0;
      if (eiq_sc_pick[port]) begin
        sc_req_d[port].valid      = eiq_sc_take[port];
        sc_req_d[port].paddr      = eiq_sc_entry[port].paddr;
        sc_req_d[port].size       = eiq_sc_entry[port].size;
        sc_req_d[port].tag.lq_idx = eiq_sc_entry[port].lq_idx;
        sc_req_d[port].tag.early  = 1'b1;
        sc_src_d[port].from_eiq   = 1'b1;
        sc_src_d[port].rob_tag    = eiq_sc_entry[port].rob_tag;
      end
      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        if (port_valid_d3[slot] && (port_idx_d3[slot] == SC_PORT_W'(port))) begin
          sc_req_d[port].valid      = !kill_any;
          sc_req_d[port].paddr      = utlb_rsp_d3[slot].paddr;
          sc_req_d[port].size       = rvt_eau_mem_t2[slot].size;
          sc_req_d[port].tag.lq_idx = rvt_eau_mem_t2[slot].lq_idx;
          sc_req_d[port].tag.early  = 1'b1;
          sc_src_d[port].slot       = SLOT_W'(slot);
          sc_src_d[port].rob_tag    = rvt_eau_mem_t2[slot].rob_tag;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eau_sc_rd_req <= '0;
      sc_src_q      <= '0;
    end else begin
      eau_sc_rd_req <= sc_req_d;
      sc_src_q      <= sc_src_d;
    end
  end

  // ==========================================================================
  // D+3 to D+4
  // ==========================================================================

  wd_eau_d4_t [DEC_WIDTH-1:0] d4_q;
  wd_eau_d4_t [DEC_WIDTH-1:0] d4_d;

  always_comb begin
    logic group_store;
    group_store = 1'b0;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      d4_d[slot].valid       = valid_d3[slot];
      // AMO and LR leave T2 as loads but get no claim report
      d4_d[slot].is_load     = rvt_eau_mem_t2[slot].is_load &&
                               (rvt_eau_mem_t2[slot].res_cause != RES_INELIGIBLE);
      d4_d[slot].addr_known  = rvt_eau_mem_t2[slot].addr_known;
      d4_d[slot].stack_side  = STACK_CACHE && rvt_eau_mem_t2[slot].stack_base;
      d4_d[slot].lq_idx      = rvt_eau_mem_t2[slot].lq_idx;
      d4_d[slot].rob_tag     = rvt_eau_mem_t2[slot].rob_tag;
      d4_d[slot].size        = rvt_eau_mem_t2[slot].size;
      d4_d[slot].paddr       = utlb_rsp_d3[slot].paddr;
      d4_d[slot].vaddr       = rvt_eau_mem_t2[slot].vaddr;
      d4_d[slot].tlb_hit     = utlb_rsp_d3[slot].hit;
      d4_d[slot].fault       = utlb_rsp_d3[slot].page_fault || utlb_rsp_d3[slot].access_fault;
      d4_d[slot].noncache    = utlb_rsp_d3[slot].noncache;
      d4_d[slot].crosses     = line_cross_d3[slot];
      d4_d[slot].port_valid  = port_valid_d3[slot];
      d4_d[slot].eiq_rank    = eiq_rank_d3[slot];
      d4_d[slot].group_store = group_store;
      group_store            = group_store || dec_d3[slot].sq_addressed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d4_q <= '0;
    end else begin
      d4_q <= d4_d;
    end
  end

  // ==========================================================================
  // D+4: disambiguation and claim
  // ==========================================================================

  // The range compares, the probe and the EIQ entry write run without the
  // kill, which is applied to the claim and the EIQ valid bits last
  logic [DEC_WIDTH-1:0] load_d4;
  logic [DEC_WIDTH-1:0] resolved_d4;
  logic [DEC_WIDTH-1:0] checked_live_d4;
  logic [DEC_WIDTH-1:0] checked_d4;

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      load_d4[slot] = d4_q[slot].valid && d4_q[slot].is_load && !kill_any;
      resolved_d4[slot] = load_d4[slot] && d4_q[slot].addr_known;
      checked_live_d4[slot] = d4_q[slot].valid && d4_q[slot].is_load && d4_q[slot].addr_known &&
                              regs_eau_ctrl.early_en && !holdoff_q && !d4_q[slot].crosses &&
                              d4_q[slot].tlb_hit && !d4_q[slot].fault && !d4_q[slot].noncache;
      checked_d4[slot] = checked_live_d4[slot] && !kill_any;
    end
  end

  logic [DEC_WIDTH-1:0] store_open_d4;
  logic [DEC_WIDTH-1:0] store_overlap_d4;
  logic                 store_overflow_d4;

  if (FED) begin : g_fed
    logic            [DEC_WIDTH-1:0] dec_ranged;
    wd_size_e        [DEC_WIDTH-1:0] dec_size;
    wd_fed_resolve_t [DEC_WIDTH-1:0] fed_resolve_d3;
    logic            [DEC_WIDTH-1:0] fed_ld_valid_d3;
    fed_ptr_t        [DEC_WIDTH-1:0] fed_ld_tail_d3;
    wd_fed_range_t   [DEC_WIDTH-1:0] ld_range_d4;
    logic            [DEC_WIDTH-1:0] fed_unresolved_d4;
    logic            [DEC_WIDTH-1:0] fed_overlap_d4;
    logic                            fed_overflow_d4;

    // Allocation classes
    always_comb begin
      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        dec_ranged[slot] = core_eau_dec_uop_d[slot].valid &&
                           (core_eau_dec_uop_d[slot].op inside {OP_STORE, OP_SC, OP_AMO});
        dec_size[slot] = core_eau_dec_uop_d[slot].size;
      end
    end

    // Store resolution, written at the end of D+3
    always_comb begin
      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        paddr_t paddr;
        logic   page_cross;
        paddr = utlb_rsp_d3[slot].paddr;
        page_cross = line_cross_d3[slot] && (&rvt_eau_mem_t2[slot].vaddr[11:LINE_OFF_W]);

        fed_resolve_d3[slot].valid = known_d3[slot] && rvt_eau_mem_t2[slot].is_store &&
                                     dec_d3[slot].fed_entry.valid && !holdoff_q &&
                                     utlb_rsp_d3[slot].hit && !utlb_rsp_d3[slot].page_fault &&
                                     !utlb_rsp_d3[slot].access_fault && !page_cross;
        fed_resolve_d3[slot].idx = dec_d3[slot].fed_entry.idx;

        fed_resolve_d3[slot].low.valid = 1'b1;
        fed_resolve_d3[slot].low.span.line = paddr[PALEN-1:LINE_OFF_W];
        fed_resolve_d3[slot].low.span.first = paddr[LINE_OFF_W-1:0];
        fed_resolve_d3[slot].low.span.last  = line_cross_d3[slot] ? LINE_END_W'(LINE_BYTES) :
                                                                    end_off_d3[slot];

        // The next line lies in the same page, so its frame bits are shared
        fed_resolve_d3[slot].high.valid = line_cross_d3[slot];
        fed_resolve_d3[slot].high.span.line = {
          paddr[PALEN-1:12], rvt_eau_mem_t2[slot].vaddr[11:LINE_OFF_W] + 6'd1
        };
        fed_resolve_d3[slot].high.span.first = '0;
        fed_resolve_d3[slot].high.span.last = end_off_d3[slot] - LINE_END_W'(LINE_BYTES);
      end
    end

    // Load ranges
    always_comb begin
      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        fed_ld_valid_d3[slot] = ld_known_d3[slot];
        fed_ld_tail_d3[slot] = dec_d3[slot].fed_tail;

        ld_range_d4[slot].valid = checked_live_d4[slot];
        ld_range_d4[slot].span.line = d4_q[slot].paddr[PALEN-1:LINE_OFF_W];
        ld_range_d4[slot].span.first = d4_q[slot].paddr[LINE_OFF_W-1:0];
        ld_range_d4[slot].span.last  = LINE_END_W'(d4_q[slot].paddr[LINE_OFF_W-1:0]) +
                                       LINE_END_W'(size_bytes(d4_q[slot].size));
      end
    end

    wd_fed #(
        .ENTRIES(FED_DEPTH)
    ) u_fed (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .eau_fed_alloc_en_d   (dec_alloc_en),
        .eau_fed_sq_uop_d     (dec_sq_uop),
        .eau_fed_ranged_d     (dec_ranged),
        .eau_fed_size_d       (dec_size),
        .eau_fed_sq_idx_d     (dec_sq_idx),
        .fed_eau_alloc_d      (dec_fed_alloc),
        .fed_eau_tail_d       (dec_fed_tail),
        .eau_fed_resolve_d3   (fed_resolve_d3),
        .sq_fed_resolve       (sq_eau_resolve),
        .sq_fed_to_cb         (sq_eau_to_cb),
        .sq_fed_inflight      (sq_eau_inflight),
        .eau_fed_st_commit    (core_eau_commit.st_count),
        .eau_fed_recover      (rvt_eau_kill.recover),
        .eau_fed_flush        (rvt_eau_kill.flush),
        .eau_fed_restore_tail (rvt_eau_kill.tails.fed),
        .eau_fed_ld_valid_d3  (fed_ld_valid_d3),
        .eau_fed_ld_tail_d3   (fed_ld_tail_d3),
        .eau_fed_ld_range_d4  (ld_range_d4),
        .fed_eau_unresolved_d4(fed_unresolved_d4),
        .fed_eau_overlap_d4   (fed_overlap_d4),
        .fed_eau_overflow_d4  (fed_overflow_d4)
    );

    always_comb begin
      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        eau_cb_probe_d4[slot].valid = checked_live_d4[slot];
        eau_cb_probe_d4[slot].paddr = d4_q[slot].paddr;
        eau_cb_probe_d4[slot].size  = d4_q[slot].size;
      end
    end

    assign store_open_d4     = fed_unresolved_d4;
    assign store_overlap_d4  = fed_overlap_d4 | (cb_eau_probe_hit_d4 & checked_live_d4);
    assign store_overflow_d4 = fed_overflow_d4;
  end else begin : g_no_fed
    // Without the disambiguator a load waits for every store to be written
    assign dec_fed_alloc   = '0;
    assign dec_fed_tail    = '0;
    assign eau_cb_probe_d4 = '0;

    always_comb begin
      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        store_open_d4[slot] = !sq_eau_empty || d4_q[slot].group_store;
      end
    end

    assign store_overlap_d4  = '0;
    assign store_overflow_d4 = 1'b0;
  end

  // Claim and drop cause
  logic      [DEC_WIDTH-1:0] eiq_room_d4;
  logic      [DEC_WIDTH-1:0] claim_live_d4;
  logic      [DEC_WIDTH-1:0] claim_d4;
  wd_claim_e [DEC_WIDTH-1:0] cause_d4;

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      if (!regs_eau_ctrl.early_en) begin
        cause_d4[slot] = CLM_DISABLED;
      end else if (holdoff_q) begin
        cause_d4[slot] = CLM_HOLDOFF;
      end else if (d4_q[slot].crosses) begin
        cause_d4[slot] = CLM_CROSS;
      end else if (!d4_q[slot].tlb_hit) begin
        cause_d4[slot] = CLM_UTLB_MISS;
      end else if (d4_q[slot].fault) begin
        cause_d4[slot] = CLM_FAULT;
      end else if (d4_q[slot].noncache) begin
        cause_d4[slot] = CLM_NONCACHE;
      end else if (store_open_d4[slot]) begin
        cause_d4[slot] = CLM_UNRESOLVED;
      end else if (store_overlap_d4[slot]) begin
        cause_d4[slot] = CLM_OVERLAP;
      end else if (store_overflow_d4) begin
        cause_d4[slot] = CLM_OVERFLOW;
      end else if (!d4_q[slot].port_valid && !eiq_room_d4[d4_q[slot].eiq_rank]) begin
        cause_d4[slot] = CLM_EIQ_FULL;
      end else begin
        cause_d4[slot] = CLM_CLAIMED;
      end
      claim_live_d4[slot] = checked_live_d4[slot] && (cause_d4[slot] == CLM_CLAIMED);
      claim_d4[slot] = checked_d4[slot] && (cause_d4[slot] == CLM_CLAIMED);
    end
  end

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      eau_core_claim_d4[slot].valid = load_d4[slot];
      eau_core_claim_d4[slot].claimed = claim_d4[slot];
      eau_core_claim_d4[slot].lq_idx = d4_q[slot].lq_idx;
      eau_core_claim_d4[slot].rob_tag = d4_q[slot].rob_tag;

      eau_lq_claim_d4[slot].valid = claim_d4[slot];
      eau_lq_claim_d4[slot].lq_idx = d4_q[slot].lq_idx;
      eau_lq_claim_d4[slot].paddr = d4_q[slot].paddr;
      eau_lq_claim_d4[slot].vaddr = d4_q[slot].vaddr;
      eau_lq_claim_d4[slot].stack_base = d4_q[slot].stack_side;
    end
  end

  // ==========================================================================
  // Early-issue queue
  // ==========================================================================

  logic          [DEC_WIDTH-1:0]             eiq_push_d4;
  logic          [DEC_WIDTH-1:0][RANK_W-1:0] eiq_rank_d4;
  wd_eiq_entry_t [DEC_WIDTH-1:0]             eiq_entry_d4;

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      eiq_push_d4[slot]             = claim_live_d4[slot] && !d4_q[slot].port_valid;
      eiq_rank_d4[slot]             = d4_q[slot].eiq_rank;
      eiq_entry_d4[slot].lq_idx     = d4_q[slot].lq_idx;
      eiq_entry_d4[slot].rob_tag    = d4_q[slot].rob_tag;
      eiq_entry_d4[slot].paddr      = d4_q[slot].paddr;
      eiq_entry_d4[slot].size       = d4_q[slot].size;
      eiq_entry_d4[slot].stack_side = d4_q[slot].stack_side;
    end
  end

  wd_eau_eiq #(
      .ENTRIES(EIQ_DEPTH)
  ) u_eiq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .eau_eiq_push_d4   (eiq_push_d4),
      .eau_eiq_push_en   (!kill_any),
      .eau_eiq_rank_d4   (eiq_rank_d4),
      .eau_eiq_entry_d4  (eiq_entry_d4),
      .eiq_eau_room_d4   (eiq_room_d4),
      .eau_eiq_pick_en   (!kill_any),
      .lq_eiq_sc_busy    (lq_eau_sc_busy),
      .eiq_eau_sc_pick   (eiq_sc_pick),
      .eiq_eau_sc_take   (eiq_sc_take),
      .eiq_eau_sc_entry  (eiq_sc_entry),
      .eau_lq_dc_req     (eau_lq_dc_req),
      .lq_eau_dc_ready   (lq_eau_dc_ready),
      .eau_eiq_recover   (rvt_eau_kill.recover),
      .eau_eiq_flush     (rvt_eau_kill.flush),
      .eau_eiq_kill_tag  (rvt_eau_kill.rob_tag),
      .eau_eiq_oldest_tag(oldest_start_q)
  );

  // ==========================================================================
  // D+5: kill of unclaimed and squashed reads
  // ==========================================================================

  logic [NUM_SC_PORTS-1:0] sc_kill_d;

  always_comb begin
    for (int port = 0; port < NUM_SC_PORTS; port++) begin
      if (sc_src_q[port].from_eiq) begin
        sc_kill_d[port] = squashed(
          sc_src_q[port].rob_tag,
          oldest_start_q,
          kill_age,
          rvt_eau_kill.recover,
          rvt_eau_kill.flush
        );
      end else begin
        sc_kill_d[port] = !claim_d4[sc_src_q[port].slot];
      end
      sc_kill_d[port] = sc_kill_d[port] && eau_sc_rd_req[port].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eau_sc_rd_kill <= '0;
    end else begin
      eau_sc_rd_kill <= sc_kill_d;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  wd_evt_eau_t evt_d;

  function automatic logic [DEC_WIDTH-1:0] drops_of(
      wd_claim_e cause, logic [DEC_WIDTH-1:0] resolved, wd_claim_e [DEC_WIDTH-1:0] causes);
    logic [DEC_WIDTH-1:0] bits;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      bits[slot] = resolved[slot] && (causes[slot] == cause);
    end
    return bits;
  endfunction

  always_comb begin
    evt_d.claim           = count_bits(claim_d4);
    evt_d.drop_utlb_miss  = count_bits(drops_of(CLM_UTLB_MISS, resolved_d4, cause_d4));
    evt_d.drop_fault      = count_bits(drops_of(CLM_FAULT, resolved_d4, cause_d4));
    evt_d.drop_cross      = count_bits(drops_of(CLM_CROSS, resolved_d4, cause_d4));
    evt_d.drop_noncache   = count_bits(drops_of(CLM_NONCACHE, resolved_d4, cause_d4));
    evt_d.drop_unresolved = count_bits(drops_of(CLM_UNRESOLVED, resolved_d4, cause_d4));
    evt_d.drop_overlap    = count_bits(drops_of(CLM_OVERLAP, resolved_d4, cause_d4));
    evt_d.drop_overflow   = count_bits(drops_of(CLM_OVERFLOW, resolved_d4, cause_d4));
    evt_d.drop_eiq_full   = count_bits(drops_of(CLM_EIQ_FULL, resolved_d4, cause_d4));
    evt_d.drop_holdoff    = count_bits(drops_of(CLM_HOLDOFF, resolved_d4, cause_d4));
    evt_d.drop_disabled   = count_bits(drops_of(CLM_DISABLED, resolved_d4, cause_d4));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eau_regs_evt <= '0;
    end else begin
      eau_regs_evt <= evt_d;
    end
  end

endmodule
