// ============================================================================
// wd_sq_complete.sv  Store-queue completion port, resolve and data wake
// ============================================================================

module wd_sq_complete
  import wd_pkg::*;
  import wd_sq_pkg::*;
#(
    parameter int unsigned ENTRIES = SQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Store-pipe outcome
    // The entry outcome says whether the result completes or resolves
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_sq_pipe_res_t pipe_cmpl_res_e3,
    /* verilator lint_on UNUSEDSIGNAL */
    input wd_sq_outcome_t  ent_cmpl_outcome_e3,

    // Queue state
    input logic         [ENTRIES-1:0] ent_cmpl_live,
    input sq_ptr_t                    ent_cmpl_head,
    input sq_ptr_t                    ent_cmpl_head_next,
    input sq_ptr_t                    ent_cmpl_cmt_next,
    input logic         [ SQ_IDX_W:0] ent_cmpl_occupancy,
    input logic         [ SQ_IDX_W:0] ent_cmpl_committed,
    // Only the kind and ROB tag of the head entry are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_sq_entry_t               ent_cmpl_head_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       ent_cmpl_head_kill,
    input logic                       ent_cmpl_head_free,
    input logic                       ent_cmpl_move_valid,
    input logic                       ent_cmpl_kill_any,
    input logic                       cb_cmpl_empty,

    // Kill and commit
    input sq_ptr_t     [NUM_CKPTS-1:0] rvt_sq_ckpt_tails_next,
    // The branch tag is not needed, since the tails give the ages
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_recover_t                 core_sq_recover,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        core_sq_flush_valid,
    // Only the store count is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_commit_t                  core_sq_commit,
    /* verilator lint_on UNUSEDSIGNAL */

    // Oldest-uop sequencer
    input  wd_sq_done_t atom_cmpl_done,
    output logic        cmpl_atom_done_accept,
    input  wd_st_data_t atom_cmpl_data_wake,
    output logic        cmpl_atom_data_wake_accept,

    // Completion, learn, resolve and data wake
    output wd_st_done_t    sq_core_st_done,
    output wd_learn_t      sq_rvt_learn,
    output wd_st_resolve_t sq_all_resolve,
    output wd_st_data_t    sq_lq_data
);

  localparam sq_count_t ENTRY_COUNT = sq_count_t'(ENTRIES);
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  sq_idx_t head_idx;

  assign head_idx = ent_cmpl_head[SQ_IDX_W-1:0];

  // ==========================================================================
  // Store-pipe completion stages
  // ==========================================================================

  // A store-pipe completion leaves two cycles after the resolve pulse of the
  // store's last part. The load queue shows the replay of an overlapping
  // younger load by then, so the core cannot commit that load first.
  wd_sq_cmpl_t cmpl_e3;
  wd_sq_cmpl_t cmpl_stage1_q;
  wd_sq_cmpl_t cmpl_stage2_q;
  wd_sq_cmpl_t cmpl_stage2_d;

  always_comb begin
    cmpl_e3         = '0;
    cmpl_e3.valid   = ent_cmpl_outcome_e3.done;
    cmpl_e3.idx     = pipe_cmpl_res_e3.idx;
    cmpl_e3.rob_tag = ent_cmpl_outcome_e3.rob_tag;
    cmpl_e3.fault   = pipe_cmpl_res_e3.fault;
    cmpl_e3.cause   = pipe_cmpl_res_e3.cause;
    cmpl_e3.tval    = pipe_cmpl_res_e3.fault ? pipe_cmpl_res_e3.vaddr : '0;
  end

  always_comb begin
    cmpl_stage2_d       = cmpl_stage1_q;
    cmpl_stage2_d.valid = cmpl_stage1_q.valid & ent_cmpl_live[cmpl_stage1_q.idx[ENTRY_W-1:0]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmpl_stage1_q <= '0;
      cmpl_stage2_q <= '0;
    end else begin
      cmpl_stage1_q.valid <= cmpl_e3.valid;
      cmpl_stage2_q.valid <= cmpl_stage2_d.valid;
      if (cmpl_e3.valid) begin
        cmpl_stage1_q <= cmpl_e3;
      end
      if (cmpl_stage1_q.valid) begin
        cmpl_stage2_q <= cmpl_stage2_d;
      end
    end
  end

  // ==========================================================================
  // Completion kill
  // ==========================================================================

  // The kill is found a cycle ahead for the uop of completion stage 2 and
  // for the sequencer's uop, per checkpoint row and for a flush, against
  // the pointers as they will stand. A recovery then only selects a bit, so
  // the checkpoint read and the range compare stay off the completion port.
  // The sequencer's uop is loaded only when it is idle, at least two cycles
  // before it can complete, so its current index serves.
  localparam int unsigned DONE_SOURCES = 2;
  localparam int unsigned MAX_COMMIT_STORES = 4;

  sq_idx_t [DONE_SOURCES-1:0]                        done_idx_next;
  logic    [DONE_SOURCES-1:0][        NUM_CKPTS-1:0] done_row_kill_d;
  logic    [DONE_SOURCES-1:0][        NUM_CKPTS-1:0] done_row_kill_q;
  logic    [DONE_SOURCES-1:0]                        done_before_d;
  logic    [DONE_SOURCES-1:0]                        done_before_q;
  logic    [DONE_SOURCES-1:0][MAX_COMMIT_STORES-1:0] done_rank_d;
  logic    [DONE_SOURCES-1:0][MAX_COMMIT_STORES-1:0] done_rank_q;

  always_comb begin
    done_idx_next[0] = cmpl_stage1_q.valid ? cmpl_stage1_q.idx : cmpl_stage2_q.idx;
    done_idx_next[1] = atom_cmpl_done.idx;
    for (int source = 0; source < DONE_SOURCES; source++) begin
      sq_idx_t rank;
      for (int row = 0; row < NUM_CKPTS; row++) begin
        done_row_kill_d[source][row] = !sq_idx_in_range(done_idx_next[source], ent_cmpl_head_next,
                                                        rvt_sq_ckpt_tails_next[row]);
      end
      done_before_d[source] =
          sq_idx_in_range(done_idx_next[source], ent_cmpl_head_next, ent_cmpl_cmt_next);
      rank = sq_idx_offset(done_idx_next[source], ent_cmpl_cmt_next[SQ_IDX_W-1:0], ENTRY_COUNT);
      for (int place = 0; place < MAX_COMMIT_STORES; place++) begin
        done_rank_d[source][place] = rank == SQ_IDX_W'(place);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_row_kill_q <= '0;
      done_before_q   <= '0;
      done_rank_q     <= '0;
    end else begin
      done_row_kill_q <= done_row_kill_d;
      done_before_q   <= done_before_d;
      done_rank_q     <= done_rank_d;
    end
  end

  // recovery select and flush keep
  logic [        NUM_CKPTS-1:0] done_recover_select;
  logic [MAX_COMMIT_STORES-1:0] done_commit_select;
  logic [     DONE_SOURCES-1:0] done_kill;

  always_comb begin
    for (int row = 0; row < NUM_CKPTS; row++) begin
      done_recover_select[row] = core_sq_recover.ckpt_id == ckpt_id_t'(row);
    end
    for (int place = 0; place < MAX_COMMIT_STORES; place++) begin
      done_commit_select[place] = core_sq_commit.st_count > 3'(place);
    end
    for (int source = 0; source < DONE_SOURCES; source++) begin
      if (core_sq_flush_valid) begin
        done_kill[source] = !done_before_q[source]
                         && !(|(done_rank_q[source] & done_commit_select));
      end else begin
        done_kill[source] = core_sq_recover.valid
                         && (|(done_row_kill_q[source] & done_recover_select));
      end
    end
  end

  // ==========================================================================
  // Port arbitration
  // ==========================================================================

  logic cmpl_keep;
  logic cmpl_pending;
  logic atom_done_drop;

  // The port is arbitrated without the kill, so a completion killed in this
  // cycle leaves the port idle.
  assign cmpl_keep = ent_cmpl_live[cmpl_stage2_q.idx[ENTRY_W-1:0]] & ~done_kill[0];
  assign atom_done_drop = done_kill[1];
  assign cmpl_pending = cmpl_stage2_q.valid & ent_cmpl_live[cmpl_stage2_q.idx[ENTRY_W-1:0]];

  // The store pipe owns the completion port; the sequencer waits for a gap
  assign cmpl_atom_done_accept = atom_cmpl_done.valid & ~cmpl_pending;
  assign cmpl_atom_data_wake_accept = atom_cmpl_data_wake.valid & ~ent_cmpl_outcome_e3.first_data;

  // ==========================================================================
  // Fence completion
  // ==========================================================================

  // A fence completes at the head once every older store is in a cache, and
  // the core commits it only after that, so no younger load commits early
  logic fence_done_q;
  logic fence_ready;
  logic fence_done;

  assign fence_ready = (ent_cmpl_occupancy != '0) & (ent_cmpl_committed == '0)
                     & (ent_cmpl_head_entry.kind == SQ_FENCE) & cb_cmpl_empty & ~ent_cmpl_move_valid
                     & ~fence_done_q & ~cmpl_pending & ~atom_cmpl_done.valid;
  assign fence_done = fence_ready & ~ent_cmpl_kill_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_done_q <= 1'b0;
    end else if (ent_cmpl_head_free || ent_cmpl_head_kill) begin
      fence_done_q <= 1'b0;
    end else if (fence_done) begin
      fence_done_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Completion and learn
  // ==========================================================================

  // Sources are chosen without the kill, which only drops the valid
  always_comb begin
    sq_core_st_done = '0;
    sq_rvt_learn    = '0;
    if (cmpl_pending) begin
      sq_core_st_done.valid   = cmpl_keep;
      sq_core_st_done.rob_tag = cmpl_stage2_q.rob_tag;
      sq_core_st_done.sq_idx  = cmpl_stage2_q.idx;
      sq_core_st_done.exc     = cmpl_stage2_q.fault;
      sq_core_st_done.cause   = cmpl_stage2_q.cause;
      sq_core_st_done.tval    = cmpl_stage2_q.tval;
    end else if (fence_ready) begin
      sq_core_st_done.valid   = ~ent_cmpl_kill_any;
      sq_core_st_done.rob_tag = ent_cmpl_head_entry.rob_tag;
      sq_core_st_done.sq_idx  = head_idx;
    end else if (cmpl_atom_done_accept) begin
      sq_core_st_done.valid = ~atom_done_drop;
      sq_core_st_done.rob_tag = atom_cmpl_done.rob_tag;
      sq_core_st_done.sq_idx = atom_cmpl_done.idx;
      sq_core_st_done.has_data = atom_cmpl_done.has_data & ~atom_cmpl_done.exc;
      sq_core_st_done.data = atom_cmpl_done.has_data ? atom_cmpl_done.data : '0;
      sq_core_st_done.exc = atom_cmpl_done.exc;
      sq_core_st_done.cause = atom_cmpl_done.cause;
      sq_core_st_done.tval = atom_cmpl_done.exc ? atom_cmpl_done.tval : '0;
      sq_rvt_learn.valid       = atom_cmpl_done.has_data & ~atom_cmpl_done.exc
                               & (atom_cmpl_done.rd != '0) & ~atom_done_drop;
      sq_rvt_learn.rob_tag = atom_cmpl_done.rob_tag;
      sq_rvt_learn.rd = atom_cmpl_done.rd;
      sq_rvt_learn.value = atom_cmpl_done.data;
    end
  end

  // ==========================================================================
  // Resolve and data wake
  // ==========================================================================

  always_comb begin
    sq_all_resolve = '0;
    sq_all_resolve.valid = ent_cmpl_outcome_e3.ok & ~ent_cmpl_outcome_e3.kill
                         & (ent_cmpl_outcome_e3.kind != SQ_LR);
    sq_all_resolve.order_valid = ent_cmpl_outcome_e3.ok & (ent_cmpl_outcome_e3.kind != SQ_LR);
    sq_all_resolve.sq_idx = pipe_cmpl_res_e3.idx;
    sq_all_resolve.sq_ptr = {
      (pipe_cmpl_res_e3.idx >= head_idx) ? ent_cmpl_head[SQ_IDX_W] : ~ent_cmpl_head[SQ_IDX_W],
      pipe_cmpl_res_e3.idx
    };
    sq_all_resolve.paddr = pipe_cmpl_res_e3.paddr;
    sq_all_resolve.bytes = pipe_cmpl_res_e3.bytes;
  end

  // The data wake is sent without this cycle's kill. Only loads younger than
  // the store wait for its data, and a kill of the store squashes them in the
  // same cycle, so the checkpoint row stays off the load pipes' E4 outcome.
  always_comb begin
    if (ent_cmpl_outcome_e3.first_data) begin
      sq_lq_data.valid  = 1'b1;
      sq_lq_data.sq_idx = pipe_cmpl_res_e3.idx;
    end else begin
      sq_lq_data = atom_cmpl_data_wake;
    end
  end

endmodule
