// ============================================================================
// wd_sq_atomic.sv  Oldest-uop sequencer for atomics and device stores
// ============================================================================

module wd_sq_atomic
  import wd_pkg::*;
  import wd_sq_pkg::*;
#(
    parameter int unsigned ENTRIES = SQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Store-queue head
    input logic                       ent_atom_head_valid,
    input sq_idx_t                    ent_atom_head_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_sq_entry_t               ent_atom_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input xlen_t                      ent_atom_head_vaddr,
    input xlen_t                      ent_atom_head_data,
    input line_addr_t                 ent_atom_head_line,
    input logic         [ENTRIES-1:0] ent_atom_live,
    input logic                       ent_atom_op_kill,
    input logic                       cb_atom_empty,

    // Core
    // Only the oldest tag is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wd_commit_t    core_sq_commit,
    /* verilator lint_on UNUSEDSIGNAL */
    output wd_start_req_t atom_ent_start_req,
    input  logic          core_sq_start_grant,

    // Data cache
    output wd_amo_req_t sq_dc_amo_req,
    input  logic        dc_sq_amo_ready,
    input  wd_amo_rsp_t dc_sq_amo_rsp,
    output logic        sq_dc_resv_clear,

    // Device stores and miss handling
    output wd_nc_req_t    sq_mhu_nc_req,
    input  logic          mhu_sq_nc_ready,
    // Device stores return no data
    /* verilator lint_off UNUSEDSIGNAL */
    input  wd_nc_rsp_t    mhu_sq_nc_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wd_mshr_wake_t mhu_sq_wake,
    input  logic          mhu_sq_mshr_free,

    // Completion
    output wd_sq_done_t atom_ent_done,
    input  logic        ent_atom_done_accept,
    output logic        atom_ent_perform,
    output sq_idx_t     atom_ent_perform_idx,
    output wd_st_data_t atom_ent_data_wake,
    input  logic        ent_atom_data_wake_accept
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  // ==========================================================================
  // States
  // ==========================================================================

  typedef enum logic [3:0] {
    ST_IDLE      = 4'd0,
    ST_START     = 4'd1,
    ST_SEND      = 4'd2,
    ST_WAIT_RSP  = 4'd3,
    ST_WAIT_WAKE = 4'd4,
    ST_WAIT_FREE = 4'd5,
    ST_NC_SEND   = 4'd6,
    ST_NC_WAIT   = 4'd7,
    ST_DONE      = 4'd8
  } atom_state_e;

  typedef struct packed {
    sq_idx_t     idx;
    wd_sq_kind_e kind;
    wd_size_e    size;
    wd_amo_e     amo_op;
    gpr_t        rd;
    rob_tag_t    rob_tag;
    xlen_t       vaddr;
    paddr_t      paddr;
    xlen_t       wdata;
  } atom_op_t;

  atom_state_e       state_q;
  atom_state_e       state_d;
  atom_op_t          op_q;
  logic              squashed_q;
  mshr_idx_t         mshr_q;
  logic              has_data_q;
  xlen_t             result_q;
  logic              exc_q;
  wd_exc_e           cause_q;

  // ==========================================================================
  // Head checks
  // ==========================================================================

  logic        [1:0] parts_needed;
  logic              head_resolved;
  logic              head_atomic;
  logic              head_device;
  logic              head_oldest;
  logic              start_ok;

  assign parts_needed = ent_atom_head.split ? 2'b11 : 2'b01;
  assign head_resolved = (ent_atom_head.pa_valid & parts_needed) == parts_needed;
  assign head_atomic   = (ent_atom_head.kind == SQ_AMO) | (ent_atom_head.kind == SQ_LR)
                       | (ent_atom_head.kind == SQ_SC);
  assign head_device = (ent_atom_head.kind == SQ_STORE) & ent_atom_head.nc;
  assign head_oldest   = core_sq_commit.oldest_valid
                       & (core_sq_commit.oldest_tag == ent_atom_head.rob_tag);

  // Every older store must have left the store queue and the commit buffer
  assign start_ok = (state_q == ST_IDLE) & ent_atom_head_valid & ~ent_atom_head.done
                  & ~ent_atom_head.fault & (head_atomic | head_device) & head_resolved
                  & cb_atom_empty & head_oldest;

  // ==========================================================================
  // Squash of the current uop
  // ==========================================================================

  // The kill of this cycle ends the sequence. It stays off the start,
  // perform and completion strobes, which the store queue gates on its own,
  // so that the late kill meets its ports through one gate. The perform and
  // completion strobes update the entry array and see the entry no longer
  // live in the next cycle.
  logic op_live;
  logic op_keep;

  assign op_live = ent_atom_live[op_q.idx[ENTRY_W-1:0]] & ~squashed_q;
  assign op_keep = op_live & ~ent_atom_op_kill;

  // ==========================================================================
  // Response decode
  // ==========================================================================

  logic    wake_hit;
  logic    wake_error;
  logic    is_lr;
  wd_exc_e cause_access;
  xlen_t   amo_result;

  assign wake_hit     = mhu_sq_wake.valid & (mhu_sq_wake.mshr == mshr_q);
  assign wake_error   = mhu_sq_wake.error;
  assign is_lr        = op_q.kind == SQ_LR;
  assign cause_access = is_lr ? EXC_LD_ACCESS : EXC_ST_ACCESS;

  always_comb begin
    if (op_q.kind == SQ_SC) begin
      amo_result = {{(XLEN - 1) {1'b0}}, dc_sq_amo_rsp.sc_fail};
    end else if (op_q.size == SIZE_W) begin
      amo_result = {{(XLEN - 32) {dc_sq_amo_rsp.rdata[31]}}, dc_sq_amo_rsp.rdata[31:0]};
    end else begin
      amo_result = dc_sq_amo_rsp.rdata;
    end
  end

  // A miss can merge into an MSHR that ends in the same or the previous
  // cycle, so the response also checks the wake seen one cycle earlier. That
  // MSHR may have been reused since, so an earlier wake only retries.
  logic      wake_valid_q;
  mshr_idx_t wake_mshr_q;
  logic      free_q;
  logic      rsp_woken;
  logic      rsp_wake_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_valid_q <= 1'b0;
      wake_mshr_q <= '0;
      free_q <= 1'b0;
    end else begin
      wake_valid_q <= mhu_sq_wake.valid;
      wake_mshr_q <= mhu_sq_wake.mshr;
      free_q <= mhu_sq_mshr_free;
    end
  end

  assign rsp_woken      = (mhu_sq_wake.valid & (mhu_sq_wake.mshr == dc_sq_amo_rsp.mshr))
                        | (wake_valid_q & (wake_mshr_q == dc_sq_amo_rsp.mshr));
  assign rsp_wake_error = mhu_sq_wake.valid & (mhu_sq_wake.mshr == dc_sq_amo_rsp.mshr)
                        & mhu_sq_wake.error;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic finish_ok;
  logic finish_fault;

  always_comb begin
    state_d      = state_q;
    finish_ok    = 1'b0;
    finish_fault = 1'b0;
    case (state_q)
      ST_IDLE: begin
        if (start_ok) begin
          state_d = ST_START;
        end
      end
      ST_START: begin
        if (!op_keep) begin
          state_d = ST_IDLE;
        end else if (core_sq_start_grant) begin
          state_d = (op_q.kind == SQ_STORE) ? ST_NC_SEND : ST_SEND;
        end
      end
      ST_SEND: begin
        if (dc_sq_amo_ready) begin
          state_d = ST_WAIT_RSP;
        end
      end
      ST_WAIT_RSP: begin
        if (dc_sq_amo_rsp.valid) begin
          if (dc_sq_amo_rsp.done) begin
            finish_ok = 1'b1;
            state_d   = ST_DONE;
          end else if (dc_sq_amo_rsp.miss_accepted) begin
            if (rsp_wake_error) begin
              finish_fault = 1'b1;
              state_d      = ST_DONE;
            end else if (rsp_woken) begin
              state_d = ST_SEND;
            end else begin
              state_d = ST_WAIT_WAKE;
            end
          end else if (mhu_sq_mshr_free || free_q) begin
            state_d = ST_SEND;
          end else begin
            state_d = ST_WAIT_FREE;
          end
        end
      end
      ST_WAIT_WAKE: begin
        if (wake_hit) begin
          if (wake_error) begin
            finish_fault = 1'b1;
            state_d      = ST_DONE;
          end else begin
            state_d = ST_SEND;
          end
        end
      end
      ST_WAIT_FREE: begin
        if (mhu_sq_mshr_free) begin
          state_d = ST_SEND;
        end
      end
      ST_NC_SEND: begin
        if (mhu_sq_nc_ready) begin
          state_d = ST_NC_WAIT;
        end
      end
      ST_NC_WAIT: begin
        if (mhu_sq_nc_rsp.valid && !mhu_sq_nc_rsp.to_lq) begin
          finish_fault = mhu_sq_nc_rsp.error;
          state_d      = ST_DONE;
        end
      end
      ST_DONE: begin
        if (!op_keep || ent_atom_done_accept) begin
          state_d = ST_IDLE;
        end
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ST_IDLE;
      squashed_q <= 1'b0;
      mshr_q     <= '0;
      has_data_q <= 1'b0;
      exc_q      <= 1'b0;
      cause_q    <= EXC_ST_ACCESS;
      op_q       <= '0;
      result_q   <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == ST_IDLE) begin
        squashed_q <= 1'b0;
        has_data_q <= 1'b0;
        exc_q      <= 1'b0;
        if (start_ok) begin
          op_q.idx     <= ent_atom_head_idx;
          op_q.kind    <= ent_atom_head.kind;
          op_q.size    <= ent_atom_head.size;
          op_q.amo_op  <= ent_atom_head.amo_op;
          op_q.rd      <= ent_atom_head.rd;
          op_q.rob_tag <= ent_atom_head.rob_tag;
          op_q.vaddr   <= ent_atom_head_vaddr;
          op_q.paddr   <= {ent_atom_head_line, ent_atom_head_vaddr[LINE_OFF_W-1:0]};
          op_q.wdata   <= rotate_from_lane(ent_atom_head_data, ent_atom_head_vaddr[2:0]);
        end
      end else if (!op_keep) begin
        // A squash after the grant breaks the start contract. Finish quietly.
        squashed_q <= 1'b1;
      end
      if (state_q == ST_WAIT_RSP && dc_sq_amo_rsp.valid && dc_sq_amo_rsp.miss_accepted) begin
        mshr_q <= dc_sq_amo_rsp.mshr;
      end
      if (finish_ok) begin
        has_data_q <= 1'b1;
        result_q   <= amo_result;
      end
      if (finish_fault) begin
        exc_q   <= 1'b1;
        cause_q <= cause_access;
      end
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  assign atom_ent_start_req.valid = (state_q == ST_START) & op_live;
  assign atom_ent_start_req.rob_tag = op_q.rob_tag;

  assign sq_dc_amo_req.valid = state_q == ST_SEND;
  assign sq_dc_amo_req.paddr = op_q.paddr;
  assign sq_dc_amo_req.size = op_q.size;
  assign sq_dc_amo_req.amo_op = op_q.amo_op;
  assign sq_dc_amo_req.is_lr = op_q.kind == SQ_LR;
  assign sq_dc_amo_req.is_sc = op_q.kind == SQ_SC;
  assign sq_dc_amo_req.wdata = op_q.wdata;

  assign sq_mhu_nc_req.valid = state_q == ST_NC_SEND;
  assign sq_mhu_nc_req.from_lq = 1'b0;
  assign sq_mhu_nc_req.paddr = op_q.paddr;
  assign sq_mhu_nc_req.write = 1'b1;
  assign sq_mhu_nc_req.size = op_q.size;
  assign sq_mhu_nc_req.wdata = op_q.wdata;

  // ==========================================================================
  // Reservation clear
  // ==========================================================================

  // An atomic failed by the L2 writes nothing and drops any LR reservation.
  // The clear is registered, and the core takes the fault before any younger
  // SC can start.
  logic resv_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_clear_q <= 1'b0;
    end else begin
      resv_clear_q <= finish_fault & (op_q.kind != SQ_STORE);
    end
  end

  assign sq_dc_resv_clear = resv_clear_q;

  // ==========================================================================
  // Completion
  // ==========================================================================

  assign atom_ent_done.valid = (state_q == ST_DONE) & op_live;
  assign atom_ent_done.idx = op_q.idx;
  assign atom_ent_done.rob_tag = op_q.rob_tag;
  assign atom_ent_done.rd = op_q.rd;
  assign atom_ent_done.has_data = has_data_q;
  assign atom_ent_done.data = result_q;
  assign atom_ent_done.exc = exc_q;
  assign atom_ent_done.cause = cause_q;
  assign atom_ent_done.tval = op_q.vaddr;

  // Atomics stop covering their bytes when they perform
  assign atom_ent_perform = (finish_ok | finish_fault) & (op_q.kind != SQ_STORE) & op_live;
  assign atom_ent_perform_idx = op_q.idx;

  // ==========================================================================
  // Data wake for loads that waited on an atomic
  // ==========================================================================

  // A search in the perform cycle still reports the wait in the next one,
  // so the wake goes out two cycles after the perform.
  wd_st_data_t wake_stage0_q;
  wd_st_data_t wake_stage1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_stage0_q <= '0;
      wake_stage1_q <= '0;
    end else begin
      wake_stage0_q.valid  <= atom_ent_perform & ~ent_atom_op_kill;
      wake_stage0_q.sq_idx <= atom_ent_perform_idx;
      if (wake_stage0_q.valid) begin
        wake_stage1_q <= wake_stage0_q;
      end else if (ent_atom_data_wake_accept) begin
        wake_stage1_q.valid <= 1'b0;
      end
    end
  end

  assign atom_ent_data_wake = wake_stage1_q;

endmodule
