// ============================================================================
// wd_sq.sv  Store queue with forwarding and commit buffer
// ============================================================================

module wd_sq
  import wd_pkg::*;
  import wd_sq_pkg::*;
#(
    parameter bit          STACK_CACHE = 1'b1,
    parameter int unsigned ENTRIES     = SQ_ENTRIES,
    parameter int unsigned CB_DEPTH    = CB_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode and allocation
    // Allocation follows the fire strobe alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        core_sq_dec_valid_d,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        core_sq_dec_fire_d,
    input  wd_dec_uop_t [DEC_WIDTH-1:0] core_sq_dec_uop_d,
    output logic                        sq_top_dec_ready_d,
    output wd_alloc_t   [DEC_WIDTH-1:0] sq_top_alloc_d,
    output sq_ptr_t     [DEC_WIDTH-1:0] sq_top_tail_d,

    // Store issue and completion
    input  wd_st_issue_t core_sq_st_issue,
    output logic         sq_core_st_issue_ready,
    output wd_st_done_t  sq_core_st_done,
    output wd_learn_t    sq_rvt_learn,

    // Translation
    output wd_dtlb_req_t sq_dtlb_req,
    input  wd_dtlb_rsp_t dtlb_sq_rsp,
    input  logic         dtlb_sq_wake,
    output logic         sq_dtlb_drained,

    // Forwarding and resolution
    input  wd_fwd_req_t    [NUM_LD_PIPES-1:0] lq_sq_fwd_req_e3,
    output wd_fwd_rsp_t    [NUM_LD_PIPES-1:0] sq_lq_fwd_rsp_e4,
    output wd_st_resolve_t                    sq_all_resolve,
    output wd_st_data_t                       sq_lq_data,
    output logic                              sq_lq_drained,

    // Early address unit
    output logic         [          1:0] sq_eau_to_cb,
    output logic         [   SQ_IDX_W:0] sq_eau_inflight,
    output logic                         sq_eau_empty,
    input  wd_cb_probe_t [DEC_WIDTH-1:0] eau_cb_probe_d4,
    output logic         [DEC_WIDTH-1:0] cb_eau_probe_hit_d4,

    // Commit-buffer drain
    output wd_cache_wr_req_t cb_dc_wr_req,
    input  logic             dc_cb_wr_ready,
    input  wd_cache_wr_rsp_t dc_cb_wr_rsp,
    output wd_cache_wr_req_t cb_sc_wr_req,
    input  logic             sc_cb_wr_ready,
    input  wd_cache_wr_rsp_t sc_cb_wr_rsp,

    // Atomics
    output wd_amo_req_t sq_dc_amo_req,
    input  logic        dc_sq_amo_ready,
    input  wd_amo_rsp_t dc_sq_amo_rsp,
    output logic        sq_dc_resv_clear,

    // Miss handling
    input  wd_mshr_wake_t                  mhu_sq_wake,
    input  logic                           mhu_sq_mshr_free,
    // The LR reservation is held and cleared in the data cache
    /* verilator lint_off UNUSEDSIGNAL */
    input  wd_line_inval_t [NUM_INVAL-1:0] mhu_sq_inval,
    /* verilator lint_on UNUSEDSIGNAL */
    output wd_nc_req_t                     sq_mhu_nc_req,
    input  logic                           mhu_sq_nc_ready,
    input  wd_nc_rsp_t                     mhu_sq_nc_rsp,

    // Kill, commit and start
    // Ages come from the restored tail, not the ROB tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  wd_kill_t                      rvt_sq_kill,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sq_ptr_t       [NUM_CKPTS-1:0] rvt_sq_ckpt_tails_next,
    input  wd_recover_t                   core_sq_recover,
    input  logic                          core_sq_flush_valid,
    input  wd_commit_t                    core_sq_commit,
    output wd_start_req_t                 sq_core_start_req,
    input  logic                          core_sq_start_grant,

    // Registers
    output wd_buserr_t sq_regs_buserr
);

  localparam sq_count_t ENTRY_COUNT = sq_count_t'(ENTRIES);
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  // ==========================================================================
  // Size checks
  // ==========================================================================

  // A full decode group of stores must fit in an empty queue
  if (ENTRIES < DEC_WIDTH || ENTRIES > 2 ** SQ_IDX_W) begin : g_entries_check
    $error("wd_sq: ENTRIES out of range");
  end

  // ==========================================================================
  // Reset release
  // ==========================================================================

  // Ready outputs rise one cycle after reset is released
  logic ready_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Pointers and entry ranges
  // ==========================================================================

  sq_ptr_t               head_q;
  sq_ptr_t               cmt_q;
  sq_ptr_t               tail_q;
  sq_ptr_t               head_d;
  sq_ptr_t               cmt_d;
  sq_ptr_t               tail_d;
  logic    [ SQ_IDX_W:0] occupancy;
  logic    [ SQ_IDX_W:0] committed_count;
  logic                  kill_any;
  sq_ptr_t               kill_tail;
  logic    [ENTRIES-1:0] live;
  logic    [ENTRIES-1:0] keep;
  logic    [ENTRIES-1:0] kill_mask;

  assign occupancy = sq_ptr_diff(tail_q, head_q, ENTRY_COUNT);
  assign committed_count = sq_ptr_diff(cmt_q, head_q, ENTRY_COUNT);
  assign kill_any = rvt_sq_kill.recover | rvt_sq_kill.flush;
  assign cmt_d = sq_ptr_add(cmt_q, {{(SQ_IDX_W - 2) {1'b0}}, core_sq_commit.st_count}, ENTRY_COUNT);
  assign kill_tail = rvt_sq_kill.flush ? cmt_d : rvt_sq_kill.tails.sq;

  // Commits in the flush cycle are applied first. A flush keeps the entries
  // before the registered commit pointer plus this cycle's commits counted
  // from it, which keeps the commit count out of a pointer add and the 48
  // range compares.
  function automatic logic kill_survives(sq_idx_t idx, sq_ptr_t head, sq_ptr_t cmt,
                                         logic [2:0] commit_count, logic flush,
                                         sq_ptr_t recover_tail);
    logic committed_before;
    logic committed_now;
    committed_before = sq_idx_in_range(idx, head, cmt);
    committed_now    = sq_idx_offset(idx, cmt[SQ_IDX_W-1:0], ENTRY_COUNT) < SQ_IDX_W'(commit_count);
    if (flush) begin
      return committed_before | committed_now;
    end
    return sq_idx_in_range(idx, head, recover_tail);
  endfunction

  // The kill mask reaches flop inputs and port valids only. Picks and
  // searches run over live entries, and live follows the restored tail from
  // the next cycle, so a stage that took a killed entry is dropped then.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      live[entry] = sq_idx_in_range(SQ_IDX_W'(entry), head_q, tail_q);
      kill_mask[entry] = kill_any & ~kill_survives(
        SQ_IDX_W'(entry),
        head_q,
        cmt_q,
        core_sq_commit.st_count,
        rvt_sq_kill.flush,
        rvt_sq_kill.tails.sq
      );
      keep[entry] = live[entry] & ~kill_mask[entry];
    end
  end

  // ==========================================================================
  // Decode allocation
  // ==========================================================================

  logic         [DEC_WIDTH-1:0] slot_is_sq;
  sq_ptr_t      [DEC_WIDTH-1:0] slot_ptr;
  logic         [   SQ_IDX_W:0] group_count;
  logic                         alloc_fire;
  wd_sq_entry_t                 slot_entry  [DEC_WIDTH];

  always_comb begin
    logic [SQ_IDX_W:0] count;
    count = '0;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      // Only the memory fields of the uop are used here
      /* verilator lint_off UNUSEDSIGNAL */
      wd_dec_uop_t uop;
      /* verilator lint_on UNUSEDSIGNAL */
      uop = core_sq_dec_uop_d[slot];
      slot_is_sq[slot] = uop.valid & ((uop.op == OP_STORE) | (uop.op == OP_AMO) | (uop.op == OP_LR)
                                      | (uop.op == OP_SC) | (uop.op == OP_FENCE));
      slot_ptr[slot] = sq_ptr_add(tail_q, count, ENTRY_COUNT);
      count = count + (SQ_IDX_W + 1)'(slot_is_sq[slot]);
      sq_top_tail_d[slot] = sq_ptr_add(tail_q, count, ENTRY_COUNT);

      sq_top_alloc_d[slot].ld_valid = 1'b0;
      sq_top_alloc_d[slot].lq_idx = '0;
      sq_top_alloc_d[slot].st_valid = slot_is_sq[slot];
      sq_top_alloc_d[slot].sq_idx = slot_ptr[slot][SQ_IDX_W-1:0];

      slot_entry[slot] = '0;
      slot_entry[slot].size = uop.size;
      slot_entry[slot].amo_op = uop.amo_op;
      slot_entry[slot].rd = uop.rd;
      slot_entry[slot].rob_tag = uop.rob_tag;
      slot_entry[slot].to_stack = STACK_CACHE & ((uop.rs1 == REG_SP) | (uop.rs1 == REG_S0));
      case (uop.op)
        OP_AMO:   slot_entry[slot].kind = SQ_AMO;
        OP_LR:    slot_entry[slot].kind = SQ_LR;
        OP_SC:    slot_entry[slot].kind = SQ_SC;
        OP_FENCE: slot_entry[slot].kind = SQ_FENCE;
        default:  slot_entry[slot].kind = SQ_STORE;
      endcase
    end
    group_count = count;
  end

  assign sq_top_dec_ready_d = ready_en_q & (group_count <= (SQ_IDX_W + 1)'(ENTRIES) - occupancy);

  // A group accepted in a kill cycle is on the wrong path
  assign alloc_fire = core_sq_dec_fire_d & ~kill_any;

  // ==========================================================================
  // Entry arrays
  // ==========================================================================

  wd_sq_entry_t                  entry_q         [ENTRIES];
  wd_sq_entry_t                  entry_d         [ENTRIES];
  xlen_t                         vaddr_q         [ENTRIES];
  xlen_t                         data_q          [ENTRIES];
  wd_sq_pa_t                     pa_q            [ENTRIES];

  // ==========================================================================
  // Store pipe
  // ==========================================================================

  wd_sq_issue_wr_t               pipe_issue_e1;
  logic                          pipe_retry_take;
  sq_idx_t                       pipe_retry_idx;
  wd_sq_pipe_res_t               res_e3;
  logic            [ENTRIES-1:0] retry_vec;
  logic                          pipe_enable;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      retry_vec[entry] = entry_q[entry].retry & live[entry];
    end
  end

  wd_sq_pipe #(
      .ENTRIES(ENTRIES)
  ) u_pipe (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .sq_pipe_enable        (pipe_enable),
      .core_sq_st_issue      (core_sq_st_issue),
      .sq_core_st_issue_ready(sq_core_st_issue_ready),
      .ent_pipe_ctrl         (entry_q),
      .ent_pipe_vaddr        (vaddr_q),
      .ent_pipe_live         (live),
      .ent_pipe_retry        (retry_vec),
      .pipe_ent_issue_e1     (pipe_issue_e1),
      .pipe_ent_retry_take   (pipe_retry_take),
      .pipe_ent_retry_idx    (pipe_retry_idx),
      .pipe_ent_res_e3       (res_e3),
      .sq_dtlb_req           (sq_dtlb_req),
      .dtlb_sq_rsp           (dtlb_sq_rsp),
      .dtlb_sq_wake          (dtlb_sq_wake)
  );

  // ==========================================================================
  // E3 outcome
  // ==========================================================================

  // Entry views below read a few fields each
  /* verilator lint_off UNUSEDSIGNAL */
  wd_sq_entry_t       res_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               res_kill;
  logic               res_live;
  logic               res_ok;
  logic         [1:0] res_parts_needed;
  logic         [1:0] res_parts_after;
  logic               res_complete;
  logic               pipe_done;
  logic               res_first_data;

  // The E3 result updates its entry without this cycle's kill, because a
  // killed entry is no longer live in the next cycle and is rewritten when it
  // is allocated again. Only the resolve and data-wake valids see the kill,
  // evaluated for the result's own index.
  assign res_entry = entry_q[res_e3.idx[ENTRY_W-1:0]];
  assign res_kill = kill_any & ~kill_survives(
      res_e3.idx, head_q, cmt_q, core_sq_commit.st_count, rvt_sq_kill.flush, rvt_sq_kill.tails.sq
  );
  assign res_live = res_e3.valid & live[res_e3.idx[ENTRY_W-1:0]] & ~res_entry.done;
  assign res_ok = res_live & ~res_e3.miss & ~res_e3.fault;
  assign res_parts_needed = res_entry.split ? 2'b11 : 2'b01;
  assign res_parts_after = res_entry.pa_valid | (res_e3.part ? 2'b10 : 2'b01);
  assign res_complete = res_ok & ((res_parts_after & res_parts_needed) == res_parts_needed);
  assign pipe_done        = res_live & (res_e3.fault
                                        | (res_complete & (res_entry.kind == SQ_STORE) & ~res_e3.nc));
  assign res_first_data   = res_ok & (res_entry.kind == SQ_STORE) & ~res_e3.nc & ~res_entry.data_ready;

  // ==========================================================================
  // Oldest-uop sequencer
  // ==========================================================================

  wd_start_req_t atom_start_req;
  wd_sq_done_t   atom_done;
  logic          atom_done_kill;
  logic          atom_done_accept;
  logic          atom_perform;
  sq_idx_t       atom_perform_idx;
  wd_st_data_t   atom_data_wake;
  logic          atom_data_wake_accept;
  logic          cb_empty;
  sq_idx_t       head_idx;

  assign head_idx = head_q[SQ_IDX_W-1:0];

  // Kill of the sequencer's uop, compared for its own index rather than
  // selected from the kill mask. It reaches the sequencer state only, and
  // the completion port takes the bit found a cycle ahead.
  assign atom_done_kill = kill_any & ~kill_survives(
      atom_done.idx, head_q, cmt_q, core_sq_commit.st_count, rvt_sq_kill.flush, rvt_sq_kill.tails.sq
  );

  wd_sq_atomic #(
      .ENTRIES(ENTRIES)
  ) u_atomic (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .ent_atom_head_valid      (occupancy != '0),
      .ent_atom_head_idx        (head_idx),
      .ent_atom_head            (entry_q[head_idx[ENTRY_W-1:0]]),
      .ent_atom_head_vaddr      (vaddr_q[head_idx[ENTRY_W-1:0]]),
      .ent_atom_head_data       (data_q[head_idx[ENTRY_W-1:0]]),
      .ent_atom_head_line       (pa_q[head_idx[ENTRY_W-1:0]].line0),
      .ent_atom_live            (live),
      .ent_atom_op_kill         (atom_done_kill),
      .cb_atom_empty            (cb_empty),
      .core_sq_commit           (core_sq_commit),
      .atom_ent_start_req       (atom_start_req),
      .core_sq_start_grant      (core_sq_start_grant),
      .sq_dc_amo_req            (sq_dc_amo_req),
      .dc_sq_amo_ready          (dc_sq_amo_ready),
      .dc_sq_amo_rsp            (dc_sq_amo_rsp),
      .sq_dc_resv_clear         (sq_dc_resv_clear),
      .sq_mhu_nc_req            (sq_mhu_nc_req),
      .mhu_sq_nc_ready          (mhu_sq_nc_ready),
      .mhu_sq_nc_rsp            (mhu_sq_nc_rsp),
      .mhu_sq_wake              (mhu_sq_wake),
      .mhu_sq_mshr_free         (mhu_sq_mshr_free),
      .atom_ent_done            (atom_done),
      .ent_atom_done_accept     (atom_done_accept),
      .atom_ent_perform         (atom_perform),
      .atom_ent_perform_idx     (atom_perform_idx),
      .atom_ent_data_wake       (atom_data_wake),
      .ent_atom_data_wake_accept(atom_data_wake_accept)
  );

  // A completion held by the sequencer stops issue and retries into the
  // store pipe. The pipe's own completions then drain within its depth and
  // leave the port to the atomic, which would otherwise wait behind a stream
  // of younger stores past its snoop hold.
  assign pipe_enable = ready_en_q & ~atom_done.valid;

  // The request is only raised for the oldest uncommitted uop, which no
  // recovery can squash, so the flush input alone drops it. This keeps the
  // checkpoint row and the range compare off the port.
  always_comb begin
    sq_core_start_req       = atom_start_req;
    sq_core_start_req.valid = atom_start_req.valid & ~rvt_sq_kill.flush;
  end

  // ==========================================================================
  // Completion, learn, resolve and data wake
  // ==========================================================================

  wd_sq_move_t    move_q;
  logic           entry_free;
  wd_sq_entry_t   head_entry;
  wd_sq_outcome_t res_outcome;
  logic           head_kill;

  // Kill of the head entry, which clears the fence flag
  assign head_kill = kill_any & ~kill_survives(
      head_idx, head_q, cmt_q, core_sq_commit.st_count, rvt_sq_kill.flush, rvt_sq_kill.tails.sq
  );

  always_comb begin
    res_outcome.ok         = res_ok;
    res_outcome.kill       = res_kill;
    res_outcome.done       = pipe_done;
    res_outcome.first_data = res_first_data;
    res_outcome.kind       = res_entry.kind;
    res_outcome.rob_tag    = res_entry.rob_tag;
  end

  wd_sq_complete #(
      .ENTRIES(ENTRIES)
  ) u_complete (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .pipe_cmpl_res_e3          (res_e3),
      .ent_cmpl_outcome_e3       (res_outcome),
      .ent_cmpl_live             (live),
      .ent_cmpl_head             (head_q),
      .ent_cmpl_head_next        (head_d),
      .ent_cmpl_cmt_next         (cmt_d),
      .ent_cmpl_occupancy        (occupancy),
      .ent_cmpl_committed        (committed_count),
      .ent_cmpl_head_entry       (head_entry),
      .ent_cmpl_head_kill        (head_kill),
      .ent_cmpl_head_free        (entry_free),
      .ent_cmpl_move_valid       (move_q.valid),
      .ent_cmpl_kill_any         (kill_any),
      .cb_cmpl_empty             (cb_empty),
      .rvt_sq_ckpt_tails_next    (rvt_sq_ckpt_tails_next),
      .core_sq_recover           (core_sq_recover),
      .core_sq_flush_valid       (core_sq_flush_valid),
      .core_sq_commit            (core_sq_commit),
      .atom_cmpl_done            (atom_done),
      .cmpl_atom_done_accept     (atom_done_accept),
      .atom_cmpl_data_wake       (atom_data_wake),
      .cmpl_atom_data_wake_accept(atom_data_wake_accept),
      .sq_core_st_done           (sq_core_st_done),
      .sq_rvt_learn              (sq_rvt_learn),
      .sq_all_resolve            (sq_all_resolve),
      .sq_lq_data                (sq_lq_data)
  );

  // ==========================================================================
  // Head to commit buffer
  // ==========================================================================

  wd_sq_move_t                     move_d;
  wd_cb_fwd_t   [NUM_LD_PIPES-1:0] cb_fwd_bytes_e4;
  logic                            merge_accept;
  logic                            move_free;
  logic                            direct_free;
  sq_idx_t                         cand_idx;
  logic                            cand_part;
  logic                            cand_next;
  /* verilator lint_off UNUSEDSIGNAL */
  wd_sq_entry_t                    cand_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign move_free = move_q.valid & merge_accept & move_q.last;
  assign head_entry = entry_q[head_idx[ENTRY_W-1:0]];

  // Entries that never enter the buffer leave from the head once committed
  assign direct_free = ~move_q.valid & (committed_count != '0)
                     & ((head_entry.kind != SQ_STORE) | head_entry.nc)
                     & ((head_entry.kind != SQ_FENCE) | cb_empty);
  assign entry_free = move_free | direct_free;

  always_comb begin
    if (move_q.valid && !move_q.last) begin
      cand_idx  = move_q.idx;
      cand_part = 1'b1;
      cand_next = 1'b0;
    end else if (move_q.valid) begin
      cand_idx  = sq_idx_next(move_q.idx, ENTRY_COUNT);
      cand_part = 1'b0;
      cand_next = 1'b1;
    end else begin
      cand_idx  = head_idx;
      cand_part = 1'b0;
      cand_next = 1'b0;
    end
    cand_entry = entry_q[cand_idx[ENTRY_W-1:0]];
  end

  always_comb begin
    move_d = move_q;
    if (!move_q.valid || merge_accept) begin
      move_d.valid       = ((SQ_IDX_W + 1)'(cand_next) < committed_count)
                         & (cand_entry.kind == SQ_STORE) & ~cand_entry.nc;
      move_d.idx = cand_idx;
      move_d.merge.to_stack = cand_entry.to_stack;
      move_d.merge.data = data_q[cand_idx[ENTRY_W-1:0]];
      if (cand_part) begin
        move_d.last       = 1'b1;
        move_d.merge.line = pa_q[cand_idx[ENTRY_W-1:0]].line1;
        move_d.merge.dw   = '0;
        move_d.merge.mask = {8'b0, pa_q[cand_idx[ENTRY_W-1:0]].mask1};
      end else begin
        move_d.last       = ~cand_entry.split;
        move_d.merge.line = pa_q[cand_idx[ENTRY_W-1:0]].line0;
        move_d.merge.dw   = pa_q[cand_idx[ENTRY_W-1:0]].dw0;
        move_d.merge.mask = pa_q[cand_idx[ENTRY_W-1:0]].mask0;
      end
      move_d.merge.valid = move_d.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_q <= '0;
    end else begin
      move_q <= move_d;
    end
  end

  wd_cb #(
      .STACK_CACHE(STACK_CACHE),
      .CB_DEPTH   (CB_DEPTH)
  ) u_cb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sq_cb_merge        (move_q.merge),
      .cb_sq_merge_accept (merge_accept),
      .cb_sq_empty        (cb_empty),
      .lq_cb_fwd_req_e3   (lq_sq_fwd_req_e3),
      .cb_sq_fwd_bytes_e4 (cb_fwd_bytes_e4),
      .eau_cb_probe_d4    (eau_cb_probe_d4),
      .cb_eau_probe_hit_d4(cb_eau_probe_hit_d4),
      .cb_dc_wr_req       (cb_dc_wr_req),
      .dc_cb_wr_ready     (dc_cb_wr_ready),
      .dc_cb_wr_rsp       (dc_cb_wr_rsp),
      .cb_sc_wr_req       (cb_sc_wr_req),
      .sc_cb_wr_ready     (sc_cb_wr_ready),
      .sc_cb_wr_rsp       (sc_cb_wr_rsp),
      .mhu_cb_wake        (mhu_sq_wake),
      .mhu_cb_mshr_free   (mhu_sq_mshr_free),
      .cb_regs_buserr     (sq_regs_buserr)
  );

  // ==========================================================================
  // Pointer update
  // ==========================================================================

  assign head_d = entry_free ? sq_ptr_add(head_q, (SQ_IDX_W + 1)'(1), ENTRY_COUNT) : head_q;

  always_comb begin
    tail_d = tail_q;
    if (kill_any) begin
      tail_d = kill_tail;
    end else if (alloc_fire) begin
      tail_d = sq_ptr_add(tail_q, group_count, ENTRY_COUNT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      cmt_q  <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_d;
      cmt_q  <= cmt_d;
      tail_q <= tail_d;
    end
  end

  // ==========================================================================
  // Entry control update
  // ==========================================================================

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_d[entry] = entry_q[entry];

      if (pipe_issue_e1.valid && pipe_issue_e1.idx == SQ_IDX_W'(entry)) begin
        entry_d[entry].split = pipe_issue_e1.split;
      end

      if (res_live && res_e3.idx == SQ_IDX_W'(entry)) begin
        if (res_e3.fault) begin
          entry_d[entry].fault = 1'b1;
          entry_d[entry].done  = 1'b1;
        end else if (res_e3.miss) begin
          entry_d[entry].retry    = entry_d[entry].retry | res_e3.retry;
          entry_d[entry].tlb_wait = entry_d[entry].tlb_wait | ~res_e3.retry;
        end else begin
          entry_d[entry].pa_valid[res_e3.part] = 1'b1;
          if (!res_e3.part) begin
            entry_d[entry].nc = res_e3.nc;
          end
          if (res_first_data) begin
            entry_d[entry].data_ready = 1'b1;
          end
          if (pipe_done) begin
            entry_d[entry].done = 1'b1;
          end
        end
      end

      if (pipe_retry_take && pipe_retry_idx == SQ_IDX_W'(entry)) begin
        entry_d[entry].retry = 1'b0;
      end

      if (dtlb_sq_wake && entry_q[entry].tlb_wait) begin
        entry_d[entry].retry    = 1'b1;
        entry_d[entry].tlb_wait = 1'b0;
      end

      if (atom_perform && atom_perform_idx == SQ_IDX_W'(entry)) begin
        entry_d[entry].performed = 1'b1;
      end

      if (atom_done_accept && atom_done.idx == SQ_IDX_W'(entry)) begin
        entry_d[entry].done  = 1'b1;
        entry_d[entry].fault = atom_done.exc;
      end

      if (!keep[entry]) begin
        entry_d[entry].tlb_wait = 1'b0;
        entry_d[entry].retry    = 1'b0;
      end

      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        if (alloc_fire && slot_is_sq[slot] && slot_ptr[slot][SQ_IDX_W-1:0] == SQ_IDX_W'(entry)) begin
          entry_d[entry] = slot_entry[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        entry_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        entry_q[entry] <= entry_d[entry];
      end
    end
  end

  // ==========================================================================
  // Entry data arrays
  // ==========================================================================

  // Part 1 starts at line offset 0 and holds at most seven bytes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] part1_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  assign part1_mask = pair_mask(3'd0, res_e3.bytes);

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (pipe_issue_e1.valid && pipe_issue_e1.idx == SQ_IDX_W'(entry)) begin
        vaddr_q[entry] <= pipe_issue_e1.vaddr;
        data_q[entry]  <= pipe_issue_e1.data;
      end
      if (res_ok && res_e3.idx == SQ_IDX_W'(entry) && !res_e3.part) begin
        pa_q[entry].line0 <= res_e3.paddr[PALEN-1:LINE_OFF_W];
        pa_q[entry].dw0   <= res_e3.paddr[LINE_OFF_W-1:3];
        pa_q[entry].mask0 <= pair_mask(res_e3.paddr[2:0], res_e3.bytes);
      end
      if (res_ok && res_e3.idx == SQ_IDX_W'(entry) && res_e3.part) begin
        pa_q[entry].line1 <= res_e3.paddr[PALEN-1:LINE_OFF_W];
        pa_q[entry].mask1 <= part1_mask[7:0];
      end
    end
  end

  // ==========================================================================
  // Forwarding
  // ==========================================================================

  logic [ENTRIES-1:0] cover0;
  logic [ENTRIES-1:0] cover1;
  logic [ENTRIES-1:0] data_ready;

  // Atomics cover their bytes with no data until they perform; device
  // stores are never forwarded.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      wd_sq_entry_t state;
      /* verilator lint_on UNUSEDSIGNAL */
      logic         writes;
      state = entry_q[entry];
      writes            = live[entry] & ~state.nc & ~state.fault & ~state.performed
                        & ((state.kind == SQ_STORE) | (state.kind == SQ_AMO) | (state.kind == SQ_SC));
      cover0[entry] = writes & state.pa_valid[0];
      cover1[entry] = writes & state.pa_valid[1];
      data_ready[entry] = state.data_ready;
    end
  end

  for (genvar pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin : g_fwd
    wd_sq_fwd #(
        .ENTRIES(ENTRIES)
    ) u_fwd (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .lq_sq_fwd_req_e3(lq_sq_fwd_req_e3[pipe]),
        .sq_lq_fwd_rsp_e4(sq_lq_fwd_rsp_e4[pipe]),
        .ent_fwd_head    (head_q),
        .ent_fwd_pa      (pa_q),
        .ent_fwd_cover0  (cover0),
        .ent_fwd_cover1  (cover1),
        .ent_fwd_data    (data_q),
        .ent_fwd_ready   (data_ready),
        .cb_fwd_bytes_e4 (cb_fwd_bytes_e4[pipe])
    );
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  // A fence has no address, so it holds no early load
  logic [ENTRIES-1:0] live_addressed;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      live_addressed[entry] = live[entry] & (entry_q[entry].kind != SQ_FENCE);
    end
  end

  assign sq_eau_to_cb    = {1'b0, entry_free};
  assign sq_eau_inflight = occupancy;
  assign sq_eau_empty    = (live_addressed == '0) & cb_empty;
  assign sq_dtlb_drained = (committed_count == '0) & cb_empty;
  assign sq_lq_drained   = (committed_count == '0) & cb_empty;

endmodule
