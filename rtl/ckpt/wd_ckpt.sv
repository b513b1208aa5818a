// ============================================================================
// wd_ckpt.sv  Branch checkpoint array with producer capture
// ============================================================================

module wd_ckpt
  import wd_pkg::*;
  import wd_rvt_pkg::*;
#(
    parameter bit          TRACK_ALL_GPRS = 1'b1,
    parameter int unsigned NUM_CKPT       = NUM_CKPTS,
    parameter int unsigned DECODE_SLOTS   = DEC_WIDTH,
    parameter int unsigned LEARN_PORTS    = NUM_LEARN
) (
    input logic clk_i,
    input logic rst_ni,

    // Writes from T2, one per branch slot
    input logic         [DEC_WIDTH-1:0] rvt_ckpt_wr_valid_t2,
    input ckpt_id_t     [DEC_WIDTH-1:0] rvt_ckpt_wr_id_t2,
    input wd_ckpt_row_t [DEC_WIDTH-1:0] rvt_ckpt_wr_row_t2,

    // Learns in flight and full flush
    input wd_rvt_learn_t [NUM_LEARN-1:0] rvt_ckpt_learn,
    input logic                          rvt_ckpt_flush,

    // Recovery read
    input  ckpt_id_t     rvt_ckpt_rd_id,
    output wd_ckpt_row_t ckpt_rvt_rd_row,
    output logic         ckpt_rvt_rd_valid,

    // Queue tails of every row as they stand next cycle
    output lq_ptr_t [NUM_CKPT-1:0] ckpt_rvt_lq_tails_next,
    output sq_ptr_t [NUM_CKPT-1:0] ckpt_rvt_sq_tails_next
);

  // ==========================================================================
  // Write select
  // ==========================================================================

  logic  [NUM_CKPT-1:0] row_we;
  slot_t [NUM_CKPT-1:0] row_wr_slot;

  always_comb begin
    for (int ckpt = 0; ckpt < NUM_CKPT; ckpt++) begin
      row_we[ckpt]      = 1'b0;
      row_wr_slot[ckpt] = '0;
      for (int slot = 0; slot < DECODE_SLOTS; slot++) begin
        if (rvt_ckpt_wr_valid_t2[slot] && (rvt_ckpt_wr_id_t2[slot] == ckpt_id_t'(ckpt))) begin
          row_we[ckpt]      = 1'b1;
          row_wr_slot[ckpt] = slot_t'(slot);
        end
      end
    end
  end

  // ==========================================================================
  // Rows
  // ==========================================================================

  logic          [NUM_CKPT-1:0]                row_valid;
  ver_t          [NUM_CKPT-1:0][ NUM_GPRS-1:0] row_ver;
  wd_rvt_entry_t [NUM_CKPT-1:0][NUM_BASES-1:0] row_base;
  wd_rvt_entry_t [NUM_CKPT-1:0][NUM_BASES-1:0] row_base_learned;
  wd_tails_t     [NUM_CKPT-1:0]                row_tails;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid <= '0;
    end else begin
      for (int ckpt = 0; ckpt < NUM_CKPT; ckpt++) begin
        if (rvt_ckpt_flush) begin
          row_valid[ckpt] <= 1'b0;
        end else if (row_we[ckpt]) begin
          row_valid[ckpt] <= 1'b1;
        end
      end
    end
  end

  // Versions of tracked registers and queue tails
  for (genvar ckpt = 0; ckpt < NUM_CKPT; ckpt++) begin : g_row
    for (genvar reg_idx = 0; reg_idx < NUM_GPRS; reg_idx++) begin : g_reg
      if (is_tracked(gpr_t'(reg_idx), TRACK_ALL_GPRS)) begin : g_tracked
        ver_t ver_q;

        always_ff @(posedge clk_i) begin
          if (row_we[ckpt]) begin
            ver_q <= rvt_ckpt_wr_row_t2[row_wr_slot[ckpt]].ver[reg_idx];
          end
        end

        assign row_ver[ckpt][reg_idx] = ver_q;
      end else begin : g_untracked
        assign row_ver[ckpt][reg_idx] = '0;
      end
    end

    wd_tails_t tails_q;

    always_ff @(posedge clk_i) begin
      if (row_we[ckpt]) begin
        tails_q <= rvt_ckpt_wr_row_t2[row_wr_slot[ckpt]].tails;
      end
    end

    assign row_tails[ckpt] = tails_q;
    assign ckpt_rvt_lq_tails_next[ckpt] =
        row_we[ckpt] ? rvt_ckpt_wr_row_t2[row_wr_slot[ckpt]].tails.lq : tails_q.lq;
    assign ckpt_rvt_sq_tails_next[ckpt] =
        row_we[ckpt] ? rvt_ckpt_wr_row_t2[row_wr_slot[ckpt]].tails.sq : tails_q.sq;

    // Base state, with capture of pending producers from the learn ports. A
    // learn squashed by a recovery of this cycle can only match the row of a
    // younger branch, which that recovery discards, since ROB tags are unique
    // in flight and a row waits on tags older than its branch.
    for (genvar base_idx = 0; base_idx < NUM_BASES; base_idx++) begin : g_base
      if (is_tracked(base_reg(base_idx), TRACK_ALL_GPRS)) begin : g_tracked
        wd_rvt_entry_t base_wr;
        wd_rvt_entry_t base_learned;
        logic          base_capture;
        wd_rstate_e    state_q;
        rob_tag_t      tag_q;
        xlen_t         raw_q;
        xlen_t         delta_q;

        assign base_wr      = rvt_ckpt_wr_row_t2[row_wr_slot[ckpt]].base[base_idx];
        assign base_learned = apply_learn(row_base[ckpt][base_idx], rvt_ckpt_learn, LEARN_PORTS);
        assign base_capture = (state_q == RS_PENDING) && (base_learned.state == RS_KNOWN);

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            state_q <= RS_UNKNOWN;
          end else if (row_we[ckpt]) begin
            state_q <= base_wr.state;
          end else if (base_capture) begin
            state_q <= RS_KNOWN;
          end
        end

        always_ff @(posedge clk_i) begin
          if (row_we[ckpt]) begin
            tag_q   <= base_wr.tag;
            raw_q   <= base_wr.raw;
            delta_q <= base_wr.delta;
          end else if (base_capture) begin
            raw_q <= base_learned.raw;
          end
        end

        assign row_base[ckpt][base_idx].state = state_q;
        assign row_base[ckpt][base_idx].tag   = tag_q;
        assign row_base[ckpt][base_idx].raw   = raw_q;
        assign row_base[ckpt][base_idx].delta = delta_q;
        assign row_base_learned[ckpt][base_idx] = base_learned;
      end else begin : g_untracked
        assign row_base[ckpt][base_idx] = '0;
        assign row_base_learned[ckpt][base_idx] = '0;
      end
    end
  end

  // ==========================================================================
  // Recovery read
  // ==========================================================================

  // The recovery id is decoded once for the restore, and the row is read by
  // AND-OR. Learns of this cycle are applied to every row before the read,
  // so the restored bases hold them with no learn logic behind the id, and
  // the restored value is still raw + delta, with no add on this path.
  logic [NUM_CKPT-1:0] rd_select;

  always_comb begin
    for (int ckpt = 0; ckpt < NUM_CKPT; ckpt++) begin
      rd_select[ckpt] = (rvt_ckpt_rd_id == ckpt_id_t'(ckpt));
    end
  end

  always_comb begin
    ckpt_rvt_rd_row.ver  = '0;
    ckpt_rvt_rd_row.base = '0;
    ckpt_rvt_rd_valid    = 1'b0;
    for (int ckpt = 0; ckpt < NUM_CKPT; ckpt++) begin
      if (rd_select[ckpt]) begin
        ckpt_rvt_rd_row.ver  = ckpt_rvt_rd_row.ver | row_ver[ckpt];
        ckpt_rvt_rd_row.base = ckpt_rvt_rd_row.base | row_base_learned[ckpt];
        ckpt_rvt_rd_valid    = ckpt_rvt_rd_valid | row_valid[ckpt];
      end
    end
  end

  // Every unit's kill waits on the tails, so they take a mux tree of their
  // own on the id bits instead of sharing the restore decode, whose lines
  // each drive several hundred row bits.
  localparam int unsigned CKPT_SPAN = 1 << $bits(ckpt_id_t);

  wd_tails_t [CKPT_SPAN-1:0] span_tails;

  always_comb begin
    span_tails = '0;
    for (int ckpt = 0; ckpt < NUM_CKPT; ckpt++) begin
      span_tails[ckpt] = row_tails[ckpt];
    end
  end

  assign ckpt_rvt_rd_row.tails = span_tails[rvt_ckpt_rd_id];

endmodule
