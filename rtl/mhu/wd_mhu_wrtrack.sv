// ============================================================================
// wd_mhu_wrtrack.sv  Line of each commit-buffer write at one store port
// ============================================================================

module wd_mhu_wrtrack
  import wd_pkg::*;
  import wd_mhu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Store port of one cache; the answer's miss fields are not needed
    input wd_line_inval_t   cb_track_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_cache_wr_rsp_t cache_track_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write performed on a line
    output wd_line_inval_t track_mshr_done
);

  // The store port answers its writes in order, one answer each, so the
  // line of an answer is the oldest one held here. The bound checker counts
  // the writes in flight against the depth.
  line_addr_t    [WR_TRACK_DEPTH-1:0] line_q;
  wr_track_ptr_t                      head_q;
  wr_track_ptr_t                      tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (cb_track_write.valid) begin
        tail_q <= tail_q + 1'b1;
      end
      if (cache_track_rsp.valid) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cb_track_write.valid) begin
      line_q[tail_q] <= cb_track_write.line;
    end
  end

  assign track_mshr_done.valid = cache_track_rsp.valid && cache_track_rsp.done;
  assign track_mshr_done.line  = line_q[head_q];

endmodule
