// ============================================================================
// wd_cb.sv  Merging commit buffer and cache drain
// ============================================================================

module wd_cb
  import wd_pkg::*;
  import wd_sq_pkg::*;
#(
    parameter bit          STACK_CACHE = 1'b1,
    parameter int unsigned CB_DEPTH    = CB_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Store parts from the store-queue head
    input  wd_cb_merge_t sq_cb_merge,
    output logic         cb_sq_merge_accept,
    output logic         cb_sq_empty,

    // Forwarding windows, E3 request and E4 bytes
    input  wd_fwd_req_t [NUM_LD_PIPES-1:0] lq_cb_fwd_req_e3,
    output wd_cb_fwd_t  [NUM_LD_PIPES-1:0] cb_sq_fwd_bytes_e4,

    // Disambiguator probe
    input  wd_cb_probe_t [DEC_WIDTH-1:0] eau_cb_probe_d4,
    output logic         [DEC_WIDTH-1:0] cb_eau_probe_hit_d4,

    // Drain
    output wd_cache_wr_req_t cb_dc_wr_req,
    input  logic             dc_cb_wr_ready,
    input  wd_cache_wr_rsp_t dc_cb_wr_rsp,
    output wd_cache_wr_req_t cb_sc_wr_req,
    input  logic             sc_cb_wr_ready,
    input  wd_cache_wr_rsp_t sc_cb_wr_rsp,

    // Miss handling and errors
    input  wd_mshr_wake_t mhu_cb_wake,
    input  logic          mhu_cb_mshr_free,
    output wd_buserr_t    cb_regs_buserr
);

  localparam int unsigned SLOT_W = (CB_DEPTH > 1) ? $clog2(CB_DEPTH) : 1;

  localparam int unsigned NUM_CACHES = 2;
  localparam int unsigned DC_SIDE = 0;
  localparam int unsigned SC_SIDE = 1;

  if (CB_DEPTH < 1 || CB_DEPTH > 2 ** CB_IDX_W) begin : g_depth_check
    $error("wd_cb: CB_DEPTH out of range");
  end

  // ==========================================================================
  // Entry state
  // ==========================================================================

  wd_cb_entry_t                entry_q    [CB_DEPTH];
  wd_cb_entry_t                entry_d    [CB_DEPTH];
  // Packed so that the three whole-row readers stay on flops
  line_data_t   [CB_DEPTH-1:0] entry_data;

  // Entries that hold merged store bytes for forwarding and probes
  logic         [CB_DEPTH-1:0] live;

  always_comb begin
    for (int entry = 0; entry < CB_DEPTH; entry++) begin
      live[entry] = entry_q[entry].valid & ~entry_q[entry].dropped;
    end
  end

  always_comb begin
    cb_sq_empty = 1'b1;
    for (int entry = 0; entry < CB_DEPTH; entry++) begin
      if (entry_q[entry].valid) begin
        cb_sq_empty = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Merge
  // ==========================================================================

  logic    [  CB_DEPTH-1:0] merge_match;
  logic    [  CB_DEPTH-1:0] merge_write;
  // Entry indices take the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [           6:0] free_pick;
  logic    [           6:0] match_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     merge_hit;
  cb_idx_t                  merge_target;
  logic    [LINE_BYTES-1:0] merge_mask;
  logic    [ CB_DWORDS-1:0] merge_dwords;
  cb_idx_t                  last_merged_q;

  always_comb begin
    logic [CB_DEPTH-1:0] free_entries;
    for (int entry = 0; entry < CB_DEPTH; entry++) begin
      merge_match[entry]  = live[entry] & (entry_q[entry].line == sq_cb_merge.line);
      free_entries[entry] = ~entry_q[entry].valid;
    end
    free_pick  = lowest_set64(64'(free_entries));
    match_pick = lowest_set64(64'(merge_match));
  end

  // One live entry at most per line, so a hit needs no age order
  assign merge_hit          = match_pick[6];
  assign merge_target       = merge_hit ? match_pick[CB_IDX_W-1:0] : free_pick[CB_IDX_W-1:0];
  assign cb_sq_merge_accept = sq_cb_merge.valid & (merge_hit | free_pick[6]);
  assign merge_mask         = LINE_BYTES'(sq_cb_merge.mask) << {sq_cb_merge.dw, 3'b000};

  always_comb begin
    for (int dword = 0; dword < CB_DWORDS; dword++) begin
      merge_dwords[dword] = |merge_mask[8*dword+:8];
    end
    for (int entry = 0; entry < CB_DEPTH; entry++) begin
      merge_write[entry] = cb_sq_merge_accept & (merge_target == CB_IDX_W'(entry));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_merged_q <= '0;
    end else if (cb_sq_merge_accept) begin
      last_merged_q <= merge_target;
    end
  end

  // Merged bytes take the lane of their address
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < CB_DEPTH; entry++) begin
      for (int line_byte = 0; line_byte < LINE_BYTES; line_byte++) begin
        if (merge_write[entry] && merge_mask[line_byte]) begin
          entry_data[entry][8*line_byte+:8] <= sq_cb_merge.data[8*(line_byte%8)+:8];
        end
      end
    end
  end

  // ==========================================================================
  // Drain pick
  // ==========================================================================

  wd_cb_out_t                  out_q;
  logic                        out_fire;
  logic                        out_load;
  logic       [   CB_FIFO_W:0] credit_q   [NUM_CACHES];
  logic       [NUM_CACHES-1:0] side_open;
  logic       [  CB_DEPTH-1:0] drainable;
  logic                        hold_last;
  cb_idx_t                     rr_q;
  logic                        pick_valid;
  cb_idx_t                     pick_entry;
  dw_idx_t                     pick_dw;
  logic                        pick_stack;

  assign out_fire  = out_q.valid & (out_q.to_stack ? sc_cb_wr_ready : dc_cb_wr_ready);

  // Keep the newest entry open while stores stream in, so they merge
  assign hold_last = sq_cb_merge.valid & free_pick[6];

  always_comb begin
    for (int side = 0; side < NUM_CACHES; side++) begin
      side_open[side] = credit_q[side] < (CB_FIFO_W + 1)'(CB_FIFO_DEPTH);
    end
    for (int entry = 0; entry < CB_DEPTH; entry++) begin
      logic side_stack;
      side_stack = STACK_CACHE & entry_q[entry].to_stack;
      drainable[entry] = live[entry] & ~entry_q[entry].wait_wake & ~entry_q[entry].wait_free
                       & (|(entry_q[entry].pend & ~entry_q[entry].flight))
                       & side_open[side_stack ? SC_SIDE : DC_SIDE]
                       & ~(hold_last & (last_merged_q == CB_IDX_W'(entry)));
    end
  end

  // Round robin from the entry after the last one picked
  always_comb begin
    pick_valid = 1'b0;
    pick_entry = '0;
    for (int step = CB_DEPTH - 1; step >= 0; step--) begin
      logic    [CB_IDX_W:0] position;
      cb_idx_t              candidate;
      position = {1'b0, rr_q} + (CB_IDX_W + 1)'(step + 1);
      if (position >= (CB_IDX_W + 1)'(CB_DEPTH)) begin
        position = position - (CB_IDX_W + 1)'(CB_DEPTH);
      end
      candidate = position[CB_IDX_W-1:0];
      if (drainable[candidate[SLOT_W-1:0]]) begin
        pick_valid = 1'b1;
        pick_entry = candidate;
      end
    end
  end

  always_comb begin
    logic [CB_DWORDS-1:0] dw_open;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [          6:0] dw_pick;
    /* verilator lint_on UNUSEDSIGNAL */
    // A doubleword with a write in flight waits for its response
    dw_open    = entry_q[pick_entry[SLOT_W-1:0]].pend & ~entry_q[pick_entry[SLOT_W-1:0]].flight;
    dw_pick    = lowest_set64(64'(dw_open));
    pick_dw    = dw_pick[2:0];
    pick_stack = STACK_CACHE & entry_q[pick_entry[SLOT_W-1:0]].to_stack;
  end

  assign out_load = pick_valid & (~out_q.valid | out_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      rr_q  <= '0;
    end else begin
      if (out_load) begin
        out_q.valid    <= 1'b1;
        out_q.entry    <= pick_entry;
        out_q.dw       <= pick_dw;
        out_q.to_stack <= pick_stack;
        out_q.paddr    <= {entry_q[pick_entry[SLOT_W-1:0]].line, pick_dw, 3'b000};
        out_q.byte_en  <= entry_q[pick_entry[SLOT_W-1:0]].mask[8*pick_dw+:8];
        out_q.data     <= entry_data[pick_entry][64*pick_dw+:64];
        rr_q           <= pick_entry;
      end else if (out_fire) begin
        out_q.valid <= 1'b0;
      end
    end
  end

  always_comb begin
    cb_dc_wr_req         = '0;
    cb_dc_wr_req.valid   = out_q.valid & ~out_q.to_stack;
    cb_dc_wr_req.paddr   = out_q.paddr;
    cb_dc_wr_req.byte_en = out_q.byte_en;
    cb_dc_wr_req.data    = out_q.data;
    cb_sc_wr_req         = '0;
    if (STACK_CACHE) begin
      cb_sc_wr_req.valid   = out_q.valid & out_q.to_stack;
      cb_sc_wr_req.paddr   = out_q.paddr;
      cb_sc_wr_req.byte_en = out_q.byte_en;
      cb_sc_wr_req.data    = out_q.data;
    end
  end

  // ==========================================================================
  // Writes in flight, one FIFO per cache
  // ==========================================================================

  wd_cache_wr_rsp_t [NUM_CACHES-1:0] side_rsp;
  logic             [NUM_CACHES-1:0] side_push;
  logic             [NUM_CACHES-1:0] side_load;
  wd_cb_flight_t    [NUM_CACHES-1:0] side_head;

  assign side_rsp[DC_SIDE]  = dc_cb_wr_rsp;
  assign side_rsp[SC_SIDE]  = STACK_CACHE ? sc_cb_wr_rsp : '0;
  assign side_push[DC_SIDE] = out_fire & ~out_q.to_stack;
  assign side_push[SC_SIDE] = out_fire & out_q.to_stack;
  assign side_load[DC_SIDE] = out_load & ~pick_stack;
  assign side_load[SC_SIDE] = out_load & pick_stack;

  for (genvar side = 0; side < NUM_CACHES; side++) begin : g_flight
    wd_cb_flight_t [CB_FIFO_DEPTH-1:0] slot_q;
    logic          [    CB_FIFO_W-1:0] wr_ptr_q;
    logic          [    CB_FIFO_W-1:0] rd_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q       <= '0;
        rd_ptr_q       <= '0;
        credit_q[side] <= '0;
      end else begin
        if (side_push[side]) begin
          wr_ptr_q <= wr_ptr_q + 1'b1;
        end
        if (side_rsp[side].valid) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
        // Credits are taken at the drain pick and returned with the response
        credit_q[side] <= credit_q[side] + (CB_FIFO_W + 1)'(side_load[side])
                        - (CB_FIFO_W + 1)'(side_rsp[side].valid);
      end
    end

    always_ff @(posedge clk_i) begin
      if (side_push[side]) begin
        slot_q[wr_ptr_q] <= '{entry: out_q.entry, dw: out_q.dw};
      end
    end

    assign side_head[side] = slot_q[rd_ptr_q];
  end

  // ==========================================================================
  // Wake history
  // ==========================================================================

  // A miss can merge into an MSHR that ends in the same or the previous
  // cycle, so the response also checks the wake seen one cycle earlier.
  logic      wake_valid_q;
  mshr_idx_t wake_mshr_q;
  logic      free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_valid_q <= 1'b0;
      wake_mshr_q <= '0;
      free_q <= 1'b0;
    end else begin
      wake_valid_q <= mhu_cb_wake.valid;
      wake_mshr_q <= mhu_cb_wake.mshr;
      free_q <= mhu_cb_mshr_free;
    end
  end

  // ==========================================================================
  // Bus-error report, one a cycle
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic [6:0] report_pick;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic [CB_DEPTH-1:0] reports;
    for (int entry = 0; entry < CB_DEPTH; entry++) begin
      reports[entry] = entry_q[entry].report;
    end
    report_pick = lowest_set64(64'(reports));
  end

  // A reduced buffer reads only the low bits of the entry index
  /* verilator lint_off UNUSEDSIGNAL */
  cb_idx_t       report_entry;
  logic    [6:0] report_byte;
  /* verilator lint_on UNUSEDSIGNAL */

  // Report the lowest byte the entry held
  assign report_entry = report_pick[CB_IDX_W-1:0];
  assign report_byte = lowest_set64(entry_q[report_entry[SLOT_W-1:0]].mask);
  assign cb_regs_buserr.valid = report_pick[6];
  assign cb_regs_buserr.paddr = {
    entry_q[report_entry[SLOT_W-1:0]].line, report_byte[LINE_OFF_W-1:0]
  };

  // ==========================================================================
  // Entry next state
  // ==========================================================================

  always_comb begin
    for (int entry = 0; entry < CB_DEPTH; entry++) begin
      entry_d[entry] = entry_q[entry];

      // drain pick
      if (out_load && pick_entry == CB_IDX_W'(entry)) begin
        entry_d[entry].pend[pick_dw]   = 1'b0;
        entry_d[entry].flight[pick_dw] = 1'b1;
      end

      // responses
      for (int side = 0; side < NUM_CACHES; side++) begin
        if (side_rsp[side].valid && side_head[side].entry == CB_IDX_W'(entry)) begin
          entry_d[entry].flight[side_head[side].dw] = 1'b0;
          if (!side_rsp[side].done && !entry_q[entry].dropped) begin
            entry_d[entry].pend[side_head[side].dw] = 1'b1;
            if (side_rsp[side].miss_accepted) begin
              if (mhu_cb_wake.valid && mhu_cb_wake.mshr == side_rsp[side].mshr) begin
                entry_d[entry].dropped = mhu_cb_wake.error;
                entry_d[entry].report  = mhu_cb_wake.error;
              end else if (wake_valid_q && wake_mshr_q == side_rsp[side].mshr) begin
                // The MSHR may have been reused since, so only retry
                entry_d[entry].wait_wake = 1'b0;
              end else begin
                entry_d[entry].wait_wake = 1'b1;
                entry_d[entry].wait_free = 1'b0;
                entry_d[entry].mshr      = side_rsp[side].mshr;
              end
            end else if (!mhu_cb_mshr_free && !free_q && !entry_q[entry].wait_wake) begin
              entry_d[entry].wait_free = 1'b1;
            end
          end
        end
      end

      // wakes
      if (entry_q[entry].wait_wake && mhu_cb_wake.valid && mhu_cb_wake.mshr == entry_q[entry].mshr) begin
        entry_d[entry].wait_wake = 1'b0;
        if (mhu_cb_wake.error) begin
          entry_d[entry].dropped = 1'b1;
          entry_d[entry].report  = 1'b1;
        end
      end
      if (mhu_cb_mshr_free) begin
        entry_d[entry].wait_free = 1'b0;
      end

      // merge or allocate
      if (merge_write[entry]) begin
        if (merge_hit) begin
          entry_d[entry].pend = entry_d[entry].pend | merge_dwords;
          entry_d[entry].mask = entry_q[entry].mask | merge_mask;
        end else begin
          entry_d[entry]          = '0;
          entry_d[entry].valid    = 1'b1;
          entry_d[entry].to_stack = sq_cb_merge.to_stack;
          entry_d[entry].line     = sq_cb_merge.line;
          entry_d[entry].mask     = merge_mask;
          entry_d[entry].pend     = merge_dwords;
        end
      end

      // A dropped entry only waits for its writes in flight. A store merged
      // in the cycle of the drop goes with it and is covered by its report.
      if (entry_d[entry].dropped) begin
        entry_d[entry].pend      = '0;
        entry_d[entry].wait_wake = 1'b0;
        entry_d[entry].wait_free = 1'b0;
      end

      // reported this cycle
      if (report_pick[6] && report_pick[CB_IDX_W-1:0] == CB_IDX_W'(entry)) begin
        entry_d[entry].report = 1'b0;
      end

      // release
      if (entry_d[entry].valid && entry_d[entry].pend == '0 && entry_d[entry].flight == '0
          && !entry_d[entry].report) begin
        entry_d[entry].valid   = 1'b0;
        entry_d[entry].dropped = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < CB_DEPTH; entry++) begin
        entry_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < CB_DEPTH; entry++) begin
        entry_q[entry] <= entry_d[entry];
      end
    end
  end

  // ==========================================================================
  // Forwarding window
  // ==========================================================================

  for (genvar pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin : g_fwd
    logic       [  CB_DEPTH-1:0] hit_e3;
    logic       [  CB_DEPTH-1:0] hit_e4;
    dw_idx_t                     dw_e4;
    line_data_t                  line_data;
    logic       [LINE_BYTES-1:0] line_mask;

    always_comb begin
      for (int entry = 0; entry < CB_DEPTH; entry++) begin
        hit_e3[entry] = live[entry]
                      & (entry_q[entry].line == lq_cb_fwd_req_e3[pipe].paddr[PALEN-1:LINE_OFF_W]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hit_e4 <= '0;
        dw_e4  <= '0;
      end else begin
        hit_e4 <= hit_e3 & {CB_DEPTH{lq_cb_fwd_req_e3[pipe].valid}};
        dw_e4  <= lq_cb_fwd_req_e3[pipe].paddr[LINE_OFF_W-1:3];
      end
    end

    // Bytes past the end of the line are never forwarded
    always_comb begin
      line_data = '0;
      line_mask = '0;
      for (int entry = 0; entry < CB_DEPTH; entry++) begin
        if (hit_e4[entry]) begin
          line_data = line_data | entry_data[entry];
          line_mask = line_mask | entry_q[entry].mask;
        end
      end
      for (int window_byte = 0; window_byte < WINDOW_BYTES; window_byte++) begin
        logic [6:0] line_byte;
        line_byte = {1'b0, dw_e4, 3'b000} + 7'(window_byte);
        if (line_byte < 7'(LINE_BYTES)) begin
          cb_sq_fwd_bytes_e4[pipe].byte_valid[window_byte] = line_mask[line_byte[5:0]];
          cb_sq_fwd_bytes_e4[pipe].data[8*window_byte+:8]  = line_data[8*line_byte[5:0]+:8];
        end else begin
          cb_sq_fwd_bytes_e4[pipe].byte_valid[window_byte] = 1'b0;
          cb_sq_fwd_bytes_e4[pipe].data[8*window_byte+:8]  = '0;
        end
      end
    end
  end

  // ==========================================================================
  // Disambiguator probe
  // ==========================================================================

  always_comb begin
    for (int probe = 0; probe < DEC_WIDTH; probe++) begin
      logic [LINE_BYTES-1:0] load_mask;
      load_mask = LINE_BYTES'((65'd1 << size_bytes(eau_cb_probe_d4[probe].size)) - 65'd1) <<
          eau_cb_probe_d4[probe].paddr[LINE_OFF_W-1:0];
      cb_eau_probe_hit_d4[probe] = 1'b0;
      for (int entry = 0; entry < CB_DEPTH; entry++) begin
        if (eau_cb_probe_d4[probe].valid && live[entry]
            && entry_q[entry].line == eau_cb_probe_d4[probe].paddr[PALEN-1:LINE_OFF_W]
            && |(entry_q[entry].mask & load_mask)) begin
          cb_eau_probe_hit_d4[probe] = 1'b1;
        end
      end
    end
  end

endmodule
