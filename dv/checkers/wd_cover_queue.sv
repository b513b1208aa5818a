// ============================================================================
// wd_cover_queue.sv  Full and drained cover points of one queue
// ============================================================================

module wd_cover_queue (
    input logic clk_i,
    input logic rst_ni,
    input logic full,
    input logic empty
);

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full);

  // Empty right after reset proves nothing, so the point is a drain
  c_drained :
  cover property (@(posedge clk_i) disable iff (!rst_ni) empty && !$past(empty));

endmodule
