// ============================================================================
// wd_cover_lq.sv  Load-queue replay cause cover points
// ============================================================================

module wd_cover_lq
  import wd_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [LQ_ENTRIES-1:0] inval_hit,
    input logic [LQ_ENTRIES-1:0] resolve_hit,
    input logic [LQ_ENTRIES-1:0] inflight_hit,
    input logic [LQ_ENTRIES-1:0] e3_hit,
    input logic [           1:0] pick_found,
    input wd_replay_t            order_core_replay
);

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

  c_replay_sent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) order_core_replay.valid);

endmodule
