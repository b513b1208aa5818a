// ============================================================================
// wd_cover_queue.sv  Full and drained cover points of one queue
// ============================================================================

module wd_cover_queue #(
    parameter string QUEUE = "LQ"
) (
    input logic clk_i,
    input logic rst_ni,
    input logic full,
    input logic empty
);

  // Empty right after reset proves nothing, so the empty point is a drain.
  // The coverage database merges points by source line, so every queue gets
  // its own lines to keep its counts apart.
  if (QUEUE == "LQ") begin : g_lq
    c_lq_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) full);
    c_lq_drained :
    cover property (@(posedge clk_i) disable iff (!rst_ni) empty && !$past(empty));
  end else if (QUEUE == "SQ") begin : g_sq
    c_sq_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) full);
    c_sq_drained :
    cover property (@(posedge clk_i) disable iff (!rst_ni) empty && !$past(empty));
  end else if (QUEUE == "CB") begin : g_cb
    c_cb_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) full);
    c_cb_drained :
    cover property (@(posedge clk_i) disable iff (!rst_ni) empty && !$past(empty));
  end else if (QUEUE == "EIQ") begin : g_eiq
    c_eiq_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) full);
    c_eiq_drained :
    cover property (@(posedge clk_i) disable iff (!rst_ni) empty && !$past(empty));
  end else if (QUEUE == "FED") begin : g_fed
    c_fed_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) full);
    c_fed_drained :
    cover property (@(posedge clk_i) disable iff (!rst_ni) empty && !$past(empty));
  end

endmodule
