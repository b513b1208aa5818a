// ============================================================================
// wd_cover_lq.sv  Load-queue replay and split-load cover points
// ============================================================================

module wd_cover_lq
  import wd_pkg::*;
  import wd_lq_pkg::*;
#(
    parameter int unsigned ENTRIES = LQ_ENTRIES
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic          [     ENTRIES-1:0] inval_hit,
    input logic          [     ENTRIES-1:0] resolve_hit,
    input logic          [     ENTRIES-1:0] inflight_hit,
    input logic          [     ENTRIES-1:0] e3_hit,
    input logic          [             1:0] pick_found,
    input wd_replay_t                       order_core_replay,
    input wd_lq_update_t [NUM_LD_PIPES-1:0] pipe_order_update
);

  logic split_joined;

  always_comb begin
    split_joined = 1'b0;
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      split_joined |= pipe_order_update[pipe].valid && pipe_order_update[pipe].part
                   && (pipe_order_update[pipe].kind == OUT_DONE);
    end
  end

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
