// ============================================================================
// wd_lq_settle.sv  Load-queue miss waiters and settled entries
// ============================================================================

module wd_lq_settle
  import wd_pkg::*;
  import wd_lq_pkg::*;
#(
    parameter int unsigned ENTRIES = LQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    input wd_lq_ctrl_t      [     ENTRIES-1:0] lq_settle_ctrl,
    input wd_lq_update_t    [NUM_LD_PIPES-1:0] pipe_settle_update,
    input logic             [NUM_LD_PIPES-1:0] pipe_settle_dropped,
    input wd_cache_rd_rsp_t [NUM_LD_PIPES-1:0] dc_settle_rsp_e4,
    input wd_cache_rd_rsp_t [NUM_SC_PORTS-1:0] sc_settle_rsp,

    output lq_idx_t [NUM_LD_PIPES+NUM_SC_PORTS-1:0] lq_mhu_miss_idx,
    output logic    [               LQ_ENTRIES-1:0] lq_mhu_settled
);

  // ==========================================================================
  // Loads dropped after their read
  // ==========================================================================

  // A read sent for a load squashed in E3 can still take an MSHR in E4, with
  // the squashed entry as its first waiter. The entry can be allocated again
  // by the time the MHU looks at it, so it is reported settled for that one
  // cycle. The new load cannot have a miss of its own that early.
  logic    [NUM_LD_PIPES-1:0] dropped_q;
  lq_idx_t [NUM_LD_PIPES-1:0] dropped_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= pipe_settle_dropped;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      if (pipe_settle_dropped[pipe]) begin
        dropped_idx_q[pipe] <= pipe_settle_update[pipe].lq_idx;
      end
    end
  end

  // ==========================================================================
  // Miss indices and settled entries
  // ==========================================================================

  // The entry behind each load miss port in this cycle, and the entries that
  // have finished or are free, so that a held line can be released. A load
  // that crosses a line counts as finished once its first part is in, so
  // that two such loads from the two caches cannot hold each other's line.
  // A load sent to wait for an older store's data also counts, because that
  // data can depend on the other cache (an AMO waits for the commit buffer
  // to drain), and the load reads the line afresh once the data arrives.
  // A cache presents a load miss only with its response, so each index is
  // zero in a cycle with no response on its port and is known from reset.
  always_comb begin
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      lq_mhu_miss_idx[pipe] = dc_settle_rsp_e4[pipe].valid ? pipe_settle_update[pipe].lq_idx : '0;
    end
    for (int port = 0; port < NUM_SC_PORTS; port++) begin
      lq_mhu_miss_idx[NUM_LD_PIPES+port] = sc_settle_rsp[port].valid
          ? sc_settle_rsp[port].tag.lq_idx : '0;
    end
    // entries beyond a reduced size are always free
    lq_mhu_settled = '1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      lq_mhu_settled[entry] = !lq_settle_ctrl[entry].valid || lq_settle_ctrl[entry].part
                           || (lq_settle_ctrl[entry].state == ST_DONE)
                           || ((lq_settle_ctrl[entry].state == ST_WAIT)
                               && (lq_settle_ctrl[entry].cause == WAIT_DATA));
    end
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      if (dropped_q[pipe]) begin
        lq_mhu_settled[dropped_idx_q[pipe]] = 1'b1;
      end
    end
  end

endmodule
