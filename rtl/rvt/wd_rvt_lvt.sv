// ============================================================================
// wd_rvt_lvt.sv  Latest-value table with versions
// ============================================================================

module wd_rvt_lvt
  import wd_pkg::*;
  import wd_rvt_pkg::*;
#(
    parameter bit          TRACK_ALL_GPRS = 1'b1,
    parameter int unsigned LEARN_PORTS    = NUM_LEARN
) (
    input logic clk_i,
    input logic rst_ni,

    // Full flush and recovery
    input wd_flush_t    core_lvt_flush,
    input logic         rvt_lvt_recover,
    // The row tails are restored by the kill broadcast, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_ckpt_row_t ckpt_lvt_row,
    /* verilator lint_on UNUSEDSIGNAL */

    // Learns applied this cycle
    input wd_rvt_learn_t [NUM_LEARN-1:0] rvt_lvt_learn,

    // Group write from T2
    // x0 and untracked registers have no storage
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          [NUM_GPRS-1:0] rvt_lvt_we_t2,
    input wd_rvt_entry_t [NUM_GPRS-1:0] rvt_lvt_entry_t2,
    input ver_t          [NUM_GPRS-1:0] rvt_lvt_ver_t2,
    /* verilator lint_on UNUSEDSIGNAL */

    // Current state
    output wd_rvt_entry_t [NUM_GPRS-1:0] lvt_rvt_entry,
    output ver_t          [NUM_GPRS-1:0] lvt_rvt_ver
);

  // ==========================================================================
  // Flush values
  // ==========================================================================

  // Indexed like the checkpoint bases (base_reg)
  xlen_t [NUM_BASES-1:0] flush_base;

  assign flush_base[0] = core_lvt_flush.sp;
  assign flush_base[1] = core_lvt_flush.gp;
  assign flush_base[2] = core_lvt_flush.tp;
  assign flush_base[3] = core_lvt_flush.s0;

  // ==========================================================================
  // Registers
  // ==========================================================================

  assign lvt_rvt_entry[0] = '{state: RS_KNOWN, tag: '0, raw: '0, delta: '0};
  assign lvt_rvt_ver[0]   = '0;

  for (genvar reg_idx = 1; reg_idx < NUM_GPRS; reg_idx++) begin : g_reg
    localparam gpr_t REG = gpr_t'(reg_idx);
    localparam bit   IS_BASE = (REG == REG_SP) || (REG == REG_S0) ||
                               (REG == REG_GP) || (REG == REG_TP);
    localparam int unsigned BASE = (REG == REG_SP) ? 0 : (REG == REG_GP) ? 1 :
                                   (REG == REG_TP) ? 2 : 3;

    if (is_tracked(REG, TRACK_ALL_GPRS)) begin : g_tracked
      wd_rstate_e    state_q;
      rob_tag_t      tag_q;
      xlen_t         raw_q;
      xlen_t         delta_q;
      ver_t          ver_q;
      wd_rvt_entry_t entry_cur;
      wd_rvt_entry_t entry_next;
      ver_t          ver_next;
      logic          data_we;

      assign entry_cur = '{state: state_q, tag: tag_q, raw: raw_q, delta: delta_q};

      // Recovery keeps a register nobody wrote since the checkpoint, restores
      // a base, and leaves any other register UNKNOWN
      always_comb begin
        entry_next = apply_learn(entry_cur, rvt_lvt_learn, LEARN_PORTS);
        ver_next   = ver_q;
        if (core_lvt_flush.valid) begin
          entry_next.state = IS_BASE ? RS_KNOWN : RS_UNKNOWN;
          entry_next.raw   = IS_BASE ? flush_base[BASE] : '0;
          entry_next.delta = '0;
        end else if (rvt_lvt_recover) begin
          if (ver_q != ckpt_lvt_row.ver[reg_idx]) begin
            ver_next = ckpt_lvt_row.ver[reg_idx];
            if (IS_BASE) begin
              entry_next = ckpt_lvt_row.base[BASE];
            end else begin
              entry_next.state = RS_UNKNOWN;
            end
          end
        end else if (rvt_lvt_we_t2[reg_idx]) begin
          entry_next = rvt_lvt_entry_t2[reg_idx];
          ver_next   = rvt_lvt_ver_t2[reg_idx];
        end
      end

      assign data_we = core_lvt_flush.valid || rvt_lvt_recover || rvt_lvt_we_t2[reg_idx] ||
                       (entry_next.state != state_q);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          state_q <= RS_UNKNOWN;
          ver_q   <= '0;
        end else begin
          state_q <= entry_next.state;
          ver_q   <= ver_next;
        end
      end

      always_ff @(posedge clk_i) begin
        if (data_we) begin
          tag_q   <= entry_next.tag;
          raw_q   <= entry_next.raw;
          delta_q <= entry_next.delta;
        end
      end

      assign lvt_rvt_entry[reg_idx] = entry_cur;
      assign lvt_rvt_ver[reg_idx]   = ver_q;
    end else begin : g_untracked
      assign lvt_rvt_entry[reg_idx] = UNTRACKED_ENTRY;
      assign lvt_rvt_ver[reg_idx]   = '0;
    end
  end

endmodule
