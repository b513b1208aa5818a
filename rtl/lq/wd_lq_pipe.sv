// ============================================================================
// wd_lq_pipe.sv  Back-end load pipe, E1 to E4
// ============================================================================

// Entry and port structs are read field by field
/* verilator lint_off UNUSEDSIGNAL */
module wd_lq_pipe
  import wd_pkg::*;
  import wd_lq_pkg::*;
#(
    parameter bit          STACK_CACHE = 1'b1,
    parameter int unsigned ENTRIES     = LQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // E1 sources
    input  logic             core_pipe_issue_fire,
    input  wd_ld_issue_t     core_pipe_issue,
    input  logic             lq_pipe_reissue_valid,
    input  lq_idx_t          lq_pipe_reissue_idx,
    input  logic             eau_pipe_early_fire,
    input  wd_early_dc_req_t eau_pipe_early_req,
    output logic             pipe_eau_e2_free,

    // Entry arrays
    input wd_lq_static_t [ENTRIES-1:0] lq_pipe_static,
    input wd_lq_ctrl_t   [ENTRIES-1:0] lq_pipe_ctrl,
    input wd_lq_data_t   [ENTRIES-1:0] lq_pipe_data,
    input logic          [ENTRIES-1:0] lq_pipe_kill,

    // Translation
    output wd_dtlb_req_t pipe_dtlb_req,
    input  wd_dtlb_rsp_t dtlb_pipe_rsp,
    input  logic         dtlb_pipe_wake,

    // Caches and forwarding
    output wd_dc_rd_index_t  pipe_dc_index_e2,
    output wd_cache_rd_req_t pipe_dc_req_e3,
    input  wd_cache_rd_rsp_t dc_pipe_rsp_e4,
    output logic             pipe_sc_busy,
    output wd_cache_rd_req_t pipe_sc_req,
    input  wd_cache_rd_rsp_t sc_pipe_rsp,
    output wd_fwd_req_t      pipe_sq_fwd_req_e3,
    input  wd_fwd_rsp_t      sq_pipe_fwd_rsp_e4,

    // Wake events of this and the previous cycle
    input wd_mshr_wake_t mhu_pipe_wake,
    input wd_mshr_wake_t mhu_pipe_wake_prev,
    input logic          mhu_pipe_mshr_free,
    input wd_st_data_t   sq_pipe_data,
    input wd_st_data_t   sq_pipe_data_prev,

    // Ordering events
    input wd_line_inval_t [NUM_INVAL-1:0] mhu_pipe_inval,
    input wd_st_resolve_t                 sq_pipe_resolve,

    // Entry update and result
    output wd_lq_update_t pipe_lq_update,
    output logic          pipe_lq_e3_hit,
    output logic          pipe_lq_dropped,
    output lq_idx_t       pipe_lq_e3_idx,
    output wd_result_t    pipe_lq_result
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef logic [ENTRY_W-1:0] entry_t;

  function automatic entry_t entry_of(lq_idx_t idx);
    return idx[ENTRY_W-1:0];
  endfunction

  localparam int unsigned WIN_BYTES = 16;

  wd_lq_stage_t e1;
  wd_lq_stage_t e2;
  wd_lq_stage_t e3;
  wd_lq_stage_t e4;
  wd_lq_stage_t e2_q;
  wd_lq_stage_t e3_q;
  wd_lq_stage_t e4_q;
  wd_lq_stage_t e2_payload_q;
  wd_lq_stage_t e3_payload_q;
  wd_lq_stage_t e4_payload_q;
  logic         e2_valid_q;
  logic         e3_valid_q;
  logic         e4_valid_q;

  // ==========================================================================
  // Ordering event match on one in-flight access
  // ==========================================================================

  function automatic logic event_match(paddr_t paddr, wd_size_e size, logic early, sq_ptr_t sq_tail,
                                       wd_line_inval_t [NUM_INVAL-1:0] inval,
                                       wd_st_resolve_t resolve);
    logic       hit;
    logic       older;
    logic       same_line;
    logic [6:0] load_low;
    logic [6:0] load_high;
    logic [6:0] store_low;
    logic [6:0] store_high;
    hit = 1'b0;
    for (int port = 0; port < NUM_INVAL; port++) begin
      hit |= inval[port].valid && inval[port].line == paddr[PALEN-1:LINE_OFF_W];
    end
    load_low = {1'b0, paddr[LINE_OFF_W-1:0]};
    load_high = load_low + {3'b0, size_bytes(size)};
    store_low = {1'b0, resolve.paddr[LINE_OFF_W-1:0]};
    store_high = store_low + {3'b0, resolve.bytes};
    older = sq_older(resolve.sq_ptr, sq_tail);
    same_line = resolve.paddr[PALEN-1:LINE_OFF_W] == paddr[PALEN-1:LINE_OFF_W];
    // A squashed store squashes this younger load too, so its kill is not needed
    hit |= resolve.order_valid && !early && older && same_line
        && store_low < load_high && load_low < store_high;
    return hit;
  endfunction

  // ==========================================================================
  // E1 address add or reissue read
  // ==========================================================================

  lq_idx_t       e1_idx;
  wd_lq_static_t e1_static;
  wd_lq_ctrl_t   e1_ctrl;
  wd_lq_data_t   e1_data;

  always_comb begin
    e1_idx      = lq_pipe_reissue_valid ? lq_pipe_reissue_idx : core_pipe_issue.lq_idx;
    e1_static   = lq_pipe_static[entry_of(e1_idx)];
    e1_ctrl     = lq_pipe_ctrl[entry_of(e1_idx)];
    e1_data     = lq_pipe_data[entry_of(e1_idx)];

    e1          = '0;
    e1.lq_idx   = e1_idx;
    e1.steer_sc = e1_static.steer_sc;
    e1.size     = e1_static.size;

    if (lq_pipe_reissue_valid) begin
      e1.valid  = e1_ctrl.valid && e1_ctrl.state == ST_PIPE;
      e1.early  = e1_ctrl.claimed;
      e1.xlated = e1_ctrl.xlated;
      e1.finish = e1_ctrl.finish;
      e1.part   = e1_ctrl.part;
      e1.vaddr  = e1_data.vaddr;
      e1.paddr  = e1_ctrl.part ? {e1_data.line_b, {LINE_OFF_W{1'b0}}} : e1_data.paddr;
    end else if (core_pipe_issue_fire) begin
      e1.valid = 1'b1;
      e1.vaddr = core_pipe_issue.base
               + {{(XLEN - IMM_W) {core_pipe_issue.imm[IMM_W-1]}}, core_pipe_issue.imm};
    end
  end

  // An access squashed in this cycle still makes this cycle's requests, and
  // its valid bit is cleared at the next stage's flop. This keeps the kill
  // off the cache, translation and forwarding request paths. A result of a
  // squashed load is dropped the same way before its result flop.
  logic e2_valid_d;
  logic e3_valid_d;
  logic e4_valid_d;

  assign e2_valid_d = e1.valid && !lq_pipe_kill[entry_of(e1_idx)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= e2_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e1.valid) begin
      e2_payload_q <= e1;
    end
  end

  always_comb begin
    e2_q       = e2_payload_q;
    e2_q.valid = e2_valid_q;
  end

  // ==========================================================================
  // E2 translation request and data-cache index
  // ==========================================================================

  wd_lq_static_t       early_static;
  xlen_t               early_vaddr;
  logic          [6:0] e2_end;

  // The claim wrote the virtual address at D+4, before any EIQ offer
  assign early_static     = lq_pipe_static[entry_of(eau_pipe_early_req.lq_idx)];
  assign early_vaddr      = lq_pipe_data[entry_of(eau_pipe_early_req.lq_idx)].vaddr;
  assign pipe_eau_e2_free = !e2_valid_q;

  always_comb begin
    e2 = e2_q;

    // early data-cache load fills an empty E2
    if (eau_pipe_early_fire) begin
      e2        = '0;
      e2.valid  = 1'b1;
      e2.lq_idx = eau_pipe_early_req.lq_idx;
      e2.early  = 1'b1;
      e2.xlated = 1'b1;
      e2.size   = early_static.size;
      e2.vaddr  = early_vaddr;
      e2.paddr  = eau_pipe_early_req.paddr;
    end

    // line cross
    e2_end = {1'b0, e2.vaddr[LINE_OFF_W-1:0]} + {3'b0, size_bytes(e2.size)};
    e2.split = e2.part || e2_end > 7'(LINE_BYTES);

    // A walk that ends in this cycle may be missed by this lookup
    e2.dtlb_woken = dtlb_pipe_wake;
    e2.free_seen = mhu_pipe_mshr_free;
  end

  // An early load fills only an empty E2 and is already translated, so the
  // translation request is read from the E2 flops. The EIQ offer, which
  // carries this cycle's kill, then stays off the DTLB lookup.
  always_comb begin
    pipe_dtlb_req              = '0;
    pipe_dtlb_req.valid        = e2_q.valid && !e2_q.xlated && !e2_q.finish;
    pipe_dtlb_req.vaddr        = e2_q.vaddr;
    pipe_dtlb_req.is_store     = 1'b0;

    pipe_dc_index_e2           = '0;
    pipe_dc_index_e2.valid     = e2.valid && !e2.steer_sc && !e2.finish;
    pipe_dc_index_e2.vaddr_low = e2.vaddr[11:0];
    pipe_dc_index_e2.size      = e2.size;
  end

  // stack-cache port claimed for E3
  assign pipe_sc_busy = STACK_CACHE && e2_q.valid && e2_q.steer_sc && !e2_q.finish;

  assign e3_valid_d   = e2.valid && !lq_pipe_kill[entry_of(e2.lq_idx)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_valid_q <= 1'b0;
    end else begin
      e3_valid_q <= e3_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e2.valid) begin
      e3_payload_q <= e2;
    end
  end

  always_comb begin
    e3_q       = e3_payload_q;
    e3_q.valid = e3_valid_q;
  end

  // ==========================================================================
  // E3 tag compare, stack-cache read and forwarding search
  // ==========================================================================

  wd_lq_static_t e3_static;
  logic          e3_translate;
  logic          e3_fault;

  assign e3_static = lq_pipe_static[entry_of(e3_q.lq_idx)];

  always_comb begin
    e3 = e3_q;

    e3_translate = !e3_q.xlated && !e3_q.finish;
    e3_fault     = e3_translate && dtlb_pipe_rsp.valid
                 && (dtlb_pipe_rsp.page_fault || dtlb_pipe_rsp.access_fault);

    e3.tlb_miss = e3_translate && !e3_fault && !(dtlb_pipe_rsp.valid && dtlb_pipe_rsp.hit);
    e3.exc = e3_fault;
    e3.cause = dtlb_pipe_rsp.page_fault ? EXC_LD_PAGE : EXC_LD_ACCESS;
    e3.noncache = e3_translate && !e3_fault && !e3.tlb_miss && dtlb_pipe_rsp.noncache;
    if (e3_translate) begin
      e3.paddr = dtlb_pipe_rsp.paddr;
    end
    e3.access = e3.valid && !e3_q.finish && !e3.tlb_miss && !e3.exc && !e3.noncache;

    e3.dtlb_woken = e3_q.dtlb_woken || dtlb_pipe_wake;
    e3.free_seen = e3_q.free_seen || mhu_pipe_mshr_free;
  end

  // An event that meets this access in E3 is marked for replay now, because
  // the load's result can leave two cycles later and the replay must be
  // shown by then.
  assign pipe_lq_e3_hit = e3.access && event_match(
      e3.paddr, e3.size, e3.early, e3_static.sq_tail, mhu_pipe_inval, sq_pipe_resolve
  );
  assign pipe_lq_e3_idx = e3.lq_idx;

  always_comb begin
    pipe_dc_req_e3             = '0;
    pipe_dc_req_e3.valid       = e3.access && !e3.steer_sc;
    pipe_dc_req_e3.paddr       = e3.paddr;
    pipe_dc_req_e3.size        = e3.size;
    pipe_dc_req_e3.tag.lq_idx  = e3.lq_idx;

    pipe_sc_req                = '0;
    pipe_sc_req.valid          = STACK_CACHE && e3.access && e3.steer_sc;
    pipe_sc_req.paddr          = e3.paddr;
    pipe_sc_req.size           = e3.size;
    pipe_sc_req.tag.lq_idx     = e3.lq_idx;

    pipe_sq_fwd_req_e3         = '0;
    pipe_sq_fwd_req_e3.valid   = e3.access;
    pipe_sq_fwd_req_e3.paddr   = e3.paddr;
    pipe_sq_fwd_req_e3.size    = e3.size;
    pipe_sq_fwd_req_e3.sq_tail = e3_static.sq_tail;
  end

  // A read sent for a load squashed in E3 is answered in E4 with no live
  // load behind it
  logic e4_dropped_q;

  assign e4_valid_d = e3.valid && !lq_pipe_kill[entry_of(e3.lq_idx)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e4_valid_q   <= 1'b0;
      e4_dropped_q <= 1'b0;
    end else begin
      e4_valid_q   <= e4_valid_d;
      e4_dropped_q <= e3.access && !e4_valid_d;
    end
  end

  assign pipe_lq_dropped = e4_dropped_q;

  always_ff @(posedge clk_i) begin
    if (e3.valid) begin
      e4_payload_q <= e3;
    end
  end

  always_comb begin
    e4_q       = e4_payload_q;
    e4_q.valid = e4_valid_q;
  end

  // ==========================================================================
  // E4 alignment and forwarding merge
  // ==========================================================================

  wd_lq_static_t                          e4_static;
  wd_lq_ctrl_t                            e4_ctrl;
  wd_lq_data_t                            e4_data;
  wd_cache_rd_rsp_t                       e4_rsp;
  logic             [ WIN_BYTES-1:0][7:0] e4_window;
  logic             [LINE_OFF_W-1:0]      e4_first_offset;
  logic             [           6:0]      e4_head_bytes;
  logic             [           3:0]      e4_count;
  logic             [ WIN_BYTES-1:0]      e4_need;
  logic                                   e4_fwd_all;
  logic                                   e4_hit;
  logic             [    2*XLEN-1:0]      e4_shifted;
  xlen_t                                  e4_raw;
  xlen_t                                  e4_merged;
  xlen_t                                  e4_keep;
  xlen_t                                  e4_final;
  xlen_t                                  e4_value;
  logic                                   e4_data_ready;
  logic                                   e4_mshr_done;
  logic             [               3:0]  e4_low_mask;
  logic                                   e4_misaligned;

  assign e4_static = lq_pipe_static[entry_of(e4_q.lq_idx)];
  assign e4_ctrl   = lq_pipe_ctrl[entry_of(e4_q.lq_idx)];
  assign e4_data   = lq_pipe_data[entry_of(e4_q.lq_idx)];
  assign e4_rsp    = (STACK_CACHE && e4_q.steer_sc) ? sc_pipe_rsp : dc_pipe_rsp_e4;

  assign e4_low_mask   = size_bytes(e4.size) - 4'd1;
  assign e4_misaligned = |(e4.vaddr[2:0] & e4_low_mask[2:0]);

  always_comb begin
    e4 = e4_q;

    // byte merge
    for (int b = 0; b < WIN_BYTES; b++) begin
      e4_window[b] = (sq_pipe_fwd_rsp_e4.valid && sq_pipe_fwd_rsp_e4.byte_valid[b])
                   ? sq_pipe_fwd_rsp_e4.data[8*b+:8] : e4_rsp.data[8*b+:8];
    end

    // bytes of this pass
    e4_first_offset = e4.part ? e4_data.paddr[LINE_OFF_W-1:0] : e4.paddr[LINE_OFF_W-1:0];
    e4_head_bytes   = 7'(LINE_BYTES) - {1'b0, e4_first_offset};
    if (!e4.split) begin
      e4_count = size_bytes(e4.size);
    end else if (!e4.part) begin
      e4_count = e4_head_bytes[3:0];
    end else begin
      e4_count = size_bytes(e4.size) - e4_head_bytes[3:0];
    end
    e4_need    = byte_span({1'b0, e4.paddr[2:0]}, e4_count);
    e4_fwd_all = sq_pipe_fwd_rsp_e4.valid && (sq_pipe_fwd_rsp_e4.byte_valid & e4_need) == e4_need;
    e4_hit     = e4_fwd_all || (e4_rsp.valid && e4_rsp.hit);

    // align and join the two parts of a split load
    e4_shifted = e4_window >> {e4.paddr[2:0], 3'b000};
    e4_raw     = e4_shifted[XLEN-1:0];
    e4_keep    = ~(XLEN'('1) << {e4_head_bytes[2:0], 3'b000});
    e4_merged  = (e4_data.data & e4_keep) | (e4_raw << {e4_head_bytes[2:0], 3'b000});
    if (e4.finish) begin
      e4_final = e4_data.data;
    end else if (e4.part) begin
      e4_final = e4_merged;
    end else begin
      e4_final = e4_raw;
    end
    e4_value = extend_load(e4_final, e4.size, e4_static.mem_unsigned, e4_static.fp);

    e4_data_ready = (sq_pipe_data.valid
                     && sq_pipe_data.sq_idx == sq_pipe_fwd_rsp_e4.wait_sq_idx)
                 || (sq_pipe_data_prev.valid
                     && sq_pipe_data_prev.sq_idx == sq_pipe_fwd_rsp_e4.wait_sq_idx);
    e4_mshr_done  = (mhu_pipe_wake.valid && mhu_pipe_wake.mshr == e4_rsp.mshr)
                 || (mhu_pipe_wake_prev.valid && mhu_pipe_wake_prev.mshr == e4_rsp.mshr);
  end

  // ==========================================================================
  // E4 outcome
  // ==========================================================================

  wd_lq_update_t update;
  wd_result_t    result_d;
  wd_result_t    result_q;

  always_comb begin
    update = '0;
    update.valid = e4.valid;
    update.lq_idx = e4.lq_idx;
    update.xlated = 1'b1;
    update.part = e4.part;
    update.vaddr = e4.vaddr;
    update.paddr = e4.paddr;
    update.data = e4_raw;
    update.replay = e4.access && event_match(e4.paddr, e4.size, e4.early, e4_static.sq_tail,
                                             mhu_pipe_inval, sq_pipe_resolve);

    result_d = '0;
    result_d.rob_tag = e4_static.rob_tag;
    result_d.lq_idx = e4.lq_idx;
    result_d.data = e4_value;
    result_d.tval = e4.vaddr;

    if (e4.finish) begin
      update.kind    = e4_ctrl.exc ? OUT_EXC : OUT_DONE;
      result_d.exc   = e4_ctrl.exc;
      result_d.cause = e4_data.cause;
    end else if (e4.exc) begin
      update.kind    = OUT_EXC;
      result_d.exc   = 1'b1;
      result_d.cause = e4.cause;
    end else if (e4.tlb_miss) begin
      update.xlated = 1'b0;
      update.kind   = (e4.dtlb_woken || dtlb_pipe_wake) ? OUT_READY : OUT_WAIT;
      update.cause  = WAIT_DTLB;
    end else if (e4.noncache) begin
      // device memory is accessed only naturally aligned
      if (e4.split || e4_misaligned) begin
        update.kind    = OUT_EXC;
        result_d.exc   = 1'b1;
        result_d.cause = EXC_LD_ACCESS;
      end else begin
        update.kind = OUT_NC;
      end
    end else if (sq_pipe_fwd_rsp_e4.valid && sq_pipe_fwd_rsp_e4.wait_data) begin
      update.kind   = e4_data_ready ? OUT_READY : OUT_WAIT;
      update.cause  = WAIT_DATA;
      update.sq_idx = sq_pipe_fwd_rsp_e4.wait_sq_idx;
    end else if (e4_hit) begin
      if (e4.split && !e4.part) begin
        update.kind   = OUT_PART;
        update.xlated = 1'b0;
        update.part   = 1'b1;
        update.vaddr  = {e4.vaddr[XLEN-1:LINE_OFF_W] + 1'b1, {LINE_OFF_W{1'b0}}};
      end else begin
        update.kind = OUT_DONE;
      end
    end else if (!e4_rsp.valid || e4_rsp.conflict) begin
      update.kind = OUT_READY;
    end else if (e4_rsp.miss_accepted) begin
      update.kind  = e4_mshr_done ? OUT_READY : OUT_WAIT;
      update.cause = WAIT_MSHR;
      update.mshr  = e4_rsp.mshr;
    end else begin
      update.kind  = (e4.free_seen || mhu_pipe_mshr_free) ? OUT_READY : OUT_WAIT;
      update.cause = WAIT_MSHR_FREE;
    end

    result_d.valid = e4.valid && (update.kind == OUT_DONE || update.kind == OUT_EXC);
    if (result_d.exc) begin
      result_d.data = '0;
    end else begin
      result_d.tval = '0;
    end
  end

  assign pipe_lq_update = update;

  // result register, I+4
  logic       result_valid_q;
  wd_result_t result_payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= result_d.valid && !lq_pipe_kill[entry_of(e4.lq_idx)];
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_d.valid) begin
      result_payload_q <= result_d;
    end
  end

  always_comb begin
    result_q       = result_payload_q;
    result_q.valid = result_valid_q;
  end

  assign pipe_lq_result = result_q;

endmodule
