// ============================================================================
// wd_lq_nc.sv  Non-cacheable load sequencer at the queue head
// ============================================================================

// Entry and port structs are read field by field
/* verilator lint_off UNUSEDSIGNAL */
module wd_lq_nc
  import wd_pkg::*;
  import wd_lq_pkg::*;
#(
    parameter int unsigned ENTRIES = LQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    input wd_lq_static_t [ENTRIES-1:0] lq_nc_static,
    input wd_lq_ctrl_t   [ENTRIES-1:0] lq_nc_ctrl,
    input wd_lq_data_t   [ENTRIES-1:0] lq_nc_data,
    input lq_ptr_t                     lq_nc_head,
    input logic          [ENTRIES-1:0] lq_nc_kill,
    input logic                        lq_nc_flush,
    input wd_commit_t                  core_nc_commit,
    input logic                        sq_nc_drained,

    output wd_start_req_t nc_core_start_req,
    input  logic          core_nc_start_grant,
    output wd_nc_req_t    nc_mhu_req,
    input  logic          mhu_nc_ready,
    input  wd_nc_rsp_t    mhu_nc_rsp,

    output logic    nc_lq_finish,
    output lq_idx_t nc_lq_idx,
    output logic    nc_lq_waiting
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef logic [ENTRY_W-1:0] entry_t;

  function automatic entry_t entry_of(lq_idx_t idx);
    return idx[ENTRY_W-1:0];
  endfunction

  typedef enum logic [1:0] {
    NC_IDLE  = 2'd0,
    NC_START = 2'd1,
    NC_SEND  = 2'd2,
    NC_WAIT  = 2'd3
  } wd_lq_nc_e;

  wd_lq_nc_e nc_state_q;
  wd_lq_nc_e nc_state_d;
  lq_idx_t   nc_idx_q;
  paddr_t    nc_paddr_q;
  wd_size_e  nc_size_q;
  logic      nc_live_q;
  logic      nc_live_d;
  logic      nc_candidate;
  entry_t    head_idx;

  // The oldest load is at the head. Stores committed in this cycle are not
  // yet counted by the store queue, so they hold the start for a cycle.
  assign head_idx = lq_nc_head[ENTRY_W-1:0];
  assign nc_candidate = lq_nc_ctrl[head_idx].valid && lq_nc_ctrl[head_idx].state == ST_NC
                     && core_nc_commit.oldest_valid
                     && core_nc_commit.oldest_tag == lq_nc_static[head_idx].rob_tag
                     && sq_nc_drained && core_nc_commit.st_count == '0
                     && !lq_nc_kill[head_idx];

  always_comb begin
    nc_state_d = nc_state_q;
    nc_live_d = nc_live_q && !lq_nc_kill[entry_of(nc_idx_q)];
    nc_lq_finish = 1'b0;
    unique case (nc_state_q)
      NC_IDLE: begin
        if (nc_candidate) begin
          nc_state_d = NC_START;
          nc_live_d  = 1'b1;
        end
      end
      NC_START: begin
        if (lq_nc_kill[entry_of(nc_idx_q)]) begin
          nc_state_d = NC_IDLE;
        end else if (core_nc_start_grant) begin
          nc_state_d = NC_SEND;
        end
      end
      // A request once raised is held until taken, even if its load is
      // squashed, because the port has no way to withdraw it.
      NC_SEND: begin
        if (mhu_nc_ready) begin
          nc_state_d = NC_WAIT;
        end
      end
      NC_WAIT: begin
        // a flushed load's response is still taken, and dropped (no recovery)
        if (mhu_nc_rsp.valid && mhu_nc_rsp.to_lq) begin
          nc_state_d   = NC_IDLE;
          nc_lq_finish = nc_live_q && !lq_nc_flush;
        end
      end
      default: nc_state_d = NC_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nc_state_q <= NC_IDLE;
      nc_live_q  <= 1'b0;
    end else begin
      nc_state_q <= nc_state_d;
      nc_live_q  <= nc_live_d;
    end
  end

  // The request is copied out of the entry, which may be reused while a
  // squashed load's request is still held on the port.
  always_ff @(posedge clk_i) begin
    if (nc_state_q == NC_IDLE && nc_candidate) begin
      nc_idx_q   <= lq_idx_t'(head_idx);
      nc_paddr_q <= lq_nc_data[head_idx].paddr;
      nc_size_q  <= lq_nc_static[head_idx].size;
    end
  end

  // The load was the oldest uncommitted uop when it was taken, and a recovery
  // squashes only uops younger than a branch uncommitted at the start of its
  // cycle, so no recovery squashes the load from its request to its response.
  // Only the flush gates the port and the finish. The kill mask, which needs
  // the checkpoint row, reaches the state flops alone.
  always_comb begin
    nc_core_start_req         = '0;
    nc_core_start_req.valid   = nc_state_q == NC_START && !lq_nc_flush;
    nc_core_start_req.rob_tag = lq_nc_static[entry_of(nc_idx_q)].rob_tag;

    nc_mhu_req                = '0;
    nc_mhu_req.valid          = nc_state_q == NC_SEND;
    nc_mhu_req.from_lq        = 1'b1;
    nc_mhu_req.paddr          = nc_paddr_q;
    nc_mhu_req.write          = 1'b0;
    nc_mhu_req.size           = nc_size_q;
  end

  assign nc_lq_idx     = nc_idx_q;
  assign nc_lq_waiting = nc_state_q == NC_WAIT;

endmodule
