// ============================================================================
// wd_fed_formal.sv  Disambiguator ordering harness with shadow stores
// ============================================================================

module wd_fed_formal
  import wd_pkg::*;
  import wd_fed_pkg::*;
(
    input logic clk_i,

    // Free choices, legalized below
    input logic                      any_store,
    input wd_size_e                  any_size,
    input logic                      any_load,
    input logic                      any_release,
    input logic                      any_flush,
    input logic                      any_early,
    input logic     [           1:0] any_early_pick,
    input logic                      any_late,
    input logic     [           1:0] any_late_pick,
    input logic     [           3:0] any_late_bytes,
    input logic                      any_cross,
    input logic                      any_line,
    input logic     [LINE_OFF_W-1:0] any_first,
    input logic     [LINE_END_W-1:0] any_last,
    input logic                      any_high_line,
    input logic     [LINE_END_W-1:0] any_high_last,
    input logic                      any_ld_line,
    input logic     [LINE_OFF_W-1:0] any_ld_first,
    input logic     [LINE_END_W-1:0] any_ld_last
);

  // ==========================================================================
  // Reduced sizes
  // ==========================================================================

  // At most four stores are in flight and addresses use two lines, so the
  // ring never wraps within the depth but every compare path is reached.
  localparam int unsigned SHADOW = 4;
  localparam int unsigned STAGES = 4;

  typedef logic [PALEN:0] addr_ext_t;
  typedef logic [SHADOW-1:0] shadow_mask_t;

  function automatic paddr_t line_base(logic line);
    return paddr_t'({line, {LINE_OFF_W{1'b0}}});
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic [1:0] reset_count = 2'd0;
  logic       rst_n;

  always_ff @(posedge clk_i) begin
    if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  end

  assign rst_n = reset_count != 2'd0;

  // ==========================================================================
  // Shadow stores in program order
  // ==========================================================================

  logic         [       2:0]                 sh_head_q;
  logic         [       2:0]                 sh_tail_q;
  sq_idx_t                                   sq_head_q;
  sq_idx_t                                   sq_next_q;
  sq_idx_t      [SHADOW-1:0]                 sh_sq_q;
  logic         [SHADOW-1:0]                 sh_fed_q;
  logic         [SHADOW-1:0][ FED_IDX_W-1:0] sh_idx_q;
  logic         [SHADOW-1:0]                 sh_resolved_q;
  logic         [SHADOW-1:0][           1:0] sh_parts_q;
  logic         [SHADOW-1:0][BYTE_CNT_W-1:0] sh_need_q;
  logic         [SHADOW-1:0][BYTE_CNT_W-1:0] sh_got_q;
  addr_ext_t    [SHADOW-1:0][           1:0] sh_lo_q;
  addr_ext_t    [SHADOW-1:0][           1:0] sh_hi_q;
  shadow_mask_t                              sh_live;
  logic         [       2:0]                 sh_count;

  assign sh_count = sh_tail_q - sh_head_q;

  always_comb begin
    for (int pos = 0; pos < SHADOW; pos++) begin
      sh_live[pos] = (3'(pos - int'(sh_head_q[1:0])) & 3'd3) < sh_count || (sh_count == 3'd4);
    end
  end

  // ==========================================================================
  // Legal stimulus
  // ==========================================================================

  logic [           1:0] new_pos;
  logic                  flush_v;
  logic                  dec_store_v;
  logic                  dec_load_v;
  logic                  dec_v;
  logic                  release_v;
  logic                  early_v;
  logic                  late_v;
  logic [           1:0] early_pos;
  logic [           1:0] late_pos;
  logic                  early_span_ok;
  logic                  late_span_ok;
  logic [BYTE_CNT_W-1:0] late_left;

  assign new_pos = sh_tail_q[1:0];
  assign flush_v = rst_n && any_flush;
  assign dec_store_v = rst_n && !flush_v && any_store && (sh_count < 3'(SHADOW));
  assign dec_load_v = rst_n && !flush_v && any_load;
  assign dec_v = dec_store_v || dec_load_v;
  assign release_v = rst_n && !flush_v && any_release && (sh_count != 3'd0);

  assign early_pos = any_early_pick;
  assign early_span_ok = (LINE_END_W'(any_first) < any_last) &&
                         (any_last <= LINE_END_W'(LINE_BYTES)) &&
                         (!any_cross || ((any_high_last != '0) &&
                                         (any_high_last <= LINE_END_W'(LINE_BYTES))));
  assign early_v       = rst_n && !flush_v && any_early && sh_live[early_pos] &&
                         sh_fed_q[early_pos] && !sh_resolved_q[early_pos] &&
                         (sh_parts_q[early_pos] == 2'd0) && early_span_ok &&
                         !(release_v && (early_pos == sh_head_q[1:0]));

  // The store pipe sends at most two parts, and a second part completes the store
  assign late_pos = any_late_pick;
  assign late_left = sh_need_q[late_pos] - sh_got_q[late_pos];
  assign late_span_ok = (any_late_bytes != '0) && (any_late_bytes <= late_left) &&
                        ((sh_parts_q[late_pos] == 2'd0) || (any_late_bytes == late_left)) &&
                        ((LINE_END_W'(any_first) + LINE_END_W'(any_late_bytes)) <=
                         LINE_END_W'(LINE_BYTES));
  assign late_v       = rst_n && !flush_v && any_late && sh_live[late_pos] &&
                        !sh_resolved_q[late_pos] && late_span_ok &&
                        !(early_v && (early_pos == late_pos)) &&
                        !(release_v && (late_pos == sh_head_q[1:0]));

  // ==========================================================================
  // Design
  // ==========================================================================

  logic            [DEC_WIDTH-1:0] sq_uop_d;
  sq_idx_t         [DEC_WIDTH-1:0] sq_idx_d;
  wd_size_e        [DEC_WIDTH-1:0] size_d;
  wd_fed_alloc_t   [DEC_WIDTH-1:0] alloc_d;
  fed_ptr_t        [DEC_WIDTH-1:0] tail_d;
  wd_fed_resolve_t [DEC_WIDTH-1:0] resolve_d3;
  wd_st_resolve_t                  late_resolve;
  logic            [DEC_WIDTH-1:0] ld_valid_d3;
  fed_ptr_t        [DEC_WIDTH-1:0] ld_tail_d3;
  wd_fed_range_t   [DEC_WIDTH-1:0] ld_range_d4;
  logic            [DEC_WIDTH-1:0] unresolved_d4;
  logic            [DEC_WIDTH-1:0] overlap_d4;
  logic                            overflow_d4;

  always_comb begin
    sq_uop_d                      = '0;
    sq_idx_d                      = '0;
    size_d                        = {DEC_WIDTH{SIZE_B}};
    sq_uop_d[0]                   = dec_store_v;
    sq_idx_d[0]                   = sq_next_q;
    size_d[0]                     = any_size;

    resolve_d3                    = '0;
    resolve_d3[0].valid           = early_v;
    resolve_d3[0].idx             = sh_idx_q[early_pos];
    resolve_d3[0].low.valid       = 1'b1;
    resolve_d3[0].low.span.line   = line_addr_t'(any_line);
    resolve_d3[0].low.span.first  = any_first;
    resolve_d3[0].low.span.last   = any_last;
    resolve_d3[0].high.valid      = any_cross;
    resolve_d3[0].high.span.line  = line_addr_t'(any_high_line);
    resolve_d3[0].high.span.first = '0;
    resolve_d3[0].high.span.last  = any_high_last;

    late_resolve                  = '0;
    late_resolve.valid            = late_v;
    late_resolve.sq_idx           = sh_sq_q[late_pos];
    late_resolve.paddr            = line_base(any_line) | paddr_t'(any_first);
    late_resolve.bytes            = any_late_bytes;
  end

  wd_fed u_fed (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .eau_fed_alloc_en_d   (dec_v),
      .eau_fed_sq_uop_d     (sq_uop_d),
      .eau_fed_ranged_d     (sq_uop_d),
      .eau_fed_size_d       (size_d),
      .eau_fed_sq_idx_d     (sq_idx_d),
      .fed_eau_alloc_d      (alloc_d),
      .fed_eau_tail_d       (tail_d),
      .eau_fed_resolve_d3   (resolve_d3),
      .sq_fed_resolve       (late_resolve),
      .sq_fed_to_cb         ({1'b0, release_v}),
      .sq_fed_inflight      ((SQ_IDX_W + 1)'(sh_count)),
      .eau_fed_st_commit    ({2'b0, release_v}),
      .eau_fed_recover      (1'b0),
      .eau_fed_flush        (flush_v),
      .eau_fed_restore_tail ('0),
      .eau_fed_ld_valid_d3  (ld_valid_d3),
      .eau_fed_ld_tail_d3   (ld_tail_d3),
      .eau_fed_ld_range_d4  (ld_range_d4),
      .fed_eau_unresolved_d4(unresolved_d4),
      .fed_eau_overlap_d4   (overlap_d4),
      .fed_eau_overflow_d4  (overflow_d4)
  );

  // ==========================================================================
  // Load pipe from decode to D+4
  // ==========================================================================

  logic         [STAGES-1:0] ld_valid_q;
  fed_ptr_t     [STAGES-1:0] ld_tail_q;
  shadow_mask_t [STAGES-1:0] ld_older_q;
  shadow_mask_t              release_mask;

  always_comb begin
    release_mask = '0;
    if (release_v) release_mask[sh_head_q[1:0]] = 1'b1;
  end

  always_comb begin
    ld_valid_d3               = '0;
    ld_tail_d3                = '0;
    ld_range_d4               = '0;
    ld_valid_d3[0]            = ld_valid_q[2];
    ld_tail_d3[0]             = ld_tail_q[2];

    ld_range_d4[0].valid      = ld_valid_q[3];
    ld_range_d4[0].span.line  = line_addr_t'(any_ld_line);
    ld_range_d4[0].span.first = any_ld_first;
    ld_range_d4[0].span.last  = any_ld_last;
  end

  // ==========================================================================
  // Shadow update
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      sh_head_q     <= '0;
      sh_tail_q     <= '0;
      sq_head_q     <= '0;
      sq_next_q     <= '0;
      sh_resolved_q <= '0;
      ld_valid_q    <= '0;
    end else begin
      // load pipe
      for (int stage = STAGES - 1; stage > 0; stage--) begin
        ld_valid_q[stage] <= ld_valid_q[stage-1] && !flush_v;
        ld_tail_q[stage]  <= ld_tail_q[stage-1];
        ld_older_q[stage] <= ld_older_q[stage-1] & ~release_mask;
      end
      ld_valid_q[0] <= dec_load_v;
      ld_tail_q[0] <= tail_d[1];
      ld_older_q[0] <= (sh_live & ~release_mask) |
                       (dec_store_v ? shadow_mask_t'(1) << new_pos : '0);

      // stores
      if (dec_store_v) begin
        sh_sq_q[new_pos] <= sq_next_q;
        sh_fed_q[new_pos] <= alloc_d[0].valid;
        sh_idx_q[new_pos] <= alloc_d[0].idx;
        sh_resolved_q[new_pos] <= 1'b0;
        sh_parts_q[new_pos] <= 2'd0;
        sh_need_q[new_pos] <= size_bytes(any_size);
        sh_got_q[new_pos] <= '0;
        sq_next_q <= (sq_next_q == sq_idx_t'(SQ_ENTRIES - 1)) ? '0 : sq_next_q + sq_idx_t'(1);
        sh_tail_q <= sh_tail_q + 3'd1;
      end
      if (release_v) begin
        sh_head_q <= sh_head_q + 3'd1;
        sq_head_q <= (sq_head_q == sq_idx_t'(SQ_ENTRIES - 1)) ? '0 : sq_head_q + sq_idx_t'(1);
      end
      if (early_v) begin
        sh_resolved_q[early_pos] <= 1'b1;
        sh_parts_q[early_pos] <= any_cross ? 2'd2 : 2'd1;
        sh_lo_q[early_pos][0] <= addr_ext_t'(line_base(any_line)) + addr_ext_t'(any_first);
        sh_hi_q[early_pos][0] <= addr_ext_t'(line_base(any_line)) + addr_ext_t'(any_last);
        sh_lo_q[early_pos][1] <= addr_ext_t'(line_base(any_high_line));
        sh_hi_q[early_pos][1] <= addr_ext_t'(line_base(any_high_line)) + addr_ext_t'(any_high_last);
      end
      if (late_v && sh_fed_q[late_pos]) begin
        sh_parts_q[late_pos] <= sh_parts_q[late_pos] + 2'd1;
        sh_got_q[late_pos] <= sh_got_q[late_pos] + any_late_bytes;
        sh_resolved_q[late_pos] <= (any_late_bytes == late_left);
        sh_lo_q[late_pos][sh_parts_q[late_pos][0]] <= addr_ext_t'(line_base(
            any_line
        )) + addr_ext_t'(any_first);
        sh_hi_q[late_pos][sh_parts_q[late_pos][0]] <= addr_ext_t'(line_base(
            any_line
        )) + addr_ext_t'(any_first) + addr_ext_t'(any_late_bytes);
      end
      // A flush with nothing committed empties the store queue
      if (flush_v) begin
        sh_tail_q  <= sh_head_q;
        sq_next_q  <= sq_head_q;
        ld_valid_q <= '0;
      end
    end
  end

  // ==========================================================================
  // No cleared load passes an older store that is open or overlaps it
  // ==========================================================================

  addr_ext_t ld_lo;
  addr_ext_t ld_hi;
  logic      ld_cleared;
  logic      range_ok;

  assign ld_lo = addr_ext_t'(line_base(any_ld_line)) + addr_ext_t'(any_ld_first);
  assign ld_hi = addr_ext_t'(line_base(any_ld_line)) + addr_ext_t'(any_ld_last);
  assign range_ok   = (LINE_END_W'(any_ld_first) < any_ld_last) &&
                      (any_ld_last <= LINE_END_W'(LINE_BYTES));
  assign ld_cleared = rst_n && ld_valid_q[3] && range_ok && !flush_v && !unresolved_d4[0] &&
                      !overlap_d4[0] && !overflow_d4;

  always_comb begin
    if (ld_cleared) begin
      for (int pos = 0; pos < SHADOW; pos++) begin
        if (ld_older_q[3][pos] && sh_live[pos]) begin
          assert (sh_resolved_q[pos]);
          for (int part = 0; part < 2; part++) begin
            if (2'(part) < sh_parts_q[pos]) begin
              assert (!((ld_lo < sh_hi_q[pos][part]) && (sh_lo_q[pos][part] < ld_hi)));
            end
          end
        end
      end
    end
  end

  // Stores never outnumber the store queue in this harness
  always_comb begin
    if (rst_n) begin
      assert (!overflow_d4);
    end
  end

endmodule
