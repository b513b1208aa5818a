// ============================================================================
// wd_lq.sv  Load queue and back-end load pipes
// ============================================================================

// Entry and port structs are read field by field
/* verilator lint_off UNUSEDSIGNAL */
module wd_lq
  import wd_pkg::*;
  import wd_lq_pkg::*;
#(
    parameter bit          STACK_CACHE = 1'b1,
    parameter int unsigned ENTRIES     = LQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode and allocation
    input  logic                        core_lq_dec_valid_d,
    input  logic                        core_lq_dec_fire_d,
    input  wd_dec_uop_t [DEC_WIDTH-1:0] core_lq_dec_uop_d,
    output logic                        lq_top_dec_ready_d,
    output wd_alloc_t   [DEC_WIDTH-1:0] lq_top_alloc_d,
    output lq_ptr_t     [DEC_WIDTH-1:0] lq_top_tail_d,
    input  wd_tails_t   [DEC_WIDTH-1:0] alloc_lq_tails_d,

    // Issue
    input  wd_ld_issue_t [NUM_LD_PIPES-1:0] core_lq_ld_issue,
    output logic         [NUM_LD_PIPES-1:0] lq_core_ld_issue_ready,

    // Early address unit
    input  wd_claim_ld_t     [   DEC_WIDTH-1:0] eau_lq_claim_d4,
    input  wd_early_dc_req_t                    eau_lq_dc_req,
    output logic                                lq_eau_dc_ready,
    output logic             [NUM_SC_PORTS-1:0] lq_eau_sc_busy,

    // Translation
    output wd_dtlb_req_t [NUM_LD_PIPES-1:0] lq_dtlb_req,
    input  wd_dtlb_rsp_t [NUM_LD_PIPES-1:0] dtlb_lq_rsp,
    input  logic                            dtlb_lq_wake,

    // Caches
    output wd_dc_rd_index_t  [NUM_LD_PIPES-1:0] lq_dc_index_e2,
    output wd_cache_rd_req_t [NUM_LD_PIPES-1:0] lq_dc_req_e3,
    input  wd_cache_rd_rsp_t [NUM_LD_PIPES-1:0] dc_lq_rsp_e4,
    output wd_cache_rd_req_t [NUM_SC_PORTS-1:0] lq_sc_rd_req,
    input  wd_cache_rd_rsp_t [NUM_SC_PORTS-1:0] sc_lq_rd_rsp,

    // Store queue
    output wd_fwd_req_t    [NUM_LD_PIPES-1:0] lq_sq_fwd_req_e3,
    input  wd_fwd_rsp_t    [NUM_LD_PIPES-1:0] sq_lq_fwd_rsp_e4,
    input  wd_st_resolve_t                    sq_lq_resolve,
    input  wd_st_data_t                       sq_lq_data,
    input  logic                              sq_lq_drained,

    // Miss handling
    input  wd_mshr_wake_t                                  mhu_lq_wake,
    input  logic                                           mhu_lq_mshr_free,
    input  wd_line_inval_t [                NUM_INVAL-1:0] mhu_lq_inval,
    output wd_nc_req_t                                     lq_mhu_nc_req,
    input  logic                                           mhu_lq_nc_ready,
    input  wd_nc_rsp_t                                     mhu_lq_nc_rsp,
    output lq_idx_t        [NUM_LD_PIPES+NUM_SC_PORTS-1:0] lq_mhu_miss_idx,
    output logic           [               LQ_ENTRIES-1:0] lq_mhu_settled,

    // Kill and commit
    input wd_kill_t                    rvt_lq_kill,
    input lq_ptr_t     [NUM_CKPTS-1:0] rvt_lq_ckpt_tails_next,
    input wd_recover_t                 core_lq_recover,
    input logic                        core_lq_flush_valid,
    input wd_commit_t                  core_lq_commit,

    // Results and replay
    output wd_result_t    [NUM_RESULTS-1:0] lq_core_result,
    output wd_learn_t     [NUM_RESULTS-1:0] lq_rvt_learn,
    output wd_replay_t                      lq_core_replay,
    output wd_start_req_t                   lq_core_start_req,
    input  logic                            core_lq_start_grant
);

  // ==========================================================================
  // Queue size
  // ==========================================================================

  // Pointers keep the port width and wrap at twice LQ_ENTRIES. A smaller
  // power-of-two size divides that range, so the low bits of a pointer are
  // still its entry.
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef logic [ENTRY_W-1:0] entry_t;

  if (ENTRIES > LQ_ENTRIES || ENTRIES < 2 * DEC_WIDTH || (ENTRIES & (ENTRIES - 1)) != 0) begin : g_size
    $error("wd_lq: ENTRIES must be a power of two from %0d to %0d", 2 * DEC_WIDTH, LQ_ENTRIES);
  end

  function automatic entry_t entry_of(lq_idx_t idx);
    return idx[ENTRY_W-1:0];
  endfunction

  logic                           active_q;
  lq_ptr_t                        head_q;
  lq_ptr_t                        tail_q;
  lq_ptr_t                        head_d;
  lq_ptr_t                        tail_d;

  wd_lq_static_t [ENTRIES   -1:0] entry_static_q;
  wd_lq_static_t [ENTRIES   -1:0] entry_static_d;
  logic          [ENTRIES   -1:0] entry_static_we;
  wd_lq_ctrl_t   [ENTRIES   -1:0] entry_ctrl_q;
  wd_lq_ctrl_t   [ENTRIES   -1:0] entry_ctrl_d;
  wd_lq_data_t   [ENTRIES   -1:0] entry_data_q;
  wd_lq_data_t   [ENTRIES   -1:0] entry_data_d;
  logic          [ENTRIES   -1:0] entry_data_we;

  logic          [ENTRIES   -1:0] kill_mask;
  logic          [ENTRIES   -1:0] commit_mask;
  logic                           kill_any;

  // ==========================================================================
  // Reset release
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (!active_q) begin
      active_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Commit and kill masks
  // ==========================================================================

  // Every entry is compared with one count of loads kept from the head, so
  // the late recovery tail goes through a single subtract before the
  // compares. A flush keeps only the loads committed in its cycle.
  lq_ptr_t    kill_from;
  logic [2:0] commit_count;

  assign kill_any     = rvt_lq_kill.recover || rvt_lq_kill.flush;
  assign commit_count = core_lq_commit.ld_count;
  assign kill_from    = rvt_lq_kill.flush ? lq_ptr_t'(commit_count) : rvt_lq_kill.tails.lq - head_q;

  function automatic lq_ptr_t from_head(entry_t idx, lq_ptr_t head);
    entry_t place;
    place = idx - head[ENTRY_W-1:0];
    return lq_ptr_t'(place);
  endfunction

  function automatic logic killed(entry_t idx, lq_ptr_t head, logic any, lq_ptr_t first);
    return any && from_head(idx, head) >= first;
  endfunction

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      commit_mask[entry] = from_head(entry_t'(entry), head_q) < lq_ptr_t'(commit_count);
      kill_mask[entry]   = killed(entry_t'(entry), head_q, kill_any, kill_from);
    end
  end

  // ==========================================================================
  // Allocation
  // ==========================================================================

  logic    [DEC_WIDTH-1:0] slot_is_load;
  entry_t  [DEC_WIDTH-1:0] slot_idx;
  lq_ptr_t                 occupancy;
  logic    [          2:0] group_loads;
  logic                    alloc_fire;

  assign occupancy  = tail_q - head_q;
  assign alloc_fire = core_lq_dec_fire_d && !kill_any;

  always_comb begin
    lq_ptr_t running;
    running = tail_q;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      slot_is_load[slot] = core_lq_dec_uop_d[slot].valid && core_lq_dec_uop_d[slot].op == OP_LOAD;
      slot_idx[slot] = running[ENTRY_W-1:0];

      lq_top_alloc_d[slot] = '0;
      lq_top_alloc_d[slot].ld_valid = core_lq_dec_valid_d && slot_is_load[slot];
      lq_top_alloc_d[slot].lq_idx = lq_idx_t'(running[ENTRY_W-1:0]);

      running = running + lq_ptr_t'(slot_is_load[slot]);
      lq_top_tail_d[slot] = running;
    end
    group_loads = 3'(running - tail_q);
  end

  assign lq_top_dec_ready_d = active_q && ({1'b0, occupancy} + 8'(group_loads) <= 8'(ENTRIES));

  // ==========================================================================
  // Pointers
  // ==========================================================================

  always_comb begin
    head_d = head_q + lq_ptr_t'(commit_count);
    if (rvt_lq_kill.flush) begin
      tail_d = head_d;
    end else if (rvt_lq_kill.recover) begin
      tail_d = rvt_lq_kill.tails.lq;
    end else if (alloc_fire) begin
      tail_d = lq_top_tail_d[DEC_WIDTH-1];
    end else begin
      tail_d = tail_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
    end
  end

  // ==========================================================================
  // Wake events of the previous cycle
  // ==========================================================================

  wd_mshr_wake_t wake_prev_q;
  wd_st_data_t   data_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_prev_q <= '0;
      data_prev_q <= '0;
    end else begin
      wake_prev_q <= mhu_lq_wake;
      data_prev_q <= sq_lq_data;
    end
  end

  // ==========================================================================
  // Reissue pick
  // ==========================================================================

  logic    [NUM_LD_PIPES-1:0] pick_valid;
  lq_idx_t [NUM_LD_PIPES-1:0] pick_idx;
  logic    [NUM_LD_PIPES-1:0] reissue_valid;
  lq_idx_t [NUM_LD_PIPES-1:0] reissue_idx;

  wd_lq_pick #(
      .ENTRIES(ENTRIES)
  ) u_pick (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .lq_pick_active       (active_q),
      .lq_pick_ctrl         (entry_ctrl_q),
      .lq_pick_head         (head_q),
      .pick_lq_valid        (pick_valid),
      .pick_lq_idx          (pick_idx),
      .pick_lq_reissue_valid(reissue_valid),
      .pick_lq_reissue_idx  (reissue_idx)
  );

  // ==========================================================================
  // Back-end pipes
  // ==========================================================================

  logic             [NUM_LD_PIPES-1:0] issue_fire;
  logic             [NUM_LD_PIPES-1:0] e2_free;
  logic             [NUM_LD_PIPES-1:0] early_fire;
  wd_lq_update_t    [NUM_LD_PIPES-1:0] pipe_update;
  logic             [NUM_LD_PIPES-1:0] pipe_e3_hit;
  logic             [NUM_LD_PIPES-1:0] pipe_dropped;
  lq_idx_t          [NUM_LD_PIPES-1:0] pipe_e3_idx;
  wd_result_t       [NUM_LD_PIPES-1:0] pipe_result;
  wd_cache_rd_req_t [NUM_LD_PIPES-1:0] pipe_sc_req;
  logic             [NUM_LD_PIPES-1:0] pipe_sc_busy;

  always_comb begin
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      lq_core_ld_issue_ready[pipe] = active_q && !reissue_valid[pipe];
      issue_fire[pipe] = core_lq_ld_issue[pipe].valid && lq_core_ld_issue_ready[pipe];
    end
  end

  // early data-cache loads take the lowest free E2
  assign lq_eau_dc_ready = active_q && (|e2_free);

  always_comb begin
    early_fire = '0;
    if (eau_lq_dc_req.valid && lq_eau_dc_ready) begin
      if (e2_free[0]) begin
        early_fire[0] = 1'b1;
      end else begin
        early_fire[1] = 1'b1;
      end
    end
  end

  for (genvar pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin : g_pipe
    wd_lq_pipe #(
        .STACK_CACHE(STACK_CACHE),
        .ENTRIES    (ENTRIES)
    ) u_pipe (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .core_pipe_issue_fire (issue_fire[pipe]),
        .core_pipe_issue      (core_lq_ld_issue[pipe]),
        .lq_pipe_reissue_valid(reissue_valid[pipe]),
        .lq_pipe_reissue_idx  (reissue_idx[pipe]),
        .eau_pipe_early_fire  (early_fire[pipe]),
        .eau_pipe_early_req   (eau_lq_dc_req),
        .pipe_eau_e2_free     (e2_free[pipe]),
        .lq_pipe_static       (entry_static_q),
        .lq_pipe_ctrl         (entry_ctrl_q),
        .lq_pipe_data         (entry_data_q),
        .lq_pipe_kill         (kill_mask),
        .pipe_dtlb_req        (lq_dtlb_req[pipe]),
        .dtlb_pipe_rsp        (dtlb_lq_rsp[pipe]),
        .dtlb_pipe_wake       (dtlb_lq_wake),
        .pipe_dc_index_e2     (lq_dc_index_e2[pipe]),
        .pipe_dc_req_e3       (lq_dc_req_e3[pipe]),
        .dc_pipe_rsp_e4       (dc_lq_rsp_e4[pipe]),
        .pipe_sc_busy         (pipe_sc_busy[pipe]),
        .pipe_sc_req          (pipe_sc_req[pipe]),
        .sc_pipe_rsp          (sc_lq_rd_rsp[pipe]),
        .pipe_sq_fwd_req_e3   (lq_sq_fwd_req_e3[pipe]),
        .sq_pipe_fwd_rsp_e4   (sq_lq_fwd_rsp_e4[pipe]),
        .mhu_pipe_wake        (mhu_lq_wake),
        .mhu_pipe_wake_prev   (wake_prev_q),
        .mhu_pipe_mshr_free   (mhu_lq_mshr_free),
        .sq_pipe_data         (sq_lq_data),
        .sq_pipe_data_prev    (data_prev_q),
        .mhu_pipe_inval       (mhu_lq_inval),
        .sq_pipe_resolve      (sq_lq_resolve),
        .pipe_lq_update       (pipe_update[pipe]),
        .pipe_lq_e3_hit       (pipe_e3_hit[pipe]),
        .pipe_lq_dropped      (pipe_dropped[pipe]),
        .pipe_lq_e3_idx       (pipe_e3_idx[pipe]),
        .pipe_lq_result       (pipe_result[pipe])
    );
  end

  assign lq_sc_rd_req   = pipe_sc_req;
  assign lq_eau_sc_busy = pipe_sc_busy;

  // ==========================================================================
  // Early responses and result ports
  // ==========================================================================

  logic [NUM_SC_PORTS-1:0] early_take;

  wd_lq_result #(
      .STACK_CACHE(STACK_CACHE),
      .ENTRIES    (ENTRIES)
  ) u_result (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .lq_result_static          (entry_static_q),
      .lq_result_ctrl            (entry_ctrl_q),
      .lq_result_data            (entry_data_q),
      .lq_result_kill            (kill_mask),
      .lq_result_head_next       (head_d),
      .lq_result_commit_count    (commit_count),
      .rvt_result_ckpt_tails_next(rvt_lq_ckpt_tails_next),
      .core_result_recover       (core_lq_recover),
      .core_result_flush_valid   (core_lq_flush_valid),
      .sc_result_rsp             (sc_lq_rd_rsp),
      .result_lq_early_take      (early_take),
      .pipe_result_update        (pipe_update),
      .pipe_result_raw           (pipe_result),
      .result_core_result        (lq_core_result),
      .result_rvt_learn          (lq_rvt_learn)
  );

  // ==========================================================================
  // Reads that returned no data
  // ==========================================================================

  // A claimed load is taken as performed from its claim, because its
  // stack-cache read may be in that cycle. A read that misses, conflicts or
  // finds no MSHR brings no data, so the load has not performed and owes no
  // replay to an invalidation while it waits. Its reissue reads the line again.
  logic [ENTRIES-1:0] sc_empty;
  logic [ENTRIES-1:0] read_empty;

  always_comb begin
    sc_empty = '0;
    for (int port = 0; port < NUM_SC_PORTS; port++) begin
      if (early_take[port] && !sc_lq_rd_rsp[port].hit) begin
        sc_empty[entry_of(sc_lq_rd_rsp[port].tag.lq_idx)] = 1'b1;
      end
    end

    read_empty = sc_empty;
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      entry_t idx;
      idx = entry_of(pipe_update[pipe].lq_idx);
      if (pipe_update[pipe].valid && !entry_ctrl_q[idx].part
          && (pipe_update[pipe].kind inside {OUT_WAIT, OUT_READY})) begin
        read_empty[idx] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Non-cacheable loads at the head
  // ==========================================================================

  logic    nc_finish;
  lq_idx_t nc_idx;
  logic    nc_waiting;

  wd_lq_nc #(
      .ENTRIES(ENTRIES)
  ) u_nc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lq_nc_static       (entry_static_q),
      .lq_nc_ctrl         (entry_ctrl_q),
      .lq_nc_data         (entry_data_q),
      .lq_nc_head         (head_q),
      .lq_nc_kill         (kill_mask),
      .lq_nc_flush        (rvt_lq_kill.flush),
      .core_nc_commit     (core_lq_commit),
      .sq_nc_drained      (sq_lq_drained),
      .nc_core_start_req  (lq_core_start_req),
      .core_nc_start_grant(core_lq_start_grant),
      .nc_mhu_req         (lq_mhu_nc_req),
      .mhu_nc_ready       (mhu_lq_nc_ready),
      .mhu_nc_rsp         (mhu_lq_nc_rsp),
      .nc_lq_finish       (nc_finish),
      .nc_lq_idx          (nc_idx),
      .nc_lq_waiting      (nc_waiting)
  );

  // ==========================================================================
  // Entry updates
  // ==========================================================================

  always_comb begin
    entry_t        idx;
    wd_lq_update_t upd;
    entry_static_d  = entry_static_q;
    entry_static_we = '0;
    entry_ctrl_d    = entry_ctrl_q;
    entry_data_d    = entry_data_q;
    entry_data_we   = '0;

    // allocation
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      if (alloc_fire && slot_is_load[slot]) begin
        entry_static_we[slot_idx[slot]] = 1'b1;
        entry_static_d[slot_idx[slot]].rob_tag = core_lq_dec_uop_d[slot].rob_tag;
        entry_static_d[slot_idx[slot]].rd = core_lq_dec_uop_d[slot].rd;
        entry_static_d[slot_idx[slot]].fp = core_lq_dec_uop_d[slot].fp;
        entry_static_d[slot_idx[slot]].size = core_lq_dec_uop_d[slot].size;
        entry_static_d[slot_idx[slot]].mem_unsigned = core_lq_dec_uop_d[slot].mem_unsigned;
        entry_static_d[slot_idx[slot]].steer_sc         = STACK_CACHE
            && (core_lq_dec_uop_d[slot].rs1 == REG_SP || core_lq_dec_uop_d[slot].rs1 == REG_S0);
        entry_static_d[slot_idx[slot]].sq_tail = alloc_lq_tails_d[slot].sq;
        entry_ctrl_d[slot_idx[slot]] = '0;
        entry_ctrl_d[slot_idx[slot]].valid = 1'b1;
        entry_ctrl_d[slot_idx[slot]].state = ST_ISSUE;
      end
    end

    // claims at D+4
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      idx = entry_of(eau_lq_claim_d4[slot].lq_idx);
      if (eau_lq_claim_d4[slot].valid) begin
        entry_ctrl_d[idx].state   = ST_EARLY;
        entry_ctrl_d[idx].claimed = 1'b1;
        entry_ctrl_d[idx].xlated  = 1'b1;
        entry_ctrl_d[idx].perf    = 1'b1;
        entry_data_we[idx]        = 1'b1;
        entry_data_d[idx].paddr   = eau_lq_claim_d4[slot].paddr;
        entry_data_d[idx].vaddr   = eau_lq_claim_d4[slot].vaddr;
      end
    end

    // into a pipe
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      if (issue_fire[pipe]) begin
        entry_ctrl_d[entry_of(core_lq_ld_issue[pipe].lq_idx)].state = ST_PIPE;
      end
      if (pick_valid[pipe]) begin
        entry_ctrl_d[entry_of(pick_idx[pipe])].state = ST_PIPE;
      end
      if (early_fire[pipe]) begin
        entry_ctrl_d[entry_of(eau_lq_dc_req.lq_idx)].state = ST_PIPE;
      end
    end

    // early stack-cache responses
    for (int port = 0; port < NUM_SC_PORTS; port++) begin
      idx = entry_of(sc_lq_rd_rsp[port].tag.lq_idx);
      if (early_take[port]) begin
        entry_data_we[idx] = 1'b1;
        if (sc_lq_rd_rsp[port].hit) begin
          entry_ctrl_d[idx].state = ST_DONE;
        end else if (sc_lq_rd_rsp[port].conflict) begin
          entry_ctrl_d[idx].state = ST_READY;
        end else if (sc_lq_rd_rsp[port].miss_accepted) begin
          entry_ctrl_d[idx].cause = WAIT_MSHR;
          entry_data_d[idx].mshr  = sc_lq_rd_rsp[port].mshr;
          if ((mhu_lq_wake.valid && mhu_lq_wake.mshr == sc_lq_rd_rsp[port].mshr)
              || (wake_prev_q.valid && wake_prev_q.mshr == sc_lq_rd_rsp[port].mshr)) begin
            entry_ctrl_d[idx].state = ST_READY;
          end else begin
            entry_ctrl_d[idx].state = ST_WAIT;
          end
        end else begin
          entry_ctrl_d[idx].cause = WAIT_MSHR_FREE;
          entry_ctrl_d[idx].state = mhu_lq_mshr_free ? ST_READY : ST_WAIT;
        end
      end
    end

    // E4 outcomes
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      upd = pipe_update[pipe];
      idx = entry_of(upd.lq_idx);
      if (upd.valid) begin
        entry_data_we[idx]      = 1'b1;
        entry_data_d[idx].vaddr = upd.vaddr;
        if (upd.xlated && upd.kind != OUT_PART) begin
          if (upd.part) begin
            entry_data_d[idx].line_b = upd.paddr[PALEN-1:LINE_OFF_W];
          end else begin
            entry_data_d[idx].paddr = upd.paddr;
          end
        end
        unique case (upd.kind)
          OUT_DONE: begin
            entry_ctrl_d[idx].state = ST_DONE;
            if (!entry_ctrl_q[idx].finish) begin
              entry_ctrl_d[idx].perf         = 1'b1;
              entry_ctrl_d[idx].line_b_valid = upd.part;
            end
          end
          OUT_EXC: begin
            entry_ctrl_d[idx].state = ST_DONE;
          end
          OUT_PART: begin
            entry_ctrl_d[idx].state  = ST_READY;
            entry_ctrl_d[idx].part   = 1'b1;
            entry_ctrl_d[idx].xlated = 1'b0;
            entry_ctrl_d[idx].perf   = 1'b1;
            entry_data_d[idx].paddr  = upd.paddr;
            entry_data_d[idx].data   = upd.data;
          end
          OUT_WAIT: begin
            entry_ctrl_d[idx].state  = ST_WAIT;
            entry_ctrl_d[idx].cause  = upd.cause;
            entry_ctrl_d[idx].xlated = upd.xlated;
            entry_data_d[idx].mshr   = upd.mshr;
            entry_data_d[idx].sq_idx = upd.sq_idx;
          end
          OUT_READY: begin
            entry_ctrl_d[idx].state  = ST_READY;
            entry_ctrl_d[idx].xlated = upd.xlated;
          end
          OUT_NC: begin
            entry_ctrl_d[idx].state  = ST_NC;
            entry_ctrl_d[idx].xlated = 1'b1;
          end
          default: ;
        endcase
      end
    end

    // wake of waiting loads
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (entry_ctrl_q[entry].valid && entry_ctrl_q[entry].state == ST_WAIT) begin
        unique case (entry_ctrl_q[entry].cause)
          WAIT_MSHR: begin
            if (mhu_lq_wake.valid && mhu_lq_wake.mshr == entry_data_q[entry].mshr) begin
              entry_ctrl_d[entry].state = ST_READY;
              // a failed fill ends the load with an access fault
              if (mhu_lq_wake.error) begin
                entry_ctrl_d[entry].finish = 1'b1;
                entry_ctrl_d[entry].exc    = 1'b1;
                entry_data_we[entry]       = 1'b1;
                entry_data_d[entry].cause  = EXC_LD_ACCESS;
              end
            end
          end
          WAIT_MSHR_FREE: begin
            if (mhu_lq_mshr_free) begin
              entry_ctrl_d[entry].state = ST_READY;
            end
          end
          WAIT_DTLB: begin
            if (dtlb_lq_wake) begin
              entry_ctrl_d[entry].state = ST_READY;
            end
          end
          WAIT_DATA: begin
            if (sq_lq_data.valid && sq_lq_data.sq_idx == entry_data_q[entry].sq_idx) begin
              entry_ctrl_d[entry].state = ST_READY;
            end
          end
          default: ;
        endcase
      end
    end

    // non-cacheable data
    if (nc_finish) begin
      idx                      = entry_of(nc_idx);
      entry_ctrl_d[idx].state  = ST_READY;
      entry_ctrl_d[idx].finish = 1'b1;
      entry_ctrl_d[idx].exc    = mhu_lq_nc_rsp.error;
      entry_data_we[idx]       = 1'b1;
      entry_data_d[idx].data   = mhu_lq_nc_rsp.rdata;
      entry_data_d[idx].cause  = EXC_LD_ACCESS;
    end

    // reads that brought no data
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (read_empty[entry]) begin
        entry_ctrl_d[entry].perf = 1'b0;
      end
    end

    // commit and kill
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (commit_mask[entry] || kill_mask[entry]) begin
        entry_ctrl_d[entry].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_ctrl_q <= '0;
    end else begin
      entry_ctrl_q <= entry_ctrl_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (entry_static_we[entry]) begin
        entry_static_q[entry] <= entry_static_d[entry];
      end
      if (entry_data_we[entry]) begin
        entry_data_q[entry] <= entry_data_d[entry];
      end
    end
  end

  // ==========================================================================
  // First waiters of the MHU
  // ==========================================================================

  wd_lq_settle #(
      .ENTRIES(ENTRIES)
  ) u_settle (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lq_settle_ctrl     (entry_ctrl_q),
      .pipe_settle_update (pipe_update),
      .pipe_settle_dropped(pipe_dropped),
      .dc_settle_rsp_e4   (dc_lq_rsp_e4),
      .sc_settle_rsp      (sc_lq_rd_rsp),
      .lq_mhu_miss_idx    (lq_mhu_miss_idx),
      .lq_mhu_settled     (lq_mhu_settled)
  );

  // ==========================================================================
  // Ordering checks
  // ==========================================================================

  logic [ENTRIES-1:0] replay_pending;

  wd_lq_order #(
      .ENTRIES(ENTRIES)
  ) u_order (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .lq_order_static      (entry_static_q),
      .lq_order_ctrl        (entry_ctrl_q),
      .lq_order_data        (entry_data_q),
      .lq_order_head        (head_q),
      .lq_order_kill        (kill_mask),
      .lq_order_commit      (commit_mask),
      .lq_order_commit_count(commit_count),
      .lq_order_read_empty  (read_empty),
      .lq_order_sc_empty    (sc_empty),
      .mhu_order_inval      (mhu_lq_inval),
      .sq_order_resolve     (sq_lq_resolve),
      .pipe_order_update    (pipe_update),
      .pipe_order_e3_hit    (pipe_e3_hit),
      .pipe_order_e3_idx    (pipe_e3_idx),
      .order_core_replay    (lq_core_replay),
      .order_lq_pending     (replay_pending)
  );

endmodule
