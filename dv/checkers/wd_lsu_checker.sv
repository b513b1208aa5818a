// ============================================================================
// wd_lsu_checker.sv  Port protocol assertions of the top level
// ============================================================================

module wd_lsu_checker
  import wd_pkg::*;
#(
    parameter bit STACK_CACHE = 1'b1
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic                            core_lsu_dec_valid_d,
  input logic                            lsu_core_dec_ready_d,
  input wd_alloc_t   [DEC_WIDTH-1:0]     lsu_core_alloc_d,
  input wd_elim_t    [DEC_WIDTH-1:0]     lsu_core_elim_t2,
  input wd_claim_t   [DEC_WIDTH-1:0]     lsu_core_claim_d4,
  input logic        [NUM_LD_PIPES-1:0]  lsu_core_ld_issue_ready,
  input logic                            lsu_core_st_issue_ready,
  input wd_result_t  [NUM_RESULTS-1:0]   lsu_core_result,
  input wd_st_done_t                     lsu_core_st_done,
  input wd_commit_t                      core_lsu_commit,
  input wd_replay_t                      lsu_core_replay,
  input wd_start_req_t                   lsu_core_start_req,
  input wd_sfence_t                      core_lsu_sfence,
  input logic                            lsu_core_sfence_done,
  input wd_reg_req_t                     core_lsu_reg_req,
  input wd_reg_rsp_t                     lsu_core_reg_rsp,
  input logic                            lsu_core_buserr_irq,
  input wd_ptw_req_t                     lsu_ptw_req,
  input logic                            ptw_lsu_req_ready,
  input wd_l2_req_t                      lsu_l2_req,
  input logic                            l2_lsu_req_ready,
  input logic                            lsu_l2_snp_ready,
  input wd_l2_srsp_t                     lsu_l2_srsp,
  input logic                            l2_lsu_srsp_ready,
  input logic                            lsu_l2_rsp_ready,
  input wd_l2_ack_t                      lsu_l2_ack,
  input logic                            l2_lsu_ack_ready
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Checked while in reset, so these carry no disable clause
  a_reset_no_ready: assert property (@(posedge clk_i)
    !rst_ni |-> !lsu_core_dec_ready_d && lsu_core_ld_issue_ready == '0 &&
                !lsu_core_st_issue_ready && !lsu_l2_snp_ready && !lsu_l2_rsp_ready);

  a_reset_no_valid: assert property (@(posedge clk_i)
    !rst_ni |-> !lsu_l2_req.valid && !lsu_l2_srsp.valid && !lsu_l2_ack.valid &&
                !lsu_ptw_req.valid && !lsu_core_st_done.valid);

  a_reset_core_quiet: assert property (@(posedge clk_i)
    !rst_ni |-> !lsu_core_replay.valid && !lsu_core_start_req.valid && !lsu_core_sfence_done &&
                !lsu_core_reg_rsp.valid && !lsu_core_buserr_irq);

  for (genvar port = 0; port < NUM_RESULTS; port++) begin : g_reset_result
    a_reset_no_result: assert property (@(posedge clk_i)
      !rst_ni |-> !lsu_core_result[port].valid);
  end

  for (genvar slot = 0; slot < DEC_WIDTH; slot++) begin : g_reset_decode
    a_reset_no_elim_claim: assert property (@(posedge clk_i)
      !rst_ni |-> !lsu_core_elim_t2[slot].valid && !lsu_core_claim_d4[slot].valid);
  end

  // ==========================================================================
  // Handshakes hold until accepted
  // ==========================================================================

  a_l2_req_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_l2_req.valid && !l2_lsu_req_ready |=> lsu_l2_req.valid && $stable(lsu_l2_req));

  a_l2_srsp_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_l2_srsp.valid && !l2_lsu_srsp_ready |=> lsu_l2_srsp.valid && $stable(lsu_l2_srsp));

  a_l2_ack_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_l2_ack.valid && !l2_lsu_ack_ready |=> lsu_l2_ack.valid && $stable(lsu_l2_ack));

  a_ptw_req_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_ptw_req.valid && !ptw_lsu_req_ready |=> lsu_ptw_req.valid && $stable(lsu_ptw_req));

  // ==========================================================================
  // Port rules of the specification
  // ==========================================================================

  a_rsp_always_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni) |-> lsu_l2_rsp_ready);

  a_sfence_done_only_on_request: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_core_sfence_done |-> core_lsu_sfence.valid);

  // Register reads answer in the next cycle, and only reads are answered
  a_reg_read_next_cycle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_lsu_reg_req.valid && !core_lsu_reg_req.write |=> lsu_core_reg_rsp.valid);

  a_reg_rsp_after_read: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_core_reg_rsp.valid |-> $past(core_lsu_reg_req.valid && !core_lsu_reg_req.write));

  a_start_only_oldest: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_core_start_req.valid |-> core_lsu_commit.oldest_valid &&
                                 lsu_core_start_req.rob_tag == core_lsu_commit.oldest_tag);

  // Misaligned loads are done in hardware, so no result carries that cause
  for (genvar port = 0; port < NUM_RESULTS; port++) begin : g_res_aligned
    a_no_load_misaligned: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_core_result[port].valid && lsu_core_result[port].exc |->
        lsu_core_result[port].cause != EXC_LD_MISALIGNED);
  end

  // Two result ports never carry the same load in one cycle
  for (genvar a = 0; a < NUM_RESULTS; a++) begin : g_res_a
    for (genvar b = a + 1; b < NUM_RESULTS; b++) begin : g_res_b
      a_result_unique: assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsu_core_result[a].valid && lsu_core_result[b].valid |->
          lsu_core_result[a].lq_idx != lsu_core_result[b].lq_idx);
    end
  end

  // Allocation is in order within a group
  for (genvar slot = 1; slot < DEC_WIDTH; slot++) begin : g_alloc
    a_alloc_lq_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_lsu_dec_valid_d && lsu_core_dec_ready_d && lsu_core_alloc_d[slot].ld_valid &&
      lsu_core_alloc_d[slot-1].ld_valid |->
        lsu_core_alloc_d[slot].lq_idx ==
          ((lsu_core_alloc_d[slot-1].lq_idx == lq_idx_t'(LQ_ENTRIES - 1)) ?
             '0 : lsu_core_alloc_d[slot-1].lq_idx + 1'b1));
  end

  // ==========================================================================
  // Cache exclusivity on the tag arrays
  // ==========================================================================

  // The two caches' arrays are read by hierarchical reference: the stack-cache
  // tags and states, the data-cache states and its shared tag copy (all three
  // data-cache copies are written together).
  if (STACK_CACHE) begin : g_exclusive
    localparam int unsigned DC_SET_W = $clog2(DC_SETS);
    localparam int unsigned DC_TAG_W = LINE_ADDR_W - DC_SET_W;
    localparam int unsigned SC_SET_W = $clog2(SC_SETS);

    logic       both_valid;
    line_addr_t both_line;

    always_comb begin
      both_valid = 1'b0;
      both_line  = '0;
      for (int set = 0; set < SC_SETS; set++) begin
        for (int way = 0; way < SC_WAYS; way++) begin
          line_addr_t line;
          logic [DC_SET_W-1:0] dc_set;
          line   = {g_sc.u_sc.u_tags.tag_q[set][way], SC_SET_W'(set)};
          dc_set = line[DC_SET_W-1:0];
          if (g_sc.u_sc.u_tags.state_q[set][way] != MESI_I) begin
            for (int dc_way = 0; dc_way < DC_WAYS; dc_way++) begin
              if ((u_dc.state_q[dc_set][dc_way] != MESI_I) &&
                  (u_dc.u_tag_sh.mem_q[dc_set][dc_way*DC_TAG_W+:DC_TAG_W] ==
                   line[LINE_ADDR_W-1:DC_SET_W])) begin
                both_valid = 1'b1;
                both_line  = line;
              end
            end
          end
        end
      end
    end

    a_line_in_both_caches: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !both_valid)
    else $error("line %h valid in both the stack cache and the data cache", both_line);
  end

endmodule
