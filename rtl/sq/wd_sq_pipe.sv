// ============================================================================
// wd_sq_pipe.sv  Store address pipe, E1 to E3
// ============================================================================

module wd_sq_pipe
  import wd_pkg::*;
  import wd_sq_pkg::*;
#(
    parameter int unsigned ENTRIES = SQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue
    input  logic         sq_pipe_enable,
    input  wd_st_issue_t core_sq_st_issue,
    output logic         sq_core_st_issue_ready,

    // Entry view
    input wd_sq_entry_t               ent_pipe_ctrl [ENTRIES],
    input xlen_t                      ent_pipe_vaddr[ENTRIES],
    input logic         [ENTRIES-1:0] ent_pipe_live,
    input logic         [ENTRIES-1:0] ent_pipe_retry,

    // Entry updates
    output wd_sq_issue_wr_t pipe_ent_issue_e1,
    output logic            pipe_ent_retry_take,
    output sq_idx_t         pipe_ent_retry_idx,
    output wd_sq_pipe_res_t pipe_ent_res_e3,

    // Translation
    output wd_dtlb_req_t sq_dtlb_req,
    input  wd_dtlb_rsp_t dtlb_sq_rsp,
    input  logic         dtlb_sq_wake
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  // ==========================================================================
  // Stage registers
  // ==========================================================================

  wd_sq_stage_t e2_q;
  wd_sq_stage_t e2_d;
  // E3 has no second part to start
  /* verilator lint_off UNUSEDSIGNAL */
  wd_sq_stage_t e3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wd_sq_stage_t e3_d;

  logic         slot_busy;
  logic         retry_any;
  logic         issue_fire_e1;

  // A split store holds the E1 slot for its second part
  assign slot_busy              = e2_q.valid & e2_q.then_part1;
  assign retry_any              = |ent_pipe_retry;
  assign sq_core_st_issue_ready = sq_pipe_enable & ~retry_any & ~slot_busy;
  assign issue_fire_e1          = core_sq_st_issue.valid & sq_core_st_issue_ready;

  // ==========================================================================
  // E1 address add
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  wd_sq_entry_t       issue_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  xlen_t              issue_vaddr;
  logic         [3:0] issue_size_bytes;
  logic         [6:0] issue_end;
  logic               issue_cross;
  logic         [3:0] issue_bytes0;
  logic         [2:0] issue_low_mask;

  assign issue_entry = ent_pipe_ctrl[core_sq_st_issue.sq_idx[ENTRY_W-1:0]];
  assign issue_vaddr      = core_sq_st_issue.base + {{(XLEN - IMM_W){core_sq_st_issue.imm[IMM_W-1]}},
                                                     core_sq_st_issue.imm};
  assign issue_size_bytes = size_bytes(issue_entry.size);
  assign issue_end = {1'b0, issue_vaddr[5:0]} + {3'b0, issue_size_bytes};
  assign issue_cross = issue_end > 7'd64;
  assign issue_bytes0 = issue_cross ? 4'(7'd64 - {1'b0, issue_vaddr[5:0]}) : issue_size_bytes;
  assign issue_low_mask = issue_size_bytes[2:0] - 3'd1;

  assign pipe_ent_issue_e1.valid = issue_fire_e1 & ent_pipe_live[core_sq_st_issue.sq_idx[ENTRY_W-1:0]];
  assign pipe_ent_issue_e1.idx = core_sq_st_issue.sq_idx;
  assign pipe_ent_issue_e1.vaddr = issue_vaddr;
  assign pipe_ent_issue_e1.data = rotate_to_lane(core_sq_st_issue.data, issue_vaddr[2:0]);
  assign pipe_ent_issue_e1.split = issue_cross & (issue_entry.kind == SQ_STORE);

  // ==========================================================================
  // Retry pick
  // ==========================================================================

  logic         [6:0] retry_pick;
  sq_idx_t            retry_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  wd_sq_entry_t       retry_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  xlen_t              retry_vaddr;
  logic         [3:0] retry_size_bytes;
  logic         [6:0] retry_end;
  logic         [3:0] retry_bytes0;
  logic               retry_part;
  logic         [2:0] retry_low_mask;

  assign retry_pick = lowest_set64(64'(ent_pipe_retry));
  assign retry_idx = retry_pick[SQ_IDX_W-1:0];
  assign pipe_ent_retry_take = sq_pipe_enable & retry_pick[6] & ~slot_busy & ~issue_fire_e1;
  assign pipe_ent_retry_idx = retry_idx;

  assign retry_entry = ent_pipe_ctrl[retry_idx[ENTRY_W-1:0]];
  assign retry_vaddr = ent_pipe_vaddr[retry_idx[ENTRY_W-1:0]];
  assign retry_size_bytes = size_bytes(retry_entry.size);
  assign retry_end = {1'b0, retry_vaddr[5:0]} + {3'b0, retry_size_bytes};
  assign retry_bytes0 = retry_entry.split ? 4'(7'd64 - {1'b0, retry_vaddr[5:0]}) : retry_size_bytes;
  assign retry_part = retry_entry.pa_valid[0];
  assign retry_low_mask = retry_size_bytes[2:0] - 3'd1;

  // ==========================================================================
  // E2 next: second part, new issue or retry
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  wd_sq_entry_t e2_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] e2_size_bytes;

  assign e2_entry      = ent_pipe_ctrl[e2_q.idx[ENTRY_W-1:0]];
  assign e2_size_bytes = size_bytes(e2_entry.size);

  always_comb begin
    e2_d = '0;
    if (slot_busy) begin
      e2_d.valid      = ent_pipe_live[e2_q.idx[ENTRY_W-1:0]];
      e2_d.idx        = e2_q.idx;
      e2_d.part       = 1'b1;
      e2_d.then_part1 = 1'b0;
      e2_d.kind       = e2_q.kind;
      e2_d.misaligned = e2_q.misaligned;
      e2_d.vaddr      = {e2_q.vaddr[XLEN-1:LINE_OFF_W] + 1'b1, {LINE_OFF_W{1'b0}}};
      e2_d.bytes      = e2_size_bytes - e2_q.bytes;
    end else if (issue_fire_e1) begin
      e2_d.valid      = ent_pipe_live[core_sq_st_issue.sq_idx[ENTRY_W-1:0]];
      e2_d.idx        = core_sq_st_issue.sq_idx;
      e2_d.part       = 1'b0;
      e2_d.then_part1 = issue_cross & (issue_entry.kind == SQ_STORE);
      e2_d.kind       = issue_entry.kind;
      e2_d.misaligned = |(issue_vaddr[2:0] & issue_low_mask);
      e2_d.vaddr      = issue_vaddr;
      e2_d.bytes      = issue_bytes0;
    end else if (pipe_ent_retry_take) begin
      e2_d.valid      = 1'b1;
      e2_d.idx        = retry_idx;
      e2_d.part       = retry_part;
      e2_d.then_part1 = ~retry_part & retry_entry.split & ~retry_entry.pa_valid[1];
      e2_d.kind       = retry_entry.kind;
      e2_d.misaligned = |(retry_vaddr[2:0] & retry_low_mask);
      if (retry_part) begin
        e2_d.vaddr = {retry_vaddr[XLEN-1:LINE_OFF_W] + 1'b1, {LINE_OFF_W{1'b0}}};
        e2_d.bytes = 4'(retry_end - 7'd64);
      end else begin
        e2_d.vaddr = retry_vaddr;
        e2_d.bytes = retry_bytes0;
      end
    end
  end

  // ==========================================================================
  // E2 DTLB lookup
  // ==========================================================================

  logic e2_atomic;

  assign e2_atomic = (e2_q.kind == SQ_AMO) | (e2_q.kind == SQ_LR) | (e2_q.kind == SQ_SC);

  // Misaligned atomics fault at E3 without a lookup. A stage whose entry
  // was killed in the previous cycle is dropped here and at E3.
  logic e2_live;

  assign e2_live              = e2_q.valid & ent_pipe_live[e2_q.idx[ENTRY_W-1:0]];
  assign sq_dtlb_req.valid    = e2_live & ~(e2_atomic & e2_q.misaligned);
  assign sq_dtlb_req.vaddr    = e2_q.vaddr;
  assign sq_dtlb_req.is_store = e2_q.kind != SQ_LR;

  always_comb begin
    e3_d           = e2_q;
    e3_d.valid     = e2_live;
    e3_d.wake_seen = dtlb_sq_wake;
  end

  // ==========================================================================
  // E3 outcome
  // ==========================================================================

  logic    e3_atomic;
  logic    e3_is_lr;
  wd_exc_e cause_page;
  wd_exc_e cause_access;
  wd_exc_e cause_misaligned;

  assign e3_atomic        = (e3_q.kind == SQ_AMO) | (e3_q.kind == SQ_LR) | (e3_q.kind == SQ_SC);
  assign e3_is_lr         = e3_q.kind == SQ_LR;
  assign cause_page       = e3_is_lr ? EXC_LD_PAGE : EXC_ST_PAGE;
  assign cause_access     = e3_is_lr ? EXC_LD_ACCESS : EXC_ST_ACCESS;
  assign cause_misaligned = e3_is_lr ? EXC_LD_MISALIGNED : EXC_ST_MISALIGNED;

  always_comb begin
    pipe_ent_res_e3       = '0;
    // The store queue drops a result whose entry is no longer live
    pipe_ent_res_e3.valid = e3_q.valid;
    pipe_ent_res_e3.idx   = e3_q.idx;
    pipe_ent_res_e3.part  = e3_q.part;
    pipe_ent_res_e3.vaddr = e3_q.vaddr;
    pipe_ent_res_e3.paddr = dtlb_sq_rsp.paddr;
    pipe_ent_res_e3.nc    = dtlb_sq_rsp.noncache;
    pipe_ent_res_e3.bytes = e3_q.bytes;
    pipe_ent_res_e3.cause = cause_access;
    if (e3_atomic & e3_q.misaligned) begin
      pipe_ent_res_e3.fault = 1'b1;
      pipe_ent_res_e3.cause = cause_misaligned;
    end else if (!dtlb_sq_rsp.valid || !dtlb_sq_rsp.hit) begin
      // A walk that ended near the lookup may have been missed, so retry at once
      pipe_ent_res_e3.miss  = 1'b1;
      pipe_ent_res_e3.retry = e3_q.wake_seen | dtlb_sq_wake | ~dtlb_sq_rsp.valid;
    end else if (dtlb_sq_rsp.page_fault) begin
      pipe_ent_res_e3.fault = 1'b1;
      pipe_ent_res_e3.cause = cause_page;
    end else if (dtlb_sq_rsp.access_fault) begin
      pipe_ent_res_e3.fault = 1'b1;
      pipe_ent_res_e3.cause = cause_access;
    end else if (dtlb_sq_rsp.noncache && (e3_atomic || e3_q.misaligned)) begin
      // Device memory takes naturally aligned plain stores only
      pipe_ent_res_e3.fault = 1'b1;
      pipe_ent_res_e3.cause = cause_access;
    end
  end

  // ==========================================================================
  // Stage flops
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_q <= '0;
      e3_q <= '0;
    end else begin
      e2_q <= e2_d;
      e3_q <= e3_d;
    end
  end

endmodule
