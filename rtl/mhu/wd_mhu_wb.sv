// ============================================================================
// wd_mhu_wb.sv  Writeback buffer and snoop-response channel
// ============================================================================

module wd_mhu_wb
  import wd_pkg::*;
  import wd_mhu_pkg::*;
#(
    parameter int unsigned ENTRIES = WB_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    // Space reserved for the victim of each fill
    output logic wb_mshr_fill_dc_ok,
    output logic wb_mshr_fill_sc_ok,
    input  logic mshr_wb_fill_dc_start,
    input  logic mshr_wb_fill_sc_start,
    input  logic dc_wb_fill_done,
    input  logic sc_wb_fill_done,

    // Victims
    input wd_victim_t dc_wb_victim,
    input wd_victim_t sc_wb_victim,
    input logic       mshr_wb_dc_victim_silent,
    input logic       mshr_wb_sc_victim_silent,

    // Lines with an eviction open, for the request hold
    output logic       [WB_ENTRIES-1:0] wb_mshr_busy,
    output line_addr_t [WB_ENTRIES-1:0] wb_mshr_line,

    // Snoop probe; both snoop kinds treat the buffer alike
    /* verilator lint_off UNUSEDSIGNAL */
    input  snoop_probe_t snoop_wb_probe,
    /* verilator lint_on UNUSEDSIGNAL */
    output probe_rsp_t   wb_snoop_probe_rsp,

    // Lines of the snoops not yet answered
    input logic       [SNOOP_SLOTS-1:0] snoop_wb_open,
    input line_addr_t [SNOOP_SLOTS-1:0] snoop_wb_line,

    // Snoop answers
    input  answer_t    snoop_wb_answer,
    input  line_data_t snoop_wb_answer_data,
    output logic       wb_snoop_answer_taken,
    output logic       wb_snoop_evict_due,

    // Snoop-response channel and eviction acknowledgements
    output wd_l2_srsp_t mhu_l2_srsp,
    input  logic        l2_mhu_srsp_ready,
    input  logic        l2_wb_evict_ack,
    input  wb_idx_t     l2_wb_evict_id
);

  wb_entry_t  [WB_ENTRIES-1:0] entry_q;
  wb_entry_t  [WB_ENTRIES-1:0] entry_d;
  line_data_t [WB_ENTRIES-1:0] data_q;

  // A reduced build never frees the entries past ENTRIES, so writeback
  // indices and eviction ids keep their full-size encoding. The two fills
  // each reserve an entry.
  if (ENTRIES < 2 || ENTRIES > WB_ENTRIES) begin : g_size_check
    $error("wd_mhu_wb: ENTRIES must be from 2 to %0d", WB_ENTRIES);
  end

  // ==========================================================================
  // Free entries and reservations
  // ==========================================================================

  logic    free_any;
  logic    free_two;
  wb_idx_t free_low;
  wb_idx_t free_high;
  logic    dc_reserved_q;
  wb_idx_t dc_slot_q;
  logic    sc_reserved_q;
  wb_idx_t sc_slot_q;

  always_comb begin
    free_any  = 1'b0;
    free_low  = '0;
    free_high = '0;
    for (int idx = ENTRIES - 1; idx >= 0; idx--) begin
      if (entry_q[idx].phase == WB_FREE) begin
        free_any = 1'b1;
        free_low = wb_idx_t'(idx);
      end
    end
    for (int idx = 0; idx < ENTRIES; idx++) begin
      if (entry_q[idx].phase == WB_FREE) begin
        free_high = wb_idx_t'(idx);
      end
    end
    free_two = free_any && (free_low != free_high);
  end

  // The data-cache fill takes the lowest free entry and the stack-cache fill
  // the highest, so both can start in one cycle when two are free.
  assign wb_mshr_fill_dc_ok = live_i && !dc_reserved_q && free_any;
  assign wb_mshr_fill_sc_ok = live_i && !sc_reserved_q && (free_two || (free_any && dc_reserved_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_reserved_q <= 1'b0;
      dc_slot_q     <= '0;
      sc_reserved_q <= 1'b0;
      sc_slot_q     <= '0;
    end else begin
      if (mshr_wb_fill_dc_start) begin
        dc_reserved_q <= 1'b1;
        dc_slot_q     <= free_low;
      end else if (dc_wb_fill_done) begin
        dc_reserved_q <= 1'b0;
      end
      if (mshr_wb_fill_sc_start) begin
        sc_reserved_q <= 1'b1;
        sc_slot_q     <= free_high;
      end else if (sc_wb_fill_done) begin
        sc_reserved_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Snoop probe
  // ==========================================================================

  logic    [WB_ENTRIES-1:0] probe_hit;
  wb_idx_t                  probe_idx;

  always_comb begin
    probe_idx = '0;
    for (int idx = 0; idx < WB_ENTRIES; idx++) begin
      wb_mshr_busy[idx] = entry_q[idx].phase inside {WB_PENDING, WB_SENDING, WB_WAIT_ACK};
      wb_mshr_line[idx] = entry_q[idx].line;
      probe_hit[idx]    = snoop_wb_probe.valid && wb_mshr_busy[idx]
                       && (entry_q[idx].line == snoop_wb_probe.line);
      if (probe_hit[idx]) begin
        probe_idx = wb_idx_t'(idx);
      end
    end
  end

  assign wb_snoop_probe_rsp.hit   = |probe_hit;
  assign wb_snoop_probe_rsp.dirty = |probe_hit && entry_q[probe_idx].dirty;
  assign wb_snoop_probe_rsp.data  = data_q[probe_idx];

  // ==========================================================================
  // Victims behind a snoop of their line
  // ==========================================================================

  // A snoop may take a line to S between its lookup and its answer, and the
  // fill in flight may then pick that line as its victim. Such a victim waits
  // for the answer, so that the L2 sees the downgrade before the notice. A
  // victim reported before the snoop was accepted keeps its turn, because its
  // notice shows the state that the L2 snooped.
  logic [WB_ENTRIES-1:0] line_snooped;
  logic                  dc_victim_snooped;
  logic                  sc_victim_snooped;

  always_comb begin
    line_snooped      = '0;
    dc_victim_snooped = 1'b0;
    sc_victim_snooped = 1'b0;
    for (int slot = 0; slot < SNOOP_SLOTS; slot++) begin
      for (int idx = 0; idx < WB_ENTRIES; idx++) begin
        line_snooped[idx] |= snoop_wb_open[slot] && (snoop_wb_line[slot] == entry_q[idx].line);
      end
      dc_victim_snooped |= snoop_wb_open[slot] && (snoop_wb_line[slot] == dc_wb_victim.line);
      sc_victim_snooped |= snoop_wb_open[slot] && (snoop_wb_line[slot] == sc_wb_victim.line);
    end
  end

  // ==========================================================================
  // Snoop-response channel
  // ==========================================================================

  // Snoop answers go first at every message boundary. The second beat of a
  // two-beat message always follows its first, and a first beat offered and
  // not taken is offered again.
  logic    held_q;
  logic    held_is_wb_q;
  wb_idx_t held_idx_q;
  logic    second_q;
  logic    second_is_wb_q;
  wb_idx_t second_idx_q;
  logic    pending_any;
  logic    waiting_any;
  wb_idx_t pending_idx;
  logic    start_answer;
  logic    start_wb;
  logic    fire;
  logic    use_wb;
  wb_idx_t send_idx;
  logic    two_beats;

  // Evictions rotate from the entry after the last one sent
  wb_idx_t drain_rr_q;

  always_comb begin
    logic    [  WB_ENTRIES-1:0] pending;
    logic    [2*WB_ENTRIES-1:0] doubled;
    logic    [  WB_ENTRIES-1:0] shifted;
    wb_idx_t                    offset;
    waiting_any = 1'b0;
    for (int idx = 0; idx < WB_ENTRIES; idx++) begin
      pending[idx] = (entry_q[idx].phase == WB_PENDING)
                  && !(entry_q[idx].behind && line_snooped[idx]);
      waiting_any |= (entry_q[idx].phase == WB_PENDING);
    end
    doubled = {pending, pending};
    shifted = WB_ENTRIES'(doubled >> drain_rr_q);
    offset  = '0;
    for (int idx = WB_ENTRIES - 1; idx >= 0; idx--) begin
      if (shifted[idx]) begin
        offset = wb_idx_t'(idx);
      end
    end
    pending_any = |pending;
    pending_idx = drain_rr_q + offset;
  end

  assign start_answer = live_i && !second_q && (held_q ? !held_is_wb_q : snoop_wb_answer.valid);
  assign start_wb     = live_i && !second_q && (held_q ? held_is_wb_q
                                                       : !snoop_wb_answer.valid && pending_any);
  assign use_wb = second_q ? second_is_wb_q : start_wb;
  assign send_idx = second_q ? second_idx_q : held_q ? held_idx_q : pending_idx;
  assign two_beats = use_wb ? entry_q[send_idx].dirty : snoop_wb_answer.has_data;
  assign fire = mhu_l2_srsp.valid && l2_mhu_srsp_ready;

  always_comb begin
    mhu_l2_srsp       = '0;
    mhu_l2_srsp.valid = second_q || start_answer || start_wb;
    mhu_l2_srsp.beat  = second_q;
    mhu_l2_srsp.last  = second_q || !two_beats;
    if (use_wb) begin
      mhu_l2_srsp.op = entry_q[send_idx].dirty ? SRSP_PUTM : SRSP_EVICT;
      mhu_l2_srsp.line = entry_q[send_idx].line;
      mhu_l2_srsp.id = L2_ID_W'(send_idx);
      mhu_l2_srsp.data = second_q ? data_q[send_idx][HALF_LINE_W+:HALF_LINE_W]
                                  : data_q[send_idx][0+:HALF_LINE_W];
    end else begin
      mhu_l2_srsp.op = snoop_wb_answer.has_data ? SRSP_ACK_DATA : SRSP_ACK;
      mhu_l2_srsp.line = snoop_wb_answer.line;
      mhu_l2_srsp.data = second_q ? snoop_wb_answer_data[HALF_LINE_W+:HALF_LINE_W]
                                  : snoop_wb_answer_data[0+:HALF_LINE_W];
    end
    if (!two_beats && !second_q) begin
      mhu_l2_srsp.data = '0;
    end
  end

  assign wb_snoop_answer_taken = fire && !use_wb && mhu_l2_srsp.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q       <= 1'b0;
      second_is_wb_q <= 1'b0;
      second_idx_q   <= '0;
      held_q         <= 1'b0;
      held_is_wb_q   <= 1'b0;
      held_idx_q     <= '0;
      drain_rr_q     <= '0;
    end else begin
      if (fire && start_wb) begin
        drain_rr_q <= send_idx + 1'b1;
      end
      if (fire) begin
        second_q       <= !mhu_l2_srsp.last;
        second_is_wb_q <= use_wb;
        second_idx_q   <= send_idx;
      end
      held_q       <= mhu_l2_srsp.valid && !l2_mhu_srsp_ready && !second_q;
      held_is_wb_q <= use_wb;
      held_idx_q   <= send_idx;
    end
  end

  // ==========================================================================
  // Eviction wait behind snoop answers
  // ==========================================================================

  // Answers that started ahead of a waiting eviction since the last eviction
  // started. Once EVICT_AHEAD have gone, new snoops are held off, so the
  // answers still open drain and the next boundary without one takes the
  // eviction. A victim behind a snoop counts as waiting, so that a train of
  // snoops of its line cannot keep it back.
  logic [EVICT_AHEAD_W-1:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else if (fire && start_wb) begin
      ahead_q <= '0;
    end else if (fire && start_answer && waiting_any && !wb_snoop_evict_due) begin
      ahead_q <= ahead_q + 1'b1;
    end
  end

  assign wb_snoop_evict_due = (ahead_q == EVICT_AHEAD_W'(EVICT_AHEAD));

  // ==========================================================================
  // Entry update
  // ==========================================================================

  always_comb begin
    entry_d = entry_q;

    // a victim waits only for the snoops open at its report
    for (int idx = 0; idx < WB_ENTRIES; idx++) begin
      if (!line_snooped[idx]) begin
        entry_d[idx].behind = 1'b0;
      end
    end

    if (mshr_wb_fill_dc_start) begin
      entry_d[free_low].phase = WB_RESERVED;
    end
    if (mshr_wb_fill_sc_start) begin
      entry_d[free_high].phase = WB_RESERVED;
    end

    // fills that ended without a victim give their space back
    if (dc_wb_fill_done && dc_reserved_q && !dc_wb_victim.valid
        && (entry_q[dc_slot_q].phase == WB_RESERVED)) begin
      entry_d[dc_slot_q].phase = WB_FREE;
    end
    if (sc_wb_fill_done && sc_reserved_q && !sc_wb_victim.valid
        && (entry_q[sc_slot_q].phase == WB_RESERVED)) begin
      entry_d[sc_slot_q].phase = WB_FREE;
    end
    if (dc_wb_victim.valid && dc_reserved_q) begin
      if (mshr_wb_dc_victim_silent) begin
        entry_d[dc_slot_q].phase = dc_wb_fill_done ? WB_FREE : WB_RESERVED;
      end else begin
        entry_d[dc_slot_q].phase  = WB_PENDING;
        entry_d[dc_slot_q].line   = dc_wb_victim.line;
        entry_d[dc_slot_q].dirty  = (dc_wb_victim.state == MESI_M);
        entry_d[dc_slot_q].behind = dc_victim_snooped;
      end
    end
    if (sc_wb_victim.valid && sc_reserved_q) begin
      if (mshr_wb_sc_victim_silent) begin
        entry_d[sc_slot_q].phase = sc_wb_fill_done ? WB_FREE : WB_RESERVED;
      end else begin
        entry_d[sc_slot_q].phase  = WB_PENDING;
        entry_d[sc_slot_q].line   = sc_wb_victim.line;
        entry_d[sc_slot_q].dirty  = (sc_wb_victim.state == MESI_M);
        entry_d[sc_slot_q].behind = sc_victim_snooped;
      end
    end

    // A snoop on an unsent PutM takes its data, and the entry is sent as a
    // clean notice. A PutM already started is sent whole, ahead of the answer.
    if (wb_snoop_probe_rsp.hit && (entry_q[probe_idx].phase == WB_PENDING)
        && !(mhu_l2_srsp.valid && use_wb && (send_idx == probe_idx))) begin
      entry_d[probe_idx].dirty = 1'b0;
    end

    // channel
    if (fire && use_wb) begin
      entry_d[send_idx].phase = mhu_l2_srsp.last ? WB_WAIT_ACK : WB_SENDING;
    end

    if (l2_wb_evict_ack) begin
      entry_d[l2_wb_evict_id].phase = WB_FREE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      // Entries past a reduced size are held at their reset value by a
      // constant, so that synthesis ties them off instead of dropping them
      for (int idx = 0; idx < WB_ENTRIES; idx++) begin
        entry_q[idx] <= (idx < ENTRIES) ? entry_d[idx] : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int idx = 0; idx < ENTRIES; idx++) begin
      if (dc_wb_victim.valid && dc_reserved_q && !mshr_wb_dc_victim_silent
          && (dc_slot_q == wb_idx_t'(idx))) begin
        data_q[idx] <= dc_wb_victim.data;
      end else if (sc_wb_victim.valid && sc_reserved_q && !mshr_wb_sc_victim_silent
                   && (sc_slot_q == wb_idx_t'(idx))) begin
        data_q[idx] <= sc_wb_victim.data;
      end
    end
  end

endmodule
