// ============================================================================
// wd_mhu_snoop.sv  Snoop pipeline and coherence port arbitration
// ============================================================================

module wd_mhu_snoop
  import wd_pkg::*;
  import wd_mhu_pkg::*;
#(
    parameter bit STACK_CACHE = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    // L2 snoops
    input  wd_l2_snp_t l2_mhu_snp,
    output logic       mhu_l2_snp_ready,

    // Cache coherence ports
    output wd_coh_req_t mhu_dc_coh_req,
    input  logic        dc_mhu_coh_ready,
    input  wd_coh_rsp_t dc_mhu_coh_rsp,
    output wd_coh_req_t mhu_sc_coh_req,
    input  logic        sc_mhu_coh_ready,
    input  wd_coh_rsp_t sc_mhu_coh_rsp,

    // MSHR lookups of the other cache
    input  mshr_lookup_t mshr_coh_lookup_dc,
    output logic         coh_mshr_lookup_dc_taken,
    input  mshr_lookup_t mshr_coh_lookup_sc,
    output logic         coh_mshr_lookup_sc_taken,
    output lookup_rsp_t  coh_mshr_lookup_dc_rsp,
    output lookup_rsp_t  coh_mshr_lookup_sc_rsp,

    // Fill ports waiting, for the fill priority
    input logic mshr_snoop_fill_dc_due,
    input logic mshr_snoop_fill_sc_due,
    input logic wb_snoop_fill_dc_ok,
    input logic wb_snoop_fill_sc_ok,

    // Lines on the fill ports, a stack-cache victim, and the fill hold-back
    input  wd_line_inval_t mshr_snoop_fill_dc,
    input  wd_line_inval_t mshr_snoop_fill_sc,
    input  logic           sc_snoop_victim,
    output logic           snoop_all_busy,
    output logic           snoop_all_accept,

    // Line held for an installed atomic, and the offer refused by a load hold
    input logic       mshr_snoop_hold,
    input line_addr_t mshr_snoop_hold_line,
    input logic       mshr_snoop_load_hold,

    // Lines of the snoops not yet answered
    output logic       [SNOOP_SLOTS-1:0] snoop_mshr_open,
    output line_addr_t [SNOOP_SLOTS-1:0] snoop_mshr_line,

    // Probe of the line buffers
    output snoop_probe_t snoop_all_probe,
    input  probe_rsp_t   mshr_snoop_probe_rsp,
    // A clean writeback hit needs no action here
    /* verilator lint_off UNUSEDSIGNAL */
    input  probe_rsp_t   wb_snoop_probe_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Answers and invalidation notices
    output answer_t        snoop_wb_answer,
    output line_data_t     snoop_wb_answer_data,
    input  logic           wb_snoop_answer_taken,
    input  logic           wb_snoop_evict_due,
    output wd_line_inval_t snoop_all_inval
);

  typedef logic [$clog2(SNOOP_SLOTS+1)-1:0] slot_count_t;

  snoop_slot_t [SNOOP_SLOTS-1:0] slot_q;
  snoop_slot_t [SNOOP_SLOTS-1:0] slot_d;
  line_data_t  [SNOOP_SLOTS-1:0] data_q;
  line_data_t                    data_d  [SNOOP_SLOTS];
  logic        [SNOOP_SLOTS-1:0] data_we;
  slot_count_t                   count_q;

  // ==========================================================================
  // Fill priority
  // ==========================================================================

  // A stream of snoops keeps a lookup outstanding in nearly every cycle and
  // would hold the fill ports back for ever. Each port counts the cycles in
  // which a line waits for it while it is free and has writeback room, and
  // after FILL_WAIT of them holds new snoops off until a fill starts. A port
  // that waits for writeback room does not, because the room comes from an
  // eviction acknowledgement of the L2.
  typedef logic [FILL_COUNT_W-1:0] fill_count_t;

  logic        dc_fill_counted;
  logic        sc_fill_counted;
  logic        dc_fill_clear;
  logic        sc_fill_clear;
  fill_count_t dc_fill_count_q;
  fill_count_t sc_fill_count_q;
  logic        dc_fill_first_q;
  logic        sc_fill_first_q;
  logic        dc_fill_first;
  logic        sc_fill_first;

  assign dc_fill_counted = mshr_snoop_fill_dc_due && wb_snoop_fill_dc_ok;
  assign sc_fill_counted = STACK_CACHE && mshr_snoop_fill_sc_due && wb_snoop_fill_sc_ok;
  assign dc_fill_clear   = mshr_snoop_fill_dc.valid || !mshr_snoop_fill_dc_due;
  assign sc_fill_clear   = !STACK_CACHE || mshr_snoop_fill_sc.valid || !mshr_snoop_fill_sc_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_fill_count_q <= '0;
      dc_fill_first_q <= 1'b0;
    end else if (dc_fill_clear) begin
      dc_fill_count_q <= '0;
      dc_fill_first_q <= 1'b0;
    end else if (dc_fill_counted && !dc_fill_first_q) begin
      dc_fill_count_q <= dc_fill_count_q + 1'b1;
      dc_fill_first_q <= (dc_fill_count_q == fill_count_t'(FILL_WAIT - 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_fill_count_q <= '0;
      sc_fill_first_q <= 1'b0;
    end else if (sc_fill_clear) begin
      sc_fill_count_q <= '0;
      sc_fill_first_q <= 1'b0;
    end else if (sc_fill_counted && !sc_fill_first_q) begin
      sc_fill_count_q <= sc_fill_count_q + 1'b1;
      sc_fill_first_q <= (sc_fill_count_q == fill_count_t'(FILL_WAIT - 1));
    end
  end

  assign dc_fill_first = dc_fill_first_q && !mshr_snoop_fill_dc.valid && wb_snoop_fill_dc_ok;
  assign sc_fill_first = sc_fill_first_q && !mshr_snoop_fill_sc.valid && wb_snoop_fill_sc_ok;

  // ==========================================================================
  // Acceptance and coherence requests
  // ==========================================================================

  // A snoop is taken only when both caches take its lookup in the same cycle.
  // The stack cache's ready does not depend on its valid, so it can gate the
  // data-cache request.
  logic snoop_offer;
  logic fill_line;
  logic sc_open;
  logic dc_snoop;
  logic sc_snoop;
  logic dc_take;
  logic sc_take;

  // Fills of other lines go on under the snoop, which takes the cache arrays
  // between fill steps. A line on a fill port is in neither its cache nor a
  // probed buffer, so its snoop waits for the install. The fill lines are
  // flops, and their compares sit beside the shared hold compare.
  assign fill_line = (mshr_snoop_fill_dc.valid && (l2_mhu_snp.line == mshr_snoop_fill_dc.line))
                  || (mshr_snoop_fill_sc.valid && (l2_mhu_snp.line == mshr_snoop_fill_sc.line));

  assign snoop_offer = live_i && l2_mhu_snp.valid && (count_q < slot_count_t'(SNOOP_SLOTS))
                    && !fill_line && !wb_snoop_evict_due
                    && !(mshr_snoop_hold && (l2_mhu_snp.line == mshr_snoop_hold_line))
                    && !mshr_snoop_load_hold && !dc_fill_first && !sc_fill_first;
  assign sc_open = !STACK_CACHE || sc_mhu_coh_ready;
  assign dc_snoop = snoop_offer && sc_open;
  assign sc_snoop = STACK_CACHE && dc_snoop && dc_mhu_coh_ready;

  assign snoop_all_accept = dc_snoop && dc_mhu_coh_ready;
  assign mhu_l2_snp_ready = snoop_all_accept;

  always_comb begin
    mhu_dc_coh_req = '0;
    if (dc_snoop) begin
      mhu_dc_coh_req.valid = 1'b1;
      mhu_dc_coh_req.line  = l2_mhu_snp.line;
      mhu_dc_coh_req.snoop = 1'b1;
      mhu_dc_coh_req.read  = 1'b1;
      mhu_dc_coh_req.inv   = (l2_mhu_snp.op == SNP_INV);
      mhu_dc_coh_req.down  = (l2_mhu_snp.op == SNP_DOWN);
    end else if (mshr_coh_lookup_dc.valid) begin
      mhu_dc_coh_req.valid = 1'b1;
      mhu_dc_coh_req.line  = mshr_coh_lookup_dc.line;
      mhu_dc_coh_req.read  = !mshr_coh_lookup_dc.own;
      mhu_dc_coh_req.inv   = !mshr_coh_lookup_dc.own;
    end
    mhu_sc_coh_req = '0;
    if (sc_snoop) begin
      mhu_sc_coh_req.valid = 1'b1;
      mhu_sc_coh_req.line  = l2_mhu_snp.line;
      mhu_sc_coh_req.snoop = 1'b1;
      mhu_sc_coh_req.read  = 1'b1;
      mhu_sc_coh_req.inv   = (l2_mhu_snp.op == SNP_INV);
      mhu_sc_coh_req.down  = (l2_mhu_snp.op == SNP_DOWN);
    end else if (STACK_CACHE && mshr_coh_lookup_sc.valid) begin
      mhu_sc_coh_req.valid = 1'b1;
      mhu_sc_coh_req.line  = mshr_coh_lookup_sc.line;
      mhu_sc_coh_req.read  = !mshr_coh_lookup_sc.own;
      mhu_sc_coh_req.inv   = !mshr_coh_lookup_sc.own;
    end
  end

  assign dc_take = mhu_dc_coh_req.valid && dc_mhu_coh_ready;
  assign sc_take = STACK_CACHE && mhu_sc_coh_req.valid && sc_mhu_coh_ready;

  assign coh_mshr_lookup_dc_taken = dc_take && !dc_snoop;
  assign coh_mshr_lookup_sc_taken = sc_take && !sc_snoop;

  // ==========================================================================
  // Owners of the requests in flight, in order at each cache
  // ==========================================================================

  coh_owner_t [COH_DEPTH-1:0] dc_owner_q;
  coh_owner_t [COH_DEPTH-1:0] sc_owner_q;
  logic       [COH_PTR_W-1:0] dc_head_q;
  logic       [COH_PTR_W-1:0] dc_tail_q;
  logic       [COH_PTR_W-1:0] sc_head_q;
  logic       [COH_PTR_W-1:0] sc_tail_q;
  coh_owner_t                 dc_head;
  coh_owner_t                 sc_head;

  assign dc_head = dc_owner_q[dc_head_q];
  assign sc_head = sc_owner_q[sc_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_head_q  <= '0;
      dc_tail_q  <= '0;
      sc_head_q  <= '0;
      sc_tail_q  <= '0;
      dc_owner_q <= '0;
      sc_owner_q <= '0;
    end else begin
      if (dc_take) begin
        dc_owner_q[dc_tail_q].snoop <= dc_snoop;
        dc_owner_q[dc_tail_q].mshr  <= mshr_coh_lookup_dc.mshr;
      end
      if (sc_take) begin
        sc_owner_q[sc_tail_q].snoop <= sc_snoop;
        sc_owner_q[sc_tail_q].mshr  <= mshr_coh_lookup_sc.mshr;
      end
      if (dc_take) begin
        dc_tail_q <= dc_tail_q + 1'b1;
      end
      if (dc_mhu_coh_rsp.valid) begin
        dc_head_q <= dc_head_q + 1'b1;
      end
      if (sc_take) begin
        sc_tail_q <= sc_tail_q + 1'b1;
      end
      if (STACK_CACHE && sc_mhu_coh_rsp.valid) begin
        sc_head_q <= sc_head_q + 1'b1;
      end
    end
  end

  always_comb begin
    coh_mshr_lookup_dc_rsp       = '0;
    coh_mshr_lookup_dc_rsp.valid = dc_mhu_coh_rsp.valid && !dc_head.snoop;
    coh_mshr_lookup_dc_rsp.mshr  = dc_head.mshr;
    coh_mshr_lookup_dc_rsp.hit   = dc_mhu_coh_rsp.hit;
    coh_mshr_lookup_dc_rsp.state = dc_mhu_coh_rsp.state;
    coh_mshr_lookup_dc_rsp.data  = dc_mhu_coh_rsp.data;
    coh_mshr_lookup_sc_rsp       = '0;
    coh_mshr_lookup_sc_rsp.valid = STACK_CACHE && sc_mhu_coh_rsp.valid && !sc_head.snoop;
    coh_mshr_lookup_sc_rsp.mshr  = sc_head.mshr;
    coh_mshr_lookup_sc_rsp.hit   = sc_mhu_coh_rsp.hit;
    coh_mshr_lookup_sc_rsp.state = sc_mhu_coh_rsp.state;
    coh_mshr_lookup_sc_rsp.data  = sc_mhu_coh_rsp.data;
  end

  // ==========================================================================
  // Cache answers, combine and answer
  // ==========================================================================

  logic       dc_for_snoop;
  logic       sc_for_snoop;
  logic       dc_slot;
  logic       sc_slot;
  logic       combine;
  logic       combine_slot;
  logic       slot_dirty;
  logic       answer_dirty;
  line_data_t answer_data;

  assign dc_for_snoop = dc_mhu_coh_rsp.valid && dc_head.snoop;
  assign sc_for_snoop = STACK_CACHE && sc_mhu_coh_rsp.valid && sc_head.snoop;

  // Answers come back in order, so each goes to the oldest slot still
  // waiting for that cache
  assign dc_slot = !((slot_q[0].stage == SN_LOOKUP) && !slot_q[0].dc_done);
  assign sc_slot = !((slot_q[0].stage == SN_LOOKUP) && !slot_q[0].sc_done);

  // A stack-cache victim takes the first invalidation notice, so the combine
  // waits a cycle. The victim is in the writeback buffer by then.
  always_comb begin
    combine      = 1'b0;
    combine_slot = 1'b0;
    for (int slot = SNOOP_SLOTS - 1; slot >= 0; slot--) begin
      if ((slot_q[slot].stage == SN_LOOKUP) && slot_q[slot].dc_done && slot_q[slot].sc_done
          && !sc_snoop_victim) begin
        combine      = 1'b1;
        combine_slot = slot[0];
      end
    end
  end

  always_comb begin
    snoop_all_probe       = '0;
    snoop_all_probe.valid = combine;
    snoop_all_probe.line  = slot_q[combine_slot].line;
    snoop_all_probe.op    = slot_q[combine_slot].op;
  end

  // The line is held in one place at most
  assign slot_dirty   = slot_q[combine_slot].dirty;
  assign answer_dirty = slot_dirty || mshr_snoop_probe_rsp.dirty || wb_snoop_probe_rsp.dirty;
  always_comb begin
    if (slot_dirty) begin
      answer_data = data_q[combine_slot];
    end else if (mshr_snoop_probe_rsp.dirty) begin
      answer_data = mshr_snoop_probe_rsp.data;
    end else begin
      answer_data = wb_snoop_probe_rsp.data;
    end
  end

  always_comb begin
    snoop_all_inval = '0;
    snoop_all_inval.valid = combine && (slot_q[combine_slot].op == SNP_INV)
                         && (slot_q[combine_slot].hit || mshr_snoop_probe_rsp.hit);
    snoop_all_inval.line = slot_q[combine_slot].line;
  end

  always_comb begin
    snoop_wb_answer          = '0;
    snoop_wb_answer.valid    = live_i && (slot_q[0].stage == SN_ANSWER);
    snoop_wb_answer.line     = slot_q[0].line;
    snoop_wb_answer.has_data = slot_q[0].dirty;
    snoop_wb_answer_data     = data_q[0];
  end

  // ==========================================================================
  // Slot update
  // ==========================================================================

  slot_count_t count_after;

  always_comb begin
    slot_d  = slot_q;
    data_we = '0;
    for (int slot = 0; slot < SNOOP_SLOTS; slot++) begin
      data_d[slot] = data_q[slot];
    end

    if (dc_for_snoop) begin
      slot_d[dc_slot].dc_done = 1'b1;
      if (dc_mhu_coh_rsp.hit) begin
        slot_d[dc_slot].hit = 1'b1;
      end
      if (dc_mhu_coh_rsp.hit && (dc_mhu_coh_rsp.state == MESI_M)) begin
        slot_d[dc_slot].dirty = 1'b1;
        data_d[dc_slot]       = dc_mhu_coh_rsp.data;
        data_we[dc_slot]      = 1'b1;
      end
    end
    if (sc_for_snoop) begin
      slot_d[sc_slot].sc_done = 1'b1;
      if (sc_mhu_coh_rsp.hit) begin
        slot_d[sc_slot].hit = 1'b1;
      end
      if (sc_mhu_coh_rsp.hit && (sc_mhu_coh_rsp.state == MESI_M)) begin
        slot_d[sc_slot].dirty = 1'b1;
        data_d[sc_slot]       = sc_mhu_coh_rsp.data;
        data_we[sc_slot]      = 1'b1;
      end
    end

    if (combine) begin
      slot_d[combine_slot].stage = SN_ANSWER;
      slot_d[combine_slot].dirty = answer_dirty;
      data_d[combine_slot]       = answer_data;
      data_we[combine_slot]      = 1'b1;
    end

    // answered: the second slot moves up
    count_after = count_q;
    if (wb_snoop_answer_taken) begin
      slot_d[0]   = slot_d[1];
      data_d[0]   = data_d[1];
      data_we[0]  = 1'b1;
      slot_d[1]   = '0;
      count_after = count_q - 1'b1;
    end

    if (snoop_all_accept) begin
      slot_d[count_after[0]]         = '0;
      slot_d[count_after[0]].stage   = SN_LOOKUP;
      slot_d[count_after[0]].line    = l2_mhu_snp.line;
      slot_d[count_after[0]].op      = l2_mhu_snp.op;
      slot_d[count_after[0]].sc_done = !STACK_CACHE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '0;
      count_q <= '0;
    end else begin
      slot_q  <= slot_d;
      count_q <= count_after + slot_count_t'(snoop_all_accept);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < SNOOP_SLOTS; slot++) begin
      if (data_we[slot]) begin
        data_q[slot] <= data_d[slot];
      end
    end
  end

  // Fills wait while a snoop looks up the caches
  always_comb begin
    snoop_all_busy = 1'b0;
    for (int slot = 0; slot < SNOOP_SLOTS; slot++) begin
      if (slot_q[slot].stage == SN_LOOKUP) begin
        snoop_all_busy = 1'b1;
      end
      snoop_mshr_open[slot] = (slot_q[slot].stage != SN_FREE);
      snoop_mshr_line[slot] = slot_q[slot].line;
    end
  end

endmodule
