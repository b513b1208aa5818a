// ============================================================================
// wd_cb_checker.sv  Commit-buffer merge, drain and FIFO assertions
// ============================================================================
// bind wd_cb wd_cb_checker #(.CB_DEPTH(CB_DEPTH)) u_checker (.*);

module wd_cb_checker
  import wd_pkg::*;
  import wd_sq_pkg::*;
#(
    parameter int unsigned CB_DEPTH = CB_ENTRIES
) (
    // A checker reads only the fields its properties need
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input wd_cb_merge_t     sq_cb_merge,
    input logic             cb_sq_merge_accept,
    input wd_cache_wr_req_t cb_dc_wr_req,
    input logic             dc_cb_wr_ready,
    input wd_cache_wr_rsp_t dc_cb_wr_rsp,
    input wd_cache_wr_req_t cb_sc_wr_req,
    input logic             sc_cb_wr_ready,
    input wd_cache_wr_rsp_t sc_cb_wr_rsp,
    input wd_buserr_t       cb_regs_buserr,

    // Internal state
    input wd_cb_entry_t                entry_q     [CB_DEPTH],
    input logic         [CB_DEPTH-1:0] live,
    input wd_cb_out_t                  out_q,
    input logic         [ CB_FIFO_W:0] credit_q    [       2],
    input cb_idx_t                     report_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Merge invariants
  // ==========================================================================

  // Every line has one live entry at most, so forwarding needs no age order
  for (genvar first = 0; first < CB_DEPTH; first++) begin : g_line_first
    for (genvar second = first + 1; second < CB_DEPTH; second++) begin : g_line_second
      a_one_entry_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(live[first] && live[second] && (entry_q[first].line == entry_q[second].line)));
    end
  end

  for (genvar entry = 0; entry < CB_DEPTH; entry++) begin : g_entry
    a_pend_within_mask :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      live[entry] |-> ((entry_q[entry].pend & ~{|entry_q[entry].mask[63:56], |entry_q[entry].mask[55:48],
                                                 |entry_q[entry].mask[47:40], |entry_q[entry].mask[39:32],
                                                 |entry_q[entry].mask[31:24], |entry_q[entry].mask[23:16],
                                                 |entry_q[entry].mask[15:8], |entry_q[entry].mask[7:0]})
                       == '0));

    a_dropped_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_q[entry].valid && entry_q[entry].dropped)
        |-> (entry_q[entry].pend == '0) && !entry_q[entry].wait_wake && !entry_q[entry].wait_free);

    a_valid_has_work :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_q[entry].valid |-> (entry_q[entry].pend != '0) || (entry_q[entry].flight != '0)
                               || entry_q[entry].report || entry_q[entry].wait_wake
                               || entry_q[entry].wait_free);

    a_waiting_has_pend :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_q[entry].valid && entry_q[entry].wait_wake) |-> (entry_q[entry].pend != '0));
  end

  a_accept_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cb_sq_merge_accept |-> sq_cb_merge.valid);

  // ==========================================================================
  // Drain handshakes
  // ==========================================================================

  a_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(cb_dc_wr_req.valid && cb_sc_wr_req.valid));

  a_dc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cb_dc_wr_req.valid && !dc_cb_wr_ready) |=> cb_dc_wr_req.valid && $stable(
      cb_dc_wr_req
  ));

  a_sc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cb_sc_wr_req.valid && !sc_cb_wr_ready) |=> cb_sc_wr_req.valid && $stable(
      cb_sc_wr_req
  ));

  a_write_has_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_q.valid |-> (out_q.byte_en != '0));

  // ==========================================================================
  // Flight FIFOs
  // ==========================================================================

  a_dc_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_q[0] <= (CB_FIFO_W + 1)'(CB_FIFO_DEPTH));

  a_sc_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_q[1] <= (CB_FIFO_W + 1)'(CB_FIFO_DEPTH));

  // A response must follow an accepted write
  a_dc_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_cb_wr_rsp.valid |-> (credit_q[0] > (CB_FIFO_W + 1)'(out_q.valid && !out_q.to_stack)));

  a_sc_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sc_cb_wr_rsp.valid |-> (credit_q[1] > (CB_FIFO_W + 1)'(out_q.valid && out_q.to_stack)));

  a_buserr_addr_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cb_regs_buserr.valid |-> (cb_regs_buserr.paddr[PALEN-1:LINE_OFF_W] == entry_q[report_entry].line)
                             && entry_q[report_entry].dropped);

endmodule
