// ============================================================================
// wd_sq_fwd.sv  Byte-granular store-to-load forwarding search
// ============================================================================

module wd_sq_fwd
  import wd_pkg::*;
  import wd_sq_pkg::*;
#(
    parameter int unsigned ENTRIES = SQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    input  wd_fwd_req_t lq_sq_fwd_req_e3,
    output wd_fwd_rsp_t sq_lq_fwd_rsp_e4,

    // Entry view
    input sq_ptr_t                 ent_fwd_head,
    input wd_sq_pa_t               ent_fwd_pa    [ENTRIES],
    input logic      [ENTRIES-1:0] ent_fwd_cover0,
    input logic      [ENTRIES-1:0] ent_fwd_cover1,
    input xlen_t                   ent_fwd_data  [ENTRIES],
    input logic      [ENTRIES-1:0] ent_fwd_ready,

    // Commit-buffer bytes for the same window
    input wd_cb_fwd_t cb_fwd_bytes_e4
);

  localparam sq_count_t ENTRY_COUNT = sq_count_t'(ENTRIES);
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  // ==========================================================================
  // E3 window and age
  // ==========================================================================

  line_addr_t               load_line;
  dw_idx_t                  load_dw;
  dw_idx_t                  load_dw_next;
  logic                     window_hi_in_line;
  logic       [ SQ_IDX_W:0] older_count;
  logic       [ SQ_IDX_W:0] span;
  sq_idx_t                  tail_idx;
  logic       [ENTRIES-1:0] older;
  logic       [ENTRIES-1:0] below_tail;
  logic       [ENTRIES-1:0] above_tail;

  assign load_line         = lq_sq_fwd_req_e3.paddr[PALEN-1:LINE_OFF_W];
  assign load_dw           = lq_sq_fwd_req_e3.paddr[LINE_OFF_W-1:3];
  assign load_dw_next      = load_dw + 3'd1;
  assign window_hi_in_line = load_dw != 3'd7;
  assign tail_idx          = lq_sq_fwd_req_e3.sq_tail[SQ_IDX_W-1:0];

  // Once the head has passed the load's tail, no store-queue entry is older
  assign span              = sq_ptr_diff(lq_sq_fwd_req_e3.sq_tail, ent_fwd_head, ENTRY_COUNT);
  assign older_count       = (span > (SQ_IDX_W + 1)'(ENTRIES)) ? '0 : span;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      older[entry] = {1'b0, sq_idx_offset(SQ_IDX_W'(entry), ent_fwd_head[SQ_IDX_W-1:0],
                                          ENTRY_COUNT)} < older_count;
      below_tail[entry] = SQ_IDX_W'(entry) < tail_idx;
      above_tail[entry] = ~below_tail[entry];
    end
  end

  // ==========================================================================
  // E3 byte cover per entry
  // ==========================================================================

  logic [ENTRIES-1:0][WINDOW_BYTES-1:0] byte_cover;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic            line0_hit;
      logic            line1_hit;
      logic      [7:0] lo_bytes;
      logic      [7:0] hi_bytes;
      wd_sq_pa_t       pa;
      pa        = ent_fwd_pa[entry];
      line0_hit = ent_fwd_cover0[entry] & (pa.line0 == load_line);
      line1_hit = ent_fwd_cover1[entry] & (pa.line1 == load_line);
      lo_bytes  = '0;
      hi_bytes  = '0;
      if (line0_hit) begin
        if (pa.dw0 == load_dw) begin
          lo_bytes = lo_bytes | pa.mask0[7:0];
          hi_bytes = hi_bytes | pa.mask0[15:8];
        end
        if (pa.dw0 + 3'd1 == load_dw) begin
          lo_bytes = lo_bytes | pa.mask0[15:8];
        end
        if (pa.dw0 == load_dw_next) begin
          hi_bytes = hi_bytes | pa.mask0[7:0];
        end
      end
      if (line1_hit && load_dw == 3'd0) begin
        lo_bytes = lo_bytes | pa.mask1;
      end
      if (!window_hi_in_line) begin
        hi_bytes = '0;
      end
      byte_cover[entry] = {hi_bytes, lo_bytes} & {WINDOW_BYTES{older[entry]}};
    end
  end

  // ==========================================================================
  // E3 youngest older writer per byte
  // ==========================================================================

  logic    [WINDOW_BYTES-1:0] pick_hit_e3;
  sq_idx_t [WINDOW_BYTES-1:0] pick_idx_e3;

  always_comb begin
    for (int window_byte = 0; window_byte < WINDOW_BYTES; window_byte++) begin
      logic [ENTRIES-1:0] writers;
      logic [        6:0] pick_low;
      logic [        6:0] pick_high;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        writers[entry] = byte_cover[entry][window_byte];
      end
      // Entries below the tail index are younger than the wrapped ones above it
      pick_low = highest_set64(64'(writers & below_tail));
      pick_high = highest_set64(64'(writers & above_tail));
      pick_hit_e3[window_byte] = pick_low[6] | pick_high[6];
      pick_idx_e3[window_byte] = pick_low[6] ? pick_low[SQ_IDX_W-1:0] : pick_high[SQ_IDX_W-1:0];
    end
  end

  // ==========================================================================
  // E3 needed bytes
  // ==========================================================================

  logic [WINDOW_BYTES-1:0] needed_e3;

  assign needed_e3 = pair_mask(
      lq_sq_fwd_req_e3.paddr[2:0], size_bytes(lq_sq_fwd_req_e3.size)
  ) & {{8{window_hi_in_line}}, 8'hff};

  // ==========================================================================
  // E3 to E4 register
  // ==========================================================================

  logic                       valid_e4;
  logic    [WINDOW_BYTES-1:0] pick_hit_e4;
  sq_idx_t [WINDOW_BYTES-1:0] pick_idx_e4;
  logic    [WINDOW_BYTES-1:0] needed_e4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_e4 <= 1'b0;
    end else begin
      valid_e4 <= lq_sq_fwd_req_e3.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lq_sq_fwd_req_e3.valid) begin
      pick_hit_e4 <= pick_hit_e3;
      pick_idx_e4 <= pick_idx_e3;
      needed_e4   <= needed_e3;
    end
  end

  // ==========================================================================
  // E4 data merge
  // ==========================================================================

  logic [WINDOW_BYTES-1:0] byte_waits;
  logic [WINDOW_BYTES-1:0] byte_valid;
  logic [      2*XLEN-1:0] byte_data;
  // Sixteen bytes need four index bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [             6:0] wait_pick;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int window_byte = 0; window_byte < WINDOW_BYTES; window_byte++) begin
      xlen_t entry_data;
      logic  entry_ready;
      entry_data  = ent_fwd_data[pick_idx_e4[window_byte][ENTRY_W-1:0]];
      entry_ready = ent_fwd_ready[pick_idx_e4[window_byte][ENTRY_W-1:0]];
      if (pick_hit_e4[window_byte]) begin
        byte_valid[window_byte]     = entry_ready;
        byte_waits[window_byte]     = ~entry_ready & needed_e4[window_byte];
        byte_data[8*window_byte+:8] = entry_data[8*(window_byte%8)+:8];
      end else begin
        byte_valid[window_byte]     = cb_fwd_bytes_e4.byte_valid[window_byte];
        byte_waits[window_byte]     = 1'b0;
        byte_data[8*window_byte+:8] = cb_fwd_bytes_e4.data[8*window_byte+:8];
      end
    end
  end

  assign wait_pick                    = lowest_set64(64'(byte_waits));

  assign sq_lq_fwd_rsp_e4.valid       = valid_e4;
  assign sq_lq_fwd_rsp_e4.byte_valid  = byte_valid & {WINDOW_BYTES{valid_e4}};
  assign sq_lq_fwd_rsp_e4.data        = byte_data;
  assign sq_lq_fwd_rsp_e4.wait_data   = valid_e4 & wait_pick[6];
  assign sq_lq_fwd_rsp_e4.wait_sq_idx = pick_idx_e4[wait_pick[3:0]];

endmodule
