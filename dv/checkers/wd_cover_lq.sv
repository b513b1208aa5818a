// ============================================================================
// wd_cover_lq.sv  Load-queue replay and split-load cover points
// ============================================================================

module wd_cover_lq
  import wd_pkg::*;
  import wd_lq_pkg::*;
#(
    parameter int unsigned ENTRIES = LQ_ENTRIES
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic           [     ENTRIES-1:0] inval_hit,
    input logic           [     ENTRIES-1:0] resolve_hit,
    input logic           [     ENTRIES-1:0] inflight_hit,
    input logic           [     ENTRIES-1:0] e3_hit,
    input logic           [             1:0] pick_found,
    input wd_replay_t                        order_core_replay,
    input wd_lq_update_t  [NUM_LD_PIPES-1:0] pipe_order_update,
    input wd_lq_ctrl_t    [     ENTRIES-1:0] lq_order_ctrl,
    input wd_lq_data_t    [     ENTRIES-1:0] lq_order_data,
    input wd_line_inval_t [   NUM_INVAL-1:0] mhu_order_inval,
    input logic           [   NUM_INVAL-1:0] inval_valid_q,
    input line_addr_t     [   NUM_INVAL-1:0] inval_line_q
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef logic [ENTRY_W-1:0] entry_t;

  logic split_joined;

  always_comb begin
    split_joined = 1'b0;
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      split_joined |= pipe_order_update[pipe].valid && pipe_order_update[pipe].part
                   && (pipe_order_update[pipe].kind == OUT_DONE);
    end
  end

  // ==========================================================================
  // Loads performing between a notice and its compare
  // ==========================================================================

  // A notice arrives in cycle c and is compared in c+1. These points are hit
  // when a load of the noticed line performs in c, in E4 of either pipe or by
  // a claim. A claim in c is seen in c+1 as a newly claimed entry.
  logic [NUM_LD_PIPES-1:0] gap_pipe;
  logic [     ENTRIES-1:0] claimed_q;
  logic                    gap_claim;

  always_comb begin
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      entry_t     idx;
      line_addr_t line;
      idx            = pipe_order_update[pipe].lq_idx[ENTRY_W-1:0];
      line           = pipe_order_update[pipe].paddr[PALEN-1:LINE_OFF_W];
      gap_pipe[pipe] = 1'b0;
      for (int port = 0; port < NUM_INVAL; port++) begin
        gap_pipe[pipe] |= pipe_order_update[pipe].valid
            && (pipe_order_update[pipe].kind inside {OUT_DONE, OUT_PART})
            && lq_order_ctrl[idx].valid && !lq_order_ctrl[idx].finish
            && mhu_order_inval[port].valid && mhu_order_inval[port].line == line;
      end
    end

    gap_claim = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int port = 0; port < NUM_INVAL; port++) begin
        gap_claim |= lq_order_ctrl[entry].valid && lq_order_ctrl[entry].claimed
            && lq_order_ctrl[entry].perf && !claimed_q[entry]
            && inval_valid_q[port]
            && lq_order_data[entry].paddr[PALEN-1:LINE_OFF_W] == inval_line_q[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        claimed_q[entry] <= lq_order_ctrl[entry].valid && lq_order_ctrl[entry].claimed;
      end
    end
  end

  c_inval_gap_pipe0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gap_pipe[0]);

  c_inval_gap_pipe1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gap_pipe[1]);

  c_inval_gap_claim :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gap_claim);

  // ==========================================================================
  // Replay causes
  // ==========================================================================

  c_replay_inval :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |inval_hit);

  c_replay_store_order :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |resolve_hit);

  c_replay_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |inflight_hit);

  c_replay_e3_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |e3_hit);

  c_replay_two_picked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pick_found[1]);

  // Second part of a line-crossing load merged with the first
  c_load_split :
  cover property (@(posedge clk_i) disable iff (!rst_ni) split_joined);

  c_replay_sent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) order_core_replay.valid);

endmodule
