// ============================================================================
// wd_sc_tags.sv  Stack-cache tag, state and recency arrays
// ============================================================================

module wd_sc_tags
  import wd_pkg::*;
  import wd_sc_pkg::*;
#(
    parameter int unsigned SETS = SC_SETS
) (
    input logic clk_i,
    input logic rst_ni,

    // State changes and installs
    input sc_types#(SETS)::sc_state_upd_t                  coh_tags_upd,
    input sc_types#(SETS)::sc_state_upd_t                  fill_tags_inv,
    input sc_types#(SETS)::sc_state_upd_t                  wr_tags_upd,
    input sc_types#(SETS)::sc_install_t                    fill_tags_install,
    input sc_types#(SETS)::sc_touch_t     [SC_TOUCHES-1:0] all_tags_touch,
    input sc_types#(SETS)::sc_touch_t                      fill_tags_touch,

    // Replacement choice
    input  sc_types#(SETS)::sc_set_t    fill_tags_victim_set,
    input  sc_ways_t                    fill_tags_held,
    output sc_types#(SETS)::sc_victim_t tags_fill_victim,

    // Arrays
    output sc_types#(SETS)::sc_tag_t [SETS-1:0][SC_WAYS-1:0] tags_all_tag,
    output wd_mesi_e                 [SETS-1:0][SC_WAYS-1:0] tags_all_state
);

  typedef sc_types#(SETS)::sc_set_t sc_set_t;
  typedef sc_types#(SETS)::sc_tag_t sc_tag_t;
  typedef sc_types#(SETS)::sc_touch_t sc_touch_t;

  sc_tag_t   [      SETS-1:0][SC_WAYS-1:0] tag_q;
  wd_mesi_e  [      SETS-1:0][SC_WAYS-1:0] state_q;
  wd_mesi_e  [      SETS-1:0][SC_WAYS-1:0] state_d;
  logic      [      SETS-1:0][SC_WAYS-1:0] state_en;
  logic      [      SETS-1:0][SC_WAYS-1:0] tag_en;
  sc_lru_t   [      SETS-1:0]              lru_q;
  sc_lru_t   [      SETS-1:0]              lru_d;
  logic      [      SETS-1:0]              lru_en;
  sc_touch_t [SC_TOUCHES-1:0]              touch_q;

  // ==========================================================================
  // State and tag writes
  // ==========================================================================

  // Sources never meet on one way in a cycle. The order below only fixes the
  // result should they do so.
  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < SC_WAYS; way++) begin
        state_en[set][way] = 1'b0;
        state_d[set][way]  = state_q[set][way];
        tag_en[set][way]   = 1'b0;

        if (wr_tags_upd.valid && (wr_tags_upd.set == sc_set_t'(set)) &&
            (wr_tags_upd.way == sc_way_t'(way))) begin
          state_en[set][way] = 1'b1;
          state_d[set][way]  = wr_tags_upd.state;
        end

        if (fill_tags_inv.valid && (fill_tags_inv.set == sc_set_t'(set)) &&
            (fill_tags_inv.way == sc_way_t'(way))) begin
          state_en[set][way] = 1'b1;
          state_d[set][way]  = fill_tags_inv.state;
        end

        if (coh_tags_upd.valid && (coh_tags_upd.set == sc_set_t'(set)) &&
            (coh_tags_upd.way == sc_way_t'(way))) begin
          state_en[set][way] = 1'b1;
          state_d[set][way]  = coh_tags_upd.state;
        end

        if (fill_tags_install.valid && (fill_tags_install.set == sc_set_t'(set)) &&
            (fill_tags_install.way == sc_way_t'(way))) begin
          state_en[set][way] = 1'b1;
          state_d[set][way]  = fill_tags_install.state;
          tag_en[set][way]   = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < SC_WAYS; way++) begin
          state_q[set][way] <= MESI_I;
        end
      end
    end else begin
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < SC_WAYS; way++) begin
          if (state_en[set][way]) begin
            state_q[set][way] <= state_d[set][way];
          end
        end
      end
    end
  end

  // Tags are data and are only read under a valid state
  always_ff @(posedge clk_i) begin
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < SC_WAYS; way++) begin
        if (tag_en[set][way]) begin
          tag_q[set][way] <= fill_tags_install.tag;
        end
      end
    end
  end

  // ==========================================================================
  // Recency
  // ==========================================================================

  // Read and write touches are applied a cycle late to keep the tag compare
  // off this path. The install touch is applied at once, so that a fill right
  // behind it in the same set cannot pick the way just filled.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_q <= '0;
    end else begin
      touch_q <= all_tags_touch;
    end
  end

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      sc_ways_t touched;
      touched = '0;
      if (fill_tags_touch.valid && (fill_tags_touch.set == sc_set_t'(set))) begin
        touched[fill_tags_touch.way] = 1'b1;
      end
      for (int source = 0; source < SC_TOUCHES; source++) begin
        if (touch_q[source].valid && (touch_q[source].set == sc_set_t'(set))) begin
          touched[touch_q[source].way] = 1'b1;
        end
      end
      lru_en[set] = |touched;
      lru_d[set]  = sc_lru_touch(lru_q[set], touched);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lru_q <= '0;
    end else begin
      for (int set = 0; set < SETS; set++) begin
        if (lru_en[set]) begin
          lru_q[set] <= lru_d[set];
        end
      end
    end
  end

  // ==========================================================================
  // Replacement choice
  // ==========================================================================

  // The lowest invalid way is taken first, then the least recently used one
  // of the ways not held for a load
  always_comb begin
    sc_ways_t invalid;
    sc_ways_t pick;
    for (int way = 0; way < SC_WAYS; way++) begin
      invalid[way] = (state_q[fill_tags_victim_set][way] == MESI_I);
    end
    pick = invalid & ~(invalid - 1'b1);
    tags_fill_victim.held = 1'b0;
    if (!(|invalid)) begin
      pick = sc_lru_oldest(lru_q[fill_tags_victim_set], ~fill_tags_held);
      tags_fill_victim.held = &fill_tags_held;
    end
    tags_fill_victim.way   = sc_way_encode(pick);
    tags_fill_victim.tag   = tag_q[fill_tags_victim_set][tags_fill_victim.way];
    tags_fill_victim.state = state_q[fill_tags_victim_set][tags_fill_victim.way];
  end

  assign tags_all_tag   = tag_q;
  assign tags_all_state = state_q;

endmodule
