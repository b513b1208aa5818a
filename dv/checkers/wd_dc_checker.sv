// ============================================================================
// wd_dc_checker.sv  Handshake and bank invariants of the data cache
// ============================================================================
// bind wd_dc wd_dc_checker u_checker (.*);

// A checker reads only the fields it checks, and uses the reset both in its
// own flops and to disable its properties.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module wd_dc_checker
  import wd_pkg::*;
  import wd_dc_pkg::*;
#(
    parameter  int unsigned WAYS  = DC_WAYS,
    localparam int unsigned ROW_W = SET_W + $clog2(WAYS) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input wd_cache_rd_req_t [NUM_LD_PIPES-1:0] lq_dc_req_e3,
    input wd_cache_rd_rsp_t [NUM_LD_PIPES-1:0] dc_lq_rsp_e4,
    input wd_cache_wr_req_t                    cb_dc_wr_req,
    input logic                                dc_cb_wr_ready,
    input wd_cache_wr_rsp_t                    dc_cb_wr_rsp,
    input wd_amo_req_t                         sq_dc_amo_req,
    input logic                                dc_sq_amo_ready,
    input wd_amo_rsp_t                         dc_sq_amo_rsp,
    input wd_miss_req_t     [             2:0] dc_mhu_miss,
    input wd_coh_req_t                         mhu_dc_coh_req,
    input logic                                dc_mhu_coh_ready,
    input wd_coh_rsp_t                         dc_mhu_coh_rsp,
    input wd_fill_req_t                        mhu_dc_fill,
    input logic                                dc_mhu_fill_ready,
    input wd_fill_done_t                       dc_mhu_fill_done,
    input wd_victim_t                          dc_mhu_victim,

    // internal
    input logic                                                   live_q,
    input sh_op_t                                                 amo_sh_op,
    input logic                                                   sh_amo_op_ready,
    input logic                                                   amo_sh_fill_hold,
    input wd_resv_t                                               dc_mhu_resv,
    input bank_mask_t                                             bank_sh_busy,
    input bank_mask_t                                             bank_sh_en,
    input bank_mask_t [NUM_LD_PIPES-1:0]                          ld_use_e3,
    input logic       [NUM_LD_PIPES-1:0]                          ld_hit_e3,
    input logic       [NUM_LD_PIPES-1:0]                          ld_conflict_e3,
    input logic       [NUM_LD_PIPES-1:0][DC_BANKS-1:0][ROW_W-1:0] ld_row_e3,
    input logic                                                   tag_write,
    input wd_mesi_e   [     DC_SETS-1:0][    WAYS-1:0]            state_q,
    input logic       [     DC_SETS-1:0][    WAYS-1:0]            pin_q
);

  logic cb_fire;
  logic coh_fire;
  logic fill_fire;
  logic amo_fire;

  assign cb_fire   = cb_dc_wr_req.valid && dc_cb_wr_ready;
  assign coh_fire  = mhu_dc_coh_req.valid && dc_mhu_coh_ready;
  assign fill_fire = mhu_dc_fill.valid && dc_mhu_fill_ready;
  assign amo_fire  = sq_dc_amo_req.valid && dc_sq_amo_ready;

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_ready_low_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !dc_cb_wr_ready && !dc_sq_amo_ready && !dc_mhu_coh_ready && !dc_mhu_fill_ready);

  a_ready_low_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !live_q |-> !dc_cb_wr_ready && !dc_sq_amo_ready && !dc_mhu_coh_ready && !dc_mhu_fill_ready);

  // ==========================================================================
  // Coherence port
  // ==========================================================================

  a_coh_rsp_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coh_fire |-> ##3 dc_mhu_coh_rsp.valid);

  a_coh_rsp_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_mhu_coh_rsp.valid |-> $past(coh_fire && rst_ni, 3) && $past(rst_ni, 2) && $past(rst_ni));

  // A coherence request waits for a line read in S2, an atomic turn and a
  // partial write in S2, in that order at most
  localparam int unsigned CohWaitBound = 3;

  int unsigned coh_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_wait_q <= 0;
    end else if (live_q && mhu_dc_coh_req.valid && !dc_mhu_coh_ready) begin
      coh_wait_q <= coh_wait_q + 1;
    end else begin
      coh_wait_q <= 0;
    end
  end

  a_coh_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_q && mhu_dc_coh_req.valid && (coh_wait_q == CohWaitBound) |-> dc_mhu_coh_ready);

  a_coh_rsp_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_mhu_coh_rsp.valid && !dc_mhu_coh_rsp.hit |-> dc_mhu_coh_rsp.state == MESI_I);

  // ==========================================================================
  // Store drain and atomics
  // ==========================================================================

  a_cb_rsp_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cb_fire |-> ##2 dc_cb_wr_rsp.valid);

  a_cb_rsp_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_cb_wr_rsp.valid |-> $past(cb_fire && rst_ni, 2) && $past(rst_ni));

  a_cb_rsp_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_cb_wr_rsp.valid |-> !(dc_cb_wr_rsp.done && dc_cb_wr_rsp.miss_accepted));

  logic amo_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_open_q <= 1'b0;
    end else if (amo_fire) begin
      amo_open_q <= 1'b1;
    end else if (dc_sq_amo_rsp.valid) begin
      amo_open_q <= 1'b0;
    end
  end

  a_amo_one_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    amo_fire |-> !amo_open_q || dc_sq_amo_rsp.valid);

  a_amo_rsp_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_sq_amo_rsp.valid |-> amo_open_q);

  // An LR performs, and sets its reservation, only on a line held in M or E
  a_lr_performs_in_m_or_e :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_shared.sh_amo_result.valid && u_shared.sh_amo_result.done && u_amo.req_q.is_lr
    |-> u_shared.s3_q.state inside {MESI_M, MESI_E});

  // ==========================================================================
  // Atomic turn on the shared pipe
  // ==========================================================================

  // With no fill in flight, an atomic op waits for at most the line read of a
  // coherence request in S2 and the cycle that refused it
  localparam int unsigned AmoWaitBound = 2;

  int unsigned amo_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_wait_q <= 0;
    end else if (live_q && amo_sh_op.valid && !sh_amo_op_ready
                 && !u_shared.u_fill.fill_busy_q) begin
      amo_wait_q <= amo_wait_q + 1;
    end else begin
      amo_wait_q <= 0;
    end
  end

  a_amo_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_q && amo_sh_op.valid && !u_shared.u_fill.fill_busy_q && (amo_wait_q == AmoWaitBound)
    |-> sh_amo_op_ready);

  a_no_fill_under_atomic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) amo_sh_fill_hold |-> !u_shared.fill_go);

  // From the second cycle of an LR in the engine, when its snoop hold
  // starts, its line is never reported as a victim
  a_victim_not_lr_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_mhu_victim.valid && dc_mhu_resv.look && $past(dc_mhu_resv.look)
    |-> dc_mhu_victim.line != dc_mhu_resv.look_line);

  // ==========================================================================
  // Fills and victims
  // ==========================================================================

  a_fill_done_on_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_mhu_fill_done.valid == fill_fire);

  a_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mhu_dc_fill.valid && !dc_mhu_fill_ready |=> mhu_dc_fill.valid
                                                 && $stable(
      mhu_dc_fill.line
  ));

  a_victim_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_mhu_victim.valid |-> dc_mhu_victim.state != MESI_I);

  // Coherence requests run between the steps of a fill, never on its line
  env_coh_not_on_filling_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    coh_fire && mhu_dc_fill.valid |-> mhu_dc_coh_req.line != mhu_dc_fill.line);

  a_fill_step_after_coh_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_shared.fill_step
      |-> !(u_shared.s2_q.valid && (u_shared.s2_q.kind == SH_COH))
          && !(u_shared.s3_q.op.valid && (u_shared.s3_q.op.kind == SH_COH)
               && u_shared.s3_q.op.read));

  // ==========================================================================
  // Load pipes
  // ==========================================================================

  wd_cache_rd_req_t [NUM_LD_PIPES-1:0] ld_req_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_req_prev_q <= '0;
    end else begin
      ld_req_prev_q <= lq_dc_req_e3;
    end
  end

  for (genvar pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin : g_pipe
    a_ld_rsp_follows_req :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dc_lq_rsp_e4[pipe].valid == $past(
        lq_dc_req_e3[pipe].valid
    ));

    a_ld_one_outcome :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_lq_rsp_e4[pipe].valid |-> !(dc_lq_rsp_e4[pipe].hit && dc_lq_rsp_e4[pipe].conflict));

    a_ld_miss_only_on_miss :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_mhu_miss[pipe].valid |-> dc_lq_rsp_e4[pipe].valid && !dc_lq_rsp_e4[pipe].hit
                                  && !dc_lq_rsp_e4[pipe].conflict);

    // The load queue reports the entry of a read squashed in E3 settled to
    // the MHU in the cycle after E4 only, so the miss must be presented
    // exactly one cycle after the E3 request, with its entry and line.
    a_ld_miss_next_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ld_req_prev_q[pipe].valid
      |-> dc_lq_rsp_e4[pipe].tag == ld_req_prev_q[pipe].tag
          && dc_mhu_miss[pipe].valid == (!dc_lq_rsp_e4[pipe].hit && !dc_lq_rsp_e4[pipe].conflict)
          && (!dc_mhu_miss[pipe].valid
              || dc_mhu_miss[pipe].line == ld_req_prev_q[pipe].paddr[PALEN-1:LINE_OFF_W]));

    a_ld_miss_only_after_req :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_mhu_miss[pipe].valid |-> ld_req_prev_q[pipe].valid);

    a_ld_bank_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (ld_use_e3[pipe] & bank_sh_busy) == '0);

    a_ld_hit_reads_banks :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_dc_req_e3[pipe].valid && ld_hit_e3[pipe] && !ld_conflict_e3[pipe] |-> ld_use_e3[pipe] != '0);
  end

  // Both pipes on one bank read the same row
  for (genvar bank = 0; bank < DC_BANKS; bank++) begin : g_bank
    a_ld_bank_shared_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ld_use_e3[0][bank] && ld_use_e3[1][bank] |-> ld_row_e3[0][bank] == ld_row_e3[1][bank]);
  end

  // ==========================================================================
  // Banks, tags and metadata
  // ==========================================================================

  a_shared_bank_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_sh_en & ~bank_sh_busy) == '0);

  a_store_miss_wants_m :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_mhu_miss[2].valid |-> dc_mhu_miss[2].want_m);

  a_tag_write_no_fill_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_write |-> !coh_fire);

  // A pinned way holds a shared line with an upgrade pending
  logic pin_bad;

  always_comb begin
    pin_bad = 1'b0;
    for (int set = 0; set < DC_SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (pin_q[set][way] && (state_q[set][way] != MESI_S)) begin
          pin_bad = 1'b1;
        end
      end
    end
  end

  a_pin_on_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pin_bad);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
