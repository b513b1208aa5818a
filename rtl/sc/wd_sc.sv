// ============================================================================
// wd_sc.sv  Stack cache, 8 KB 4-way, two reads and one write
// ============================================================================

module wd_sc
  import wd_pkg::*;
  import wd_sc_pkg::*;
#(
    parameter int unsigned SETS = SC_SETS
) (
    input logic clk_i,
    input logic rst_ni,

    // Read ports
    input  wd_cache_rd_req_t [NUM_SC_PORTS-1:0] eau_sc_rd_req,
    input  logic             [NUM_SC_PORTS-1:0] eau_sc_rd_kill,
    input  wd_cache_rd_req_t [NUM_SC_PORTS-1:0] lq_sc_rd_req,
    input  logic             [NUM_SC_PORTS-1:0] lq_sc_busy,
    output wd_cache_rd_rsp_t [NUM_SC_PORTS-1:0] sc_lq_rd_rsp,

    // Commit-buffer writes
    input  wd_cache_wr_req_t cb_sc_wr_req,
    output logic             sc_cb_wr_ready,
    output wd_cache_wr_rsp_t sc_cb_wr_rsp,

    // Misses
    output wd_miss_req_t [SC_MISS_PORTS-1:0] sc_mhu_miss,
    input  wd_miss_rsp_t [SC_MISS_PORTS-1:0] mhu_sc_miss_rsp,

    // Coherence
    input  wd_coh_req_t mhu_sc_coh_req,
    output logic        sc_mhu_coh_ready,
    output wd_coh_rsp_t sc_mhu_coh_rsp,

    // Fill and victim
    input  wd_fill_req_t  mhu_sc_fill,
    output logic          sc_mhu_fill_ready,
    output wd_fill_done_t sc_mhu_fill_done,
    output wd_victim_t    sc_mhu_victim,

    // Lines kept from victim choice
    input wd_way_hold_t [MSHR_ENTRIES-1:0] mhu_sc_load_hold
);

  // ==========================================================================
  // Geometry
  // ==========================================================================

  if ((SETS < 2) || (SETS > SC_SETS) || ((SETS & (SETS - 1)) != 0)) begin : g_size_check
    $error("wd_sc: SETS must be a power of two from 2 to %0d", SC_SETS);
  end

  typedef sc_types#(SETS)::sc_set_t sc_set_t;
  typedef sc_types#(SETS)::sc_row_t sc_row_t;
  typedef sc_types#(SETS)::sc_tag_t sc_tag_t;
  typedef sc_types#(SETS)::sc_state_upd_t sc_state_upd_t;
  typedef sc_types#(SETS)::sc_install_t sc_install_t;
  typedef sc_types#(SETS)::sc_touch_t sc_touch_t;
  typedef sc_types#(SETS)::sc_victim_t sc_victim_t;
  typedef sc_types#(SETS)::sc_steal_t sc_steal_t;
  typedef sc_types#(SETS)::sc_word_wr_t sc_word_wr_t;

  // ==========================================================================
  // Nets
  // ==========================================================================

  logic                                           active_q;

  sc_tag_t       [        SETS-1:0][ SC_WAYS-1:0] tags_all_tag;
  wd_mesi_e      [        SETS-1:0][ SC_WAYS-1:0] tags_all_state;
  sc_touch_t     [  SC_TOUCHES-1:0]               all_tags_touch;
  sc_touch_t                                      fill_tags_touch;
  sc_state_upd_t                                  coh_tags_upd;
  sc_state_upd_t                                  fill_tags_inv;
  sc_state_upd_t                                  wr_tags_upd;
  sc_install_t                                    fill_tags_install;
  sc_set_t                                        fill_tags_victim_set;
  sc_victim_t                                     tags_fill_victim;
  sc_ways_t                                       fill_tags_held;

  line_addr_t    [NUM_SC_PORTS-1:0]               port_lookup_line;
  sc_lookup_t    [NUM_SC_PORTS-1:0]               port_lookup;
  logic          [NUM_SC_PORTS-1:0]               port_active;
  sc_banks_t     [NUM_SC_PORTS-1:0]               port_steal_banks;
  sc_row_t       [NUM_SC_PORTS-1:0]               port_data_row;
  sc_banks_t     [NUM_SC_PORTS-1:0]               port_data_banks;

  line_addr_t                                     maint_lookup_line;
  sc_lookup_t                                     maint_lookup;
  line_addr_t                                     coh_lookup_line;
  line_addr_t                                     wr_lookup_line;
  logic                                           coh_all_busy;
  logic                                           fill_all_busy;
  logic                                           wr_fill_pending;
  logic                                           wr_fill_complete;
  line_addr_t                                     fill_all_line;

  sc_steal_t                                      coh_top_steal;
  sc_steal_t                                      fill_top_steal;
  sc_steal_t                                      wr_top_steal;
  sc_steal_t                                      steal;
  sc_copy_t                                       steal_copy;
  sc_copy_t                                       maint_copy_q;
  xlen_t         [    SC_BANKS-1:0]               maint_word;

  sc_word_wr_t                                    wr_data_word;
  sc_word_wr_t                                    wr_word_q;
  logic                                           wr_word_valid_q;
  sc_row_t                                        wr_word_row_q;
  sc_bank_t                                       wr_word_bank_q;
  xlen_t                                          wr_word_data_q;
  logic                                           fill_data_valid;
  sc_row_t                                        fill_data_row;
  line_data_t                                     fill_data_line;

  logic          [   SC_COPIES-1:0][SC_BANKS-1:0] top_data_rd_en;
  sc_row_t       [   SC_COPIES-1:0][SC_BANKS-1:0] top_data_rd_row;
  xlen_t         [   SC_COPIES-1:0][SC_BANKS-1:0] data_top_rd_word;
  logic          [    SC_BANKS-1:0]               top_data_wr_en;
  sc_row_t                                        top_data_wr_row;
  xlen_t         [    SC_BANKS-1:0]               top_data_wr_word;

  // ==========================================================================
  // Ready gating after reset
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Tags, state and recency
  // ==========================================================================

  wd_sc_tags #(
      .SETS(SETS)
  ) u_tags (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .coh_tags_upd        (coh_tags_upd),
      .fill_tags_inv       (fill_tags_inv),
      .wr_tags_upd         (wr_tags_upd),
      .fill_tags_install   (fill_tags_install),
      .all_tags_touch      (all_tags_touch),
      .fill_tags_touch     (fill_tags_touch),
      .fill_tags_victim_set(fill_tags_victim_set),
      .fill_tags_held      (fill_tags_held),
      .tags_fill_victim    (tags_fill_victim),
      .tags_all_tag        (tags_all_tag),
      .tags_all_state      (tags_all_state)
  );

  // ==========================================================================
  // Read ports
  // ==========================================================================

  for (genvar port = 0; port < NUM_SC_PORTS; port++) begin : g_port
    wd_sc_lookup #(
        .SETS(SETS)
    ) u_lookup (
        .req_lookup_line  (port_lookup_line[port]),
        .tags_lookup_tag  (tags_all_tag),
        .tags_lookup_state(tags_all_state),
        .lookup_req_result(port_lookup[port])
    );

    wd_sc_rd #(
        .SETS(SETS)
    ) u_rd (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .eau_rd_req        (eau_sc_rd_req[port]),
        .lq_rd_req         (lq_sc_rd_req[port]),
        .lq_rd_busy        (lq_sc_busy[port]),
        .eau_rd_kill       (eau_sc_rd_kill[port]),
        .rd_top_active     (port_active[port]),
        .rd_lookup_line    (port_lookup_line[port]),
        .lookup_rd_result  (port_lookup[port]),
        .top_rd_steal_banks(port_steal_banks[port]),
        .fill_rd_busy      (fill_all_busy),
        .fill_rd_line      (fill_all_line),
        .wr_rd_word_q      (wr_word_q),
        .rd_data_row       (port_data_row[port]),
        .rd_data_banks     (port_data_banks[port]),
        .data_rd_word      (data_top_rd_word[port]),
        .rd_lq_rsp         (sc_lq_rd_rsp[port]),
        .rd_mhu_miss       (sc_mhu_miss[port]),
        .mhu_rd_miss_rsp   (mhu_sc_miss_rsp[port]),
        .rd_tags_touch     (all_tags_touch[port])
    );
  end

  // ==========================================================================
  // Shared lookup for coherence, fill and write
  // ==========================================================================

  // At most one of the three uses it in a cycle: a coherence lookup holds the
  // fill pick and the write stage, and a fill in progress holds the write.
  always_comb begin
    maint_lookup_line = wr_lookup_line;
    if (coh_all_busy) begin
      maint_lookup_line = coh_lookup_line;
    end else if (fill_all_busy) begin
      maint_lookup_line = fill_all_line;
    end
  end

  wd_sc_lookup #(
      .SETS(SETS)
  ) u_maint_lookup (
      .req_lookup_line  (maint_lookup_line),
      .tags_lookup_tag  (tags_all_tag),
      .tags_lookup_state(tags_all_state),
      .lookup_req_result(maint_lookup)
  );

  wd_sc_coh #(
      .SETS(SETS)
  ) u_coh (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .top_coh_active   (active_q),
      .mhu_coh_req      (mhu_sc_coh_req),
      .coh_mhu_ready    (sc_mhu_coh_ready),
      .coh_mhu_rsp      (sc_mhu_coh_rsp),
      .coh_all_busy     (coh_all_busy),
      .coh_lookup_line  (coh_lookup_line),
      .lookup_coh_result(maint_lookup),
      .coh_top_steal    (coh_top_steal),
      .top_coh_word     (maint_word),
      .coh_tags_upd     (coh_tags_upd)
  );

  wd_sc_fill #(
      .SETS(SETS)
  ) u_fill (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .top_fill_active     (active_q),
      .mhu_fill_req        (mhu_sc_fill),
      .fill_mhu_ready      (sc_mhu_fill_ready),
      .fill_mhu_done       (sc_mhu_fill_done),
      .fill_mhu_victim     (sc_mhu_victim),
      .coh_fill_busy       (coh_all_busy),
      .wr_fill_pending     (wr_fill_pending),
      .wr_fill_complete    (wr_fill_complete),
      .fill_all_busy       (fill_all_busy),
      .fill_all_line       (fill_all_line),
      .lookup_fill_result  (maint_lookup),
      .fill_tags_victim_set(fill_tags_victim_set),
      .fill_tags_held      (fill_tags_held),
      .tags_fill_victim    (tags_fill_victim),
      .mhu_fill_load_hold  (mhu_sc_load_hold),
      .fill_top_steal      (fill_top_steal),
      .top_fill_word       (maint_word),
      .fill_data_valid     (fill_data_valid),
      .fill_data_row       (fill_data_row),
      .fill_data_line      (fill_data_line),
      .fill_tags_inv       (fill_tags_inv),
      .fill_tags_install   (fill_tags_install),
      .fill_tags_touch     (fill_tags_touch)
  );

  wd_sc_wr #(
      .SETS(SETS)
  ) u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .top_wr_active   (active_q),
      .cb_wr_req       (cb_sc_wr_req),
      .wr_cb_ready     (sc_cb_wr_ready),
      .wr_cb_rsp       (sc_cb_wr_rsp),
      .wr_lookup_line  (wr_lookup_line),
      .lookup_wr_result(maint_lookup),
      .coh_wr_busy     (coh_all_busy),
      .fill_wr_busy    (fill_all_busy),
      .wr_fill_pending (wr_fill_pending),
      .wr_fill_complete(wr_fill_complete),
      .wr_top_steal    (wr_top_steal),
      .top_wr_word     (maint_word),
      .wr_data_word    (wr_data_word),
      .wr_tags_upd     (wr_tags_upd),
      .wr_tags_touch   (all_tags_touch[NUM_SC_PORTS]),
      .wr_mhu_miss     (sc_mhu_miss[SC_WR_MISS_PORT]),
      .mhu_wr_miss_rsp (mhu_sc_miss_rsp[SC_WR_MISS_PORT])
  );

  // ==========================================================================
  // Bank reads taken from a read port
  // ==========================================================================

  // A line read for coherence, a victim read or a partial-write read takes
  // the copy of the lowest idle port, or the last copy when every port is
  // busy, so a read port loses its banks only when both ports are in use.
  always_comb begin
    steal = wr_top_steal;
    if (coh_top_steal.valid) begin
      steal = coh_top_steal;
    end else if (fill_top_steal.valid) begin
      steal = fill_top_steal;
    end
  end

  always_comb begin
    steal_copy = sc_copy_t'(SC_COPIES - 1);
    for (int copy = SC_COPIES - 1; copy >= 0; copy--) begin
      if (!port_active[copy]) begin
        steal_copy = sc_copy_t'(copy);
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_SC_PORTS; port++) begin
      port_steal_banks[port] = (steal.valid && (steal_copy == sc_copy_t'(port))) ? steal.banks : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (steal.valid) begin
      maint_copy_q <= steal_copy;
    end
  end

  assign maint_word = data_top_rd_word[maint_copy_q];

  // ==========================================================================
  // Data banks
  // ==========================================================================

  // Last doubleword written, for forwarding to reads of the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_word_valid_q <= 1'b0;
    end else begin
      wr_word_valid_q <= wr_data_word.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_data_word.valid) begin
      wr_word_row_q  <= wr_data_word.row;
      wr_word_bank_q <= wr_data_word.bank;
      wr_word_data_q <= wr_data_word.data;
    end
  end

  assign wr_word_q.valid = wr_word_valid_q;
  assign wr_word_q.row   = wr_word_row_q;
  assign wr_word_q.bank  = wr_word_bank_q;
  assign wr_word_q.data  = wr_word_data_q;

  always_comb begin
    for (int copy = 0; copy < SC_COPIES; copy++) begin
      for (int bank = 0; bank < SC_BANKS; bank++) begin
        if (port_steal_banks[copy][bank]) begin
          top_data_rd_en[copy][bank]  = 1'b1;
          top_data_rd_row[copy][bank] = steal.row;
        end else begin
          top_data_rd_en[copy][bank]  = port_data_banks[copy][bank];
          top_data_rd_row[copy][bank] = port_data_row[copy];
        end
      end
    end
  end

  // A fill and a commit-buffer write never meet: the write stage waits while
  // a fill is held.
  always_comb begin
    for (int bank = 0; bank < SC_BANKS; bank++) begin
      if (fill_data_valid) begin
        top_data_wr_en[bank]   = 1'b1;
        top_data_wr_word[bank] = fill_data_line[bank*XLEN+:XLEN];
      end else begin
        top_data_wr_en[bank]   = wr_data_word.valid && (wr_data_word.bank == sc_bank_t'(bank));
        top_data_wr_word[bank] = wr_data_word.data;
      end
    end
  end

  assign top_data_wr_row = fill_data_valid ? fill_data_row : wr_data_word.row;

  wd_sc_data #(
      .SETS(SETS)
  ) u_data (
      .clk_i           (clk_i),
      .top_data_rd_en  (top_data_rd_en),
      .top_data_rd_row (top_data_rd_row),
      .data_top_rd_word(data_top_rd_word),
      .top_data_wr_en  (top_data_wr_en),
      .top_data_wr_row (top_data_wr_row),
      .top_data_wr_word(top_data_wr_word)
  );

endmodule
