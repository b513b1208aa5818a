// ============================================================================
// wd_rvt_lvt.sv  Latest-value table with versions
// ============================================================================

module wd_rvt_lvt
  import wd_pkg::*;
  import wd_rvt_pkg::*;
#(
    parameter bit TRACK_ALL_GPRS = 1'b1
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

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic xlen_t flush_value(gpr_t reg_idx, wd_flush_t flush);
    /* verilator lint_on UNUSEDSIGNAL */
    case (reg_idx)
      REG_SP:  return flush.sp;
      REG_S0:  return flush.s0;
      REG_GP:  return flush.gp;
      REG_TP:  return flush.tp;
      default: return '0;
    endcase
  endfunction

  function automatic int unsigned base_index(gpr_t reg_idx);
    case (reg_idx)
      REG_SP:  return 0;
      REG_GP:  return 1;
      REG_TP:  return 2;
      default: return 3;
    endcase
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================

  assign lvt_rvt_entry[0] = '{state: RS_KNOWN, tag: '0, raw: '0, delta: '0};
  assign lvt_rvt_ver[0]   = '0;

  for (genvar reg_idx = 1; reg_idx < NUM_GPRS; reg_idx++) begin : g_reg
    localparam gpr_t REG = gpr_t'(reg_idx);
    localparam bit   IS_BASE = (REG == REG_SP) || (REG == REG_S0) ||
                               (REG == REG_GP) || (REG == REG_TP);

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
        entry_next = apply_learn(entry_cur, rvt_lvt_learn);
        ver_next   = ver_q;
        if (core_lvt_flush.valid) begin
          entry_next.state = IS_BASE ? RS_KNOWN : RS_UNKNOWN;
          entry_next.raw   = flush_value(REG, core_lvt_flush);
          entry_next.delta = '0;
        end else if (rvt_lvt_recover) begin
          if (ver_q != ckpt_lvt_row.ver[reg_idx]) begin
            ver_next = ckpt_lvt_row.ver[reg_idx];
            if (IS_BASE) begin
              entry_next = apply_learn(ckpt_lvt_row.base[base_index(REG)], rvt_lvt_learn);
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
      assign lvt_rvt_entry[reg_idx] = '{state: RS_UNKNOWN, tag: '0, raw: '0, delta: '0};
      assign lvt_rvt_ver[reg_idx]   = '0;
    end
  end

endmodule
